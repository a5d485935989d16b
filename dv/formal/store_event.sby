[options]
mode bmc
depth 20
timeout 1500

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I. ak_rst_sync.v ak_pipe_reg.v ak_fifo.v ak_rr_arb.v ak_ram_sp.v ak_secded_enc.v ak_secded_dec.v ak_crc32.v ak_scrub.v ak_wr_queue.v ak_wr_late.v ak_wr_free.v ak_wr_desc_pipe.v ak_wr_desc.v ak_wr_log.v ak_wr_cache.v ak_wr.v ak_sto_arb.v ak_sto.v ak_zrd_fifo.v ak_zrd.v ak_l1_queue.v ak_l1_expiry.v ak_l1_reader.v ak_l1.v ak_store_harness.v ak_store_harness_sva.sv ak_store_formal.sv --top ak_store_formal
prep -top ak_store_formal
chformal -assert -remove */*u_ak_store_harness_sva.a_own_* */*u_ak_store_harness_sva.a_no_late_* */*u_ak_store_harness_sva.a_event_bound
memory_map
opt -fast
setundef -undriven -anyseq
setundef -zero -init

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
../../rtl/store/ak_sto_arb.v
../../rtl/store/ak_sto.v
../../rtl/store/ak_zrd_fifo.v
../../rtl/store/ak_zrd.v
../../rtl/l1/ak_l1_queue.v
../../rtl/l1/ak_l1_expiry.v
../../rtl/l1/ak_l1_reader.v
../../rtl/l1/ak_l1.v
../harness/ak_store_harness.v
../harness/ak_store_harness_sva.sv
ak_store_formal.sv
