-F ../../../rtl/common/common.f
-F ../../../rtl/sched/sched.f
tb_sched.sv
