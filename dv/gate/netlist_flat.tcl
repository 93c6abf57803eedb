# Cell functions come from the Liberty files, so Verilator never sees the cells' UDP tables.
# Physical-only cells have no function and become empty modules.
foreach lib $::env(LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
yosys read_verilog $::env(NETLIST)
yosys hierarchy -check -top $::env(TOP)
yosys flatten
yosys opt_clean -purge
yosys check -assert
yosys write_verilog -noattr $::env(OUT)
