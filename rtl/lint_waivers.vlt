`verilator_config

// The packages hold every shared constant and the whole register map, and
// each unit uses only its own subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
