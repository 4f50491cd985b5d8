// =============================================================================
// lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds every build's constants, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/gdc_pkg.sv"

// Interfaces carry every field of a boundary, and a unit may read only some
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// Macro tiles pad the top column, and the pad bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/gdc_ram_sp.sv" -match "*tile_stage*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/gdc_ram_1r1w.sv" -match "*tile_stage*"

// Slot phase decode read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/symbol/gdc_symbol_engine.sv" -match "*is_wait*"

// Record widths of the transmit package. The input testbench packs job
// descriptors with TX_JOB_DESC_W, and the other two are kept beside their records.
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_JOB_DESC_W'"
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_CHAN_ENTRY_W'"
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_INVERSE_DESC_W'"

// Sizes that the transaction model mirrors (TX_SLOTS) or that name the
// register map (TX_CHAN_WORDS), read by no unit
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_SLOTS'"
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_CHAN_WORDS'"

// Marks the formal time base in both branches of the build switch, read by no unit
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_TIME_SCALED'"

// The consumer's pace sets the load check's slot and deadline, except in the
// formal build, whose bank stub has no consumer and runs at its fastest
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_CONSUMER_PFB_CLOCKS'"
lint_off -rule UNUSEDPARAM -file "*rtl/tx/gdc_tx_pkg.sv" -match "*'TX_BANK_AHEAD_CLOCKS'"

// Transmit interfaces take a clock for their monitor modport, which no unit reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/if/*.sv" -match "*'clk'"

// Transmit state read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/input/gdc_tx_input.sv" -match "*update_in_state*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/input/gdc_tx_input.sv" -match "*fifo_held*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/subband/gdc_tx_subband.sv" -match "*pick_block*"
