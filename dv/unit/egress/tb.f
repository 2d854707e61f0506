-F ../../../rtl/common/common.f
-F ../../../rtl/egress/egress.f
tb_egress.sv
