`verilator_config

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*mdc_pkg.sv"

// The sub-channel index is kept for checkers and for the second DIMM
lint_off -rule UNUSEDPARAM -file "*mdc_subch.sv" -match "*SUBCH_INDEX*"

// ALERT replay is not built, so the ALERT input has no load yet
lint_off -rule UNUSEDSIGNAL -file "*mdc_top.sv" -match "*dfi_alert_n*"

// The error manager is not built, so decode status and tag details have no load yet
lint_off -rule UNUSEDSIGNAL -file "*mdc_dpath_if.sv" -match "*dec_*"

// The replay, error, power and counter units are not built, so their register windows have no load yet
lint_off -rule UNUSEDSIGNAL -file "*mdc_csr_if.sv"
