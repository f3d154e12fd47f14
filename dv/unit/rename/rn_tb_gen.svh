// rn_tb_gen: stimulus generator of decoded micro-op groups, acting as decode's output register.
//
// A group (1 to DecodeWidth micro-ops, valid slots contiguous from slot 0) is held stable until
// rename takes it or a flush or mispredict drops it (decode's own flush, which also keeps the
// packet of that cycle out, so no group is offered in the cycle after it). Micro-ops mix integer,
// FP and no destinations, x0 sources and destinations, branches (checkpoints), loads, stores and
// AMOs (LQ/SQ users), FENCE, system and excepting micro-ops, and intra-group dependencies. Every
// field rename does not fill is random and must pass through; pc carries a sequence number.
// Mode Sweep* makes only destinations of one file, to exhaust that free list.
class rn_tb_gen;
  typedef enum int {
    GenNormal,    // random mix
    GenStop,      // offer nothing (drain)
    GenSweepInt,  // integer destinations only, no branches or memory users
    GenSweepFp    // FP destinations only, no branches or memory users
  } gen_mode_e;

  rn_tb_rng        rng;
  int unsigned     dw;  // decode width
  gen_mode_e       mode;
  longint unsigned seq;  // next sequence number
  longint unsigned grp;  // next group number
  group_t          cur;  // group offered (valid = 0: none)
  // knobs (percent unless noted)
  int unsigned     valid_pct;  // a group is offered in a cycle with none held
  int unsigned     full_pct;  // a group is DecodeWidth wide
  int unsigned     dep_pct;  // a source reads an older slot's destination
  int unsigned     hot_pct;  // a register comes from the hot set x1..x4 / f0..f3
  int unsigned     x0_pct;  // an integer register is x0
  int unsigned     weight                                                        [KNumKinds];

  // A flush or mispredict in the last cycle: decode's register is empty now.
  bit              dropped;

  function new(logic [63:0] seed, int unsigned decode_width);
    rng = new(seed ^ 64'h6765_6e00);
    dw = decode_width;
    mode = GenNormal;
    seq = 1;
    grp = 1;
    cur = '0;
    dropped = 1'b0;
    valid_pct = 85;
    full_pct = 60;
    dep_pct = 35;
    hot_pct = 50;
    x0_pct = 8;
    weight[KAlu] = 20;
    weight[KMul] = 4;
    weight[KCsr] = 2;
    weight[KBr] = 10;
    weight[KJal] = 4;
    weight[KJalr] = 3;
    weight[KLd] = 10;
    weight[KLdFp] = 4;
    weight[KSt] = 8;
    weight[KStFp] = 3;
    weight[KAmo] = 3;
    weight[KFence] = 1;
    weight[KFpu] = 10;
    weight[KFpToInt] = 3;
    weight[KIntToFp] = 3;
    weight[KSys] = 1;
    weight[KSfence] = 1;
    weight[KExc] = 2;
  endfunction

  function kind_e pick_kind();
    int unsigned total = 0;
    int unsigned r;
    if (mode == GenSweepInt) begin
      unique case (rng.below(
          3
      ))
        0: return KAlu;
        1: return KMul;
        default: return KFpToInt;
      endcase
    end
    if (mode == GenSweepFp) return rng.pct(70) ? KFpu : KIntToFp;
    for (int k = 0; k < int'(KNumKinds); k++) total += weight[k];
    r = rng.below(total);
    for (int k = 0; k < int'(KNumKinds); k++) begin
      if (r < weight[k]) return kind_e'(k);
      r -= weight[k];
    end
    return KAlu;
  endfunction

  function areg_t pick_reg(bit fp);
    // a sweep needs a register for every micro-op: no x0 there
    if (mode == GenSweepInt || mode == GenSweepFp) return areg_t'(1 + rng.below(31));
    if (!fp && rng.pct(x0_pct)) return 5'd0;
    if (rng.pct(hot_pct)) return areg_t'(fp ? rng.below(4) : 1 + rng.below(4));
    return areg_t'(rng.below(32));
  endfunction

  // A source of file fp: with dep_pct an older slot's destination of that file.
  function areg_t pick_src(bit fp, int unsigned slot, reg_type_e rdt[MaxWidth],
                           areg_t rds[MaxWidth]);
    int unsigned cand[$];
    reg_type_e want = fp ? RegFp : RegInt;
    for (int unsigned s = 0; s < slot; s++) if (rdt[s] == want) cand.push_back(s);
    if (cand.size() > 0 && rng.pct(dep_pct)) return rds[cand[rng.below(cand.size())]];
    return pick_reg(fp);
  endfunction

  function uop_t rand_bits();
    logic [$bits(uop_t)-1:0] v;
    logic [63:0] r = '0;
    for (int b = 0; b < $bits(uop_t); b++) begin
      if (b % 64 == 0) r = rng.next();
      v[b] = r[b%64];
    end
    return uop_t'(v);
  endfunction

  // One micro-op of kind k in slot `slot`; rdt/rds hold the destinations of the older slots.
  function uop_t make_uop(kind_e k, int unsigned slot, reg_type_e rdt[MaxWidth],
                          areg_t rds[MaxWidth]);
    uop_t u = rand_bits();
    u.pc = 64'(seq);
    u.exc_valid = 1'b0;
    u.at_head = 1'b0;
    // unused register fields keep random numbers with type RegNone
    u.rs1_type = RegNone;
    u.rs2_type = RegNone;
    u.rs3_type = RegNone;
    u.rd_type = RegNone;
    unique case (k)
      KAlu, KMul, KCsr: begin
        u.iq = IqInt;
        u.fu = (k == KAlu) ? FuAlu : (k == KCsr) ? FuCsr : (rng.pct(50) ? FuMul : FuDiv);
        u.at_head = (k == KCsr);
        if (!(k == KCsr && rng.pct(30))) begin
          u.rs1_type = RegInt;
          u.rs1 = pick_src(0, slot, rdt, rds);
        end
        if (k != KCsr && rng.pct(70)) begin
          u.rs2_type = RegInt;
          u.rs2 = pick_src(0, slot, rdt, rds);
        end
        u.rd = pick_reg(0);
        u.rd_type = (u.rd == 0) ? RegNone : RegInt;
      end
      KBr: begin
        u.iq = IqInt;
        u.fu = FuBranch;
        u.rs1_type = RegInt;
        u.rs1 = pick_src(0, slot, rdt, rds);
        u.rs2_type = RegInt;
        u.rs2 = pick_src(0, slot, rdt, rds);
      end
      KJal, KJalr: begin
        u.iq = IqInt;
        u.fu = FuBranch;
        if (k == KJalr) begin
          u.rs1_type = RegInt;
          u.rs1 = pick_src(0, slot, rdt, rds);
        end
        u.rd = rng.pct(50) ? (rng.pct(50) ? 5'd1 : 5'd0) : pick_reg(0);
        u.rd_type = (u.rd == 0) ? RegNone : RegInt;
      end
      KLd, KLdFp: begin
        u.iq = IqMem;
        u.fu = FuLoad;
        u.rs1_type = RegInt;
        u.rs1 = pick_src(0, slot, rdt, rds);
        if (k == KLdFp) begin
          u.rd = pick_reg(1);
          u.rd_type = RegFp;
        end else begin
          u.rd = pick_reg(0);
          u.rd_type = (u.rd == 0) ? RegNone : RegInt;
        end
      end
      KSt, KStFp: begin
        u.iq = IqMem;
        u.fu = FuStore;
        u.rs1_type = RegInt;
        u.rs1 = pick_src(0, slot, rdt, rds);
        u.rs2_type = (k == KStFp) ? RegFp : RegInt;
        u.rs2 = pick_src(k == KStFp, slot, rdt, rds);
      end
      KAmo: begin
        u.iq = IqMem;
        u.fu = FuAmo;
        u.at_head = 1'b1;
        u.amo_op = amo_op_e'(rng.below(11));
        u.rs1_type = RegInt;
        u.rs1 = pick_src(0, slot, rdt, rds);
        if (u.amo_op != AmoLr) begin
          u.rs2_type = RegInt;
          u.rs2 = pick_src(0, slot, rdt, rds);
        end
        u.rd = pick_reg(0);
        u.rd_type = (u.rd == 0) ? RegNone : RegInt;
      end
      KFence: begin
        u.iq = IqMem;
        u.fu = FuFence;
        u.is_fence = 1'b1;
      end
      KFpu: begin
        u.iq = IqFp;
        u.fu = FuFpu;
        u.rs1_type = RegFp;
        u.rs1 = pick_src(1, slot, rdt, rds);
        if (rng.pct(80)) begin
          u.rs2_type = RegFp;
          u.rs2 = pick_src(1, slot, rdt, rds);
        end
        if (rng.pct(30)) begin
          u.rs3_type = RegFp;
          u.rs3 = pick_src(1, slot, rdt, rds);
        end
        u.rd = pick_reg(1);
        u.rd_type = RegFp;
      end
      KFpToInt: begin
        u.iq = IqFp;
        u.fu = FuFpu;
        u.rs1_type = RegFp;
        u.rs1 = pick_src(1, slot, rdt, rds);
        if (rng.pct(50)) begin
          u.rs2_type = RegFp;
          u.rs2 = pick_src(1, slot, rdt, rds);
        end
        u.rd = pick_reg(0);
        u.rd_type = (u.rd == 0) ? RegNone : RegInt;
      end
      KIntToFp: begin
        u.iq = IqFp;
        u.fu = FuFpu;
        u.rs1_type = RegInt;
        u.rs1 = pick_src(0, slot, rdt, rds);
        u.rd = pick_reg(1);
        u.rd_type = RegFp;
      end
      KSys, KSfence: begin
        u.iq = IqNone;
        u.fu = FuNone;
        if (k == KSfence) begin
          u.sys_op = SysSfence;
          u.rs1_type = RegInt;
          u.rs1 = pick_src(0, slot, rdt, rds);
          u.rs2_type = RegInt;
          u.rs2 = pick_src(0, slot, rdt, rds);
        end else begin
          u.sys_op = sys_op_e'(1 + rng.below(6));
        end
      end
      default: begin  // KExc
        u.iq = IqNone;
        u.fu = FuNone;
        u.exc_valid = 1'b1;
      end
    endcase
    if (u.fu != FuAmo && u.fu != FuStore && u.fu != FuLoad && rng.pct(50)) begin
      u.amo_op = AmoLr;  // an LR encoding left in a non-AMO micro-op must not count as LQ user
    end
    return u;
  endfunction

  function group_t make_group();
    group_t g = '0;
    reg_type_e rdt[MaxWidth];
    areg_t rds[MaxWidth];
    // a sweep offers single micro-ops, so that the free list is used up to its last register
    int unsigned n = (mode == GenSweepInt || mode == GenSweepFp) ? 1 : rng.pct(
        full_pct
    ) ? dw : rng.range(
        1, dw
    );
    for (int unsigned s = 0; s < MaxWidth; s++) begin
      rdt[s] = RegNone;
      rds[s] = '0;
      g.uops[s] = rand_bits();  // invalid slots hold garbage
    end
    for (int unsigned s = 0; s < n; s++) begin
      g.uops[s] = make_uop(pick_kind(), s, rdt, rds);
      g.valid[s] = 1'b1;
      rdt[s] = g.uops[s].rd_type;
      rds[s] = g.uops[s].rd;
      seq++;
    end
    grp++;
    return g;
  endfunction

  // The group offered this cycle; garbage with valid = 0 when none is held.
  function group_t offer();
    if (cur.valid == 0) begin
      if (mode != GenStop && !dropped && rng.pct(valid_pct)) cur = make_group();
      else begin
        cur = '0;
        for (int unsigned s = 0; s < MaxWidth; s++) cur.uops[s] = rand_bits();
        cur.valid = '0;
        return cur;
      end
    end
    return cur;
  endfunction

  // End of cycle: the group was taken by rename or dropped by a flush or mispredict.
  function void update(bit taken, bit drop);
    if (taken || drop) cur.valid = '0;
    dropped = drop;
  endfunction

  // Reset: decode's register is cleared.
  function void reset();
    cur.valid = '0;
    dropped   = 1'b0;
  endfunction
endclass
