rtl/loop/tq_cap_pkg.sv
rtl/loop/tq_cap_mean.sv
rtl/loop/tq_cap_pi.sv
rtl/loop/tq_cap_budget.sv
rtl/loop/tq_cap_combine.sv
rtl/loop/tq_cap_loop.sv
