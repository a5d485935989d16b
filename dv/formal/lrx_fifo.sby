[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. ak_ram_tp.v ak_lrx_fifo.v ak_lrx_fifo_sva.sv ak_lrx_fifo_formal.sv --top ak_lrx_fifo_formal
prep -top ak_lrx_fifo_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/ak_pdc_defs.vh
../../rtl/common/ak_ram_tp.v
../../rtl/lrx/ak_lrx_fifo.v
../sva/ak_lrx_fifo_sva.sv
ak_lrx_fifo_formal.sv
