// -----------------------------------------------------------------------------
// lhn.vlt
// Lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// Bound checkers sample rst_n in their disable conditions, which also drives asynchronous resets
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"
lint_off -rule SYNCASYNCNET -file "*/lhn_rst_sync.sv" -match "*u_rst_sync.last_q'*"

// The same holds for the synchronized reset, which the top-level testbench forces high at time zero
lint_off -rule SYNCASYNCNET -file "*/lhn_top.sv" -match "*u_dut.rst_sync_n*"

// The last macro column is padded when the width is not a multiple of the macro width, and the pad bits are never read
lint_off -rule UNUSEDSIGNAL -file "*/lhn_ram_*_tiles.sv" -match "*'read_data_wide'*"

// The address-field helpers of the package each return one field of a line address, so the other bits go unread
lint_off -rule UNUSEDSIGNAL -file "*/lhn_pkg.sv" -match "*'line'*"

// The package carries the whole register map and every size for software and the testbench; a unit build reads only some of them
lint_off -rule UNUSEDPARAM -file "*/lhn_pkg.sv"
