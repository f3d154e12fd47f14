// cm_tb_pkg: testbench package of the commit unit test (elm_commit with its ROB, CSR file,
// trap selection, counters and PMP registers).
//
// Holds the shared types and includes the testbench classes, one per file: the random number
// generator (dv/agents), the CSR and privilege reference model, the ROB and head-sequencing
// reference model, and the stimulus generator. Expected values come from the reference models,
// written from doc/units/commit.rst, doc/registers.rst, doc/architecture.rst and the RISC-V
// privileged specification (traps, delegation, mstatus/sstatus, counters); nothing is read from
// the design.
package cm_tb_pkg;

  import elm_pkg::*;
  import elm_cfg_pkg::*;
  import elm_mmu_pkg::*;
  import elm_commit_pkg::*;

  // Class members are set and read by other classes and by the top module, which Verilator's
  // unused and undriven checks do not follow; functions take whole structs and read the fields
  // they need.
  // verilator lint_off UNUSEDSIGNAL

  // What a micro-op is, as the generator builds it and the reference model follows it.
  typedef enum int {
    KAlu,      // integer ALU operation (int_cpl)
    KBranch,   // conditional branch or jump (ALU 0, with br_update)
    KLoad,     // load (mem_cpl)
    KStore,    // store (mem_cpl)
    KFp,       // FP operation (fpu_res)
    KCsr,      // CSR access (ALU 0 at the head, csr_req)
    KEcall,
    KEbreak,
    KMret,
    KSret,
    KWfi,
    KFenceI,
    KSfence,
    KDecExc,   // exception found before execution (illegal instruction, fetch fault)
    KNumKinds
  } kind_e;

  // What the head does in a cycle (doc/units/commit.rst, "Head sequencing").
  typedef enum int {
    EvNone,     // flush cycle or empty ROB
    EvWait,     // nothing retires
    EvRetire,   // a group of plain entries retires
    EvIrq,      // interrupt before the head
    EvExc,      // exception of the head
    EvRefetch,  // flush and refetch the head
    EvMret,
    EvSret,
    EvWfi,      // WFI retires (no flush)
    EvFenceI,
    EvSfence,
    EvCsr       // CSR access retires alone (flush when it wrote a flushing CSR)
  } event_e;

  // Interrupt lines, bit order of this vector.
  localparam int unsigned LnMExt = 0;
  localparam int unsigned LnMTimer = 1;
  localparam int unsigned LnMSoft = 2;
  localparam int unsigned LnSExt = 3;
  localparam int unsigned LnSTimer = 4;
  localparam int unsigned LnSSoft = 5;
  localparam int unsigned NumLines = 6;

  // Reorder buffer entry as the reference model keeps it (index = ROB entry).
  typedef struct {
    bit              valid;
    int unsigned     uid;              // serial number of the dispatch (tells a reused index apart)
    kind_e           kind;
    uop_t            uop;              // as dispatched
    longint unsigned dis_cycle;
    // status
    bit              done;             // completion visible to the head
    bit              exc;              // exception from execution, visible
    exc_cause_e      cause;
    xlen_t           tval;
    bit              refetch;
    fflags_t         fflags;
    xlen_t           wdata;
    xlen_t           mem_addr;
    xlen_t           mem_wdata;
    bit              granted;          // had lsu_o.head_valid while it was the head
    // completion plan of the generator
    bit              sent;             // completion sent
    longint unsigned cpl_at;           // earliest completion cycle
    bit              plan_exc;
    exc_cause_e      plan_cause;
    bit              plan_refetch;
    bit              plan_mispredict;
    xlen_t           plan_target;      // correct-path target of a mispredicted branch
    // CSR access
    csr_req_t        csr;              // access the ALU makes
    bit              csr_perm;         // the permission was seen for it (ALU 0 issue)
    longint unsigned csr_perm_at;
    bit              csr_issued;       // csr_req sent
    bit              csr_illegal;      // expected answer
    xlen_t           csr_rdata;
    bit              csr_wrote;        // a legal write was accepted
    bit              csr_flush;        // ... of a CSR that flushes
    bit              csr_no_count;     // wrote minstret: its own retirement is not counted
  } ent_t;

  // Inputs of elm_commit in one cycle.
  typedef struct {
    logic [MaxWidth-1:0]        dis_valid;
    uop_t [MaxWidth-1:0]        dis;
    complete_t [MaxWidth-1:0]   int_cpl;     // [0, num_alus) used
    complete_t [MaxWidth-1:0]   mem_cpl;     // [0, num_agus) used
    fpu_result_t [1:0]          fpu;
    br_update_t                 br;
    csr_req_t                   csr;
    logic [NumLines-1:0]        lines;
    logic                       bus_err;
    xlen_t                      time_v;
    logic                       sq_drained;
    logic [NumHpmExtEvents-1:0] hpm;
  } cyc_in_t;

  // Outputs of elm_commit in one cycle, sampled before the clock edge.
  typedef struct {
    retire_map_t [MaxWidth-1:0] retire;
    commit_lsu_t                lsu;
    rob_idx_t                   tail;
    int unsigned                free;
    csr_rsp_t                   csr_rsp;
    logic                       flush;
    redirect_t                  redirect;
    logic                       ic_inval;
    logic                       dc_clean;
    mmu_ctrl_t                  mmu;
    sfence_req_t                sfence;
    rm_e                        frm;
    logic                       fp_en;
    trace_t [MaxWidth-1:0]      trace;
    logic                       hw_err_ack;
    csr_req_t                   safe_req;
    logic                       wfi;
  } cyc_out_t;

  // State the registered interrupt choice is made from (one cycle of the CSR file).
  typedef struct {
    priv_e       priv;
    logic        mstatus_mie;
    logic        mstatus_sie;
    logic [16:0] mip;          // as a read of mip returns it in that cycle
    logic [16:0] mie;
    logic [16:0] mideleg;
  } irq_snap_t;

  typedef struct {
    bit          valid;
    int unsigned cause;
    bit          to_s;
  } irq_choice_t;

  // The shared generator widens its 32-bit bounds to its 64-bit state on purpose.
  // verilator lint_off WIDTHEXPAND
  `include "elm_tb_rng.svh"
  // verilator lint_on WIDTHEXPAND
  `include "cm_tb_csr.svh"
  `include "cm_tb_ref.svh"
  `include "cm_tb_gen.svh"

  // verilator lint_on UNUSEDSIGNAL

endpackage : cm_tb_pkg
