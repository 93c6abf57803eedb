rtl/ref/tq_ref_rank.sv
rtl/ref/tq_ref_raa.sv
rtl/ref/tq_ref_guard.sv
