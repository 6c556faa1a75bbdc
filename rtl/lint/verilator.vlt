`verilator_config

// Every module includes all of tmo_defs.vh and tmo_regs.vh, so most of their
// constants (all named TMO_*) go unused in any one module.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'TMO_*"

// The second flop of the reset synchronizer drives the asynchronous clears of
// the design while taking the first flop's output as data. That is the
// synchronizer's purpose, not a mixed reset.
lint_off -rule SYNCASYNCNET -file "*/tmo_rst_sync.v"

// tmo_in reports the bank of each fired swap beside its source, and no unit
// reads the bank, since the engine learns its banks from the capture.
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_ev_fire_bank'"
