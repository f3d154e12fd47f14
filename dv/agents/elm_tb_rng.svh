// elm_tb_rng: deterministic pseudo-random numbers (xorshift64*) from a fixed seed, so that
// the bus models' timing is identical on every simulator and run.
class elm_tb_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Uniform in [lo, hi].
  function int unsigned range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + int'((next() >> 16) % longint'(hi - lo + 1));
  endfunction

  // True with the given probability in percent.
  function bit chance(int unsigned percent);
    return ((next() >> 20) % 100) < percent;
  endfunction
endclass
