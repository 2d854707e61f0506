+incdir+.
gk_pkg.sv
gk_ram_1rw.sv
gk_ram_1r1w.sv
