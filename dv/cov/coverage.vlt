`verilator_config

// Count code coverage over the RTL only; covergroups stay on
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
