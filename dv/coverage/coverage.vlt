`verilator_config
// Count the RTL only, so the testbench, the reference models and the SRAM macro models get no points
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
// Bound checkers hold assertions and their shadow state, which a passing run never exercises fully
coverage_off -file "*rtl/*_checker.sv"
coverage_off -file "*rtl/common/chp_ram_check_pkg.sv"
