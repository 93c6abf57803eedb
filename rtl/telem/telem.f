rtl/telem/tq_fir_coef_pkg.sv
rtl/telem/tq_fir_graph.sv
rtl/telem/tq_fir_filter.sv
rtl/telem/tq_telem_check.sv
rtl/telem/tq_telem.sv
