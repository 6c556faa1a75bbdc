`verilator_config
// The shared register include gives a 12-bit literal to an integer stride.
lint_off -rule WIDTHEXPAND -file "*/tmo_regs.vh" -match "*TMO_COEF_BANK_STRIDE*"
