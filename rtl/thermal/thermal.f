rtl/thermal/tq_therm_emer.sv
rtl/thermal/tq_therm_step.sv
rtl/thermal/tq_therm_pd.sv
rtl/thermal/tq_thermal.sv
