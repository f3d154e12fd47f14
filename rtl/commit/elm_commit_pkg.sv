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

  // Cause codes of ECALL by privilege.
  function automatic exc_cause_e ecall_cause(priv_e priv);
    unique case (priv)
      PrivU:   return ExcEcallU;
      PrivS:   return ExcEcallS;
      default: return ExcEcallM;
    endcase
  endfunction

endpackage : elm_commit_pkg
