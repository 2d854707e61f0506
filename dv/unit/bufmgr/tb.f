-F ../../../rtl/common/common.f
-F ../../../rtl/bufmgr/bufmgr.f
tb_bufmgr.sv
