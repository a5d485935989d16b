# Gate-level form of a cell netlist
yosys -import
set netlist $::env(AK_NETLIST)
set gates $::env(AK_GATES)
set libs $::env(AK_CELL_LIBS)
set macros $::env(AK_MACRO_MODELS)
set top $::env(AK_TOP)

# Read the netlist and keep its own modules apart
read_verilog $netlist
setattr -mod -set keep_hierarchy 1 *

# Read the cells as the functions of their liberty descriptions, and the macros as black boxes.
# The clock-gating cells have no function and are never used by the flow, so they are left out.
foreach lib $libs {
  if {[string match *SEQ* $lib]} { read_liberty -ignore_miss_func $lib } else { read_liberty $lib }
}
foreach model $macros { read_verilog -lib $model }
hierarchy -check -top $top

# Replace every cell by its gates and fail on a cell left over
flatten
opt_clean -purge
select -assert-none t:*_ASAP7_75t_R
tee -o $gates.stat stat

# Write the gate-level netlist
write_verilog -noattr $gates
