`verilator_config
// The assertion macros use the reset in disable iff, so every flop's reset also appears synchronous
lint_off -rule SYNCASYNCNET
// Outputs of library FIFOs and arbiters that a user does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY
// Package constants are shared with the register header and with units that use only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
