gk_reorder_pkg.sv
gk_reorder_scan.sv
gk_reorder_decide.sv
gk_reorder_relq.sv
gk_rtimer.sv
gk_reorder.sv
