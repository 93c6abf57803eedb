rtl/chk/tq_cmd_tap_chk.sv
rtl/chk/tq_cmd_tap_bind.sv
rtl/chk/tq_faw_track_chk.sv
rtl/chk/tq_faw_track_bind.sv
rtl/chk/tq_gate_chk.sv
rtl/chk/tq_gate_bind.sv
rtl/chk/tq_csr_chk.sv
rtl/chk/tq_csr_bind.sv
rtl/chk/tq_stats_chk.sv
rtl/chk/tq_stats_bind.sv
