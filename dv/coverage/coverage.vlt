`verilator_config
// Only the RTL is measured, so the testbench classes carry no line counters
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/engine_tb/*"
coverage_off -file "*/dv/tb_cascade/*"
coverage_off -file "*/dv/records_tb/*"
coverage_off -file "*/dv/models/*"
