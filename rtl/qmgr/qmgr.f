gk_qmgr_pkg.sv
gk_qmgr.sv
