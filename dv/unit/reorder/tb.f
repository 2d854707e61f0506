-F ../../../rtl/common/common.f
-F ../../../rtl/reorder/reorder.f
tb_reorder.sv
../../../formal/reorder/gk_relq_props.sv
../../../formal/reorder/gk_relq_bind.sv
