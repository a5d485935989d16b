`verilator_config
// Backdoor access to the memory words only. Making every signal public (--public-flat-rw)
// stops most of Verilator's optimization and doubles the C++ of the build.
public_flat_rw -module "ak_ram_sp" -var "mem"
