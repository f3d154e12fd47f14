// lsu_tb_pkg: testbench package of the load-store unit test (tb_elm_lsu).
//
// Types, the address map of the test and the testbench classes, one per file: a memory image,
// one program instruction, one in-flight instance of it, the program generator, the models of
// the micro-TLB, the D-cache lookup ports, the device port and the memory issue queue, and the
// core model (rename, reorder buffer, branch resolution and commit) that holds the reference
// memory and every check. Expected values come from the reference memory and the models,
// written from doc/units/lsu.rst, dcache.rst, mmu.rst, commit.rst and issue.rst; nothing is
// read from the design but its ports.
package lsu_tb_pkg;

  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;

  typedef longint unsigned u64;

  localparam int unsigned MaxPipes = 2;  // address pipes of the largest configuration
  localparam int unsigned NumTlbSlots = 2;  // miss slots of the data micro-TLB model
  localparam int MaxWidthTb = 4;  // dispatch slots of the largest configuration

  // ---------------------------------------------------------------------------------------------
  // Address map of the test (main memory is [0x8000_0000, 0x1_0000_0000)); VA = PA except for
  // the pages listed here
  // ---------------------------------------------------------------------------------------------
  localparam u64 MemBase = 64'h0000_0000_8000_0000;
  localparam u64 PoolBase = 64'h0000_0000_8000_0000;  // random traffic: pages 0..3
  localparam u64 AliasVa = 64'h0000_0000_8010_0000;  // VA page mapped to PA page PoolBase + 1
  localparam u64 AliasPa = 64'h0000_0000_8000_1000;
  localparam u64 FaultVa = 64'h0000_0000_8020_0000;  // VA page with a page fault
  localparam u64 DcleanVa = 64'h0000_0000_8030_0000;  // VA page whose D bit is clear
  localparam u64 DcleanPa = 64'h0000_0000_8000_2000;  // ... mapped to PA page PoolBase + 2
  // Line that another agent writes (snoop test): the program only loads it, by doublewords.
  localparam u64 SnpLine = 64'h0000_0000_8000_3000;
  // Doublewords with an uncorrectable error in dirty data (ecc_err), and a line whose refill
  // failed (poisoned): the program only loads them (ecc test).
  localparam u64 EccWord0 = 64'h0000_0000_8000_3020;
  localparam u64 EccWord1 = 64'h0000_0000_8000_3028;
  localparam u64 PoisonLine = 64'h0000_0000_8000_3100;
  localparam u64 DevBase = 64'h0000_0000_1000_0000;  // device registers (OKAY)
  localparam u64 DevErrBase = 64'h0000_0000_1000_1000;  // device page answering SLVERR
  localparam u64 PageBytes = 64'h1000;

  // Page kinds of the micro-TLB model.
  typedef enum int {
    PgMem,    // cacheable, translated
    PgDev,    // device space, translated
    PgFault,  // page fault on every access
    PgDclean  // D bit clear: a store needs the ROB head (nonspec)
  } page_kind_e;

  // Instruction kinds of the program.
  typedef enum int {
    KLoad,
    KStore,
    KFence,
    KAmo,     // AMO (not LR/SC)
    KLr,
    KSc,
    KBranch,  // resolved by the branch model; not an LSU micro-op
    KAlu,     // any other instruction: completes after its delay
    KFenceI   // FENCE.I: the clean request at the ROB head
  } kind_e;

  // Configuration values the classes use (unpacked from elm_cfg_t by the top).
  typedef struct {
    int decode_width;
    int retire_width;
    int rob_entries;
    int checkpoints;
    int num_agus;
    int lq_entries;
    int sq_entries;
    int mshr_entries;
    int mem_iq_entries;
  } tb_cfg_t;

  // Sign or zero extension of a value of the access size, NaN-boxing of a single-precision FP
  // load (the ISA's rules for LB..LD, LBU..LWU, FLW, FLD).
  function automatic u64 extend(u64 v, mem_size_e size, bit sgn, bit fp);
    unique case (size)
      SizeByte: return sgn ? u64'(signed'(v[7:0])) : u64'(v[7:0]);
      SizeHalf: return sgn ? u64'(signed'(v[15:0])) : u64'(v[15:0]);
      SizeWord: begin
        if (fp) return {32'hffff_ffff, v[31:0]};
        return sgn ? u64'(signed'(v[31:0])) : u64'(v[31:0]);
      end
      default:  return v;
    endcase
  endfunction

  function automatic int size_bytes(mem_size_e size);
    return 1 << int'(size);
  endfunction

  // The AMO's new memory value from the old value and rs2 (A extension); .W operates on the
  // low words, compared as signed or unsigned 32-bit values.
  function automatic u64 amo_result(amo_op_e op, u64 old, u64 rs2, mem_size_e size);
    u64 a, b;
    bit w;
    w = (size == SizeWord);
    a = w ? u64'(signed'(old[31:0])) : old;
    b = w ? u64'(signed'(rs2[31:0])) : rs2;
    unique case (op)
      AmoAdd:  return a + b;
      AmoSwap: return b;
      AmoXor:  return a ^ b;
      AmoOr:   return a | b;
      AmoAnd:  return a & b;
      AmoMin:  return (signed'(a) < signed'(b)) ? a : b;
      AmoMax:  return (signed'(a) > signed'(b)) ? a : b;
      AmoMinu: return (w ? (a[31:0] < b[31:0]) : (a < b)) ? a : b;
      AmoMaxu: return (w ? (a[31:0] > b[31:0]) : (a > b)) ? a : b;
      default: return b;
    endcase
  endfunction

  // The shared generator widens its 32-bit bounds to its 64-bit state on purpose.
  // verilator lint_off WIDTHEXPAND
  `include "elm_tb_rng.svh"
  // verilator lint_on WIDTHEXPAND
  // Class members are set and read by other classes and by the top module, which Verilator's
  // unused and undriven checks do not follow.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  // verilator lint_off VARHIDDEN
  `include "lsu_tb_mem.svh"
  `include "lsu_tb_op.svh"
  `include "lsu_tb_rec.svh"
  `include "lsu_tb_prog.svh"
  `include "lsu_tb_tlb.svh"
  `include "lsu_tb_dev.svh"
  `include "lsu_tb_core.svh"
  `include "lsu_tb_dcache.svh"
  `include "lsu_tb_issue.svh"
  // verilator lint_on VARHIDDEN
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

endpackage : lsu_tb_pkg
