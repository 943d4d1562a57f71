// -----------------------------------------------------------------------------
// lhn.vlt
// Lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// Bound checkers sample rst_n in their disable conditions, which also drives asynchronous resets
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"

// The last macro column is padded when the width is not a multiple of the macro width, and the pad bits are never read
lint_off -rule UNUSEDSIGNAL -file "*/lhn_ram_*_tiles.sv" -match "*'read_data_wide'*"
