--std 1364-2005
-Weverything
-Werror

// Unused and undriven signals are checked by Verilator, which honours the
// unused_ prefix of deliberate sinks. slang has no such convention.
-Wno-unused-port
-Wno-unused-net
-Wno-unused-but-set-net
-Wno-unused-variable
-Wno-unused-but-set-variable
-Wno-undriven-port
-Wno-undriven-net

// Every module includes the whole of the shared constant files.
-Wno-unused-parameter

// Operands of unequal width are the normal case in the multipliers (18 x 19)
// and in index arithmetic with integer constants. Verilator's WIDTH checks
// judge the widths of results instead.
-Wno-arith-op-mismatch

// A part-select is unsigned in Verilog, so a signed field taken from a packed
// bus always changes signedness although its bits do not change.
-Wno-sign-conversion
