`verilator_config
// Line and branch coverage is measured on the design only: the bound checkers
// and any bench-side HDL get no line or branch points. Their cover properties
// are user coverage and stay.
coverage_off -file "*/chk/*"
coverage_off -file "*/tests/*"
