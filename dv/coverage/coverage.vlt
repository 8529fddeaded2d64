`verilator_config
// CHECKERS
// The bound checkers are not counted, as they are left out of the figures.
coverage_off -file "*rtl/chk/*"
