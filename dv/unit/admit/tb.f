-F ../../../rtl/common/common.f
-F ../../../rtl/admit/admit.f
tb_admit.sv
