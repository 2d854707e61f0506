-F ../../../rtl/top/tm.f
tb_top.sv
