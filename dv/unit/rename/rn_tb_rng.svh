// rn_tb_rng: fixed-seed pseudo-random numbers (xorshift64), independent of the simulator's
// seed, so that a test seed reproduces the same stimulus.
class rn_tb_rng;
  logic [63:0] state;

  function new(logic [63:0] seed);
    state = mix64(seed);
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

  // True with probability pct/100.
  function bit pct(int unsigned p);
    return below(100) < p;
  endfunction

  // True with probability pm/1000.
  function bit permille(int unsigned pm);
    return below(1000) < pm;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction
endclass
