`verilator_config

// Every module includes all of tmo_defs.vh and tmo_regs.vh, so most of their
// constants (all named TMO_*) go unused in any one module.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'TMO_*"

// The second flop of the reset synchronizer drives the asynchronous clears of
// the design while taking the first flop's output as data. That is the
// synchronizer's purpose, not a mixed reset.
lint_off -rule SYNCASYNCNET -file "*/tmo_rst_sync.v"

// ADP_EN selects the adaptation units, which are not attached yet, so the top
// holds it unread until they are.
lint_off -rule UNUSEDPARAM -file "*/tmo_dpd.v" -match "*not used: 'ADP_EN'"

// These stage-1 tags, engine acknowledgements and window fields feed the
// capture, alignment and LMS units, which are not attached yet.
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_sync_s1'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_idx_s1'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_gap_s1'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_ev_fire_src'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_ev_fire_bank'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_eng_push_ok'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'in_eng_push_done'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'csr_adp_wdata'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'csr_adp_addr'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'cnv_eng_rd_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/tmo_dpd.v" -match "*not used: 'cnv_eng_rd_data'"
