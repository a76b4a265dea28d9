`verilator_config

// Measure line and branch coverage of the RTL only. Cover points stay counted.
coverage_off -file "*dv/*"
