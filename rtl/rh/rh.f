rtl/rh/tq_rh_steer.sv
