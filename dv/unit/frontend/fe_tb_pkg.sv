// fe_tb_pkg: testbench package of the front-end unit test (elm_frontend with elm_icache).
//
// Holds the shared types and helper functions and includes the testbench classes, one per file:
// the random number generator, the program image, the program-image generator, the reference
// walker of the correct instruction stream, the AXI4 read-slave memory model, the scoreboard and
// the back-end model. Expected values come from the image and the walker, which follow
// doc/units/frontend.rst and doc/units/icache.rst; nothing is read from the design.
package fe_tb_pkg;

  import elm_pkg::*;
  import elm_bus_pkg::*;

  typedef longint unsigned addr_t;

  // Instruction classes the generator places and the walker executes.
  typedef enum int {
    KPlain,    // no control transfer
    KCond,     // conditional branch (BRANCH, C.BEQZ, C.BNEZ)
    KJump,     // JAL without link, C.J
    KCall,     // JAL with rd x1/x5
    KCallInd,  // JALR with rd x1/x5, C.JALR: target from the outcome table
    KRet,      // JALR x0, 0(x1/x5), C.JR x1/x5: target is the link register
    KInd       // other JALR, C.JR: target from the outcome table
  } ikind_e;

  // Direction behaviour of a conditional branch (the seeded outcome table).
  typedef enum int {
    BiasNever,  // never taken
    BiasAlways,  // always taken
    BiasProb,  // taken with probability prob/8, hashed from seed, pc and instance
    BiasLoop  // taken loop_n times, then not taken once
  } bias_e;

  // One instruction of the program image.
  typedef struct {
    addr_t       pc;
    int unsigned size;     // 2 or 4 bytes
    ikind_e      kind;
    int unsigned rd;
    int unsigned rs1;
    int unsigned rs2;
    int unsigned f3;
    addr_t       target;   // direct target (KCond, KJump, KCall)
    addr_t       tgt[3];   // indirect targets (KCallInd, KInd)
    int unsigned num_tgt;
    bias_e       bias;
    int unsigned prob;     // BiasProb: taken probability in eighths
    int unsigned loop_n;   // BiasLoop: taken count per exit
    logic [31:0] bits;     // encoding (low parcel in [15:0])
  } insn_info_t;

  // Static expectation for a fetch address: what a slot at this PC must carry.
  typedef struct {
    addr_t       pc;
    logic [31:0] insn;      // raw bits, compressed in [15:0] with [31:16] zero
    logic        is_rvc;
    cf_kind_e    cf;
    logic        fault;
    logic        fault_hi;
  } slot_exp_t;

  // One step of the reference walker along the correct path.
  typedef struct {
    slot_exp_t s;
    ikind_e    kind;
    addr_t     next_pc;  // real next PC
    logic      taken;    // real direction (1 for jumps)
    addr_t     tgt;      // resolved target of a taken transfer, static target otherwise
  } step_t;

  // 64-bit mixing function (splitmix64 finalizer) for the seeded outcome table and filler data.
  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic bit is_link(int unsigned r);
    return r == 1 || r == 5;
  endfunction

  // Branch kind of an instruction from its bits, following the predecode rule of
  // doc/units/icache.rst ("Predecode at refill").
  function automatic cf_kind_e classify(logic [31:0] b);
    if (b[1:0] == 2'b11) begin
      unique case (b[6:0])
        7'b1100011: return CfCond;
        7'b1101111: return is_link(b[11:7]) ? CfCall : CfJump;
        7'b1100111: begin
          if (is_link(b[11:7]) && is_link(b[19:15]) && b[11:7] != b[19:15]) return CfCallRet;
          if (is_link(b[11:7])) return CfCall;
          if (b[11:7] == 0 && is_link(b[19:15])) return CfReturn;
          return CfIndirect;
        end
        default: return CfNone;
      endcase
    end
    if (b[1:0] == 2'b01) begin
      if (b[15:13] == 3'b101) return CfJump;
      if (b[15:13] == 3'b110 || b[15:13] == 3'b111) return CfCond;
      return CfNone;
    end
    if (b[1:0] == 2'b10 && b[15:13] == 3'b100 && b[6:2] == 0 && b[11:7] != 0) begin
      if (b[12]) return (b[11:7] == 5) ? CfCallRet : CfCall;
      return is_link(b[11:7]) ? CfReturn : CfIndirect;
    end
    return CfNone;
  endfunction

  function automatic string kind_name(cf_kind_e k);
    return k.name();
  endfunction

  function automatic string slot_str(fetch_slot_t s);
    return $sformatf(
        "pc=%h insn=%h rvc=%0d cf=%s pt=%0d ptgt=%h fault=%0d hi=%0d gh=%h ras=%0d/%0d/%0d",
        s.pc,
        s.insn,
        s.is_rvc,
        s.cf_kind.name(),
        s.pred_taken,
        s.pred_target,
        s.fault,
        s.fault_hi,
        s.bp_meta.ghist,
        s.bp_meta.ras_tos,
        s.bp_meta.ras_tos_valid,
        s.bp_meta.ras_alloc
    );
  endfunction

  function automatic string exp_str(slot_exp_t e);
    return $sformatf(
        "pc=%h insn=%h rvc=%0d cf=%s fault=%0d hi=%0d",
        e.pc,
        e.insn,
        e.is_rvc,
        e.cf.name(),
        e.fault,
        e.fault_hi
    );
  endfunction

  `include "fe_tb_rng.svh"
  `include "fe_tb_image.svh"
  `include "fe_tb_gen.svh"
  `include "fe_tb_ref.svh"
  `include "fe_tb_axi_mem.svh"
  `include "fe_tb_scoreboard.svh"
  `include "fe_tb_backend.svh"

endpackage : fe_tb_pkg
