`verilator_config

// the shared packages define constants for every unit, and any one build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// bound checkers use rst_ni in disable iff, which counts as a synchronous use of the
// asynchronous reset; the design flops themselves only use it asynchronously
lint_off -rule SYNCASYNCNET
