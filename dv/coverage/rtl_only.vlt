`verilator_config
// count lines and branches of the design only, cover properties stay on
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
