// elm_commit_pkg: types shared by the modules of the commit unit (ROB payload, head view, trap
// event).
//
// Index fields use the largest-configuration widths of elm_pkg.
package elm_commit_pkg;

  import elm_pkg::*;

  // Written once at dispatch, kept in the payload banks.
  typedef struct packed {
    xlen_t      pc;          // instruction address
    insn_t      insn;        // raw bits (compressed in [15:0])
    logic       is_rvc;      // compressed: next PC is pc + 2
    reg_type_e  rd_type;     // destination register file
    areg_t      rd;          // architectural destination
    preg_t      pdst;        // physical destination
    preg_t      stale_pdst;  // previous mapping of rd, freed at retirement
    sys_op_e    sys_op;      // operation commit performs at the head
    logic       is_csr;      // CSR access (retires alone, may flush)
    logic       is_load;     // load or LR: counted in ld_count
    logic       is_store;    // store, SC or AMO: at most one per retire group
    logic       is_mem;      // memory-queue micro-op (may be a device access)
    logic       at_head;     // issues only at the head
    mem_size_e  mem_size;    // access size for the trace
    logic       dec_exc;     // exception found before execution
    exc_cause_e dec_cause;   // its cause
    logic       dec_exc_hi;  // fetch fault on the second parcel
  } rob_payload_t;

  // One head slot as the retire logic sees it.
  typedef struct packed {
    logic         valid;    // the entry is allocated
    logic         done;     // completed
    logic         exc;      // raises an exception (decode or execution)
    logic         refetch;  // flush and refetch from this entry
    logic         dev_ld;   // completed as a device load
    fflags_t      fflags;   // FP flags to accumulate
    rob_payload_t payload;
  } rob_slot_t;

  // Oldest exception raised in execution.
  typedef struct packed {
    logic       valid;
    rob_idx_t   idx;    // entry that raised it
    exc_cause_e cause;
    xlen_t      tval;
  } rob_exc_t;

  // Trace data of a completed entry, delivered the cycle after it retires.
  typedef struct packed {
    xlen_t wdata;      // destination value
    xlen_t mem_addr;   // load/store address
    xlen_t mem_wdata;  // store data
  } rob_trace_data_t;

  // A trap taken at the head, applied to the CSRs at the end of the cycle.
  typedef struct packed {
    logic       valid;
    logic       is_interrupt;  // asynchronous
    logic [4:0] cause;         // exception or interrupt code
    logic       to_s;          // handled in S mode (delegated)
    xlen_t      epc;           // PC of the trapping or interrupted instruction
    xlen_t      tval;          // trap value
  } trap_event_t;

  // Hardware performance monitoring: mhpmcounter3..(2 + NumHpmCounters) count the event whose
  // number (1..NumHpmEvents) their mhpmevent holds; event number k is bit k - 1 of the event
  // vector (one-cycle pulses, at most one count per event and cycle). doc/registers.rst lists
  // the events.
  localparam int unsigned NumHpmCounters = 8;
  localparam int unsigned NumHpmExtEvents = 10;  // events from other units (elm_commit input)
  localparam int unsigned NumHpmEvents = NumHpmExtEvents + 1;  // and commit's own
  localparam int unsigned HpmEventWidth = 4;  // event number field of mhpmevent

  typedef enum logic [HpmEventWidth-1:0] {
    HpmIcMiss      = 4'd0,  // I-cache line refill requested (event 1)
    HpmDcMiss      = 4'd1,  // D-cache line refill requested (event 2)
    HpmCondMispred = 4'd2,  // conditional branch direction mispredicted (event 3)
    HpmJumpMispred = 4'd3,  // jump or return target mispredicted (event 4)
    HpmUtlbMiss    = 4'd4,  // micro-TLB miss, fetch or load-store (event 5)
    HpmPtwAccess   = 4'd5,  // page-table walker memory access: PTE read or A/D update (event 6)
    HpmLsuRefetch  = 4'd6,  // load-store refetch request (ordering violation, event 7)
    HpmRenameStall = 4'd7,  // decode held by rename (event 8)
    HpmIqFull      = 4'd8,  // an issue queue has no free entry (event 9)
    HpmLoadReplay  = 4'd9,  // speculative load wakeup cancelled: dependents replay (event 10)
    HpmFlush       = 4'd10  // commit flushed the pipeline (trap, xRET, fence, CSR, refetch; 11)
  } hpm_event_e;

  // A CSR write flushes the pipeline when younger instructions may already use the old value:
  // translation and protection (satp, mstatus and sstatus, menvcfg, PMP), FP state (mstatus.FS,
  // frm, fcsr: younger FP operations read frm at issue) and interrupt enables and delegation
  // (mie, mip, mideleg and their S views). Every other CSR is read only by instructions at the
  // ROB head (CSR accesses, xRET, traps), which execute after the write.
  function automatic logic csr_write_flushes(logic [11:0] addr);
    unique casez (addr)
      12'h002, 12'h003: return 1'b1;  // frm, fcsr
      12'h100, 12'h104, 12'h144, 12'h180: return 1'b1;  // sstatus, sie, sip, satp
      12'h300, 12'h303, 12'h304, 12'h30A, 12'h344:
      return 1'b1;  // mstatus, mideleg, mie, menvcfg, mip
      12'h3A?, 12'h3B?, 12'h3C?, 12'h3D?, 12'h3E?: return 1'b1;  // pmpcfg, pmpaddr
      default: return 1'b0;
    endcase
  endfunction

  // Cause codes of ECALL by privilege.
  function automatic exc_cause_e ecall_cause(priv_e priv);
    unique case (priv)
      PrivU:   return ExcEcallU;
      PrivS:   return ExcEcallS;
      default: return ExcEcallM;
    endcase
  endfunction

endpackage : elm_commit_pkg
