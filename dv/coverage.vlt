// Coverage build settings

`verilator_config

// Measure lines and branches of the RTL only; cover properties of the checkers stay on
coverage_off -file "*/dv/*"
