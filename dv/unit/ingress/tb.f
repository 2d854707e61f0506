-F ../../../rtl/common/common.f
-F ../../../rtl/ingress/ingress.f
tb_ingress.sv
