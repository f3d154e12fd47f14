// cm_tb_ref: reference model of elm_commit, cycle by cycle, written from doc/units/commit.rst
// ("ROB organisation", "Retire rules", "Head sequencing", "Flush protocol"), doc/registers.rst
// and the privileged specification; the CSR file and privilege state are cm_tb_csr.
//
// step() takes the inputs the bench drove in a cycle and the outputs sampled before its clock
// edge, checks every output against the model and advances the model to the next cycle. Timing
// taken from the specification: a completion in cycle c is visible to the head in c + 1, one
// with an exception in c + 2 (registered first); a micro-op dispatched done (IqNone or a decode
// exception) is visible in c + 1; retire_o is combinational; a head event of cycle t raises
// flush_o and redirect_o in t + 1, when the ROB is empty and ignores dispatch, completions and
// branch updates; the trace follows the retire or trap cycle by one; the interrupt choice of
// cycle t is made from the CSR state of t - 1 and the lines of t - 2 (registered twice); a read
// of mip sees the lines of the previous cycle.
class cm_tb_ref;
  int unsigned     size;  // ROB entries
  int unsigned     rw;  // retire width
  int unsigned     n_alus;
  int unsigned     n_agus;
  cm_tb_csr        csr;

  ent_t            ent                                      [MaxRobEntries];
  ent_t            blank;  // an entry with every field zero
  int unsigned     head,                                                     tail, count;
  int unsigned     uid_next;
  longint unsigned cyc;

  // Exception completions of the previous cycle, applied at the end of this one.
  typedef struct {
    int unsigned idx;
    int unsigned uid;
    exc_cause_e  cause;
    xlen_t       tval;
    fflags_t     fflags;
    xlen_t       wdata;
    xlen_t       mem_addr;
    xlen_t       mem_wdata;
  } pend_t;
  pend_t pend[$];

  // Expected registered outputs of the next cycle.
  bit exp_flush;
  xlen_t exp_target;
  bit exp_ic;
  bit exp_sfence;  // an SFENCE.VMA retired in the last cycle
  bit sfence_rs1_nz;
  bit sfence_rs2_nz;
  bit exp_dc_clean;
  bit dc_clean_check;
  trace_t exp_trace[MaxWidth];
  bit verbose;  // one line per cycle
  bit flush_now;  // this cycle is the flush cycle
  irq_snap_t snap1;  // CSR state of the previous cycle
  irq_snap_t snap2;  // ... of the cycle before
  bit snap1_valid, snap2_valid;
  logic [NumHpmEvents-1:0] ev_q;  // event vector of the previous cycle
  commit_lsu_t lsu_prev;
  bit lsu_prev_valid;

  // What the last step did (read by the generator and the top).
  event_e ev;
  int unsigned n_ret;
  int unsigned n_dis_last;  // entries dispatched by the last step
  int unsigned ret_uid[MaxWidth];
  int unsigned trap_uid;  // entry at the head of the last trap
  irq_choice_t choice;  // interrupt choice of the cycle just stepped
  irq_choice_t choice_next;  // ... of the next cycle (known at the end of a step)

  // Statistics and cover counters.
  int unsigned n_retired, n_traps, n_irqs, n_excs, n_to_s, n_flushes, n_mispredicts;
  int unsigned n_full_cycles, n_wraps, n_width_groups, n_store_stops, n_pend_dropped;
  int unsigned n_csr_flush, n_csr_noflush, n_csr_illegal, n_mret, n_sret, n_wfi, n_fencei;
  int unsigned n_sfence, n_refetch, n_irq_store_held, n_exc_older_wins, n_reuse_after_kill;
  int unsigned n_cnt_s_trap, n_cnt_u_trap, n_cnt_low_ok;  // counter reads below M
  int unsigned n_irq_cause[32];
  int unsigned n_exc_cause[32];
  int unsigned n_priv_cycles[4];

  function new(elm_cfg_t cfg, cm_tb_csr c);
    size = cfg.rob_entries;
    rw = cfg.retire_width;
    n_alus = cfg.num_alus;
    n_agus = cfg.num_agus;
    csr = c;
    uid_next = 1;
    cyc = 0;
    clear_stats();
    clear_blank();
    reset();
  endfunction

  function void clear_stats();
    {n_retired, n_traps, n_irqs, n_excs, n_to_s, n_flushes, n_mispredicts} = '0;
    {n_full_cycles, n_wraps, n_width_groups, n_store_stops, n_pend_dropped} = '0;
    {n_csr_flush, n_csr_noflush, n_csr_illegal, n_mret, n_sret, n_wfi, n_fencei} = '0;
    {n_sfence, n_refetch, n_irq_store_held, n_exc_older_wins, n_reuse_after_kill} = '0;
    {n_cnt_s_trap, n_cnt_u_trap, n_cnt_low_ok} = '0;
    foreach (n_irq_cause[c]) n_irq_cause[c] = 0;
    foreach (n_exc_cause[c]) n_exc_cause[c] = 0;
    foreach (n_priv_cycles[c]) n_priv_cycles[c] = 0;
  endfunction

  // Class members start random under +verilator+rand+reset+2: every field of the blank entry
  // is set here.
  function void clear_blank();
    blank.valid = 0;
    blank.uid = 0;
    blank.kind = KAlu;
    blank.uop = '0;
    blank.dis_cycle = 0;
    blank.done = 0;
    blank.exc = 0;
    blank.cause = ExcInsnMisaligned;
    blank.tval = '0;
    blank.refetch = 0;
    blank.fflags = '0;
    blank.wdata = '0;
    blank.mem_addr = '0;
    blank.mem_wdata = '0;
    blank.granted = 0;
    blank.sent = 0;
    blank.cpl_at = 0;
    blank.plan_exc = 0;
    blank.plan_cause = ExcInsnMisaligned;
    blank.plan_refetch = 0;
    blank.plan_mispredict = 0;
    blank.plan_target = '0;
    blank.csr = '0;
    blank.csr_perm = 0;
    blank.csr_perm_at = 0;
    blank.csr_issued = 0;
    blank.csr_illegal = 0;
    blank.csr_rdata = '0;
    blank.csr_wrote = 0;
    blank.csr_flush = 0;
    blank.csr_no_count = 0;
  endfunction

  function void reset();
    for (int i = 0; i < MaxRobEntries; i++) ent[i] = blank;
    head  = 0;
    tail  = 0;
    count = 0;
    pend.delete();
    exp_flush = 0;
    exp_ic = 0;
    exp_sfence = 0;
    sfence_rs1_nz = 0;
    sfence_rs2_nz = 0;
    exp_dc_clean = 0;
    dc_clean_check = 1;
    for (int k = 0; k < MaxWidth; k++) exp_trace[k] = '0;
    flush_now = 0;
    snap1_valid = 0;
    snap2_valid = 0;
    ev_q = '0;
    lsu_prev_valid = 0;
    choice = '{valid: 0, cause: 0, to_s: 0};
    choice_next = choice;
    csr.reset();
  endfunction

  // ---- index arithmetic (modulo the ROB size) ---------------------------------------------------
  function int unsigned add(int unsigned i, int unsigned k);
    return (i + k) % size;
  endfunction

  function int unsigned age(int unsigned i);
    return (i + size - head) % size;
  endfunction

  function int unsigned free_entries();
    return size - count;
  endfunction

  function bit in_rob(int unsigned i);
    return count != 0 && age(i) < count && ent[i].valid;
  endfunction

  // ---- small functions --------------------------------------------------------------------------
  function void fail(string msg);
    $display("tb: cycle %0d: MISMATCH %s", cyc, msg);
    $fatal(1, "tb: commit unit test failed");
  endfunction

  static function xlen_t next_pc(uop_t u);
    return u.pc + (u.is_rvc ? 64'd2 : 64'd4);
  endfunction

  static function bit plain(kind_e k);
    return k == KAlu || k == KBranch || k == KLoad || k == KStore || k == KFp;
  endfunction

  // perm: lsu_o.head_valid in this cycle. An incomplete load is interrupted only under the head
  // hold (it could start a device read in a cycle with the permission); an incomplete store or
  // an SFENCE.VMA only if it never had the permission; a CSR access until it has written.
  function bit interruptible(int unsigned i, bit perm);
    if (ent[i].kind == KLoad && !ent[i].done) return !perm;
    if (ent[i].kind == KStore && !ent[i].done) return !ent[i].granted;
    // SFENCE.VMA: decode sends it to IqNone without at_head (doc/units/decode_rename.rst),
    // commit.rst counts it among the at-head micro-ops: the payload's at_head decides
    if (ent[i].kind == KSfence) return !(ent[i].uop.at_head && ent[i].granted);
    if (ent[i].kind == KCsr) return !ent[i].csr_wrote;
    return 1;
  endfunction

  function trace_t trace_of(int unsigned i);
    trace_t t = '0;
    uop_t   u = ent[i].uop;
    t.valid = 1;
    t.pc = u.pc;
    t.insn = u.insn;
    t.priv = csr.priv;
    t.rd_valid = u.rd_type != RegNone;
    t.rd_fp = u.rd_type == RegFp;
    t.rd = u.rd;
    t.rd_wdata = ent[i].wdata;
    t.mem_valid = ent[i].kind == KLoad || ent[i].kind == KStore;
    t.mem_we = ent[i].kind == KStore;
    t.mem_addr = ent[i].mem_addr;
    t.mem_wdata = ent[i].mem_wdata;
    t.mem_size = u.mem_size;
    return t;
  endfunction

  // Cause and tval of an exception at the head (doc/units/commit.rst, step 3 and step 5).
  function void head_exception(int unsigned i, output int unsigned cause, output xlen_t tval);
    uop_t u = ent[i].uop;
    if (ent[i].kind == KDecExc) begin
      cause = int'(u.exc_cause);
      if (u.exc_cause == ExcIllegalInsn) tval = xlen_t'(u.insn);
      else tval = u.pc + (u.exc_hi ? 64'd2 : 64'd0);
    end else if (ent[i].exc) begin
      cause = int'(ent[i].cause);
      tval  = (ent[i].cause == ExcIllegalInsn) ? xlen_t'(u.insn) : ent[i].tval;
    end else begin
      cause = 0;
      tval  = 0;
    end
  endfunction

  // The CSR answer the model expects for a request of the head.
  function void csr_expect(csr_req_t r, output bit illegal, output xlen_t rdata,
                           output xlen_t known_bits);
    string why = csr.illegal_reason(r);
    illegal = why != "";
    void'(csr.lookup(r.addr, rdata, known_bits));
  endfunction

  // ---- one cycle --------------------------------------------------------------------------------
  function void step(cyc_in_t in, cyc_out_t o);
    irq_snap_t snap_now;
    int unsigned cause;
    xlen_t tval;
    int unsigned n_ld;
    bit st;
    bit reset_rob;
    bit to_s;
    int unsigned n_counted;
    int unsigned hidx;
    trace_t tr_next[MaxWidth];
    bit flush_next;
    xlen_t target_next;
    bit ic_next;
    bit dc_next;
    bit mispredict;
    int unsigned n_dis;
    bit csr_wr;
    bit no_count_wr;
    xlen_t wr_old;
    string why;

    cyc++;
    csr.time_v = in.time_v;
    snap_now   = csr.snap();
    n_priv_cycles[csr.priv]++;
    for (int k = 0; k < MaxWidth; k++) tr_next[k] = '0;
    flush_next = 0;
    target_next = '0;
    ic_next = 0;
    dc_next = 0;
    reset_rob = 0;
    n_ret = 0;
    ev = EvNone;

    // ---- registered outputs -------------------------------------------------------------------
    if (o.flush !== exp_flush) fail($sformatf("flush_o %b, expected %b", o.flush, exp_flush));
    if (exp_flush) begin
      if (o.redirect.valid !== 1'b1 || o.redirect.target !== exp_target)
        fail($sformatf(
             "redirect valid %b target %h, expected target %h",
             o.redirect.valid,
             o.redirect.target,
             exp_target
             ));
      if (o.redirect.from_branch !== 1'b1 || o.redirect.cf_kind !== CfNone ||
          o.redirect.taken !== 1'b0)
        fail("redirect of a flush: from_branch = 1, cf_kind = CfNone, taken = 0 expected");
    end else if (o.redirect.valid !== 1'b0) fail("redirect_o valid without flush_o");
    if (o.ic_inval !== (exp_flush && exp_ic))
      fail($sformatf("ic_invalidate_o %b, expected %b", o.ic_inval, exp_flush && exp_ic));
    if (o.tail !== rob_idx_t'(tail)) fail($sformatf("rob_tail_o %0d, expected %0d", o.tail, tail));
    if (o.free != size - count)
      fail($sformatf("rob_free_o %0d, expected %0d (count %0d)", o.free, size - count, count));
    if (o.lsu.head_idx !== rob_idx_t'(head))
      fail($sformatf("lsu_o.head_idx %0d, expected %0d", o.lsu.head_idx, head));
    if (o.lsu.head_valid && count == 0) fail("lsu_o.head_valid with an empty ROB");
    if (!o.lsu.head_valid && count != 0 && snap1_valid && snap2_valid &&
        (snap1.mip & snap1.mie) == 0 && (snap2.mip & snap2.mie) == 0)
      fail("lsu_o.head_valid low with a head and no interrupt pending");
    if (lsu_prev_valid && (o.lsu.head_valid !== lsu_prev.head_valid_next ||
        o.lsu.head_idx !== lsu_prev.head_idx_next))
      fail($sformatf(
           "lsu_o.head_valid/head_idx %b/%0d, previous head_*_next %b/%0d",
           o.lsu.head_valid,
           o.lsu.head_idx,
           lsu_prev.head_valid_next,
           lsu_prev.head_idx_next
           ));
    if (dc_clean_check && o.dc_clean !== exp_dc_clean)
      fail($sformatf("dc_clean_o %b, expected %b", o.dc_clean, exp_dc_clean));
    if (o.hw_err_ack !== 1'b0) fail("hw_err_ack_o without hw_err_i");
    if (o.safe_req.valid !== 1'b0) fail("safe_csr_req_o for an access outside 0x7C0-0x7FF");
    if (o.frm !== rm_e'(csr.frm)) fail($sformatf("frm_o %0d, expected %0d", o.frm, csr.frm));
    if (o.fp_en !== csr.fp_on())
      fail($sformatf("fp_enabled_o %b, expected %b", o.fp_en, csr.fp_on()));
    if (o.mmu.priv !== csr.priv || o.mmu.mprv !== csr.mprv || o.mmu.mpp !== priv_e'(csr.mpp) ||
        o.mmu.sum !== csr.sum || o.mmu.mxr !== csr.mxr || o.mmu.adue !== csr.menvcfg[61])
      fail($sformatf(
           "mmu_ctrl_o priv %0d mprv %b mpp %0d sum %b mxr %b, expected %0d %b %0d %b %b",
           o.mmu.priv,
           o.mmu.mprv,
           o.mmu.mpp,
           o.mmu.sum,
           o.mmu.mxr,
           csr.priv,
           csr.mprv,
           csr.mpp,
           csr.sum,
           csr.mxr
           ));
    if (o.mmu.sv39 !== (csr.satp[63:60] == 4'd8) || o.mmu.asid !== csr.satp[59:44] ||
        o.mmu.root_ppn !== csr.satp[43:0])
      fail($sformatf("mmu_ctrl_o satp fields, expected satp %h", csr.satp));
    for (int k = 0; k < 16; k++) begin
      if (o.mmu.pmp.cfg[k] !== csr.pmpcfg[k] || o.mmu.pmp.addr[k] !== csr.pmpaddr[k])
        fail($sformatf(
             "mmu_ctrl_o pmp region %0d cfg %h addr %h, expected %h %h",
             k,
             o.mmu.pmp.cfg[k],
             o.mmu.pmp.addr[k],
             csr.pmpcfg[k],
             csr.pmpaddr[k]
             ));
    end
    for (int k = 0; k < MaxWidth; k++) begin
      if (k < rw) check_trace(k, o.trace[k], exp_trace[k]);
    end
    if (o.lsu.head_valid && count != 0) ent[head].granted = 1;
    lsu_prev = o.lsu;
    lsu_prev_valid = 1;

    // ---- CSR access (answered in the same cycle) ---------------------------------------------
    csr_wr = 0;
    no_count_wr = 0;
    if (in.csr.valid && !flush_now) begin
      bit ill;
      xlen_t rd, kn;
      if (count == 0 || ent[head].kind != KCsr || ent[head].csr_issued)
        fail("bench error: csr_req without a CSR access at the head");
      csr_expect(in.csr, ill, rd, kn);
      if (verbose)
        $display(
            "tb: cycle %0d: csr addr %h op %0d write %b wdata %h: rsp %b %h, model %b %h",
            cyc + 0,
            in.csr.addr,
            in.csr.op,
            in.csr.write,
            in.csr.wdata,
            o.csr_rsp.illegal,
            o.csr_rsp.rdata,
            ill,
            rd
        );
      why = csr.illegal_reason(in.csr);
      csr.n_reads++;
      if (in.csr.addr[11:5] == 7'b1100_000) begin
        if (csr.priv == PrivS && !csr.mcounteren[in.csr.addr[4:0]]) n_cnt_s_trap++;
        if (csr.priv == PrivU && csr.mcounteren[in.csr.addr[4:0]] &&
            !csr.scounteren[in.csr.addr[4:0]])
          n_cnt_u_trap++;
        if (csr.priv != PrivM && !ill) n_cnt_low_ok++;
      end
      if (o.csr_rsp.illegal !== ill)
        fail($sformatf(
             "csr_rsp illegal %b for addr %h op %0d write %b priv %0d, expected %b (%s)",
             o.csr_rsp.illegal,
             in.csr.addr,
             in.csr.op,
             in.csr.write,
             csr.priv,
             ill,
             ill ? why : "legal"
             ));
      if (!ill && in.csr.read && ((o.csr_rsp.rdata ^ rd) & kn) != 0)
        fail($sformatf(
             "csr_rsp rdata %h for addr %h, expected %h (known bits %h)",
             o.csr_rsp.rdata,
             in.csr.addr,
             rd,
             kn
             ));
      if (!ill && in.csr.read && kn != '1) begin
        csr.n_unknown_reads++;
        // learn the unknown counter value once; the following reads are exact
        if (in.csr.addr == 12'hB00 || in.csr.addr == 12'hC00) begin
          csr.mcycle = o.csr_rsp.rdata;
          csr.mcycle_known = 1;
        end
        if (in.csr.addr >= 12'hB03 && in.csr.addr <= 12'hB0A) begin
          csr.hpmc[int'(in.csr.addr)-'hB03] = o.csr_rsp.rdata;
          csr.hpmc_known[int'(in.csr.addr)-'hB03] = 1;
        end
        if (in.csr.addr >= 12'hC03 && in.csr.addr <= 12'hC0A) begin
          csr.hpmc[int'(in.csr.addr)-'hC03] = o.csr_rsp.rdata;
          csr.hpmc_known[int'(in.csr.addr)-'hC03] = 1;
        end
      end
      ent[head].csr_issued  = 1;
      ent[head].csr_illegal = ill;
      ent[head].csr_rdata   = o.csr_rsp.rdata;
      if (ill) begin
        csr.n_illegal++;
        n_csr_illegal++;
      end
      // recorded at the end of the cycle: the head is still interruptible in this one
      csr_wr = !ill && in.csr.write;
    end

    // ---- head event ---------------------------------------------------------------------------
    if (snap1_valid) choice = cm_tb_csr::choose(snap1);
    else choice.valid = 0;
    hidx = head;
    if (flush_now || count == 0) begin
      ev = EvNone;
    end else begin
      ent_t h = ent[hidx];
      bit   wfi_legal = !(csr.priv == PrivU || (csr.priv != PrivM && csr.tw));
      if (h.kind == KWfi && wfi_legal && ((csr.mip_val() & csr.mie) != 0)) ev = EvWfi;
      else if (choice.valid && interruptible(hidx, o.lsu.head_valid)) ev = EvIrq;
      else if (!h.done) ev = EvWait;
      else if (h.kind == KDecExc || h.exc) ev = EvExc;
      else if (h.refetch) ev = EvRefetch;
      else begin
        unique case (h.kind)
          KEcall, KEbreak: ev = EvExc;
          KMret: ev = (csr.priv == PrivM) ? EvMret : EvExc;
          KSret: ev = (csr.priv == PrivU || (csr.priv == PrivS && csr.tsr)) ? EvExc : EvSret;
          KWfi: ev = wfi_legal ? EvWait : EvExc;
          KFenceI: ev = (exp_dc_clean && in.sq_drained) ? EvFenceI : EvWait;
          KSfence: begin
            if (csr.priv == PrivU || (csr.priv == PrivS && csr.tvm)) ev = EvExc;
            else ev = in.sq_drained ? EvSfence : EvWait;
          end
          KCsr: ev = EvCsr;
          default: ev = EvRetire;
        endcase
      end
      if (h.kind == KStore && !h.done && h.granted && choice.valid) n_irq_store_held++;
    end

    if (csr_wr) begin
      ent[head].csr_wrote = 1;
      ent[head].csr_flush = cm_tb_csr::write_flushes(in.csr.addr);
    end

    // retire group
    n_ld = 0;
    st   = 0;
    if (ev == EvRetire) begin
      for (int k = 0; k < rw && k < count; k++) begin
        int unsigned i = add(hidx, k);
        if (!ent[i].done || ent[i].exc || ent[i].refetch || !plain(ent[i].kind)) break;
        if (ent[i].kind == KStore) begin
          if (st) begin
            n_store_stops++;
            break;
          end
          st = 1;
        end
        if (ent[i].kind == KLoad) n_ld++;
        ret_uid[n_ret] = ent[i].uid;
        n_ret++;
      end
      if (n_ret == rw) n_width_groups++;
    end else if (ev inside {EvWfi, EvMret, EvSret, EvFenceI, EvSfence, EvCsr}) begin
      ret_uid[0] = ent[hidx].uid;
      n_ret = 1;
    end

    // wfi_o: a completed WFI waits at the head (doc/units/safety.rst, the watchdog's pause)
    if (o.wfi !== (ev == EvWait && ent[hidx].kind == KWfi))
      fail($sformatf("wfi_o %b, expected %b", o.wfi, ev == EvWait && ent[hidx].kind == KWfi));

    // ---- retire outputs (combinational) -------------------------------------------------------
    for (int k = 0; k < rw; k++) begin
      if (k < n_ret) begin
        uop_t u = ent[add(hidx, k)].uop;
        if (o.retire[k].valid !== 1'b1 || o.retire[k].rd_type !== u.rd_type ||
            o.retire[k].rd !== u.rd || o.retire[k].pdst !== u.pdst ||
            o.retire[k].stale_pdst !== u.stale_pdst)
          fail($sformatf(
               "retire_o[%0d] valid %b rd_type %0d rd %0d pdst %0d stale %0d, expected %s",
               k,
               o.retire[k].valid,
               o.retire[k].rd_type,
               o.retire[k].rd,
               o.retire[k].pdst,
               o.retire[k].stale_pdst,
               describe(
                   add(hidx, k)
               )
               ));
      end else if (o.retire[k].valid !== 1'b0) begin
        fail($sformatf(
             "retire_o[%0d] valid, expected %0d retirements (event %s, head %s)",
             k,
             n_ret,
             ev.name(),
             count != 0 ? describe(
                 hidx
             ) : "empty"
             ));
      end
    end
    if (o.lsu.ld_count !== 3'(n_ld) || o.lsu.st_valid !== st)
      fail($sformatf(
           "lsu_o ld_count %0d st_valid %b, expected %0d %b",
           o.lsu.ld_count,
           o.lsu.st_valid,
           n_ld,
           st
           ));
    // sfence_o: from registers in the cycle after the SFENCE.VMA retires, with the flush;
    // rs1_nz and rs2_nz from the register fields of the instruction (doc/units/mmu.rst,
    // "Control and SFENCE.VMA")
    if (o.sfence.valid !== exp_sfence)
      fail($sformatf("sfence_o.valid %b, expected %b", o.sfence.valid, exp_sfence));
    if (exp_sfence && (o.sfence.rs1_nz !== sfence_rs1_nz || o.sfence.rs2_nz !== sfence_rs2_nz))
      fail($sformatf(
           "sfence_o rs1_nz/rs2_nz %b/%b, expected %b/%b",
           o.sfence.rs1_nz,
           o.sfence.rs2_nz,
           sfence_rs1_nz,
           sfence_rs2_nz
           ));

    // ---- end of the cycle: counters, CSR write, head event ------------------------------------
    n_counted = 0;
    for (int k = 0; k < n_ret; k++) begin
      int unsigned i = add(hidx, k);
      if (!(ent[i].kind == KCsr && ent[i].csr_no_count)) n_counted++;
    end
    wr_old = csr_wr ? csr.rmw_old(in.csr) : '0;
    csr.tick(n_counted, ev_q);
    if (csr_wr) begin
      no_count_wr = csr.write(in.csr, wr_old);
      if (no_count_wr) ent[head].csr_no_count = 1;
    end
    if (in.bus_err) csr.mip_sw[16] = 1'b1;

    // FP flags and FS of the retiring entries
    for (int k = 0; k < n_ret; k++) begin
      int unsigned i = add(hidx, k);
      csr.fflags |= ent[i].fflags;
      if (ent[i].uop.rd_type == RegFp || ent[i].fflags != 0) csr.fs = 2'b11;
    end
    for (int k = 0; k < n_ret; k++) tr_next[k] = trace_of(add(hidx, k));
    n_retired += n_ret;

    // FENCE.I clean request: high from the cycle after the FENCE.I is ready at the head
    dc_next = !flush_now && count != 0 && ent[hidx].kind == KFenceI && ent[hidx].done &&
              !ent[hidx].exc && !ent[hidx].refetch;

    unique case (ev)
      EvIrq, EvExc: begin
        trace_t t = '0;
        bit intr = (ev == EvIrq);
        if (intr) begin
          cause = choice.cause;
          tval  = 0;
          n_irqs++;
          n_irq_cause[cause]++;
        end else if (ent[hidx].kind == KEcall) begin
          cause = (csr.priv == PrivU) ? 8 : (csr.priv == PrivS) ? 9 : 11;
          tval  = 0;
        end else if (ent[hidx].kind == KEbreak) begin
          cause = 3;
          tval  = ent[hidx].uop.pc;
        end else if (ent[hidx].kind inside {KMret, KSret, KWfi, KSfence}) begin
          cause = 2;
          tval  = xlen_t'(ent[hidx].uop.insn);
        end else begin
          head_exception(hidx, cause, tval);
        end
        if (!intr) begin
          n_excs++;
          n_exc_cause[cause]++;
          if (ent[hidx].exc) begin
            // a younger excepting entry, or one registered, lost to the head
            for (int k = 1; k < count; k++) begin
              if (ent[add(hidx, k)].exc) begin
                n_exc_older_wins++;
                break;
              end
            end
            if (pend.size() != 0) n_exc_older_wins++;
          end
        end
        trap_uid = ent[hidx].uid;
        t.valid = 1;
        t.pc = ent[hidx].uop.pc;
        t.insn = ent[hidx].uop.insn;
        t.priv = csr.priv;
        t.trap = 1;
        t.intr = intr;
        t.cause = 6'(cause);
        t.tval = tval;
        tr_next[0] = t;
        if (intr && choice.to_s != (csr.priv != PrivM && csr.mideleg[cause]))
          fail("model error: interrupt target");
        target_next = csr.trap(intr, cause, ent[hidx].uop.pc, tval, to_s);
        if (to_s) n_to_s++;
        n_traps++;
        flush_next = 1;
      end
      EvRefetch: begin
        target_next = ent[hidx].uop.pc;
        flush_next  = 1;
        n_refetch++;
      end
      EvMret: begin
        target_next = csr.mret();
        flush_next  = 1;
        n_mret++;
      end
      EvSret: begin
        target_next = csr.sret();
        flush_next  = 1;
        n_sret++;
      end
      EvFenceI: begin
        target_next = next_pc(ent[hidx].uop);
        flush_next = 1;
        ic_next = 1;
        n_fencei++;
      end
      EvSfence: begin
        target_next = next_pc(ent[hidx].uop);
        flush_next  = 1;
        n_sfence++;
      end
      EvCsr: begin
        if (ent[hidx].csr_flush) begin
          target_next = next_pc(ent[hidx].uop);
          flush_next  = 1;
          n_csr_flush++;
        end else n_csr_noflush++;
      end
      EvWfi:   n_wfi++;
      default: ;
    endcase
    if (flush_next) n_flushes++;
    // "until the cycle after the head changes": whether that cycle is included is not fixed,
    // so the cycle after a ready FENCE.I leaves the head is not checked
    dc_clean_check = !(dc_next && (n_ret != 0 || flush_next));
    if (verbose)
      $display(
          "%s",
          $sformatf(
              {
                "tb: cycle %0d: %s head %0d count %0d %s priv %0d irq %b/%0d ret %0d flush_o %b ",
                "dc %b sq %b perm %b"
              },
              cyc,
              ev.name(),
              hidx,
              count,
              count != 0 ? ent[hidx].kind.name() : "-",
              int'(csr.priv),
              choice.valid,
              choice.cause,
              n_ret,
              o.flush,
              o.dc_clean,
              in.sq_drained,
              o.lsu.head_valid
          )
      );
    if (verbose)
      $display(
          "tb: cycle %0d:   lines %b mip %h mie %h mideleg %h mstatus %h snap1 mip %h mie %h",
          cyc,
          in.lines,
          snap_now.mip,
          snap_now.mie,
          snap_now.mideleg,
          csr.mstatus_val(),
          snap1.mip,
          snap1.mie
      );
    reset_rob = flush_next;

    // ---- ROB updates --------------------------------------------------------------------------
    // retire
    for (int k = 0; k < n_ret; k++) ent[add(hidx, k)].valid = 0;
    if (n_ret != 0 && head + n_ret >= size) n_wraps++;
    head = add(head, n_ret);
    count -= n_ret;
    mispredict = 0;
    n_dis = 0;
    if (reset_rob || flush_now) begin
      for (int i = 0; i < MaxRobEntries; i++) ent[i].valid = 0;
      head  = 0;
      tail  = 0;
      count = 0;
      if (pend.size() != 0) n_pend_dropped += pend.size();
      pend.delete();
    end else begin
      pend_t nxt[$];
      // exception completions of the previous cycle
      foreach (pend[p]) begin
        int unsigned i = pend[p].idx;
        if (ent[i].valid && ent[i].uid == pend[p].uid) begin
          ent[i].done = 1;
          ent[i].exc = 1;
          ent[i].cause = pend[p].cause;
          ent[i].tval = pend[p].tval;
          ent[i].fflags = pend[p].fflags;
          ent[i].wdata = pend[p].wdata;
          ent[i].mem_addr = pend[p].mem_addr;
          ent[i].mem_wdata = pend[p].mem_wdata;
        end else n_pend_dropped++;
      end
      pend.delete();
      // completions of this cycle
      for (int k = 0; k < n_alus; k++) complete(in.int_cpl[k], nxt);
      for (int k = 0; k < n_agus; k++) complete(in.mem_cpl[k], nxt);
      for (int k = 0; k < 2; k++) begin
        if (in.fpu[k].valid) begin
          complete_t c = '0;
          c.valid = 1;
          c.rob_idx = in.fpu[k].rob_idx;
          c.exc_valid = in.fpu[k].illegal;
          c.exc_cause = ExcIllegalInsn;
          c.fflags = in.fpu[k].fflags;
          c.wdata = in.fpu[k].data;
          complete(c, nxt);
        end
      end
      pend = nxt;
      // mispredict: the tail moves behind the branch
      if (in.br.valid && in.br.mispredict) begin
        int unsigned b = int'(in.br.rob_idx);
        if (!in_rob(b)) fail("bench error: mispredict of an entry not in the ROB");
        mispredict = 1;
        n_mispredicts++;
        for (int k = age(b) + 1; k < count; k++) ent[add(head, k)].valid = 0;
        count = age(b) + 1;
        tail  = add(b, 1);
      end
      // dispatch (ignored in the cycle of a mispredict)
      if (!mispredict) begin
        for (int k = 0; k < MaxWidth; k++) begin
          if (in.dis_valid[k]) begin
            ent_t e;
            uop_t u = in.dis[k];
            if (count == size) fail("bench error: dispatch into a full ROB");
            if (int'(u.rob_idx) != add(tail, 0)) fail("bench error: rob_idx is not the tail");
            e = blank;
            e.valid = 1;
            e.uid = uid_next++;
            e.kind = kind_of(u);
            e.uop = u;
            e.dis_cycle = cyc;
            e.done = (u.iq == IqNone) || u.exc_valid;
            ent[tail] = e;
            tail = add(tail, 1);
            count++;
            n_dis++;
          end
        end
      end
    end
    if (count == size) n_full_cycles++;
    n_dis_last = n_dis;

    // ---- expectations of the next cycle -------------------------------------------------------
    exp_flush = flush_next;
    exp_target = target_next;
    exp_ic = ic_next;
    exp_sfence = (ev == EvSfence);
    if (ev == EvSfence) begin
      sfence_rs1_nz = ent[hidx].uop.insn[19:15] != 5'd0;
      sfence_rs2_nz = ent[hidx].uop.insn[24:20] != 5'd0;
    end
    exp_dc_clean = dc_next;
    for (int k = 0; k < MaxWidth; k++) exp_trace[k] = tr_next[k];
    flush_now = flush_next;
    snap2 = snap1;
    snap2_valid = snap1_valid;
    snap1 = snap_now;
    snap1_valid = 1;
    ev_q = {o.flush, in.hpm};
    csr.lines_q = in.lines;
    choice_next = cm_tb_csr::choose(snap1);
  endfunction

  // One completion port: done in the next cycle, or registered first when it excepts.
  function void complete(complete_t c, ref pend_t nxt[$]);
    int unsigned i;
    if (!c.valid) return;
    i = int'(c.rob_idx);
    if (!in_rob(i) || ent[i].done)
      fail($sformatf("bench error: completion of entry %0d (in ROB %b)", i, in_rob(i)));
    if (c.exc_valid) begin
      pend_t p;
      p.idx = i;
      p.uid = ent[i].uid;
      p.cause = c.exc_cause;
      p.tval = c.tval;
      p.fflags = c.fflags;
      p.wdata = c.wdata;
      p.mem_addr = c.mem_addr;
      p.mem_wdata = c.mem_wdata;
      nxt.push_back(p);
    end else begin
      ent[i].done = 1;
      ent[i].refetch = c.refetch;
      ent[i].fflags = c.fflags;
      ent[i].wdata = c.wdata;
      ent[i].mem_addr = c.mem_addr;
      ent[i].mem_wdata = c.mem_wdata;
    end
  endfunction

  static function kind_e kind_of(uop_t u);
    if (u.exc_valid) return KDecExc;
    unique case (u.sys_op)
      SysEcall: return KEcall;
      SysEbreak: return KEbreak;
      SysMret: return KMret;
      SysSret: return KSret;
      SysWfi: return KWfi;
      SysFenceI: return KFenceI;
      SysSfence: return KSfence;
      default: ;
    endcase
    unique case (u.fu)
      FuBranch: return KBranch;
      FuLoad: return KLoad;
      FuStore: return KStore;
      FuFpu: return KFp;
      FuCsr: return KCsr;
      default: return KAlu;
    endcase
  endfunction

  function string describe(int unsigned i);
    return $sformatf(
        "entry %0d %s pc %h done %b exc %b rd_type %0d rd %0d pdst %0d stale %0d",
        i,
        ent[i].kind.name(),
        ent[i].uop.pc,
        ent[i].done,
        ent[i].exc,
        ent[i].uop.rd_type,
        ent[i].uop.rd,
        ent[i].uop.pdst,
        ent[i].uop.stale_pdst
    );
  endfunction

  function void check_trace(int k, trace_t got, trace_t exp);
    bit bad;
    bad = got.valid !== exp.valid;
    if (exp.valid) begin
      bad |= got.pc !== exp.pc || got.insn !== exp.insn || got.priv !== exp.priv ||
             got.trap !== exp.trap;
      if (exp.trap)
        bad |= got.intr !== exp.intr || got.cause !== exp.cause || got.tval !== exp.tval;
      else begin
        bad |= got.rd_valid !== exp.rd_valid || got.mem_valid !== exp.mem_valid;
        if (exp.rd_valid)
          bad |= got.rd_fp !== exp.rd_fp || got.rd !== exp.rd || got.rd_wdata !== exp.rd_wdata;
        if (exp.mem_valid)
          bad |= got.mem_we !== exp.mem_we || got.mem_addr !== exp.mem_addr ||
                                  got.mem_size !== exp.mem_size;
        if (exp.mem_we) bad |= got.mem_wdata !== exp.mem_wdata;
      end
    end
    if (bad)
      fail($sformatf(
           {
             "trace_o[%0d] valid %b pc %h insn %h priv %0d trap %b intr %b cause %0d ",
             "tval %h rd %b/%0d %h mem %b/%b %h; expected valid %b pc %h insn %h priv ",
             "%0d trap %b intr %b cause %0d tval %h rd %b/%0d %h mem %b/%b %h"
           },
           k,
           got.valid,
           got.pc,
           got.insn,
           int'(got.priv),
           got.trap,
           got.intr,
           got.cause,
           got.tval,
           got.rd_valid,
           got.rd,
           got.rd_wdata,
           got.mem_valid,
           got.mem_we,
           got.mem_addr,
           exp.valid,
           exp.pc,
           exp.insn,
           int'(exp.priv),
           exp.trap,
           exp.intr,
           exp.cause,
           exp.tval,
           exp.rd_valid,
           exp.rd,
           exp.rd_wdata,
           exp.mem_valid,
           exp.mem_we,
           exp.mem_addr
           ));
  endfunction
endclass
