// rn_tb_scoreboard: checks elm_rename's outputs against the reference model every cycle and
// tracks micro-ops across stalls and kills.
//
// Per cycle: dec_ready_o (when a group is offered and no flush or mispredict is raised) and
// dis_valid_o exactly; for every dispatched slot prs1/2/3 (sources of a register file), pdst and
// stale_pdst (destinations), rob_idx, lq_idx, sq_idx, br_mask, br_tag (branches) and every field
// rename does not fill (passed through unchanged). Independently of the model's timing, the
// sequence numbers taken at the dec_valid/dec_ready handshake must come out of dis_uops_o once
// each, in order, unless a flush or mispredict kills them first. Counts what each cycle
// exercised; report() fails when a required item was never reached.
class rn_tb_scoreboard;
  int unsigned dw;
  longint unsigned accepted[$];  // taken by rename, not yet dispatched
  longint unsigned last_seq;  // last sequence number dispatched
  longint unsigned n_cycles;
  longint unsigned n_dispatched;
  longint unsigned n_groups;
  longint unsigned n_killed;
  int unsigned cov[string];

  function new(int unsigned decode_width);
    dw = decode_width;
    last_seq = 0;
    n_cycles = 0;
    n_dispatched = 0;
    n_groups = 0;
    n_killed = 0;
  endfunction

  function void reset();
    n_killed += 64'(accepted.size());
    accepted.delete();
  endfunction

  function string diff(uop_t e, uop_t a);
    string s = "";
    if (e.prs1 != a.prs1) s = {s, $sformatf(" prs1 exp %0d got %0d;", e.prs1, a.prs1)};
    if (e.prs2 != a.prs2) s = {s, $sformatf(" prs2 exp %0d got %0d;", e.prs2, a.prs2)};
    if (e.prs3 != a.prs3) s = {s, $sformatf(" prs3 exp %0d got %0d;", e.prs3, a.prs3)};
    if (e.pdst != a.pdst) s = {s, $sformatf(" pdst exp %0d got %0d;", e.pdst, a.pdst)};
    if (e.stale_pdst != a.stale_pdst)
      s = {s, $sformatf(" stale_pdst exp %0d got %0d;", e.stale_pdst, a.stale_pdst)};
    if (e.rob_idx != a.rob_idx)
      s = {s, $sformatf(" rob_idx exp %0d got %0d;", e.rob_idx, a.rob_idx)};
    if (e.lq_idx != a.lq_idx) s = {s, $sformatf(" lq_idx exp %0d got %0d;", e.lq_idx, a.lq_idx)};
    if (e.sq_idx != a.sq_idx) s = {s, $sformatf(" sq_idx exp %0d got %0d;", e.sq_idx, a.sq_idx)};
    if (e.br_mask != a.br_mask) s = {s, $sformatf(" br_mask exp %b got %b;", e.br_mask, a.br_mask)};
    if (e.br_tag != a.br_tag) s = {s, $sformatf(" br_tag exp %0d got %0d;", e.br_tag, a.br_tag)};
    if (decoded_part(e) != decoded_part(a))
      s = {
        s, $sformatf(" decoded fields changed: exp %h got %h;", decoded_part(e), decoded_part(a))
      };
    return s;
  endfunction

  // Compare one cycle's outputs; "" when they match.
  function string check(cyc_out_t o, logic dut_ready, logic [MaxWidth-1:0] dut_valid,
                        uop_t [MaxWidth-1:0] dut_uops);
    if (o.check_ready && dut_ready !== o.ready)
      return $sformatf("dec_ready_o exp %0d got %0b", o.ready, dut_ready);
    for (int unsigned s = 0; s < dw; s++) begin
      uop_t  e;
      uop_t  a;
      string d;
      if (dut_valid[s] !== o.dis_valid[s])
        return $sformatf("dis_valid_o[%0d] exp %0d got %0b", s, o.dis_valid[s], dut_valid[s]);
      if (!o.dis_valid[s]) continue;
      e = o.dis[s];
      a = dut_uops[s];
      // fields the specification leaves open
      if (e.rs1_type == RegNone) e.prs1 = a.prs1;
      if (e.rs2_type == RegNone) e.prs2 = a.prs2;
      if (e.rs3_type == RegNone) e.prs3 = a.prs3;
      if (e.rd_type == RegNone) begin
        e.pdst = a.pdst;
        e.stale_pdst = a.stale_pdst;
      end
      if (e.fu != FuBranch) e.br_tag = a.br_tag;
      if (e !== a) begin
        d = diff(e, a);
        return $sformatf(
            "dis_uops_o[%0d]:%s\n  expected %s\n  got      %s", s, d, uop_str(e), uop_str(a)
        );
      end
    end
    return "";
  endfunction

  // Loss and duplication across stalls and kills, from the design's own handshakes.
  function string track(cyc_in_t in, logic dut_ready, logic [MaxWidth-1:0] dut_valid,
                        uop_t [MaxWidth-1:0] dut_uops);
    bit any = 1'b0;
    for (int unsigned s = 0; s < dw; s++) begin
      longint unsigned q;
      if (!dut_valid[s]) continue;
      any = 1'b1;
      q   = dut_uops[s].pc;
      if (accepted.size() == 0) return $sformatf("seq %0d dispatched but never taken", q);
      if (accepted[0] != q)
        return $sformatf(
            "seq %0d dispatched, oldest taken is seq %0d (lost or reordered)", q, accepted[0]
        );
      if (q <= last_seq) return $sformatf("seq %0d dispatched after seq %0d", q, last_seq);
      void'(accepted.pop_front());
      last_seq = q;
      n_dispatched++;
    end
    if (any) n_groups++;
    if (in.flush || (in.br.valid && in.br.mispredict)) begin
      n_killed += 64'(accepted.size());
      accepted.delete();
    end else if (dut_ready && in.dec.valid != 0) begin
      for (int unsigned s = 0; s < dw; s++) begin
        if (in.dec.valid[s]) accepted.push_back(in.dec.uops[s].pc);
      end
    end
    if (accepted.size() > dw) return $sformatf("%0d micro-ops held by rename", accepted.size());
    return "";
  endfunction

  function void count(string name, bit hit);
    if (!cov.exists(name)) cov[name] = 0;
    if (hit) cov[name]++;
  endfunction

  function void sample (cyc_out_t o);
    n_cycles++;
    count("ds_stall_rob", o.blk_rob);
    count("ds_stall_int_iq", o.blk_int_iq);
    count("ds_stall_mem_iq", o.blk_mem_iq);
    count("ds_stall_fp_iq", o.blk_fp_iq);
    count("ds_stall_lq", o.blk_lq);
    count("ds_stall_sq", o.blk_sq);
    count("r_stall_int_regs", o.blk_int_reg);
    count("r_stall_fp_regs", o.blk_fp_reg);
    count("r_stall_ckpt", o.blk_ckpt);
    count("r_stall_dreg", o.blk_dreg);
    count("mispredict", o.mis);
    count("mispredict_dreg_full", o.mis_dreg);
    count("mispredict_kills_own_group", o.mis_group);
    count("mispredict_nested_ckpt", o.mis_nested);
    count("resolve_in_dispatch_cycle", o.cor_dis);
    count("resolve_in_rename_cycle", o.cor_r);
    count("flush", o.flush);
    count("flush_with_retire", o.flush_ret);
    count("flush_with_mispredict", o.flush_mis);
    count("retire_same_rd", o.ret_same_rd);
    count("rob_idx_wrap", o.rob_wrap);
    count("lq_idx_wrap", o.lq_wrap);
    count("sq_idx_wrap", o.sq_wrap);
    count("ckpt_all_busy", o.ckpt_full);
    count("int_free_empty", o.int_empty);
    count("fp_free_empty", o.fp_empty);
    count("group_dependency", o.dep);
  endfunction

  // Print the counters; with require, 0 when one of them was never reached.
  function bit report(bit require);
    bit ok = 1'b1;
    $display("rename tb: %0d cycles, %0d micro-ops in %0d groups dispatched, %0d killed earlier",
             n_cycles, n_dispatched, n_groups, n_killed);
    foreach (cov[name]) begin
      $display("  cover %-28s %0d", name, cov[name]);
      if (require && cov[name] == 0) begin
        $display("  cover %s never reached", name);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
endclass
