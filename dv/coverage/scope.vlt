`verilator_config
// ============================================================================
// scope.vlt
// Coverage counters on the RTL only
// ============================================================================

// Cover properties of the checkers are kept, lines and branches are not
coverage_off -file "dv/*"
