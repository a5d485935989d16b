# Common wrappers (rtl/common/, list rtl/common.f): lint and elaboration tops.
# Each rtl/<unit>.f reads rtl/common.f; ak_ram_sp_fakeram.f adds the fakeram7
# simulation models of dv/models/ (the AK_ASAP7 mapping of ak_ram_sp), and
# ak_ram_tp_regfile.f the fakeregfile model (that of ak_ram_tp).
AK_COMMON_UNITS := ak_rst_sync ak_tmr_reg ak_pipe_reg ak_fifo ak_rr_arb ak_ram_sp \
                   ak_ram_sp_fakeram ak_ram_tp ak_ram_tp_regfile ak_secded_enc ak_secded_dec ak_crc16 ak_crc32
LINT_UNITS += $(AK_COMMON_UNITS) ak_ram_sp_asap7 ak_ram_tp_asap7
ELAB_UNITS += $(AK_COMMON_UNITS) ak_ram_sp_asap7 ak_ram_tp_asap7

# TMR survival check: synthesizes syn/tmr_keep_top.v and fails unless the
# 3*WIDTH flip-flops of ak_tmr_reg remain (hierarchical and flattened runs)
.PHONY: tmr-keep-check
ELAB_EXTRA += tmr-keep-check

tmr-keep-check:
	@syn/tmr_keep_check.sh
