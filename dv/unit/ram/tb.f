-F ../../../rtl/common/common.f
ram_check_1r1w.sv
ram_check_1rw.sv
tb_ram.sv
