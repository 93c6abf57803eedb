rtl/budget/tq_act_window.sv
rtl/budget/tq_act_split.sv
rtl/budget/tq_act_budget.sv
rtl/budget/tq_tenant.sv
