# Testbench component self-tests

TB_FILES := dv/tb/ak_tb_pkg.sv dv/tb/ak_tb_link.sv dv/tb/ak_tb_link_check.sv dv/tb/ak_tb_timing.sv \
            dv/tb/ak_tb_sink.sv dv/tb/ak_tb_apb.sv dv/tb/ak_tb_logger.sv

TESTS += tb_link tb_link_p8 tb_link_p64
tb_link_TOP := tb_link_selftest
tb_link_FILES := $(TB_FILES) dv/tb/tb_link_selftest.sv
tb_link_ARGS := +seed=1 +crossings=3000 +period=12 +stimlog=$(BUILD)/tests/tb_link/stim.log \
                +streamlog=$(BUILD)/tests/tb_link/streams.log +intentlog=$(BUILD)/tests/tb_link/intent.log
tb_link_p8_TOP := tb_link_selftest
tb_link_p8_FILES := $(tb_link_FILES)
tb_link_p8_ARGS := +seed=2 +crossings=2000 +period=8 +window=12 +stimlog=$(BUILD)/tests/tb_link_p8/stim.log \
                   +streamlog=$(BUILD)/tests/tb_link_p8/streams.log +intentlog=$(BUILD)/tests/tb_link_p8/intent.log
tb_link_p64_TOP := tb_link_selftest
tb_link_p64_FILES := $(tb_link_FILES)
tb_link_p64_ARGS := +seed=3 +crossings=600 +period=64 +stimlog=$(BUILD)/tests/tb_link_p64/stim.log \
                    +streamlog=$(BUILD)/tests/tb_link_p64/streams.log +intentlog=$(BUILD)/tests/tb_link_p64/intent.log

tb_link_ARGS += +modelcheck=$(BUILD)/tests/tb_link
tb_link_p8_ARGS += +modelcheck=$(BUILD)/tests/tb_link_p8
tb_link_p64_ARGS += +modelcheck=$(BUILD)/tests/tb_link_p64

# Model self-tests, run from a small top so the common runner reports them
TESTS += tb_refmodel
tb_refmodel_TOP := tb_refmodel
tb_refmodel_FILES := dv/tb/ak_tb_pkg.sv dv/tb/tb_refmodel.sv
tb_refmodel_ARGS := +log=$(BUILD)/tests/tb_refmodel/model.log
