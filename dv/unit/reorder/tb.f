-F ../../../rtl/common/common.f
-F ../../../rtl/reorder/reorder.f
tb_reorder.sv
