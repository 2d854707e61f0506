-F ../common/common.f
-F ../ingress/ingress.f
-F ../admit/admit.f
-F ../bufmgr/bufmgr.f
-F ../reorder/reorder.f
-F ../qmgr/qmgr.f
-F ../sched/sched.f
-F ../egress/egress.f
-F ../csr/csr.f
gk_tm.sv
