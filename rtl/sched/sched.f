gk_sched_seed_pkg.sv
gk_sched_pkg.sv
gk_sched_argmin.sv
gk_sched_csa.sv
gk_sched_class.sv
gk_sched_req.sv
gk_sched_sweep.sv
gk_sched_weight.sv
gk_sched_link.sv
gk_sched_front.sv
gk_sched_scale.sv
gk_sched_head.sv
gk_sched_leaf.sv
gk_sched.sv
gk_shaper_bucket.sv
gk_shaper.sv
