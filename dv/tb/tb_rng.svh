// Seeded generator shared by every stimulus class.

// A generator of our own, not the simulator's, so that both simulators
// see the same stimulus for one seed.
class tb_rng;

  local bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
  endfunction

  // splitmix64
  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit [31:0] next32();
    bit [63:0] z;
    z = next64();
    return z[63:32];
  endfunction

  // 0 .. n-1
  function int unsigned below(int unsigned n);
    bit [63:0] z;
    if (n == 0) return 0;
    z = next64();
    return int'(z[62:0] % 63'(n));
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(int'(hi - lo + 1)));
  endfunction

  function bit chance(int percent);
    return int'(below(100)) < percent;
  endfunction

  function bit chance_permille(int permille);
    return int'(below(1000)) < permille;
  endfunction

endclass
