// =============================================================================
// toggles.vlt : toggle coverage scope of the toggle measure
// =============================================================================

`verilator_config

// Testbench, checkers and macro models carry no count of the measure, and
// the macro arrays would make the model far larger.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/macros/*"
