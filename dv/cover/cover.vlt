`verilator_config

// Checkers hold only assertions, so their lines are not design coverage
coverage_off -file "*rtl/chk/*"

// Testbench, harness and cover modules are not design code. Their cover
// properties still count, because this turns off line coverage only
coverage_off -file "*dv/*"
