// rn_tb_backend: back-end model around elm_rename: the ROB, issue queues, LQ and SQ as the
// architecture document's dispatch, branch-resolution, flush and retirement protocols describe
// them.
//
// It drives the tails and free counts (registered: they include every dispatch up to the last
// edge; randomly reported lower than true to force stalls), issues micro-ops out of their queues
// at random, resolves one issued branch per cycle in random order (correct or mispredict, as
// br_update_t with the branch's rob_idx/lq_idx/sq_idx), retires completed micro-ops in order
// (retire_map_t; at most one store per cycle; a branch only after its resolution cycle) and
// raises flush at random points. On a mispredict the ROB tail moves to rob_idx + 1 and the LQ/SQ
// tails to the branch's indices; on a flush the ROB is emptied to head = tail = 0. Knobs change
// in random phases (normal, no retirement, no issue, no resolution, tight counts, fast).
class rn_tb_backend;
  typedef enum int {
    BeNormal,  // random phases
    BeDrain,   // everything issues, resolves correctly and retires as fast as it can
    BeFill     // nothing retires; no mispredict or flush
  } be_mode_e;

  rn_tb_rng rng;
  int unsigned rw;
  int unsigned nrob;
  int unsigned nlq;
  int unsigned nsq;
  int unsigned niq_int;
  int unsigned niq_mem;
  int unsigned niq_fp;
  be_mode_e mode;
  rn_tb_op rob[$];  // dispatched, not retired or killed, program order
  int unsigned rob_head;
  int unsigned lq_head;
  int unsigned sq_head;
  // base knobs (from plusargs) and the current phase's knobs
  int unsigned base_res_pct;
  int unsigned base_mis_pct;
  int unsigned base_flush_pm;
  int unsigned base_tight_pct;
  int unsigned issue_pct;
  int unsigned retire_pct;
  int unsigned res_pct;
  int unsigned mis_pct;
  int unsigned flush_pm;
  int unsigned tight_pct;
  int unsigned none_valid_pct;  // a retiring micro-op without destination raises valid
  int unsigned phase_left;
  string phase;
  // choices of the current cycle
  rn_tb_op res_op;
  bit res_valid;
  bit res_mis;
  rn_tb_op ret_ops[$];
  bit res_early;  // the branch resolved was dispatched in the last cycle
  longint unsigned now;  // cycles seen by update()
  // statistics
  longint unsigned n_retired;
  longint unsigned n_mis;
  longint unsigned n_cor;
  longint unsigned n_flush;

  function new(logic [63:0] seed, elm_cfg_t cfg);
    rng = new(seed ^ 64'h6265_0000);
    rw = cfg.retire_width;
    nrob = cfg.rob_entries;
    nlq = cfg.lq_entries;
    nsq = cfg.sq_entries;
    niq_int = cfg.int_iq_entries;
    niq_mem = cfg.mem_iq_entries;
    niq_fp = cfg.fp_iq_entries;
    mode = BeNormal;
    base_res_pct = 40;
    base_mis_pct = 30;
    base_flush_pm = 4;
    base_tight_pct = 15;
    none_valid_pct = 50;
    n_retired = 0;
    n_mis = 0;
    n_cor = 0;
    n_flush = 0;
    now = 0;
    reset();
  endfunction

  // Reset: empty, with the tails anywhere (random initial state).
  function void reset();
    foreach (rob[i]) rob[i].killed = 1'b1;
    rob.delete();
    rob_head = rng.below(nrob);
    lq_head  = rng.below(nlq);
    sq_head  = rng.below(nsq);
    ret_ops.delete();
    res_valid = 1'b0;
    new_phase();
  endfunction

  function void new_phase();
    issue_pct = 60;
    retire_pct = 80;
    res_pct = base_res_pct;
    mis_pct = base_mis_pct;
    flush_pm = base_flush_pm;
    tight_pct = base_tight_pct;
    phase_left = rng.range(60, 300);
    unique case (rng.below(
        8
    ))
      0: begin
        phase = "no-retire";
        retire_pct = 0;
      end
      1: begin
        phase = "no-issue";
        issue_pct = 0;
      end
      2: begin
        phase   = "no-resolve";
        res_pct = 0;
      end
      3: begin
        phase = "tight";
        tight_pct = 60;
      end
      4: begin
        phase = "fast";
        issue_pct = 100;
        retire_pct = 100;
        res_pct = 80;
        tight_pct = 0;
      end
      5: begin
        phase = "slow";
        issue_pct = 15;
        retire_pct = 30;
        res_pct = 15;
      end
      default: phase = "normal";
    endcase
  endfunction

  function int unsigned count_iq(iq_e q);
    int unsigned n = 0;
    foreach (rob[i]) n += (!rob[i].issued && rob[i].u.iq == q);
    return n;
  endfunction

  // A free count as reported: the true count, or (tight) anything from zero up to it.
  function int unsigned report(int unsigned n, int unsigned tight);
    if (rng.pct(tight)) return rng.below(n + 1);
    return n;
  endfunction

  function retire_map_t rand_ret();
    retire_map_t r;
    logic [63:0] v = rng.next();
    r = retire_map_t'(v[$bits(retire_map_t)-1:0]);
    return r;
  endfunction

  // Inputs of this cycle from the state after the last edge.
  function void drive(ref cyc_in_t in);
    int unsigned lq_cnt = 0;
    int unsigned sq_cnt = 0;
    int unsigned tight = (mode == BeNormal) ? tight_pct : 0;
    int unsigned r_pct = (mode == BeDrain) ? 100 : res_pct;
    int unsigned ret_pct = (mode == BeDrain) ? 100 : (mode == BeFill) ? 0 : retire_pct;
    bit stores = 1'b0;
    rn_tb_op cands[$];
    logic [63:0] v;

    foreach (rob[i]) begin
      lq_cnt += rob[i].lq_user;
      sq_cnt += rob[i].sq_user;
    end
    in.rob_tail = (rob_head + rob.size()) % nrob;
    in.lq_tail = (lq_head + lq_cnt) % nlq;
    in.sq_tail = (sq_head + sq_cnt) % nsq;
    in.rob_free = report(nrob - rob.size(), tight);
    in.int_iq_free = report(niq_int - count_iq(IqInt), tight);
    in.mem_iq_free = report(niq_mem - count_iq(IqMem), tight);
    in.fp_iq_free = report(niq_fp - count_iq(IqFp), tight);
    in.lq_free = report(nlq - lq_cnt, tight);
    in.sq_free = report(nsq - sq_cnt, tight);

    in.flush = (mode == BeNormal) && rng.permille(flush_pm);

    // resolution of one issued branch, picked at random
    v = rng.next();
    in.br = br_update_t'(v[$bits(br_update_t)-1:0]);
    in.br.valid = 1'b0;
    res_valid = 1'b0;
    res_early = 1'b0;
    res_op = null;
    if (rng.pct(r_pct)) begin
      foreach (rob[i]) begin
        if (rob[i].is_br && rob[i].issued && !rob[i].resolved) cands.push_back(rob[i]);
      end
      if (cands.size() > 0) begin
        res_op = cands[rng.below(cands.size())];
        res_valid = 1'b1;
        res_mis = (mode == BeNormal) && rng.pct(mis_pct);
        res_early = (now == res_op.dis_time + 1);
        in.br.valid = 1'b1;
        in.br.mispredict = res_mis;
        in.br.br_tag = br_tag_t'(res_op.tag);
        in.br.rob_idx = res_op.u.rob_idx;
        in.br.lq_idx = res_op.u.lq_idx;
        in.br.sq_idx = res_op.u.sq_idx;
      end
    end

    // in-order retirement of completed micro-ops
    ret_ops.delete();
    for (int unsigned k = 0; k < rw && k < rob.size(); k++) begin
      rn_tb_op op = rob[k];
      if (!op.issued || (op.is_br && !op.resolved)) break;
      if (op.sq_user && stores) break;
      if (!rng.pct(ret_pct)) break;
      stores |= op.sq_user;
      ret_ops.push_back(op);
    end
    for (int unsigned k = 0; k < MaxWidth; k++) begin
      in.ret[k] = rand_ret();
      in.ret[k].valid = 1'b0;
      if (k < ret_ops.size()) begin
        rn_tb_op op = ret_ops[k];
        if (op.int_dst || op.fp_dst) begin
          in.ret[k].valid = 1'b1;
          in.ret[k].rd_type = op.u.rd_type;
          in.ret[k].rd = op.u.rd;
          in.ret[k].pdst = op.u.pdst;
          in.ret[k].stale_pdst = op.u.stale_pdst;
        end else begin
          // no destination: rd, pdst and stale_pdst are whatever the entry holds
          in.ret[k].valid   = rng.pct(none_valid_pct);
          in.ret[k].rd_type = RegNone;
        end
      end
    end
  endfunction

  // State at the edge: retirement, kill, resolution, issue, then this cycle's dispatch.
  function void update(cyc_in_t in, rn_tb_op dis_ops[$]);
    rn_tb_op keep[$];
    int unsigned budget_int;
    int unsigned budget_mem;
    int unsigned budget_fp;
    int unsigned ipct = (mode == BeNormal) ? issue_pct : 100;
    foreach (ret_ops[k]) begin
      rn_tb_op op = rob.pop_front();
      rob_head = (rob_head + 1) % nrob;
      if (op.lq_user) lq_head = (lq_head + 1) % nlq;
      if (op.sq_user) sq_head = (sq_head + 1) % nsq;
      n_retired++;
    end
    if (in.flush) begin
      foreach (rob[i]) rob[i].killed = 1'b1;
      rob.delete();
      rob_head = 0;
      n_flush++;
      now++;
      return;
    end
    if (res_valid) begin
      res_op.resolved = 1'b1;
      if (res_mis) n_mis++;
      else n_cor++;
    end
    foreach (rob[i]) if (!rob[i].killed) keep.push_back(rob[i]);
    rob = keep;
    budget_int = rng.range(1, 3);
    budget_mem = rng.range(1, 2);
    budget_fp = rng.range(1, 2);
    foreach (rob[i]) begin
      rn_tb_op op = rob[i];
      if (op.issued || !rng.pct(ipct)) continue;
      unique case (op.u.iq)
        IqInt:
        if (budget_int > 0) begin
          op.issued = 1'b1;
          budget_int--;
        end
        IqMem:
        if (budget_mem > 0) begin
          op.issued = 1'b1;
          budget_mem--;
        end
        IqFp:
        if (budget_fp > 0) begin
          op.issued = 1'b1;
          budget_fp--;
        end
        default: op.issued = 1'b1;
      endcase
    end
    // a branch may issue at once, so that it can resolve in the cycle after its dispatch
    foreach (dis_ops[k]) begin
      dis_ops[k].issued   = (dis_ops[k].u.iq == IqNone) || (dis_ops[k].is_br && rng.pct(20));
      dis_ops[k].dis_time = now;
      rob.push_back(dis_ops[k]);
    end
    now++;
    if (phase_left > 0) phase_left--;
    else new_phase();
  endfunction
endclass
