`verilator_config

// Keep the benches and the model out of the data
coverage_off -file "*dv/*"
coverage_off -file "tb_*"
