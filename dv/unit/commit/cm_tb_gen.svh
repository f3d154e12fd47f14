// cm_tb_gen: stimulus of the commit unit test. Plays rename (dispatch against rob_free_o, ROB
// index = tail + slot), the execution units (completions on the ports of the configuration,
// branch resolution and CSR accesses on ALU 0, a CSR access only after the head permission was
// seen for it), the LSU (sq_drained_i), the interrupt lines, the bus-error pulse, the time input
// and the performance events.
//
// Modes: throughput (independent single-cycle operations, as many per group as there are ALU
// and address-pipe completion ports), init (one CSR access at a time: reads of the reset values,
// then writes of the registers that have none), random traffic, drain (no dispatch). Random
// traffic has completion stalls (the ROB fills), sq_drained_i low phases and interrupt line
// bursts. Completion latencies, exceptions, refetches, mispredicts and CSR accesses come from
// the knobs.
class cm_tb_gen;
  typedef enum int {
    ModeTput,
    ModeInit,
    ModeRandom,
    ModeDrain
  } mode_e;

  int unsigned dw;  // dispatch width
  int unsigned n_alus;
  int unsigned n_agus;
  int unsigned n_pregs;
  elm_tb_rng rng;
  cm_tb_ref rf;
  mode_e mode;
  longint unsigned cyc;
  xlen_t next_pc;
  // knobs
  int unsigned cpl_pct;  // an eligible entry completes in a cycle
  int unsigned exc_pct;  // a load or store completes with an exception
  int unsigned mis_pct;  // a branch mispredicts
  int unsigned refetch_pm;  // a load completes with refetch (per mille)
  int unsigned csr_w;  // weight of CSR accesses
  int unsigned sys_w;  // weight of each commit-performed operation
  int unsigned irq_pm;  // a line rises in a cycle (per mille)
  int unsigned stall_pm;  // a completion stall starts (per mille)
  int unsigned junk_pct;  // dispatch slots driven in a cycle that ignores them
  int unsigned race_wait;  // cycles an illegal CSR write waited (irq_race = 2)
  // 0: no illegal CSR write in a cycle after which an interrupt can be taken (elm_commit's
  // a_irq_fresh counts it as a CSR state change); 1: random; 2: directed, an illegal CSR write
  // waits for that cycle, with every line raised
  bit [1:0] irq_race;
  // state
  logic [NumLines-1:0] lines;
  int unsigned stall_left;
  int unsigned sq_left;
  bit sq_drained;
  xlen_t time_v;
  csr_req_t init_list[$];
  int unsigned init_pos;
  int unsigned init_uid;
  bit init_busy;
  int unsigned wfi_wait;
  int unsigned tput_left;
  // statistics
  int unsigned n_dispatched, n_junk, n_csr_issued;

  function new(elm_cfg_t cfg, cm_tb_ref r, longint unsigned seed);
    dw = cfg.decode_width;
    n_alus = cfg.num_alus;
    n_agus = cfg.num_agus;
    n_pregs = cfg.int_pregs;
    rf = r;
    rng = new(seed);
    cpl_pct = 40;
    exc_pct = 4;
    mis_pct = 12;
    refetch_pm = 15;
    csr_w = 12;
    sys_w = 2;
    irq_pm = 10;
    stall_pm = 1;
    junk_pct = 30;
    irq_race = 1;
    race_wait = 0;
    time_v = 64'h1000 + 64'(rng.range(0, 1 << 20));
    zero(zero_in);
    n_dispatched = 0;
    n_junk = 0;
    n_csr_issued = 0;
    pending_n = 0;
    cyc = 0;
    reset();
  endfunction

  function void reset();
    mode = ModeTput;
    tput_left = 400;
    lines = '0;
    stall_left = 0;
    sq_left = 0;
    sq_drained = 1;
    init_pos = 0;
    init_busy = 0;
    wfi_wait = 0;
    next_pc = 64'h8000_0000 + 64'(rng.range(0, 1 << 16)) * 4;
    build_init_list();
  endfunction

  // Every field zero: class members start random under +verilator+rand+reset+2.
  static function void zero(ref cyc_in_t in);
    in.dis_valid = '0;
    in.dis = '0;
    in.int_cpl = '0;
    in.mem_cpl = '0;
    in.fpu = '0;
    in.br = '0;
    in.csr = '0;
    in.lines = '0;
    in.bus_err = '0;
    in.time_v = '0;
    in.sq_drained = '0;
    in.hpm = '0;
  endfunction

  function logic [63:0] rnd64();
    return rng.next();
  endfunction

  // ---- the init sequence: reset values, then the registers without one ----------------------
  function void add_access(logic [11:0] a, csr_op_e op, xlen_t wdata, bit write);
    csr_req_t r = '0;
    r.valid = 1;
    r.op = op;
    r.addr = a;
    r.wdata = wdata;
    r.read = 1;
    r.write = write;
    init_list.push_back(r);
  endfunction

  function void build_init_list();
    logic [11:0] rd_list[] = '{
        12'h300,
        12'h301,
        12'h302,
        12'h303,
        12'h304,
        12'h305,
        12'h306,
        12'h320,
        12'h344,
        12'h180,
        12'h105,
        12'h106,
        12'h104,
        12'h144,
        12'h100,
        12'h001,
        12'h323,
        12'hB03,
        12'hB02,
        12'h3A0,
        12'h3A2,
        12'h3B0,
        12'hF11,
        12'hF12,
        12'hF13,
        12'hF14,
        12'hF15,
        12'hB0B,
        12'h32B,
        12'hC03
    };
    logic [11:0] wr_list[] = '{
        12'h341,
        12'h141,
        12'h340,
        12'h140,
        12'h342,
        12'h142,
        12'h343,
        12'h143,
        12'h305,
        12'h105
    };
    init_list.delete();
    foreach (rd_list[k]) add_access(rd_list[k], CsrRs, '0, 0);
    add_access(12'h300, CsrRw, mstatus_value(), 1);
    foreach (wr_list[k]) add_access(wr_list[k], CsrRw, rnd64(), 1);
    add_access(12'h304, CsrRw, 64'h1_0AAA, 1);
    add_access(12'h302, CsrRw, rnd64() | (rng.chance(50) ? 64'hB3FE : 64'h0), 1);
    add_access(12'h303, CsrRw, rnd64(), 1);
    add_access(12'h306, CsrRw, rnd64(), 1);
    add_access(12'h106, CsrRw, rnd64(), 1);
  endfunction

  function xlen_t mstatus_value();
    xlen_t v = rnd64();
    // bias towards S and U returns and FP on
    v[12:11] = 2'(rng.range(0, 3));
    if (rng.chance(60)) v[14:13] = 2'(rng.range(1, 3));
    if (rng.chance(60)) {v[22], v[21], v[20]} = 3'b000;
    if (rng.chance(70)) {v[3], v[1]} = 2'b11;
    return v;
  endfunction

  // ---- CSR access of a random CSR instruction ---------------------------------------------------
  function logic [11:0] pick_addr();
    int unsigned r = rng.range(0, 99);
    logic [11:0] rw_list[] = '{
        12'h300,
        12'h300,
        12'h300,
        12'h100,
        12'h100,
        12'h304,
        12'h304,
        12'h104,
        12'h344,
        12'h344,
        12'h144,
        12'h303,
        12'h303,
        12'h302,
        12'h302,
        12'h305,
        12'h105,
        12'h341,
        12'h341,
        12'h141,
        12'h141,
        12'h340,
        12'h140,
        12'h342,
        12'h142,
        12'h343,
        12'h143,
        12'h180,
        12'h306,
        12'h306,
        12'h106,
        12'h106,
        12'h320,
        12'h001,
        12'h002,
        12'h003,
        12'h30A,
        12'h30A,
        12'hC00,
        12'hC01,
        12'hC02,
        12'hC00,
        12'hC01,
        12'hC02,
        12'hB00,
        12'hB02,
        12'h3A0,
        12'h3A2,
        12'h301,
        12'hF14,
        12'hF11
    };
    logic [11:0] odd_list[] = '{
        12'h3A1,
        12'h3A3,
        12'h10A,
        12'h747,
        12'h7A0,
        12'h5A8,
        12'hFFF,
        12'h200,
        12'h000,
        12'h7B0,
        12'hDFF,
        12'h9C0
    };
    // below M, often a counter: the enables of mcounteren and scounteren decide
    if (rf.csr.priv != PrivM && rng.chance(35)) return 12'hC00 + 12'(rng.range(0, 4));
    if (r < 70) return rw_list[rng.range(0, rw_list.size()-1)];
    if (r < 76) return 12'hC03 + 12'(rng.range(0, 28));
    if (r < 82) return 12'hB03 + 12'(rng.range(0, 28));
    if (r < 88) return 12'h323 + 12'(rng.range(0, 28));
    if (r < 94) return 12'h3B0 + 12'(rng.range(0, 15));
    return odd_list[rng.range(0, odd_list.size()-1)];
  endfunction

  function csr_req_t random_access();
    csr_req_t r = '0;
    int unsigned w = rng.range(0, 99);
    r.valid = 1;
    r.addr = pick_addr();
    r.op = csr_op_e'(rng.range(1, 3));
    if (w < 40) r.wdata = rnd64();
    else if (w < 70) r.wdata = (64'd1 << rng.range(0, 63)) | (64'd1 << rng.range(0, 63));
    else r.wdata = 64'(rng.range(0, 255));
    if (r.addr == 12'h300 && r.op == CsrRw) r.wdata = mstatus_value();
    if (r.addr >= 12'h323 && r.addr <= 12'h33F) r.wdata = 64'(rng.range(0, 15));
    if ((r.addr == 12'h304 || r.addr == 12'h104) && rng.chance(50)) r.wdata = 64'h1_0AAA;
    if (r.addr == 12'h302 && rng.chance(50)) r.wdata = 64'hB3FE;
    if ((r.addr == 12'h306 || r.addr == 12'h106) && r.op != CsrRc && rng.chance(50))
      r.wdata = rng.chance(50) ? 64'hFFFF_FFFF : {32'd0, 32'(rnd64())};
    if (r.addr == 12'h303 && rng.chance(50)) r.wdata = 64'h222;
    if (r.addr == 12'h3A0 || r.addr == 12'h3A2) begin
      // rarely lock a region
      for (int k = 0; k < 8; k++) if (!rng.chance(3)) r.wdata[8*k+7] = 1'b0;
    end
    if (r.addr == 12'h344 || r.addr == 12'h144) begin
      // bit 16 is only ever cleared by software
      if (r.op == CsrRw) r.wdata[16] = rng.chance(50) ? 1'b0 : rf.csr.mip_sw[16];
      if (r.op == CsrRs) r.wdata[16] = 1'b0;
    end
    r.write = (r.op == CsrRw) || rng.chance(75);
    if (!r.write) r.wdata = '0;
    r.read = (r.op != CsrRw) || rng.chance(80);
    return r;
  endfunction

  // ---- micro-op of a kind --------------------------------------------------------------------
  function uop_t build(kind_e k, int unsigned idx, ref ent_t plan);
    uop_t u = '0;
    logic [31:0] r32 = 32'(rnd64());
    logic [127:0] r128 = {rnd64(), rnd64()};
    int unsigned lat;
    bit rvc = rng.chance(20) && !(k inside {KCsr, KMret, KSret, KWfi, KFenceI, KSfence, KEcall});
    u.pc = next_pc;
    u.is_rvc = rvc;
    u.insn = rvc ? {16'h0, r32[15:2], 2'(rng.range(0, 2))} : {r32[31:2], 2'b11};
    u.rob_idx = rob_idx_t'(idx);
    u.bp_meta = r128[$bits(bp_meta_t)-1:0];
    u.br_mask = br_mask_t'(rnd64());
    u.br_tag = br_tag_t'(rnd64());
    u.lq_idx = lq_idx_t'(rnd64());
    u.sq_idx = sq_idx_t'(rnd64());
    u.pdst = preg_t'(rng.range(1, n_pregs - 1));
    u.stale_pdst = preg_t'(rng.range(1, n_pregs - 1));
    u.rd = areg_t'(rng.range(1, 31));
    u.rd_type = rng.chance(85) ? RegInt : RegNone;
    u.sys_op = SysNone;
    u.mem_size = mem_size_e'(rng.range(0, 3));
    plan = rf.blank;
    lat = rng.chance(80) ? rng.range(0, 4) : rng.range(5, 40);
    plan.cpl_at = cyc + 1 + longint'(lat);
    unique case (k)
      KAlu: begin
        u.iq = IqInt;
        u.fu = FuAlu;
      end
      KBranch: begin
        u.iq = IqInt;
        u.fu = FuBranch;
        u.cf_kind = CfCond;
        u.rd_type = rng.chance(30) ? RegInt : RegNone;
        plan.plan_mispredict = rng.chance(mis_pct);
        plan.plan_target = {rnd64()} & 64'h0000_00FF_FFFF_FFFE;
      end
      KLoad: begin
        u.iq = IqMem;
        u.fu = FuLoad;
        if (rf.csr.fp_on() && rng.chance(20)) u.rd_type = RegFp;
        plan.plan_exc = rng.chance(exc_pct);
        plan.plan_cause = pick(ExcLoadAccessFault, ExcLoadPageFault, ExcLoadMisaligned);
        plan.plan_refetch = !plan.plan_exc && (rng.range(0, 999) < refetch_pm);
      end
      KStore: begin
        u.iq = IqMem;
        u.fu = FuStore;
        u.rd_type = RegNone;
        plan.plan_exc = rng.chance(exc_pct);
        plan.plan_cause = pick(ExcStoreAccessFault, ExcStorePageFault, ExcStoreMisaligned);
      end
      KFp: begin
        u.iq = IqFp;
        u.fu = FuFpu;
        u.rd_type = rng.chance(70) ? RegFp : RegInt;
        plan.plan_exc = rng.chance(2);
        plan.plan_cause = ExcIllegalInsn;
      end
      KCsr: begin
        u.iq = IqInt;
        u.fu = FuCsr;
        u.at_head = 1;
        if (mode == ModeInit) plan.csr = init_list[init_pos];
        else plan.csr = random_access();
        u.rd_type = plan.csr.read ? RegInt : RegNone;
        u.insn = {plan.csr.addr, 5'(rnd64()), 1'b0, 2'(plan.csr.op), 5'(u.rd), 7'h73};
        u.csr_op = plan.csr.op;
        u.imm = 32'(plan.csr.addr);
      end
      KDecExc: begin
        u.iq = IqNone;
        u.fu = FuNone;
        u.rd_type = RegNone;
        u.exc_valid = 1;
        u.exc_cause = pick(ExcIllegalInsn, ExcInsnAccessFault, ExcInsnPageFault);
        u.exc_hi = (u.exc_cause != ExcIllegalInsn) && rng.chance(40);
      end
      default: begin
        u.iq = IqNone;
        u.fu = FuNone;
        u.rd_type = RegNone;
        unique case (k)
          KEcall: begin
            u.sys_op = SysEcall;
            u.insn   = 32'h0000_0073;
          end
          KEbreak: begin
            u.sys_op = SysEbreak;
            u.insn   = rvc ? 32'h0000_9002 : 32'h0010_0073;
          end
          KMret: begin
            u.sys_op = SysMret;
            u.insn   = 32'h3020_0073;
          end
          KSret: begin
            u.sys_op = SysSret;
            u.insn   = 32'h1020_0073;
          end
          KWfi: begin
            u.sys_op = SysWfi;
            u.insn   = 32'h1050_0073;
          end
          KFenceI: begin
            u.sys_op = SysFenceI;
            u.insn   = 32'h0000_100F;
          end
          default: begin
            u.sys_op = SysSfence;
            u.at_head = rng.chance(50);
            u.insn = {7'h09, 5'(rnd64()), 5'(rnd64()), 3'b000, 5'b00000, 7'h73};
            if (rng.chance(50)) u.insn[24:15] = '0;
            u.rs1_type = RegInt;
            u.rs2_type = RegInt;
          end
        endcase
      end
    endcase
    if (u.rd_type == RegNone) u.rd = '0;
    // instruction bits of the kind (the trace decodes some of them, e.g. SC)
    if (!rvc) begin
      unique case (k)
        KAlu: u.insn[6:0] = 7'h13;
        KBranch: u.insn[6:0] = 7'h63;
        KLoad: u.insn[6:0] = 7'h03;
        KStore: u.insn[6:0] = 7'h23;
        KFp: u.insn[6:0] = 7'h53;
        KDecExc: u.insn[6:0] = 7'h7F;
        default: ;
      endcase
    end
    next_pc = next_pc + (rvc ? 64'd2 : 64'd4);
    return u;
  endfunction

  function exc_cause_e pick(exc_cause_e a, exc_cause_e b, exc_cause_e c);
    int unsigned r = rng.range(0, 2);
    return (r == 0) ? a : (r == 1) ? b : c;
  endfunction

  function kind_e random_kind();
    int unsigned fp_w = rf.csr.fp_on() ? 8 : 0;
    int unsigned wfi_w = ((rf.csr.mie & 17'h00AAA) != 0) ? sys_w : 0;
    int unsigned w[KNumKinds];
    int unsigned total = 0;
    int unsigned r;
    w[KAlu] = 30;
    w[KBranch] = 12;
    w[KLoad] = 16;
    w[KStore] = 12;
    w[KFp] = fp_w;
    w[KCsr] = csr_w;
    w[KEcall] = sys_w;
    w[KEbreak] = sys_w;
    // in M with interrupts off a handler returns soon
    w[KMret] = (rf.csr.priv == PrivM && !rf.csr.mie_b) ? 5 * sys_w : 2 * sys_w;
    w[KSret] = sys_w;
    w[KWfi] = wfi_w;
    w[KFenceI] = sys_w;
    w[KSfence] = sys_w;
    w[KDecExc] = sys_w;
    foreach (w[k]) total += w[k];
    r = rng.range(0, total - 1);
    foreach (w[k]) begin
      if (r < w[k]) return kind_e'(k);
      r -= w[k];
    end
    return KAlu;
  endfunction

  // ---- one cycle of inputs ------------------------------------------------------------------
  function void make(ref cyc_in_t in);
    int unsigned br_idx;
    bit br_mis;
    bit int0_used;
    int unsigned n_int, n_mem, n_fpu;
    int unsigned start;
    zero(in);
    cyc++;
    time_v += 64'(rng.range(0, 2));
    in.time_v = time_v;
    in.hpm = NumHpmExtEvents'(rnd64() & rnd64());

    // ---- LSU drain level ----
    if (sq_left != 0) sq_left--;
    else if (mode == ModeRandom && rng.range(0, 999) < 20) begin
      sq_left = rng.range(1, 30);
    end
    sq_drained = (sq_left == 0);
    in.sq_drained = sq_drained;

    // ---- interrupt lines ----
    update_lines();
    in.lines   = lines;
    in.bus_err = (mode == ModeRandom) && (rng.range(0, 999) < 3);

    if (rf.flush_now) begin
      // the flush cycle: the units drop everything; dispatch slots are driven but ignored
      if (rng.chance(junk_pct)) junk_dispatch(in);
      return;
    end

    // ---- completion stall phases ----
    if (stall_left != 0) stall_left--;
    else if (mode == ModeRandom && rng.range(0, 999) < stall_pm) stall_left = rng.range(20, 120);

    // ---- branch resolution (ALU 0) ----
    br_idx = 0;
    br_mis = 0;
    int0_used = 0;
    if (stall_left == 0) begin
      for (int a = 0; a < rf.count; a++) begin
        int unsigned i = rf.add(rf.head, a);
        if (rf.ent[i].kind == KBranch && !rf.ent[i].done && !rf.ent[i].sent &&
            rf.ent[i].cpl_at <= cyc && rng.chance(
                cpl_pct + 20
            )) begin
          br_idx = i;
          br_mis = rf.ent[i].plan_mispredict;
          in.br.valid = 1;
          in.br.mispredict = br_mis;
          in.br.rob_idx = rob_idx_t'(i);
          in.br.br_tag = rf.ent[i].uop.br_tag;
          in.int_cpl[0] = completion(i);
          rf.ent[i].sent = 1;
          int0_used = 1;
          break;
        end
      end
    end

    // ---- CSR access at the head (ALU 0, after the permission was seen) ----
    if (rf.count != 0 && !int0_used) begin
      int unsigned h = rf.head;
      bit ill_wr;
      bit irq_next;
      bit go;
      ill_wr = rf.ent[h].csr.write && rf.csr.illegal_reason(rf.ent[h].csr) != "";
      irq_next = cm_tb_csr::choose(rf.csr.snap()).valid;  // an interrupt can be taken next cycle
      go = rf.ent[h].kind == KCsr && !rf.ent[h].csr_issued && rf.ent[h].granted &&
           !rf.choice_next.valid;
      unique case (irq_race)
        2'd0: go = go && rng.chance(70) && !(ill_wr && irq_next);
        2'd2: begin
          // directed: an illegal write waits for the cycle before an interrupt (at most 30)
          if (go && ill_wr) begin
            race_wait++;
            go = irq_next || (race_wait > 30);
          end else go = go && rng.chance(70);
        end
        default: go = go && rng.chance(70);
      endcase
      if (go) begin
        race_wait = 0;
        in.csr = rf.ent[h].csr;
        n_csr_issued++;
        if (in.csr.addr == 12'h344 || in.csr.addr == 12'h144) in.bus_err = 0;
      end
    end

    // ---- completions ----
    n_int = int0_used ? 1 : 0;
    n_mem = 0;
    n_fpu = 0;
    start = (rf.count != 0) ? rng.range(0, rf.count - 1) : 0;
    if (stall_left == 0) begin
      for (int a = 0; a < rf.count; a++) begin
        int unsigned age_k = (mode == ModeTput) ? a : (start + a) % rf.count;
        int unsigned i = rf.add(rf.head, age_k);
        ent_t e = rf.ent[i];
        bit go = !e.done && !e.sent && e.cpl_at <= cyc && (mode == ModeTput || rng.chance(cpl_pct));
        if (br_mis && rf.age(i) > rf.age(br_idx)) go = 0;
        if (!go) continue;
        unique case (e.kind)
          KAlu: begin
            if (n_int < n_alus && !(n_int == 0 && int0_used)) begin
              in.int_cpl[n_int] = completion(i);
              n_int++;
              rf.ent[i].sent = 1;
            end
          end
          KCsr: begin
            if (e.csr_issued && !int0_used && n_int == 0) begin
              in.int_cpl[0] = completion(i);
              n_int = 1;
              int0_used = 1;
              rf.ent[i].sent = 1;
            end
          end
          KLoad, KStore: begin
            if (n_mem < n_agus) begin
              in.mem_cpl[n_mem] = completion(i);
              n_mem++;
              rf.ent[i].sent = 1;
            end
          end
          KFp: begin
            if (n_fpu < 2) begin
              complete_t c = completion(i);
              in.fpu[n_fpu].valid = 1;
              in.fpu[n_fpu].rob_idx = rob_idx_t'(i);
              in.fpu[n_fpu].fp = e.uop.rd_type == RegFp;
              in.fpu[n_fpu].rd_valid = e.uop.rd_type != RegNone;
              in.fpu[n_fpu].pdst = e.uop.pdst;
              in.fpu[n_fpu].data = c.wdata;
              in.fpu[n_fpu].fflags = c.exc_valid ? 5'd0 : c.fflags;
              in.fpu[n_fpu].illegal = c.exc_valid;
              n_fpu++;
              rf.ent[i].sent = 1;
            end
          end
          default: ;
        endcase
      end
    end

    // ---- dispatch ----
    if (br_mis) begin
      // the slots of this cycle belong to the killed path: driven, ignored
      if (rng.chance(junk_pct)) junk_dispatch(in);
      next_pc = rf.ent[br_idx].plan_target;
      return;
    end
    dispatch(in);
  endfunction

  function complete_t completion(int unsigned i);
    complete_t c = '0;
    ent_t e = rf.ent[i];
    c.valid = 1;
    c.rob_idx = rob_idx_t'(i);
    c.wdata = rnd64();
    c.mem_addr = rnd64();
    c.mem_wdata = rnd64();
    if (e.kind == KFp) c.fflags = rng.chance(30) ? 5'(rnd64()) : 5'd0;
    if (e.kind == KCsr) begin
      c.exc_valid = e.csr_illegal;
      c.exc_cause = ExcIllegalInsn;
      c.tval = xlen_t'(e.uop.insn);
      c.wdata = e.csr_illegal ? 64'd0 : e.csr_rdata;
    end else if (e.plan_exc) begin
      c.exc_valid = 1;
      c.exc_cause = e.plan_cause;
      c.tval = (e.plan_cause == ExcIllegalInsn) ? rnd64() : c.mem_addr;
    end
    c.refetch = e.plan_refetch;
    return c;
  endfunction

  function void junk_dispatch(ref cyc_in_t in);
    int unsigned n = rng.range(1, dw);
    xlen_t keep = next_pc;
    ent_t plan;
    n_junk++;
    for (int k = 0; k < n; k++) begin
      in.dis_valid[k] = 1;
      in.dis[k] = build(random_kind(), rf.add(rf.tail, k), plan);
    end
    next_pc = keep;
  endfunction

  function void dispatch(ref cyc_in_t in);
    int unsigned n;
    int unsigned free = rf.free_entries();
    ent_t plan[MaxWidth];
    kind_e kinds[MaxWidth];
    unique case (mode)
      ModeDrain: n = 0;
      ModeInit:  n = (rf.count == 0 && !init_busy) ? 1 : 0;
      ModeTput:  n = (tput_left != 0) ? dw : 0;
      default:   n = rng.chance(50) ? dw : rng.range(0, dw);
    endcase
    if (n > free) n = free;
    for (int k = 0; k < n; k++) begin
      unique case (mode)
        ModeInit: kinds[k] = KCsr;
        ModeTput: kinds[k] = (k < n_alus) ? KAlu : KLoad;
        default:  kinds[k] = random_kind();
      endcase
      in.dis_valid[k] = 1;
      in.dis[k] = build(kinds[k], rf.add(rf.tail, k), plan[k]);
      if (mode == ModeTput) begin
        plan[k].cpl_at = cyc + 1;
        plan[k].plan_exc = 0;
        plan[k].plan_refetch = 0;
      end
    end
    pending_plans = plan;
    pending_n = n;
    if (mode == ModeInit && n != 0) init_busy = 1;
    n_dispatched += n;
  endfunction

  cyc_in_t zero_in;  // every input zero (set by zero())
  ent_t pending_plans[MaxWidth];
  int unsigned pending_n;

  // After the model's step: attach the completion plans to the entries that were dispatched,
  // follow redirects, and move the init sequence on.
  function void after_step(int unsigned tail_before, bit accepted);
    if (accepted) begin
      for (int k = 0; k < pending_n; k++) begin
        int unsigned i = (tail_before + k) % rf.size;
        ent_t p = pending_plans[k];
        if (rf.ent[i].valid) begin
          rf.ent[i].cpl_at = p.cpl_at;
          rf.ent[i].plan_exc = p.plan_exc;
          rf.ent[i].plan_cause = p.plan_cause;
          rf.ent[i].plan_refetch = p.plan_refetch;
          rf.ent[i].plan_mispredict = p.plan_mispredict;
          rf.ent[i].plan_target = p.plan_target;
          rf.ent[i].csr = p.csr;
          if (mode == ModeInit) init_uid = rf.ent[i].uid;
        end
      end
    end else if (mode == ModeInit && pending_n != 0) init_busy = 0;
    pending_n = 0;
    if (mode == ModeInit && init_busy) begin
      bit gone = 0;
      if (rf.n_ret != 0 && rf.ret_uid[0] == init_uid) begin
        gone = 1;
        init_pos++;
      end else if (rf.ev == EvExc && rf.trap_uid == init_uid) begin
        gone = 1;
        init_pos++;
      end else if (rf.exp_flush) gone = 1;  // interrupted: the same access again
      if (gone) init_busy = 0;
      if (init_pos == init_list.size()) mode = ModeRandom;
    end
    if (mode == ModeTput) begin
      if (tput_left != 0) tput_left--;
      else if (rf.count == 0) mode = ModeInit;
    end
    if (rf.exp_flush) next_pc = rf.exp_target;
  endfunction

  // Lines: rare bursts; a WFI that waits long gets a line it is enabled for.
  function void update_lines();
    if (mode == ModeTput) begin
      lines = '0;
      wfi_wait = 0;
      return;
    end
    for (int k = 0; k < NumLines; k++) begin
      if (!lines[k] && rng.range(0, 999) < irq_pm) lines[k] = 1;
      else if (lines[k] && rng.chance(4)) lines[k] = 0;
    end
    if (rf.count != 0 && rf.ent[rf.head].kind == KWfi) wfi_wait++;
    else wfi_wait = 0;
    // an incomplete store at the head that had the permission: an interrupt must wait for it
    if (rf.count != 0 && rf.ent[rf.head].kind == KStore && !rf.ent[rf.head].done &&
        rf.ent[rf.head].granted && !rf.ent[rf.head].sent && rng.chance(
            25
        )) begin
      rf.ent[rf.head].cpl_at = cyc + 8;
      for (int k = 0; k < NumLines; k++) lines[k] = 1;
    end
    if (irq_race == 2 && rf.count != 0 && rf.ent[rf.head].kind == KCsr &&
        !rf.ent[rf.head].csr_issued && rf.ent[rf.head].csr.write &&
        rf.csr.illegal_reason(
            rf.ent[rf.head].csr
        ) != "")
      for (int k = 0; k < NumLines; k++) lines[k] = 1;
    if (wfi_wait > 24) begin
      logic [16:0] m = rf.csr.mie;
      if (m[11]) lines[LnMExt] = 1;
      else if (m[7]) lines[LnMTimer] = 1;
      else if (m[3]) lines[LnMSoft] = 1;
      else if (m[9]) lines[LnSExt] = 1;
      else if (m[5]) lines[LnSTimer] = 1;
      else if (m[1]) lines[LnSSoft] = 1;
    end
  endfunction
endclass
