gk_egress_pkg.sv
gk_egress_fifo.sv
gk_egress_ram_fifo.sv
gk_egress_data.sv
gk_egress_read.sv
gk_egress_out.sv
gk_egress.sv
