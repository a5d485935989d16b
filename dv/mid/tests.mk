# Translator and centroid tests
TESTS += mid_com_exhaustive mid_com_reset mid_com_idle mid_com_idle_strobes

AK_COM_TB_FILES := -f rtl/ak_com.f dv/sva/ak_com_sva.sv dv/tb/ak_tb_pkg.sv dv/mid/tb_ak_com.sv

mid_com_exhaustive_TOP   := tb_ak_com
mid_com_exhaustive_FILES := $(AK_COM_TB_FILES)
mid_com_exhaustive_ARGS  := +case=exhaustive

mid_com_reset_TOP   := tb_ak_com
mid_com_reset_FILES := $(AK_COM_TB_FILES)
mid_com_reset_ARGS  := +case=reset

mid_com_idle_TOP   := tb_ak_com
mid_com_idle_FILES := $(AK_COM_TB_FILES)
mid_com_idle_ARGS  := +case=idle

mid_com_idle_strobes_TOP   := tb_ak_com
mid_com_idle_strobes_FILES := $(AK_COM_TB_FILES)
mid_com_idle_strobes_ARGS  := +case=idle_strobes

AK_XLT_TB_FILES := -f rtl/ak_xlt.f dv/sva/ak_xlt_sva.sv dv/tb/ak_tb_pkg.sv dv/mid/tb_ak_xlt.sv
AK_XLT_CASES    := sweep table zone shadow swap pending swap_lag swap_hold ecc scrub reset idle idle_strobes

TESTS += $(addprefix mid_xlt_,$(AK_XLT_CASES))
$(foreach c,$(AK_XLT_CASES),$(eval mid_xlt_$(c)_TOP := tb_ak_xlt))
$(foreach c,$(AK_XLT_CASES),$(eval mid_xlt_$(c)_FILES := $(AK_XLT_TB_FILES)))
$(foreach c,$(AK_XLT_CASES),$(eval mid_xlt_$(c)_ARGS := +case=$(c)))
