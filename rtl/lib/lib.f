rtl/lib/tq_sync.sv
rtl/lib/tq_ram_1p.sv
rtl/lib/tq_regfile_64x64_model.sv
rtl/lib/tq_ram_2p.sv
rtl/lib/tq_mult.sv
