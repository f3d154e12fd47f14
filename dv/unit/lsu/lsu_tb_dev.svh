// lsu_tb_dev: model of the D-cache's device port (doc/units/dcache.rst, "Device port"): one
// access at a time (ready while idle, with random stalls), a one-cycle response after a random
// latency; a read returns a value that changes with every access, so a repeated access shows,
// and the page at DevErrBase answers every access with an error (SLVERR).
class lsu_tb_dev;
  elm_tb_rng   rng;
  int          lat_max;
  int          stall_pct;
  bit          busy;
  int          rsp_cycle;
  dc_dev_rsp_t pend;
  bit          ready_now;
  int          n_reads;
  int          n_writes;
  int          n_err;

  function new(elm_tb_rng rng);
    this.rng  = rng;
    lat_max   = 20;
    stall_pct = 20;
    clear();
  endfunction

  function void clear();
    busy = 0;
    pend = '0;
    ready_now = 0;
  endfunction

  function u64 read_value(u64 addr, int count);
    u64 h;
    h = ((addr >> 3) + u64'(count) * 64'h1_0000_0001) * 64'hd6e8_feb8_6659_fd93;
    return h ^ (h >> 32);
  endfunction

  // Ready of this cycle (drawn once per cycle).
  function bit ready(int cycle);
    ready_now = !busy && !rng.chance(stall_pct);
    return ready_now;
  endfunction

  function void accept(dc_dev_req_t q, int cycle);
    busy = 1;
    rsp_cycle = cycle + int'(rng.range(1, lat_max));
    pend = '0;
    pend.valid = 1'b1;
    pend.we = q.we;
    pend.err = ((u64'(q.addr) & ~(PageBytes - 1)) == DevErrBase);
    if (pend.err) n_err++;
    if (q.we) n_writes++;
    else begin
      pend.rdata = read_value(u64'(q.addr), n_reads);
      n_reads++;
    end
  endfunction

  function dc_dev_rsp_t respond(int cycle);
    dc_dev_rsp_t r;
    r = '0;
    if (busy && cycle == rsp_cycle) begin
      r = pend;
      busy = 0;
    end
    return r;
  endfunction
endclass
