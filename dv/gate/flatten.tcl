# =============================================================================
# flatten.tcl : gate netlist flattened onto Liberty cell functions
# =============================================================================
# Every cell is replaced by the function that its Liberty file gives, so that
# Verilator compiles plain logic and no UDP table or timing check of the cell
# models. The register-file macro stays a black box and is compiled from its
# own simulation model.

yosys -import

foreach lib $::env(GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -sv -lib $::env(GATE_REGFILE)
read_verilog $::env(GATE_NETLIST)

hierarchy -check -top lx_top
flatten
opt_clean -purge
write_verilog -noattr $::env(GATE_OUTPUT)
