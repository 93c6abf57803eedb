rtl/cas/tq_cas_credit.sv
rtl/cas/tq_cas_limit.sv
