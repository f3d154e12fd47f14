// iq_tb_fpu: model of the FPU as the issue unit sees it: two issue ports (0: FMA pipe, 1: misc
// pipe and divide/square root), three pipes with their own latencies (FMA 4 cycles,
// add/convert/compare 2 or 3, divide/square root 8 to 20 and non-blocking), random ready bits
// per pipe (sampled by the FP queue in the select cycle, two cycles before the micro-op
// arrives), and two result ports. An FMA result is written on port 0 four cycles after its
// issue, with the early FMA wakeup (fma_wakeup_i) one cycle after the issue and the normal
// wakeup two cycles before the write; the other results take port 1, woken two cycles before
// (sometimes one cycle before) they are written, to the FP or the integer file per the
// destination; a result without destination has rd_valid low (and a stray register number,
// which must not be written). A micro-op killed by a mispredict or a flush wakes and writes
// nothing afterwards. Errors found here: a micro-op of a pipe whose ready bit was low, or on
// the wrong issue port.
class iq_tb_fpu;

  iq_tb_ref    rf;
  elm_tb_rng   rng;
  int          ready_pct;
  // Outputs of this cycle
  fpu_result_t fpu_res                                                          [2];
  wakeup_t     fpu_wakeup                                                       [2];
  wakeup_t     fma_wakeup;
  fpu_ready_t  fpu_ready;
  string       error;
  // State
  int          res_at[int];  // key cycle * 2 + port: micro-op written then
  int          wake_at[int];  // key cycle * 2 + port: micro-op woken then
  int          early_at[int];  // cycle: FMA micro-op with its early wakeup then
  fpu_ready_t  ready_hist[int];

  function new(iq_tb_ref r, elm_tb_rng g);
    rf = r;
    rng = g;
    ready_pct = 85;
    clear();
  endfunction

  function void clear();
    res_at.delete();
    wake_at.delete();
    early_at.delete();
  endfunction

  // Pipe of a micro-op (doc/units/issue.rst, "Queue organisation").
  static function int pipe_of(fp_op_e op);
    if (op inside {FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul}) return 0;
    if (op inside {FpDiv, FpSqrt}) return 2;
    return 1;
  endfunction

  function void accept(iq_tb_rec r);
    int pipe = pipe_of(r.uop.fp_op);
    int lat = (pipe == 0) ? 4 : (pipe == 1) ? rng.range(2, 3) : rng.range(8, 20);
    int t = rf.cycle + lat;
    bit early = rng.chance(20);  // wakeup one cycle before the write instead of two
    if (pipe == 0) begin
      // FMA: port 0, fixed latency (one FMA per cycle, so the slot is free).
      if (res_at.exists(t * 2)) error = "FPU model: two FMA results in one cycle";
      res_at[t*2]   = r.id;
      r.fp_res_cyc  = t;
      r.fp_res_port = 0;
      if (r.has_dst) begin
        wake_at[(t-2)*2] = r.id;
        early_at[rf.cycle+1] = r.id;
      end
      return;
    end
    // Other pipes: port 1, a write slot free at t whose wakeup slot is free too.
    for (int tries = 0; tries < 64; tries++, t++) begin
      int wk = (t - (early ? 1 : 2)) * 2 + 1;
      if (!res_at.exists(t * 2 + 1) && !wake_at.exists(wk)) begin
        res_at[t*2+1] = r.id;
        r.fp_res_cyc  = t;
        r.fp_res_port = 1;
        if (r.has_dst) wake_at[wk] = r.id;
        return;
      end
    end
    error = "FPU model: no write slot";
  endfunction

  function void step(issue_t fp_issue[2]);
    error = "";
    for (int p = 0; p < 2; p++) begin
      fpu_res[p] = '0;
      fpu_res[p].pdst = preg_t'(rng.next());
      fpu_res[p].data = rng.next();
      fpu_wakeup[p] = '0;
      fpu_wakeup[p].pdst = preg_t'(rng.next());
    end
    fma_wakeup = '0;
    fma_wakeup.pdst = preg_t'(rng.next());
    for (int f = 0; f < 2; f++) begin
      int id;
      if (!fp_issue[f].valid) continue;
      id = rf.fp_issue_id[f];
      if (rf.recs.exists(id) && !rf.recs[id].killed) begin
        int pipe = pipe_of(rf.recs[id].uop.fp_op);
        fpu_ready_t h = ready_hist.exists(rf.cycle - 2) ? ready_hist[rf.cycle-2] : '1;
        if ((pipe == 0) != (f == 0))
          error = $sformatf("FP micro-op on issue port %0d: %s", f, rf.recs[id].describe());
        if ((pipe == 0 && !h.fma) || (pipe == 1 && !h.misc) || (pipe == 2 && !h.divsqrt))
          error = $sformatf(
              "FP micro-op of a pipe that was not ready two cycles before: %s",
              rf.recs[id].describe()
          );
        accept(rf.recs[id]);
      end
    end
    if (early_at.exists(rf.cycle)) begin
      iq_tb_rec r = rf.recs[early_at[rf.cycle]];
      early_at.delete(rf.cycle);
      if (!r.killed) begin
        fma_wakeup.valid = 1'b1;
        fma_wakeup.fp = 1'b1;
        fma_wakeup.pdst = r.uop.pdst;
        r.early_wake = rf.cycle;
      end
    end
    for (int p = 0; p < 2; p++) begin
      int key = rf.cycle * 2 + p;
      if (wake_at.exists(key)) begin
        iq_tb_rec r = rf.recs[wake_at[key]];
        wake_at.delete(key);
        if (!r.killed) begin
          fpu_wakeup[p].valid = 1'b1;
          fpu_wakeup[p].fp = r.dst_fp;
          fpu_wakeup[p].pdst = r.uop.pdst;
          r.final_wake = rf.cycle;
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      int key = rf.cycle * 2 + p;
      if (res_at.exists(key)) begin
        iq_tb_rec r = rf.recs[res_at[key]];
        res_at.delete(key);
        if (!r.killed) begin
          fpu_res[p].valid = 1'b1;
          fpu_res[p].rob_idx = r.uop.rob_idx;
          fpu_res[p].rd_valid = r.has_dst;
          if (r.has_dst) begin
            fpu_res[p].fp = r.dst_fp;
            fpu_res[p].pdst = r.uop.pdst;
            fpu_res[p].data = r.value;
            r.written = 1;
          end else begin
            // A stray register number: must not be written.
            fpu_res[p].fp = (p == 0) ? 1'b1 : rng.chance(50);
          end
          r.completed = 1;
        end
      end
    end
    fpu_ready.fma = rng.chance(ready_pct);
    fpu_ready.misc = rng.chance(ready_pct);
    fpu_ready.divsqrt = rng.chance(ready_pct - 20);
    ready_hist[rf.cycle] = fpu_ready;
  endfunction

endclass
