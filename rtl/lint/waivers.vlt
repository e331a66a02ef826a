`verilator_config

// the shared packages define constants for every unit, and any one build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// bound checkers use rst_ni in disable iff, which counts as a synchronous use of the
// asynchronous reset; the design flops themselves only use it asynchronously
lint_off -rule SYNCASYNCNET

// the RAM wrapper's write mask defaults to all ones, which Verilator expands as a replication
// and flags above 8,192 bits, and its macro family parameter is read only with DLP_RAM_MACROS
lint_off -rule WIDTHCONCAT -file "*rtl/common/dlp_ram_1r1w.sv" -match "*wr_mask_i*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/dlp_ram_1r1w.sv" -match "*SINGLE_PORT*"
