// safety_tb_wdt_bounds: the window in which the commit watchdog may expire, from
// doc/units/safety.rst ("Commit watchdog"): timeout to timeout + 1 reference cycles without a
// retirement while not paused, plus 1 core + 2 reference cycles of crossing in and 1 reference
// + 3 core cycles back. Times are in ps. The reference period varies (jitter and drift), so the
// lower bound uses the shortest and the upper bound the longest period, and the upper bound
// keeps 1 reference and 2 core cycles of margin for the phase of the two clocks. A retirement,
// a paused cycle (WFI or core_halt_o) or reset restarts the quiet interval; a timeout write
// restarts nothing (the counter keeps counting) but the value it replaces still bounds the
// expiry from below while the write crosses.
class safety_tb_wdt_bounds;
  longint tref_min;
  longint tref_max;
  longint tcore;
  longint quiet_start;
  longint last_write;
  logic [31:0] prev_val;
  logic [31:0] cur_val;

  function new(longint ref_min, longint ref_max, longint core);
    tref_min = ref_min;
    tref_max = ref_max;
    tcore    = core;
    restart(0);
  endfunction

  function void restart(longint now);
    quiet_start = now;
    last_write  = -1_000_000_000;
    prev_val    = '0;
    cur_val     = '0;
  endfunction

  // One core edge: the inputs of the cycle that ended and the timeout register after it.
  function void clock_edge(longint now, bit retire, bit pause, logic [31:0] wdt_val);
    if (retire || pause) quiet_start = now;
    if (wdt_val != cur_val) begin
      prev_val   = cur_val;
      cur_val    = wdt_val;
      last_write = now;
    end
  endfunction

  // Timeout that bounds the expiry from below (the smaller of the old and new value while a
  // write may still be crossing).
  function longint t_low();
    if (last_write + 30 * tref_max > quiet_start && prev_val != 0 && prev_val < cur_val) begin
      return longint'(prev_val);
    end
    return longint'(cur_val);
  endfunction

  function longint lo();
    return quiet_start + (t_low() - 1) * tref_min;
  endfunction

  function longint hi();
    longint a;
    longint b;
    a = quiet_start + (longint'(cur_val) + 6) * tref_max;
    b = last_write + 12 * tref_max;
    return ((a > b) ? a : b) + 6 * tcore;
  endfunction

  // Longest quiet time (ps) that must not expire with timeout t: the expiry needs at least
  // t - 1 shortest reference cycles, and a retirement or pause needs up to 1 core + 3
  // reference cycles to reach the counter; 4 cycles more are kept as margin.
  function longint safe_gap(logic [31:0] t);
    if (t == 0) return 0;
    return (longint'(t) - 8) * tref_min - 2 * tcore;
  endfunction
endclass
