[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DAK_L1_RESTART_ANY -I. ak_fifo.v ak_crc32.v ak_l1_queue.v ak_l1_expiry.v ak_l1_reader.v ak_l1.v ak_l1_formal.sv --top ak_l1_formal
prep -top ak_l1_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/ak_pdc_defs.vh
../../rtl/common/ak_fifo.v
../../rtl/common/ak_crc32.v
../../rtl/l1/ak_l1_queue.v
../../rtl/l1/ak_l1_expiry.v
../../rtl/l1/ak_l1_reader.v
../../rtl/l1/ak_l1.v
ak_l1_formal.sv
