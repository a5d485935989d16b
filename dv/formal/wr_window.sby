[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ak_rst_sync.v ak_pipe_reg.v ak_fifo.v ak_rr_arb.v ak_ram_sp.v ak_secded_enc.v ak_secded_dec.v ak_crc32.v ak_scrub.v ak_wr_queue.v ak_wr_late.v ak_wr_free.v ak_wr_desc_pipe.v ak_wr_desc.v ak_wr_log.v ak_wr_cache.v ak_wr.v ak_wr_window_formal.sv --top ak_wr_window_formal
prep -top ak_wr_window_formal
memory_map
cutpoint w:u_wr.pick_valid w:u_wr.pick_page w:u_wr.store_full w:u_wr.qfull w:u_wr.qmatch w:u_wr.late_ready w:u_wr.close_room
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/ak_pdc_defs.vh
../../rtl/include/ak_secded.vh
../../rtl/common/ak_rst_sync.v
../../rtl/common/ak_pipe_reg.v
../../rtl/common/ak_fifo.v
../../rtl/common/ak_rr_arb.v
../../rtl/common/ak_ram_sp.v
../../rtl/common/ak_secded_enc.v
../../rtl/common/ak_secded_dec.v
../../rtl/common/ak_crc32.v
../../rtl/common/ak_scrub.v
../../rtl/wr/ak_wr_queue.v
../../rtl/wr/ak_wr_late.v
../../rtl/wr/ak_wr_free.v
../../rtl/wr/ak_wr_desc_pipe.v
../../rtl/wr/ak_wr_desc.v
../../rtl/wr/ak_wr_log.v
../../rtl/wr/ak_wr_cache.v
../../rtl/wr/ak_wr.v
ak_wr_window_formal.sv
