// mmu_tb_rng: fixed-seed pseudo-random numbers (xorshift64), independent of the simulator's
// seed, so that a test seed reproduces the same page tables, accesses, latencies and events.
class mmu_tb_rng;
  u64 state;

  function new(u64 seed);
    state = mix64(seed);
    if (state == 0) state = 64'h1;
  endfunction

  function u64 next();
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

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction
endclass
