rtl/energy/tq_energy_sum.sv
rtl/energy/tq_energy_conv.sv
rtl/energy/tq_energy_est.sv
