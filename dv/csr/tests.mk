# Control unit and hit map tests
AK_CSR_TB_FILES := -f rtl/ak_csr.f dv/sva/ak_csr_sva.sv dv/tb/ak_tb_pkg.sv dv/tb/ak_tb_apb.sv \
                   dv/csr/tb_ak_csr.sv
AK_HMAP_TB_FILES := -f rtl/ak_mon_hmap.f dv/sva/ak_mon_hmap_sva.sv dv/sva/ak_mon_hmap_bank_sva.sv \
                    dv/tb/ak_tb_pkg.sv dv/csr/tb_ak_mon_hmap.sv

AK_CSR_CASES := regs counters errlog errlog_sources irq tmr table sweep reset resync resync_again swap apb_chain accepts_lost
TESTS += $(addprefix csr_,$(AK_CSR_CASES))
$(foreach c,$(AK_CSR_CASES),$(eval csr_$(c)_TOP := tb_ak_csr))
$(foreach c,$(AK_CSR_CASES),$(eval csr_$(c)_FILES := $(AK_CSR_TB_FILES)))
$(foreach c,$(AK_CSR_CASES),$(eval csr_$(c)_ARGS := +test=$(c)))

AK_HMAP_CASES := random swap drops rate
TESTS += $(addprefix csr_hmap_,$(AK_HMAP_CASES))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_$(c)_TOP := tb_ak_mon_hmap))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_$(c)_FILES := $(AK_HMAP_TB_FILES)))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_$(c)_ARGS := +test=$(c)))

# The hit map at the layout setting of ak_mon (eight chips, one RAM pair)
AK_HMAP_CHIPS8_FILES := -GCHIPS=8 $(AK_HMAP_TB_FILES)
TESTS += $(addprefix csr_hmap_chips8_,$(AK_HMAP_CASES))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_chips8_$(c)_TOP := tb_ak_mon_hmap))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_chips8_$(c)_FILES := $(AK_HMAP_CHIPS8_FILES)))
$(foreach c,$(AK_HMAP_CASES),$(eval csr_hmap_chips8_$(c)_ARGS := +test=$(c)))
