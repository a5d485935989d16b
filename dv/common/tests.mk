# Unit tests of the common wrappers (rtl/common/)
TESTS += common_fifo common_pipe common_ram common_ram_asap7 common_rst_sync \
         common_secded common_crc common_tmr common_arb

common_fifo_TOP   := tb_ak_fifo
common_fifo_FILES := -f rtl/common.f dv/sva/ak_fifo_sva.sv dv/tb/ak_tb_pkg.sv dv/common/tb_ak_fifo.sv

common_pipe_TOP   := tb_ak_pipe_reg
common_pipe_FILES := -f rtl/common.f dv/sva/ak_pipe_reg_sva.sv dv/tb/ak_tb_pkg.sv dv/common/tb_ak_pipe_reg.sv

common_ram_TOP   := tb_ak_ram_sp
common_ram_FILES := -f rtl/common.f dv/common/tb_ak_ram_sp.sv

# Same testbench, AK_ASAP7 mapping on the dv/models fakeram7 models
common_ram_asap7_TOP   := tb_ak_ram_sp
common_ram_asap7_FILES := +define+AK_ASAP7 -f rtl/ak_ram_sp_fakeram.f dv/common/tb_ak_ram_sp.sv

# Two-port RAM, behavioural and on the dv/models fakeregfile model
TESTS += common_ram_tp common_ram_tp_asap7
common_ram_tp_TOP   := tb_ak_ram_tp
common_ram_tp_FILES := -f rtl/common.f dv/common/tb_ak_ram_tp.sv
common_ram_tp_asap7_TOP   := tb_ak_ram_tp
common_ram_tp_asap7_FILES := +define+AK_ASAP7 -f rtl/ak_ram_tp_regfile.f dv/common/tb_ak_ram_tp.sv

common_rst_sync_TOP   := tb_ak_rst_sync
common_rst_sync_FILES := -f rtl/common.f dv/common/tb_ak_rst_sync.sv

common_secded_TOP   := tb_ak_secded
common_secded_FILES := -f rtl/common.f dv/tb/ak_tb_pkg.sv dv/common/tb_ak_secded.sv

common_crc_TOP   := tb_ak_crc
common_crc_FILES := -f rtl/common.f dv/tb/ak_tb_pkg.sv dv/common/tb_ak_crc.sv

common_tmr_TOP   := tb_ak_tmr_reg
common_tmr_FILES := -f rtl/common.f dv/tb/ak_tb_pkg.sv dv/common/tb_ak_tmr_reg.sv

common_arb_TOP   := tb_ak_rr_arb
common_arb_FILES := -f rtl/common.f dv/tb/ak_tb_pkg.sv dv/common/tb_ak_rr_arb.sv

TESTS += common_scrub
common_scrub_TOP   := tb_ak_scrub
common_scrub_FILES := -f rtl/common.f dv/tb/ak_tb_pkg.sv dv/common/tb_ak_scrub.sv
