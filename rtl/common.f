+incdir+rtl/include
rtl/common/ak_rst_sync.v
rtl/common/ak_tmr_reg.v
rtl/common/ak_tmr_reg_copy.v
rtl/common/ak_pipe_reg.v
rtl/common/ak_fifo.v
rtl/common/ak_rr_arb.v
rtl/common/ak_ram_sp.v
rtl/common/ak_ram_sp_fakeram.v
rtl/common/ak_ram_tp.v
rtl/common/ak_ram_tp_regfile.v
rtl/common/ak_secded_enc.v
rtl/common/ak_secded_dec.v
rtl/common/ak_crc16.v
rtl/common/ak_crc32.v
rtl/common/ak_scrub.v
