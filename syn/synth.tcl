set top $::env(TOP)
set out $::env(OUT)
set defines {}
foreach define [expr {[info exists ::env(DEFINES)] ? $::env(DEFINES) : {}}] {
  lappend defines -D $define
}
set hierarchical [expr {[info exists ::env(HIER)] && $::env(HIER) eq "1"}]

set lib_args {}
foreach lib $::env(LIBS) {
  lappend lib_args -liberty $lib
}

# Macros: the liberty views of the platform's macros (the event log's register file). Their cells
# are black boxes with timing, which stat counts with their area and STA times.
set macro_libs [expr {[info exists ::env(MACRO_LIBS)] ? $::env(MACRO_LIBS) : {}}]
set macro_lib_args {}
set blackbox_args {}
foreach lib $macro_libs {
  lappend macro_lib_args -liberty $lib
  set channel [open $lib r]
  set text [read $channel]
  close $channel
  foreach {match cell} [regexp -all -inline {\mcell\s*\(\s*"?([A-Za-z_][A-Za-z0-9_]*)"?\s*\)} $text] {
    lappend blackbox_args --blackboxed-module $cell
  }
}

# Cells the platform keeps out of every netlist
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# READ
foreach lib [concat $::env(LIBS) $macro_libs] {
  yosys read_liberty -lib -overwrite $lib
}
if {$hierarchical} {
  lappend defines --best-effort-hierarchy
}
# The sources hold a simulation model of each macro under the cell's name, which read_slang
# would elaborate in place of the liberty cell unless it is named a black box.
yosys read_slang -f $::env(RTL_F) --top $top --ignore-assertions {*}$defines {*}$blackbox_args
yosys hierarchy -check -top $top

# The issue bus lanes stay as nets, so STA can time the decision-to-permit loop through them.
# This stops ABC from merging logic across the bus, so the loop is timed slightly pessimistic.
yosys setattr -set keep 1 w:issue_if.lane

# GENERIC SYNTHESIS
# The hierarchical run keeps one module per unit instance for the cell breakdown only.
if {$hierarchical} {
  yosys synth -top $top -run :fine
} else {
  yosys synth -top $top -flatten -run :fine
}
yosys opt -fast -full
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast -purge

# Flop output nets keep their register names, which STA uses to find the state of one unit.
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt
yosys setundef -zero

# MAPPING
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $::env(CLOCK_PS) -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y
yosys check -assert -mapped

# OUTPUT
if {$hierarchical} {
  yosys tee -q -o $out/stat.txt stat -top $top {*}$lib_args {*}$macro_lib_args
} else {
  yosys tee -q -o $out/stat.txt stat {*}$lib_args {*}$macro_lib_args
  yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
}
