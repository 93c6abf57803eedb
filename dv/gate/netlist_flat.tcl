# Cell functions come from the Liberty files, so Verilator never sees the cells' UDP tables.
# Physical-only cells have no function and become empty modules.
foreach lib $::env(LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
# Macros are black boxes in the netlist, and their simulation models take their place.
foreach model [expr {[info exists ::env(MODELS)] ? $::env(MODELS) : {}}] {
  yosys read_verilog -sv $model
}
yosys read_verilog $::env(NETLIST)
yosys hierarchy -check -top $::env(TOP)
yosys proc
yosys flatten
yosys opt_clean -purge
yosys check -assert
yosys write_verilog -noattr $::env(OUT)
