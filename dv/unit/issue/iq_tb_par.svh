// iq_tb_par: register-file parity of the issue-unit test (doc/units/safety.rst, "Register
// files"; doc/units/issue.rst, "Register files"). Plays the safety unit's injection request
// (rf_inj_*_i: arm a register with one or two bit positions over {parity, data}, hold it until
// the file fires, sometimes give up) and models the stored word of every register: the bits a
// write that took the request inverted and the cycle of the last write (a read in the cycle of
// a write takes the write data, unchecked). From the micro-ops on the issue outputs (their
// register-read cycle was the last one) it builds each file's expected parity event: valid when
// a qualified source read a word of odd inverted bits from the array (not integer register 0,
// not an FP operand taken from the FMA result bypass); the lowest such read port gives addr
// (the register) and syndrome (the port); trap when a memory-queue or FPU micro-op flagged;
// mask, the AND of those trapping readers' branch masks after the register-read cycle's
// resolution (all ones when none). Read ports are numbered as the register-file table lists
// them: integer 2 per ALU, 2 per address pipe, the FP misc port's integer operand; FP the FMA
// port's three, the misc port's two, one per address pipe (store data).
// It also names a corrupt live register for the dispatch generator's source bias (+rf_hot).
// Uses a random-number generator of its own, so the traffic of a seed does not depend on the
// injections.
class iq_tb_par;

  iq_tb_ref rf;
  tb_cfg_t cfg;
  elm_tb_rng rng;
  int inj_pct;  // percent of cycles in which an idle file raises a request
  string error;
  // Stored word of each register
  int wr_cyc[2][128];  // cycle of the last write
  bit [64:0] inv[2][128];  // bits of {parity, data} that write inverted
  // Injection request driven in this cycle, per file
  bit arm[2];
  int preg[2];
  bit [7:0] bit0[2];
  bit [7:0] bit1[2];
  bit dbl[2];
  int arm_cyc[2];  // cycle the request was raised
  bit exp_fire[2];  // a write of this cycle takes the request
  // Flagged reads of the register-read cycle whose micro-ops are on the issue outputs now
  int flag_id[2][$];  // micro-op
  int flag_port[2][$];
  int flag_preg[2][$];
  bit flag_trap[2][$];
  br_mask_t flag_mask[2][$];
  br_mask_t flag_mask_pre[2][$];  // ... before the RF cycle's resolution
  // Counters
  int n_fire[2];
  int n_events[2];
  int n_trap_events[2];
  int n_mask_nonzero;  // trapping events with a mask other than zero
  int n_multi;  // events with two or more trapping micro-ops
  int n_multi_diff;  // ... whose masks differ
  int n_rf_resolve;  // events whose mask lost a bit in the RF cycle
  int n_alu_exc;  // integer-queue micro-ops issued with the exception
  int n_data_flip;  // operands read with inverted data bits
  int n_undetected;  // ... of an even number of inverted bits (no flag)
  int n_no_fire;  // requests dropped without a fire
  int n_trap_port[2][16];  // flagged reads of memory and FPU micro-ops, per file and read port

  function new(iq_tb_ref r, tb_cfg_t c, longint seed);
    rf = r;
    cfg = c;
    rng = new(seed ^ 64'h5a5a_0f0f_3c3c_9696);
    inj_pct = 20;
    reset();
  endfunction

  // Reset: no request; every register is rewritten (clean) before traffic.
  function void reset();
    for (int f = 0; f < 2; f++) begin
      arm[f] = 0;
      preg[f] = 0;
      bit0[f] = '0;
      bit1[f] = '0;
      dbl[f] = 0;
      exp_fire[f] = 0;
      for (int p = 0; p < 128; p++) begin
        wr_cyc[f][p] = -100;
        inv[f][p] = '0;
      end
    end
    begin_cycle();
  endfunction

  function void fail(string s);
    if (error == "") error = s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Injection request
  // ---------------------------------------------------------------------------------------------
  // Bits of {parity, data} a request inverts (a position past the word inverts nothing).
  function bit [64:0] inj_bits(int f);
    bit [64:0] m = '0;
    for (int b = 0; b < 65; b++) if (bit0[f] == 8'(b) || (dbl[f] && bit1[f] == 8'(b))) m[b] = 1'b1;
    return m;
  endfunction

  // A register about to be written: mostly a source of a waiting memory or FP micro-op whose
  // producer has not written it yet (readers that trap at the ROB head), or the destination of
  // a live, unwritten micro-op (recent ones first, so that readers follow); sometimes any
  // register, or one beyond the file.
  function int pick_target(int f);
    int cand[$];
    int k = rng.range(0, 99);
    if (k < 60) begin
      for (int q = QMem; q <= QFp; q++) begin
        foreach (rf.pending[q][i]) begin
          iq_tb_rec r = rf.recs[rf.pending[q][i]];
          for (int s = 0; s < 3; s++) begin
            int p = rf.src_preg(r, s);
            int pr = r.src_prod[s];
            if (!r.src_used[s] || rf.file_of(r.src_fp[s]) != f || pr < 0) continue;
            if (rf.cur_prod[f][p] == pr && !rf.recs[pr].written && !rf.recs[pr].killed)
              cand.push_back(p);
          end
        end
      end
    end
    if (k < 90 && cand.size() == 0) begin
      for (int i = rf.recent[f].size() - 1; i >= 0; i--) begin
        int p = rf.recent[f][i];
        int pr = rf.cur_prod[f][p];
        if (rf.live[f][p] && pr >= 0 && !rf.recs[pr].written && !rf.recs[pr].killed)
          cand.push_back(p);
      end
    end
    if (cand.size() != 0) return cand[rng.range(0, cand.size()-1)];
    if (k >= 95 && rf.num_pregs(f) < 128) return rng.range(rf.num_pregs(f), 127);
    return rng.range((f == 0) ? 1 : 0, rf.num_pregs(f) - 1);
  endfunction

  // A live register whose current value reads back failing its parity (written with an odd
  // number of inverted bits), or the armed one while its producer has not written it (-1:
  // none). The generator reads it when it biases sources to corrupt registers.
  function int hot_source(int f);
    int cand[$];
    for (int p = (f == 0) ? 1 : 0; p < rf.num_pregs(f); p++) begin
      int pr = rf.cur_prod[f][p];
      if (!rf.live[f][p]) continue;
      if (pr >= 0 && !rf.recs[pr].written) begin
        if (arm[f] && preg[f] == p) cand.push_back(p);
      end else if (^inv[f][p]) begin
        cand.push_back(p);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rng.range(0, cand.size()-1)];
  endfunction

  // A new request for register p: the parity bit, a data bit or a position that inverts
  // nothing; sometimes a second position (the same one, another one or none).
  function void raise(int f, int p);
    int k = rng.range(0, 9);
    arm[f] = 1;
    arm_cyc[f] = rf.cycle;
    preg[f] = p;
    dbl[f] = rng.chance(15);
    if (k < 4) bit0[f] = 8'd64;
    else if (k < 9) bit0[f] = 8'(rng.range(0, 63));
    else bit0[f] = 8'(rng.range(65, 255));
    bit1[f] = rng.chance(50) ? 8'(rng.range(0, 70)) : 8'(rng.range(0, 255));
  endfunction

  // The request of this cycle: dropped once it fired (the safety unit clears it) or after a
  // long wait, raised at random while none is armed (also in the cycle after a fire).
  function void plan(bit enable);
    for (int f = 0; f < 2; f++) begin
      if (arm[f] && exp_fire[f]) arm[f] = 0;
      if (arm[f] && rf.cycle - arm_cyc[f] > 300) begin
        arm[f] = 0;
        n_no_fire++;
      end
      exp_fire[f] = 0;
      if (!arm[f] && enable && rng.chance(inj_pct)) raise(f, pick_target(f));
    end
  endfunction

  // The request of a cycle of the register initialization after reset: one of the registers
  // written in the cycle (wr_f, wr_p), so that some initial values are corrupt.
  function void plan_init(int wr_f[$], int wr_p[$]);
    for (int f = 0; f < 2; f++) begin
      int cand[$];
      arm[f] = 0;
      exp_fire[f] = 0;
      foreach (wr_f[i]) if (wr_f[i] == f && !(f == 0 && wr_p[i] == 0)) cand.push_back(wr_p[i]);
      if (inj_pct != 0 && cand.size() != 0 && rng.chance(30))
        raise(f, cand[rng.range(0, cand.size()-1)]);
    end
  endfunction

  // No request (end of the register initialization).
  function void disarm();
    for (int f = 0; f < 2; f++) begin
      arm[f] = 0;
      exp_fire[f] = 0;
    end
  endfunction

  // A write of register p of file f in this cycle (integer register 0 ignores writes; a
  // request for a register beyond the file never fires).
  function void note_write(int f, int p);
    if (f == 0 && p == 0) return;
    wr_cyc[f][p] = rf.cycle;
    inv[f][p] = '0;
    if (arm[f] && preg[f] == p && p < rf.num_pregs(f)) begin
      inv[f][p]   = inj_bits(f);
      exp_fire[f] = 1;
      n_fire[f]++;
    end
  endfunction

  // rf_inj_fire_o of the cycle that ended (the inputs of that cycle are still driven).
  function void check_fire(bit [1:0] got);
    for (int f = 0; f < 2; f++) begin
      if (got[f] != exp_fire[f])
        fail($sformatf(
             "rf_inj_fire_o[%0d] is %0b, expected %0b (request %0b for register %0d)",
             f,
             got[f],
             exp_fire[f],
             arm[f],
             preg[f]
             ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reads of the register-read cycle
  // ---------------------------------------------------------------------------------------------
  // Read port and file of source k of a micro-op on issue port p of queue q.
  function int read_port(q_e q, int p, int k, bit src_fp, output int f);
    int int_agu = 2 * cfg.num_alus;
    int int_fp = 2 * cfg.num_alus + 2 * cfg.num_agus;
    f = src_fp ? 1 : 0;
    unique case (q)
      QInt: return 2 * p + k;
      QMem: return (k == 0) ? int_agu + 2 * p : (src_fp ? 5 + p : int_agu + 2 * p + 1);
      default: begin
        if (p == 0) return k;
        if (k == 0) return src_fp ? 3 : int_fp;
        return 4;
      end
    endcase
  endfunction

  // Bits inverted in the word a read of register p in cycle c returns (none when a write of
  // the same cycle bypasses the array).
  function bit [64:0] read_inv(int f, int p, int c);
    if (f == 0 && p == 0) return '0;
    if (wr_cyc[f][p] == c) return '0;
    return inv[f][p];
  endfunction

  // Read ports of memory and FPU micro-ops: integer 2 per address pipe and the FP misc port's
  // integer operand, FP the FMA port's three, the misc port's two and one per address pipe.
  function bit trap_port(int f, int port);
    if (f == 0) return port >= 2 * cfg.num_alus && port <= 2 * cfg.num_alus + 2 * cfg.num_agus;
    return port < 5 + cfg.num_agus;
  endfunction

  // Flagged reads of memory and FPU micro-ops per read port ("file port:count ...").
  function string trap_port_str();
    string s = "";
    for (int f = 0; f < 2; f++) begin
      for (int port = 0; port < 16; port++) begin
        if (!trap_port(f, port)) continue;
        s = {s, $sformatf(" %s%0d:%0d", f ? "fp" : "int", port, n_trap_port[f][port])};
      end
    end
    return s;
  endfunction

  // Every read port of memory and FPU micro-ops flagged at least once.
  function bit every_trap_port();
    for (int f = 0; f < 2; f++) begin
      for (int port = 0; port < 16; port++) begin
        if (trap_port(f, port) && n_trap_port[f][port] == 0) return 0;
      end
    end
    return 1;
  endfunction

  function void begin_cycle();
    for (int f = 0; f < 2; f++) begin
      flag_id[f].delete();
      flag_port[f].delete();
      flag_preg[f].delete();
      flag_trap[f].delete();
      flag_mask[f].delete();
      flag_mask_pre[f].delete();
    end
  endfunction

  // Source k of micro-op r on issue port p, read from the array in the last cycle: returns the
  // data bits the read inverted and records a flag (odd number of inverted bits).
  function bit [63:0] source_read(iq_tb_rec r, int p, int k, output bit flagged);
    int        f;
    int        port = read_port(r.q, p, k, r.src_fp[k], f);
    int        pr = rf.src_preg(r, k);
    bit [64:0] m = read_inv(f, pr, rf.cycle - 1);
    flagged = ^m;
    if (m[63:0] != '0) n_data_flip++;
    if (m != '0 && !flagged) n_undetected++;
    if (flagged) begin
      if (r.q != QInt) n_trap_port[f][port]++;
      flag_id[f].push_back(r.id);
      flag_port[f].push_back(port);
      flag_preg[f].push_back(pr);
      flag_trap[f].push_back(r.q != QInt);
      flag_mask[f].push_back(r.mask);
      flag_mask_pre[f].push_back((r.mask_clr_cyc == rf.cycle - 1) ? r.mask_pre : r.mask);
    end
    return m[63:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events (registered at the end of the register-read cycle: valid with the issue outputs)
  // ---------------------------------------------------------------------------------------------
  function void check_events(array_err_t got[2], bit [1:0] got_trap, br_mask_t got_mask[2]);
    for (int f = 0; f < 2; f++) begin
      int       lo = -1;
      int       lo_preg = 0;
      int       trap_ids     [$];
      bit       diff = 0;
      bit       trap = 0;
      br_mask_t m = '1;
      br_mask_t m_pre = '1;
      br_mask_t first = '0;
      string    readers = "";
      foreach (flag_port[f][i]) begin
        if (lo < 0 || flag_port[f][i] < lo) begin
          lo = flag_port[f][i];
          lo_preg = flag_preg[f][i];
        end
        readers = {
          readers,
          $sformatf(
              " port %0d p%0d%s mask %b;",
              flag_port[f][i],
              flag_preg[f][i],
              flag_trap[f][i] ? " trap" : "",
              flag_mask[f][i]
          )
        };
        if (!flag_trap[f][i]) continue;
        if (!trap) first = flag_mask[f][i];
        else if (flag_mask[f][i] != first) diff = 1;
        trap = 1;
        m &= flag_mask[f][i];
        m_pre &= flag_mask_pre[f][i];
        if (!(flag_id[f][i] inside {trap_ids})) trap_ids.push_back(flag_id[f][i]);
      end
      if (got[f].valid != (lo >= 0)) begin
        fail($sformatf(
             "rf_err_o[%0d].valid is %0b, expected %0b (flagged reads:%s)",
             f,
             got[f].valid,
             lo >= 0,
             readers
             ));
        continue;
      end
      if (lo < 0) continue;
      n_events[f]++;
      if (!got[f].uncorrectable || got[f].addr != PAddrWidth'(lo_preg) || got[f].syndrome != 8'(lo))
        fail($sformatf(
             "rf_err_o[%0d]: uncorrectable %0b addr %0d syndrome %0d, expected 1, %0d, %0d (%s)",
             f,
             got[f].uncorrectable,
             got[f].addr,
             got[f].syndrome,
             lo_preg,
             lo,
             readers
             ));
      if (got_trap[f] != trap)
        fail($sformatf("rf_err_trap_o[%0d] is %0b, expected %0b (%s)", f, got_trap[f], trap, readers
             ));
      if (got_mask[f] != m)
        fail($sformatf("rf_err_mask_o[%0d] is %b, expected %b (%s)", f, got_mask[f], m, readers));
      if (trap) begin
        n_trap_events[f]++;
        if (m != '0) n_mask_nonzero++;
        if (trap_ids.size() > 1) n_multi++;
        if (diff) n_multi_diff++;
        if (m_pre != m) n_rf_resolve++;
      end
    end
    begin_cycle();
  endfunction

endclass
