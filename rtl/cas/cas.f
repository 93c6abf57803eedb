rtl/cas/tq_cas_credit.sv
rtl/cas/tq_cas_limit.sv
rtl/cas/tq_energy_credit.sv
