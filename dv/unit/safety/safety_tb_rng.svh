// safety_tb_rng: fixed-seed pseudo-random numbers (xorshift64 after a splitmix64 scramble of
// the seed), independent of the simulator's seed, so that a test seed reproduces the stimulus.
class safety_tb_rng;
  logic [63:0] state;

  function new(logic [63:0] seed);
    logic [63:0] z;
    z = seed + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    state = z ^ (z >> 31);
    if (state == 0) state = 64'h1;
  endfunction

  function logic [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Uniform in [0, n).
  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next() % 64'(n));
  endfunction

  // True with probability num/den.
  function bit chance(int unsigned num, int unsigned den);
    return below(den) < num;
  endfunction

  // Uniform in [lo, hi].
  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction
endclass
