// dc_tb_rng: fixed-seed pseudo-random numbers (xorshift64*), independent of the simulator's
// seed, so that +seed reproduces the same program, latencies, back-pressure and faults.
class dc_tb_rng;
  u64 state;

  function new(u64 seed);
    state = init_word(seed, 64'h5EED_0000_0000_0001);
    if (state == 0) state = 64'h1;
  endfunction

  function u64 next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in [0, n).
  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next() % 64'(n));
  endfunction

  // True with probability pct percent.
  function bit chance(int unsigned pct);
    return below(100) < pct;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction
endclass
