`verilator_config

// The shared packages hold constants for every unit, and tq_rh_steer reads few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/csr/tq_csr_pkg.sv"

// Linted alone, a unit leaves the shared interfaces half connected: nothing drives its inputs,
// nothing reads its outputs, and it reads only a few members. The top-level lint sees them whole.
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
