// safety_tb_bus: model of the bus interface as the safety unit sees it (doc/units/safety.rst,
// "Safe-state sequencing" and "Bus response timeout"). Transactions open at random unless the
// quiesce request was high in the previous cycle (the bus interface registers quiesce_i once,
// so one more transaction may open in the first quiesce cycle); each is answered after a
// random latency or never (lost). With a bus timeout programmed, a transaction without a
// response for that many cycles raises one timeout event (valid for one cycle, write, port,
// local ID and the transaction's physical address) and stays open, quarantined, until its late
// response arrives. idle is high when no transaction is open.
class safety_tb_bus;
  typedef struct {
    int unsigned id;
    bit          write;
    int unsigned port;
    logic [55:0] addr;       // AxADDR of the transaction
    longint      left;       // cycles to the response, -1: lost
    int unsigned age;
    bit          timed_out;
  } txn_t;

  safety_tb_rng rng;
  txn_t open_q[$];
  bit quiesce_q;
  int unsigned open_pct;  // chance per cycle of a new transaction (percent)
  int unsigned max_lat;  // largest latency of an ordinary response
  int unsigned lost_pct;  // chance that a new transaction is answered much later (permille)
  int unsigned late_lat;  // latency of such a late response
  bit lost_forever;  // late responses never come
  elm_biu_pkg::biu_timeout_t timeout_ev;
  int unsigned n_open;
  int unsigned n_timeout;
  int unsigned n_opened_in_first;

  function new(safety_tb_rng r);
    rng          = r;
    open_pct     = 20;
    max_lat      = 40;
    lost_pct     = 0;
    late_lat     = 3000;
    lost_forever = 0;
    reset();
  endfunction

  function void reset();
    open_q.delete();
    quiesce_q  = 0;
    timeout_ev = '0;
  endfunction

  function bit idle();
    return open_q.size() == 0;
  endfunction

  function void open_txn(bit lost);
    txn_t t;
    t.id        = rng.below(16);
    t.write     = rng.chance(1, 2);
    t.port      = rng.below(4);
    t.addr      = {24'(rng.below(1 << 24)), 32'(rng.below(32'hffff_ffff))};
    t.left      = lost ? (lost_forever ? -1 : longint'(late_lat)) : longint'(rng.range(1, max_lat));
    t.age       = 0;
    t.timed_out = 0;
    open_q.push_back(t);
    n_open++;
  endfunction

  // Answer every lost transaction within a few cycles.
  function void answer_lost();
    foreach (open_q[i])
    if (open_q[i].left < 0 || open_q[i].left > 8) open_q[i].left = 1 + longint'(i);
  endfunction

  // One edge: quiesce_o of the cycle that ended, the timeout register in that cycle; may_open
  // lets the caller stop new transactions (a halted core issues none).
  function void clock_edge(bit quiesce_o, logic [15:0] bto, bit may_open, bit first_quiesce_cycle);
    bit ev_done;
    ev_done    = 0;
    timeout_ev = '0;
    for (int i = open_q.size() - 1; i >= 0; i--) begin
      if (open_q[i].left > 0) open_q[i].left--;
      if (open_q[i].left == 0) begin
        open_q.delete(i);
      end
    end
    foreach (open_q[i]) begin
      open_q[i].age++;
      if (bto != 0 && !open_q[i].timed_out && open_q[i].age >= bto && !ev_done) begin
        open_q[i].timed_out = 1;
        ev_done             = 1;
        timeout_ev.valid    = 1'b1;
        timeout_ev.write    = open_q[i].write;
        timeout_ev.port     = 2'(open_q[i].port);
        timeout_ev.id       = 4'(open_q[i].id);
        timeout_ev.addr     = open_q[i].addr;
        n_timeout++;
      end
    end
    if (!quiesce_q && may_open && rng.chance(open_pct, 100)) begin
      open_txn(rng.chance(lost_pct, 1000));
      if (first_quiesce_cycle) n_opened_in_first++;
    end
    quiesce_q = quiesce_o;
  endfunction
endclass
