[options]
mode bmc
depth 20
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. ak_rr_arb.v ak_wr_free.v ak_wr_free_formal.sv --top ak_wr_free_formal
prep -top ak_wr_free_formal
cutpoint w:u_free.log_ecc_q w:u_free.log_ret_q w:u_free.log_chain_q
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/ak_pdc_defs.vh
../../rtl/common/ak_rr_arb.v
../../rtl/wr/ak_wr_free.v
ak_wr_free_formal.sv
