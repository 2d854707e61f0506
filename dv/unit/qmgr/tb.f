-F ../../../rtl/common/common.f
-F ../../../rtl/qmgr/qmgr.f
tb_qmgr.sv
