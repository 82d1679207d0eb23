`verilator_config

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*mdc_pkg.sv"

// The sub-channel index is kept for checkers and for the second DIMM
lint_off -rule UNUSEDPARAM -file "*mdc_subch.sv" -match "*SUBCH_INDEX*"

// The queue frees a read by its entry index, and the rest of the column tag comes with it unread
lint_off -rule UNUSEDSIGNAL -file "*mdc_dpath_if.sv" -match "*dec_tag*"
