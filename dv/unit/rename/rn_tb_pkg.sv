// rn_tb_pkg: testbench package of the rename unit test (elm_rename).
//
// Holds the shared types and helper functions and includes the testbench classes, one per file:
// the random number generator, the in-flight micro-op record, the stimulus generator of decoded
// groups, the reference rename model, the back-end model and the scoreboard. Expected values come
// from the reference model, written from doc/units/decode_rename.rst ("Rename") and the
// protocols of doc/architecture.rst; nothing is read from the design.
package rn_tb_pkg;

  import elm_pkg::*;
  import elm_cfg_pkg::*;

  // Class members are set and read by other classes and by the top module, which Verilator's
  // unused and undriven checks do not follow; functions take whole micro-op, configuration and
  // random-word arguments and read the fields they need.
  // verilator lint_off UNUSEDSIGNAL

  // One decode group as the decode output register presents it.
  typedef struct packed {
    logic [MaxWidth-1:0] valid;  // slot holds a micro-op (contiguous from slot 0)
    uop_t [MaxWidth-1:0] uops;   // micro-ops in program order
  } group_t;

  // Inputs of elm_rename in one cycle.
  typedef struct {
    group_t                     dec;
    br_update_t                 br;
    retire_map_t [MaxWidth-1:0] ret;
    logic                       flush;
    int unsigned                rob_tail;
    int unsigned                rob_free;
    int unsigned                int_iq_free;
    int unsigned                mem_iq_free;
    int unsigned                fp_iq_free;
    int unsigned                lq_tail;
    int unsigned                sq_tail;
    int unsigned                lq_free;
    int unsigned                sq_free;
  } cyc_in_t;

  // Expected outputs of one cycle, and what the cycle exercised (for the coverage counters).
  typedef struct {
    bit                  check_ready;  // dec_ready_o is defined and checked this cycle
    bit                  ready;        // expected dec_ready_o
    bit                  fire;         // R renames the group
    logic [MaxWidth-1:0] dis_valid;    // expected dis_valid_o
    uop_t [MaxWidth-1:0] dis;          // expected dis_uops_o (valid slots)
    // what blocked DS (dispatch register full): rob, int IQ, mem IQ, FP IQ, LQ, SQ
    bit                  blk_rob;
    bit                  blk_int_iq;
    bit                  blk_mem_iq;
    bit                  blk_fp_iq;
    bit                  blk_lq;
    bit                  blk_sq;
    // what blocked R (decode group valid): integer / FP registers, checkpoints, dispatch register
    bit                  blk_int_reg;
    bit                  blk_fp_reg;
    bit                  blk_ckpt;
    bit                  blk_dreg;
    // events
    bit                  mis;          // mispredict recovered
    bit                  mis_dreg;     // ... with the dispatch register full
    bit                  mis_group;    // ... killing micro-ops of the branch's own group
    bit                  mis_nested;   // ... freeing younger checkpoints too
    bit                  cor_dis;      // correct resolution cleared a bit on dis_uops_o
    bit                  cor_r;        // correct resolution cleared a bit at R
    bit                  flush;        // flush
    bit                  flush_ret;    // ... with retirements in the same cycle
    bit                  flush_mis;    // ... with a mispredict in the same cycle
    bit                  ret_same_rd;  // two retire slots write the same register
    bit                  rob_wrap;     // a dispatched group wrapped the ROB index
    bit                  lq_wrap;      // ... the LQ index
    bit                  sq_wrap;      // ... the SQ index
    bit                  ckpt_full;    // every checkpoint busy
    bit                  int_empty;    // integer free list empty
    bit                  fp_empty;     // FP free list empty
    bit                  dep;          // an intra-group dependency was renamed
    int unsigned         int_free;     // free integer registers at R
    int unsigned         fp_free;      // free FP registers at R
  } cyc_out_t;

  // Micro-op kinds the generator mixes.
  typedef enum int {
    KAlu,      // integer ALU
    KMul,      // multiply or divide
    KCsr,      // CSR access
    KBr,       // conditional branch (no destination)
    KJal,      // JAL (link register or x0)
    KJalr,     // JALR
    KLd,       // integer load
    KLdFp,     // FP load
    KSt,       // integer store
    KStFp,     // FP store
    KAmo,      // AMO, LR or SC
    KFence,    // FENCE
    KFpu,      // FP arithmetic (FMA with a third source)
    KFpToInt,  // FP compare, classify, FMV.X, FCVT to integer
    KIntToFp,  // FMV to FP, FCVT from integer
    KSys,      // ECALL, EBREAK, MRET, WFI, FENCE.I
    KSfence,   // SFENCE.VMA: integer sources, no queue
    KExc,      // illegal instruction or fetch fault
    KNumKinds
  } kind_e;

  // 64-bit mixing function (splitmix64 finalizer) for seeding.
  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // LQ users: loads and LR. SQ users: stores, SC and the other AMOs.
  function automatic bit is_lq_user(uop_t u);
    return u.fu == FuLoad || (u.fu == FuAmo && u.amo_op == AmoLr);
  endfunction

  function automatic bit is_sq_user(uop_t u);
    return u.fu == FuStore || (u.fu == FuAmo && u.amo_op != AmoLr);
  endfunction

  function automatic string rtype_str(reg_type_e t);
    unique case (t)
      RegInt:  return "x";
      RegFp:   return "f";
      default: return "-";
    endcase
  endfunction

  // Short form of the fields rename reads and writes.
  function automatic string uop_str(uop_t u);
    string s;
    s = $sformatf(
        "seq=%0d %s/%s rs1=%s%0d rs2=%s%0d rs3=%s%0d rd=%s%0d",
        u.pc,
        u.iq.name(),
        u.fu.name(),
        rtype_str(
            u.rs1_type
        ),
        u.rs1,
        rtype_str(
            u.rs2_type
        ),
        u.rs2,
        rtype_str(
            u.rs3_type
        ),
        u.rs3,
        rtype_str(
            u.rd_type
        ),
        u.rd
    );
    s = {
      s,
      $sformatf(
          " | prs=%0d,%0d,%0d pdst=%0d stale=%0d", u.prs1, u.prs2, u.prs3, u.pdst, u.stale_pdst
      )
    };
    return {
      s,
      $sformatf(
          " rob=%0d lq=%0d sq=%0d mask=%b tag=%0d",
          u.rob_idx,
          u.lq_idx,
          u.sq_idx,
          u.br_mask,
          u.br_tag
      )
    };
  endfunction

  // The micro-op with every field rename fills set to zero (for the pass-through compare).
  function automatic uop_t decoded_part(uop_t u);
    uop_t d = u;
    d.prs1 = '0;
    d.prs2 = '0;
    d.prs3 = '0;
    d.pdst = '0;
    d.stale_pdst = '0;
    d.rob_idx = '0;
    d.lq_idx = '0;
    d.sq_idx = '0;
    d.br_mask = '0;
    d.br_tag = '0;
    return d;
  endfunction

  `include "rn_tb_rng.svh"
  `include "rn_tb_op.svh"
  `include "rn_tb_gen.svh"
  `include "rn_tb_ref.svh"
  `include "rn_tb_backend.svh"
  `include "rn_tb_scoreboard.svh"
  // verilator lint_on UNUSEDSIGNAL

endpackage : rn_tb_pkg
