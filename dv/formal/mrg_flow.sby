[options]
mode prove
depth 3
timeout 1500

# Bitwuzla proves the induction step of this merger in about 80 s, where Yices takes minutes
[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ak_rr_arb.v ak_fifo.v ak_pipe_reg.v ak_mrg_oldest.v ak_mrg_link.v ak_mrg.v ak_mrg_flow_sva.sv ak_mrg_formal.sv --top ak_mrg_formal
prep -top ak_mrg_formal
chformal -assert -remove */*.a_mrg_oldest
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/ak_pdc_defs.vh
../../rtl/common/ak_rr_arb.v
../../rtl/common/ak_fifo.v
../../rtl/common/ak_pipe_reg.v
../../rtl/mrg/ak_mrg_oldest.v
../../rtl/mrg/ak_mrg_link.v
../../rtl/mrg/ak_mrg.v
../sva/ak_mrg_flow_sva.sv
ak_mrg_formal.sv
