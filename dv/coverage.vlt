`verilator_config

// Design only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/sva/cj_*_sva.sv"
coverage_off -file "*verilated_std.sv"
