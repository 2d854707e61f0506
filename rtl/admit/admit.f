gk_admit_pkg.sv
gk_admit_relq.sv
gk_admit_flow.sv
gk_admit_occ.sv
gk_admit.sv
