`verilator_config

// the shared packages define constants for every unit, and any one build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
