`verilator_config
// Count lines and branches of the RTL only; cover properties in dv/ are kept
coverage_off -file "dv/*"
