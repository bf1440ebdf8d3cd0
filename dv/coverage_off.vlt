`verilator_config

// Only rtl/ is reported, so the testbench carries no line counters, which
// otherwise cost run time in its clocked models and checkers.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
