gk_csr_pkg.sv
gk_csr_drop_fifo.sv
gk_csr_counter.sv
gk_csr_config.sv
gk_csr.sv
