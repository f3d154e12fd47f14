// fe_tb_backend: model of decode and the back end. Consumes fetch packets with random
// back-pressure; follows the correct path with the reference walker and drops the slots after a
// mispredicted branch (wrong path) as the core kills them; resolves each control transfer in
// program order a random number of cycles after it was consumed, one per cycle, sending
// bp_update_i for training and, on a mispredict, br_redirect_i (or sometimes commit_redirect_i
// with from_branch) with the slot's bp_meta, direction, kind and link. Takes a trap (commit
// redirect) on a correct-path fetch fault and issues commit redirects at random points:
// refetch, traps to random targets, FENCE.I with self-modified code, during outstanding misses
// and in the cycle of a branch redirect; with flush_out_pct, also in the cycle the update buffer
// offers a correct-path update sent two cycles before. Measures the redirect-to-slot latency and
// the straight-line fetch rate. Cycle protocol: drive() before the DUT settles, sample() after.
class fe_tb_backend;
  typedef struct {
    longint     due;
    bp_update_t upd;
    bit         mp;
    redirect_t  rd;
    bit         resume_exp;  // predicted-taken conditional, falls through into its own block
    int         tag;         // checkpoint number of the resolution broadcast
  } res_t;

  typedef struct {
    longint n;
    longint sum;
    int     min;
    int     max;
    longint n_le;  // samples at or below lat_limit
  } lat_t;

  // Configuration
  int unsigned     fetch_width;
  int unsigned     win_bytes;     // bytes per fetch window (resume-buffer rule)
  bit              measure;       // measurement test: back end always ready, no random events
  int unsigned     ready_pct;     // fetch_ready probability outside stall bursts
  int unsigned     commit_per_10k;
  int unsigned     max_res_delay;
  int unsigned     fixed_res_delay;  // resolution delay of every transfer (0: random / measure)
  int unsigned     num_tags;         // checkpoint numbers (Cfg.checkpoints)
  int unsigned     flush_out_pct;    // correct-path updates followed by a commit flush 2 cycles
                                     // later, when the update buffer offers them (0: none)
  bit              ras_check;        // return-stack repair test: count returns and wrong paths
  addr_t           ras_br_pc;        // ... its branch
  longint          ras_warm;         // ... cycles after reset before returns must be predicted
  // Components
  fe_tb_image      img;
  fe_tb_ref        ref_m;
  fe_tb_scoreboard sb;
  fe_tb_rng        rng;
  fe_tb_axi_mem    axi;
  addr_t           trap_targets[$];
  addr_t           tail_pc;
  addr_t           boot;
  // Outputs to the DUT
  bit              fetch_ready;
  redirect_t       br;
  redirect_t       cr;
  bp_update_t      upd;
  br_update_t      bru;           // resolution broadcast
  bit              head_valid;    // oldest instruction in flight (the ROB head)
  bp_meta_t        head_meta;
  bit              last_cp_valid;  // a correct-path slot was consumed since reset
  bp_meta_t        last_cp_meta;   // ... the latest one's predictor state
  bit              inv;
  // State
  longint          cycle;
  longint          reset_cycle;
  addr_t           efp;           // next fetch PC along the predicted path
  bit              wrong_path;
  bit              stopped;       // a fault slot was consumed: nothing until a redirect
  bit              redirect_now;
  res_t            resq[$];
  longint          last_res_due;
  bit              trap_pending;
  longint          trap_due;
  int unsigned     stall_left;
  bit              mp_resume_exp;
  int unsigned     wp_alloc;
  bit              commit_since_mp;
  bit              pend_commit;
  addr_t           pend_target;
  // Redirect latency measurement
  bit              lat_pending;
  longint          lat_cycle;
  addr_t           lat_target;
  int              lat_class;     // 0 I-cache request of the target, 1 resume buffer, 2 none
  bit              lat_clean;     // fetch_ready high in every cycle since the redirect
  bit              lat_resume_exp;
  lat_t            lat[3];
  int              lat_limit[3];  // specification: I-cache hit 3, resume-buffer hit 2
  // Measurement segment
  addr_t           seg_start;
  addr_t           seg_mark;
  int unsigned     seg_iters;
  longint          seg_c0;
  bit              seg_c0_valid;
  int unsigned     seg_n;
  real             seg_ipc;
  longint          req_count;     // I-cache requests accepted (kept by the testbench)
  longint          seg_req0;
  longint          seg_reqs;      // requests of the last measured iteration
  int unsigned     seg_wins;      // windows its correct-path slots occupy
  int unsigned     seg_wins_cur;
  int unsigned     seg_jumps;     // taken transfers in it
  int unsigned     seg_jumps_cur;
  addr_t           seg_last_win;
  bit              seg_prev_taken;
  bit              seg_strict;    // unconditional transfers must be predicted once trained
  // Wrong-path and squashed predictor updates (doc/units/frontend.rst, "Training")
  int unsigned     next_tag;
  bit              wp_gen;        // wrong-path transfers after a mispredict get updates
  int              wp_tag;        // ... with the mispredicted branch's checkpoint in their mask
  bp_update_t      wpq[$];        // wrong-path updates not sent yet
  int unsigned     upd_ok[string];  // correct-path updates sent, by content
  int unsigned     upd_sq[string];  // updates of squashed branches sent, by content
  longint          n_upd_ok;
  longint          n_upd_wp;      // wrong-path updates sent
  longint          n_upd_cf;      // updates sent in the cycle of a commit flush that squashes them
  longint          n_train_ok;    // training the front end applied, matched to a correct update
  longint          n_train_sq;    // ... matched to a squashed one (must stay 0)
  longint          n_train_unknown;
  longint          n_sq_pending;  // sent updates not trained yet when a flush or reset came
  longint          fo_due;        // cycle of the scheduled output-cycle commit flush (0: none)
  longint          n_fo;          // output-cycle commit flushes made
  // Return-stack repair test
  longint          n_ret_cp;      // correct-path returns resolved
  longint          n_ret_mp_late; // ... mispredicted after the warm-up (must stay 0)
  longint          n_ppp;         // wrong paths that fetched return, return, call, predicted
  int unsigned     ppp_state;
  // Statistics
  longint          n_correct;
  longint          n_wrong;
  longint          n_dropped;
  longint          n_packets;
  longint          n_rvc;
  longint          n_cross_blk;
  longint          n_cross_line;
  longint          n_cross_page;
  longint          n_fault;
  longint          n_fault_hi;
  longint          n_branch[6];
  longint          n_mp[6];
  longint          n_br_redirect;
  longint          n_commit;
  longint          n_commit_miss;
  longint          n_commit_fb;
  longint          n_both;
  longint          n_fence;
  longint          n_trap;
  longint          n_resume;
  longint          n_rs_exp;      // redirects whose fall-through the model expects resumed
  longint          n_rs_exp_hit;  // ... that were
  longint          last_progress;
  int unsigned     n_seen[addr_t];  // resolutions per transfer address

  function new(int unsigned fetch_width_i, bit measure_i, fe_tb_image img_i, fe_tb_ref ref_i,
               fe_tb_scoreboard sb_i, fe_tb_axi_mem axi_i, logic [63:0] seed);
    fetch_width    = fetch_width_i;
    win_bytes      = 16;
    measure        = measure_i;
    img            = img_i;
    ref_m          = ref_i;
    sb             = sb_i;
    axi            = axi_i;
    rng            = new(seed ^ 64'hBE);
    ready_pct      = 75;
    commit_per_10k = 25;
    max_res_delay  = 14;
    fixed_res_delay = 0;
    num_tags       = 8;
    flush_out_pct  = 0;
    ras_check      = 1'b0;
    ras_warm       = 1500;
    foreach (lat[k]) lat[k] = '{0, 0, 1 << 30, 0, 0};
    lat_limit = '{3, 2, 0};
  endfunction

  function void reset(longint c);
    reset_cycle     = c;
    efp             = boot;
    wrong_path      = 1'b0;
    stopped         = 1'b0;
    redirect_now    = 1'b0;
    resq.delete();
    last_res_due    = 0;
    trap_pending    = 1'b0;
    stall_left      = 0;
    lat_pending     = 1'b0;
    pend_commit     = 1'b0;
    commit_since_mp = 1'b0;
    seg_c0_valid    = 1'b0;
    wp_gen          = 1'b0;
    wpq.delete();
    squash_pending();
    fo_due          = 0;
    ppp_state       = 0;
    last_cp_valid   = 1'b0;
    ref_m.reset(boot, boot);
    last_progress   = c;
  endfunction

  // Identity of an update for matching what the front end trains with what was sent.
  function string upd_key(bp_update_t u);
    return $sformatf("%h %h %h %0d %0d %0d %0d", u.pc, u.target, u.ghist, u.taken, u.cf_kind,
                     u.mispredict, u.rvc);
  endfunction

  function bit upd_useful(bp_update_t u);
    return u.valid && (u.cf_kind == CfCond || (u.mispredict && u.taken && u.cf_kind != CfNone));
  endfunction

  function void sent(bp_update_t u, bit squashed);
    string k = upd_key(u);
    if (!upd_useful(u)) return;
    if (squashed) begin
      if (!upd_sq.exists(k)) upd_sq[k] = 0;
      upd_sq[k]++;
    end else begin
      if (!upd_ok.exists(k)) upd_ok[k] = 0;
      upd_ok[k]++;
      n_upd_ok++;
    end
  endfunction

  // A commit flush (or a reset) squashes every branch in flight: an update sent before it and
  // not trained by the cycle before it never trains, also one that the update buffer offers in
  // the flush cycle (doc/units/frontend.rst, "Training on the correct path").
  function void squash_pending();
    foreach (upd_ok[k]) begin
      if (!upd_sq.exists(k)) upd_sq[k] = 0;
      upd_sq[k] += upd_ok[k];
      n_sq_pending += longint'(upd_ok[k]);
    end
    upd_ok.delete();
  endfunction

  // An update reached gshare and the BTB (the front end's training input).
  function void trained(bp_update_t u);
    string k = upd_key(u);
    if (!upd_useful(u)) return;
    if (upd_ok.exists(k) && upd_ok[k] > 0) begin
      upd_ok[k]--;
      if (upd_ok[k] == 0) upd_ok.delete(k);
      n_train_ok++;
    end else if (upd_sq.exists(k) && upd_sq[k] > 0) begin
      upd_sq[k]--;
      n_train_sq++;
      sb.note($sformatf("cyc %0d trained from a squashed branch: %p", cycle, u));
    end else begin
      n_train_unknown++;
      sb.note($sformatf("cyc %0d trained from an update never sent: %p", cycle, u));
    end
  endfunction

  function void lat_add(int k, int v);
    lat[k].n++;
    lat[k].sum += v;
    if (v < lat[k].min) lat[k].min = v;
    if (v > lat[k].max) lat[k].max = v;
    if (v <= lat_limit[k]) lat[k].n_le++;
  endfunction

  function string lat_str(int k);
    if (lat[k].n == 0) return "no samples";
    return $sformatf("min %0d avg %.2f max %0d cycles over %0d redirects, %.1f%% within %0d",
                     lat[k].min, real'(lat[k].sum) / real'(lat[k].n), lat[k].max, lat[k].n,
                     100.0 * real'(lat[k].n_le) / real'(lat[k].n), lat_limit[k]);
  endfunction

  function addr_t random_trap_target();
    int unsigned r = rng.below(20);
    if (r == 0) return tail_pc;
    if (r == 1) return img.mem_base - 2 * addr_t'(rng.range(1, 64));
    return trap_targets[rng.below(trap_targets.size())];
  endfunction

  // Commit redirect (from_branch = 0 unless given). The predictor fields carry garbage that
  // the front end must ignore without from_branch.
  function void make_commit(addr_t target);
    cr             = '0;
    cr.valid       = 1'b1;
    cr.target      = target;
    cr.from_branch = 1'b0;
    cr.bp_meta     = bp_meta_t'({rng.next(), rng.next()});
    cr.taken       = rng.next() & 1;
    cr.cf_kind     = cf_kind_e'(rng.below(6));
    cr.link        = rng.next();
  endfunction

  function void apply_redirect(addr_t target);
    efp          = target;
    wrong_path   = 1'b0;
    stopped      = 1'b0;
    redirect_now = 1'b1;
  endfunction

  function void drive(longint c);
    bit    br_fire = 1'b0;
    bit    cr_fire = 1'b0;
    res_t  r;
    cycle        = c;
    sb.cycle     = c;
    br           = '0;
    cr           = '0;
    upd          = '0;
    bru          = '0;
    inv          = 1'b0;
    redirect_now = 1'b0;
    // Back-pressure
    if (measure) fetch_ready = 1'b1;
    else if (stall_left > 0) begin
      fetch_ready = 1'b0;
      stall_left--;
    end else if (!rng.chance(ready_pct, 100)) begin
      fetch_ready = 1'b0;
      stall_left  = rng.below(rng.chance(1, 10) ? 24 : 4);
    end else fetch_ready = 1'b1;
    // Branch resolution, one per cycle in program order
    if (resq.size() > 0 && resq[0].due <= c) begin
      r   = resq.pop_front();
      upd = r.upd;
      bru.valid      = 1'b1;
      bru.mispredict = r.mp;
      bru.br_tag     = br_tag_t'(r.tag);
      if (r.mp) begin
        if (!measure && rng.chance(1, 10)) begin
          cr      = r.rd;
          cr_fire = 1'b1;
          n_commit_fb++;
        end else begin
          br      = r.rd;
          br_fire = 1'b1;
          if (!measure && rng.chance(1, 8)) begin
            make_commit(random_trap_target());
            cr_fire = 1'b1;
            n_both++;
          end
        end
      end
    end
    // Commit redirects. The output-cycle flush: a refetch of the next correct-path instruction
    // in the cycle the update buffer offers the update sent two cycles before.
    if (fo_due != 0 && fo_due == c) begin
      if (!cr_fire) begin
        make_commit(ref_m.pc);
        cr_fire = 1'b1;
      end
      n_fo++;
      fo_due = 0;
    end
    if (!cr_fire) begin
      if (pend_commit) begin
        make_commit(pend_target);
        cr_fire     = 1'b1;
        pend_commit = 1'b0;
      end else if (trap_pending && c >= trap_due) begin
        make_commit(random_trap_target());
        cr_fire = 1'b1;
        n_trap++;
      end else if (!measure && (rng.chance(commit_per_10k, 10000) ||
                                (axi.outstanding() > 0 && rng.chance(1, 3000)))) begin
        int unsigned kind = rng.below(10);
        if (axi.outstanding() > 0) n_commit_miss++;
        if (kind < 4) make_commit(ref_m.pc);
        else if (kind < 8) make_commit(random_trap_target());
        else begin
          // FENCE.I after self-modifying code: the next instruction is fetched again.
          img.modify_plain(rng, trap_targets, 16);
          make_commit(ref_m.pc);
          inv = 1'b1;
          n_fence++;
        end
        cr_fire = 1'b1;
      end
    end
    // A branch still to resolve executes in the cycle of the commit flush that squashes it.
    if (cr_fire && !measure && upd.valid == 1'b0 && resq.size() > 0 && rng.chance(1, 2)) begin
      upd = resq[0].upd;
      n_upd_cf++;
      sent(upd, 1'b1);
    end else if (upd.valid) begin
      sent(upd, cr_fire);
      if (cr_fire) n_upd_cf++;
      else if (flush_out_pct != 0 && upd_useful(upd) && fo_due == 0 &&
               rng.chance(flush_out_pct, 100)) begin
        fo_due = c + 2;
      end
    end else if (!measure && wpq.size() > 0) begin
      // A wrong-path branch resolves before the older mispredicted one (its mask has it).
      upd = wpq.pop_front();
      n_upd_wp++;
      sent(upd, 1'b1);
    end
    if (cr_fire || br_fire) begin
      wp_gen = 1'b0;
      wpq.delete();
    end
    if (cr_fire) begin
      n_commit++;
      squash_pending();
      ref_m.pc        = cr.target;
      resq.delete();
      trap_pending    = 1'b0;
      lat_pending     = 1'b0;
      commit_since_mp = 1'b1;
      apply_redirect(cr.target);
      sb.note($sformatf("cyc %0d commit_redirect to %h from_branch=%0d%s%s", c, cr.target,
                        cr.from_branch, inv ? " with FENCE.I" : "",
                        br_fire ? " (with br_redirect)" : ""));
    end else if (br_fire) begin
      n_br_redirect++;
      apply_redirect(br.target);
      lat_pending    = 1'b1;
      lat_cycle      = c;
      lat_target     = br.target;
      // A target whose first instruction is 32-bit and starts in a window's last parcel needs
      // two windows: its latency is not one of the specified figures.
      lat_clean      = !(img.expect_at(br.target).is_rvc == 1'b0 &&
                         (br.target % win_bytes) == addr_t'(win_bytes - 2));
      lat_class      = 2;
      lat_resume_exp = r.resume_exp && wp_alloc <= 2 && !commit_since_mp;
      sb.note($sformatf("cyc %0d br_redirect to %h taken=%0d cf=%s link=%h", c, br.target,
                        br.taken, br.cf_kind.name(), br.link));
    end
    // The ROB head: the oldest unresolved transfer, else the latest correct-path slot (every
    // older slot has retired). Every state the model can still restore is the head's or
    // younger (trap redirects restore nothing).
    head_valid = resq.size() > 0 || last_cp_valid;
    if (resq.size() > 0) head_meta = resq[0].rd.bp_meta;
    else if (last_cp_valid) head_meta = last_cp_meta;
  endfunction

  function void sample(bit valid, fetch_slot_t pkt[$], icache_req_t icr);
    if (lat_pending && lat_cycle == cycle) begin
      if (icr.valid && (icr.vaddr / win_bytes) == (lat_target / win_bytes) + 1) lat_class = 1;
      else if (icr.valid && (icr.vaddr / win_bytes) == (lat_target / win_bytes)) lat_class = 0;
      if (lat_class == 1) n_resume++;
      // The fetch queue lets F2 run ahead of decode on the wrong path, allocating entries the
      // model does not see: a hit is expected, and counted, not required per redirect.
      if (lat_resume_exp) begin
        n_rs_exp++;
        if (lat_class == 1) n_rs_exp_hit++;
      end
    end
    // A latency sample counts only with the back end ready and no refill in flight throughout
    // (the figures are those of I-cache and resume-buffer hits).
    if (lat_pending && (!fetch_ready || axi.outstanding() > 0)) lat_clean = 1'b0;
    if (!(valid && fetch_ready)) return;
    n_packets++;
    if (redirect_now) begin
      n_dropped++;
      return;
    end
    sb.check_packet(pkt);
    foreach (pkt[k]) begin
      if (pkt[k].valid) slot(pkt[k]);
    end
  endfunction

  function void slot(fetch_slot_t s);
    slot_exp_t   e;
    addr_t       size = s.is_rvc ? 2 : 4;
    addr_t       pred_next;
    bit          ft_in_blk;
    if (stopped) sb.fail($sformatf("slot after a fault slot without a redirect: %s", slot_str(s)));
    if (s.pc != efp) sb.fail($sformatf("slot pc %h, expected %h (predicted path)", s.pc, efp));
    e = img.expect_at(s.pc);
    sb.check_slot(s, e, wrong_path ? "wrong" : "correct");
    pred_next = s.pred_taken ? s.pred_target : s.pc + size;
    ft_in_blk = ((s.pc + size) / win_bytes) == (s.pc / win_bytes);
    if (s.fault) stopped = 1'b1;
    if (!wrong_path && !trap_pending) begin
      step_t st = ref_m.step();
      last_cp_valid = 1'b1;
      last_cp_meta  = s.bp_meta;
      if (st.s.pc != s.pc) sb.fail($sformatf("reference at %h, slot at %h", st.s.pc, s.pc));
      n_correct++;
      last_progress = cycle;
      if (lat_pending) begin
        if (lat_clean) lat_add(lat_class, int'(cycle - lat_cycle));
        lat_pending = 1'b0;
      end
      if (s.is_rvc) n_rvc++;
      else if (!s.fault || s.fault_hi) begin
        if (s.pc[3:1] == 3'd7) n_cross_blk++;
        if (s.pc[5:1] == 5'h1f) n_cross_line++;
        if (s.pc[11:1] == 11'h7ff) n_cross_page++;
      end
      if (measure) segment_slot(s);
      if (st.s.fault) begin
        n_fault++;
        if (st.s.fault_hi) n_fault_hi++;
        trap_pending = 1'b1;
        trap_due     = cycle + rng.range(1, 8);
        if (trap_due <= last_res_due) trap_due = last_res_due + 1;
      end else if (s.cf_kind != CfNone) begin
        res_t r;
        int   d = measure ? 1 : int'(rng.range(1, max_res_delay));
        r.mp               = (pred_next != st.next_pc);
        r.upd              = '0;
        r.upd.valid        = 1'b1;
        r.upd.pc           = s.pc;
        r.upd.cf_kind      = s.cf_kind;
        r.upd.taken        = st.taken;
        r.upd.target       = st.taken ? st.next_pc : st.tgt;
        r.upd.ghist        = s.bp_meta.ghist;
        r.upd.mispredict   = r.mp;
        r.upd.rvc          = s.is_rvc;
        r.rd               = '0;
        r.rd.valid         = 1'b1;
        r.rd.target        = st.next_pc;
        r.rd.from_branch   = 1'b1;
        r.rd.bp_meta       = s.bp_meta;
        r.rd.taken         = st.taken;
        r.rd.cf_kind       = s.cf_kind;
        r.rd.link          = s.pc + size;
        r.resume_exp       = s.pred_taken && s.cf_kind == CfCond && !st.taken && ft_in_blk;
        r.tag              = int'(next_tag);
        next_tag           = (next_tag + 1) % num_tags;
        r.upd.br_mask      = '0;
        if (fixed_res_delay != 0) d = int'(fixed_res_delay);
        r.due              = cycle + d;
        if (r.due <= last_res_due) r.due = last_res_due + 1;
        last_res_due       = r.due;
        resq.push_back(r);
        n_branch[s.cf_kind]++;
        if (!n_seen.exists(s.pc)) n_seen[s.pc] = 0;
        n_seen[s.pc]++;
        if (ras_check && s.cf_kind == CfReturn) begin
          n_ret_cp++;
          if (r.mp && cycle - reset_cycle > ras_warm) begin
            n_ret_mp_late++;
            sb.fail($sformatf("correct-path return mispredicted after the warm-up: %s (to %h)",
                              slot_str(s), st.next_pc));
          end
        end
        ppp_state = 0;
        if (r.mp) begin
          bit unique_tag = 1'b1;
          foreach (resq[q]) if (q < resq.size() - 1 && resq[q].tag == r.tag) unique_tag = 1'b0;
          // Wrong-path updates only while no older unresolved transfer shares the checkpoint
          // number (the model hands numbers out round robin).
          wp_gen          = unique_tag;
          wp_tag          = r.tag;
          n_mp[s.cf_kind]++;
          wrong_path      = 1'b1;
          wp_alloc        = 0;
          commit_since_mp = 1'b0;
          // Trained: the transfer resolved at least twice before (a first execution late in
          // a random loop is not trained).
          if (seg_strict && seg_iters >= 4 && cycle - reset_cycle > 700 &&
              n_seen.exists(s.pc) && n_seen[s.pc] >= 2 &&
              (s.cf_kind == CfJump || s.cf_kind == CfCall || s.cf_kind == CfReturn)) begin
            sb.fail($sformatf({"trained %s at %h mispredicted: predicted taken=%0d target %h, ",
                               "real %h"}, s.cf_kind.name(), s.pc, s.pred_taken,
                              s.pred_target, st.next_pc));
          end
        end
      end
    end else begin
      n_wrong++;
      if (s.cf_kind == CfCond && s.pred_taken && ft_in_blk) wp_alloc++;
      if (wp_gen && s.cf_kind != CfNone && !measure) begin
        bp_update_t u = '0;
        u.valid      = 1'b1;
        u.pc         = s.pc;
        u.cf_kind    = s.cf_kind;
        u.taken      = rng.chance(1, 2);
        u.target     = addr_t'(rng.next() >> 26) & ~addr_t'(1);
        u.ghist      = s.bp_meta.ghist;
        u.mispredict = rng.chance(1, 2);
        u.rvc        = s.is_rvc;
        u.br_mask    = br_mask_t'(1) << wp_tag;
        wpq.push_back(u);
      end
      // Return-stack repair test: the wrong path's first three transfers, all predicted taken.
      if (ras_check && s.cf_kind != CfNone) begin
        if (s.pred_taken && ((ppp_state < 2 && s.cf_kind == CfReturn) ||
                             (ppp_state == 2 && s.cf_kind == CfCall))) begin
          ppp_state++;
          if (ppp_state == 3) n_ppp++;
        end else ppp_state = 4;
      end
    end
    efp = pred_next;
  endfunction

  // Measurement segment: iterations and the straight-line fetch rate from the segment start to
  // its closing jump.
  function void segment_slot(fetch_slot_t s);
    if (s.pc == seg_start) begin
      seg_iters++;
      seg_c0        = cycle;
      seg_c0_valid  = 1'b1;
      seg_n         = 0;
      seg_req0      = req_count;
      seg_wins_cur  = 0;
      seg_jumps_cur = 0;
      seg_last_win  = '1;
      seg_prev_taken = 1'b0;
    end
    if (seg_c0_valid) begin
      seg_n++;
      // A new fetch is needed for a new window and after every taken transfer (also to a
      // target in the same window).
      if (s.pc / win_bytes != seg_last_win || seg_prev_taken) seg_wins_cur++;
      seg_last_win   = s.pc / win_bytes;
      seg_prev_taken = s.pred_taken;
      if (s.pred_taken) seg_jumps_cur++;
    end
    if (s.pc == seg_mark && seg_c0_valid) begin
      seg_ipc      = real'(seg_n) / real'(cycle - seg_c0 + 1);
      seg_reqs     = req_count - seg_req0;
      seg_wins     = seg_wins_cur;
      seg_jumps    = seg_jumps_cur;
      seg_c0_valid = 1'b0;
    end
  endfunction

  function void start_segment(addr_t start, addr_t mark, bit strict);
    pend_commit  = 1'b1;
    pend_target  = start;
    seg_start    = start;
    seg_mark     = mark;
    seg_iters    = 0;
    seg_c0_valid = 1'b0;
    seg_ipc      = 0.0;
    seg_strict   = strict;
  endfunction
endclass
