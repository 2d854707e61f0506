+incdir+.
gk_pkg.sv
gk_ram_pkg.sv
-F ../../dv/macros/macros.f
gk_ram_tile_1rw.sv
gk_ram_tile_1r1w.sv
gk_ram_1rw.sv
gk_ram_1r1w.sv
