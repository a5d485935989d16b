`verilator_config
// Lint waivers, one per line, each with its reason
// The shared definitions are included whole, so most units use few of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/ak_pdc_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/include/ak_csr_regs.vh"
