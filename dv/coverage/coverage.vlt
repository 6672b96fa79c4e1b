`verilator_config
// Count the RTL only, so the testbench, the reference models and the SRAM macro models get no points
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
// Bound checkers hold assertions and their shadow state, which a passing run never exercises fully
coverage_off -file "*rtl/*_checker.sv"
coverage_off -file "*rtl/common/chp_ram_check_pkg.sv"
// The RAM wrappers pick their macro tiling in a constant function, which runs only at elaboration.
// Keep the ranges on the function when the wrappers are edited.
coverage_off -file "*rtl/common/chp_ram_1p.sv" -lines 34-53
coverage_off -file "*rtl/common/chp_ram_2p.sv" -lines 30-49
