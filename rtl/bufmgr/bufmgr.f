gk_bufmgr_pkg.sv
gk_bufmgr_linkq.sv
gk_bufmgr.sv
