// elm_commit: reorder buffer, in-order retirement, precise traps and the CSR file.
//
// Function: keeps every dispatched micro-op in the ROB (elm_rob) until it completes, retires up
//   to Cfg.retire_width per cycle in program order (at most one store, SC or AMO), takes
//   exceptions and interrupts at the ROB head (elm_trap), performs MRET, SRET, WFI, FENCE.I and
//   SFENCE.VMA, and holds the CSRs and privilege level (elm_csr). doc/units/commit.rst
//   specifies the rules. For the safety unit: takes ExcHardwareError before the head while
//   hw_err_i is high, holds every head event while halt_i (safe state) is high, forwards CSRs
//   0x7C0-0x7FF (doc/units/safety.rst).
// Latency: an entry completed in cycle c retires in c + 1 at the earliest (one that completed
//   with an exception traps in c + 2). An interrupt is taken at a head load waiting for a miss
//   one cycle after the head permission is withdrawn (lsu_o.head_valid). A head event decided
//   in cycle t raises flush_o and redirect_o in t + 1 (one cycle); the CSR and privilege
//   updates of the event are visible from t + 1. retire_o and lsu_o.ld_count/st_valid are
//   combinational in the retire cycle; lsu_o.head_valid/head_idx and dc_clean_o are registers
//   (lsu_o.head_*_next their next values); trace_o follows the retire cycle by one cycle.
// Handshakes: dispatch is accepted unconditionally (rename checks rob_free_o); csr_rsp_o answers
//   csr_req_i in the same cycle; sq_drained_i is a level.
module elm_commit
  import elm_pkg::*;
  import elm_commit_pkg::*;
  import elm_mmu_pkg::*;
  import elm_safety_pkg::safety_csr_t;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock, reset and static configuration --------------------------------------------------
    input  logic                               clk_i,            // core clock
    input  logic                               rst_ni,           // reset, active low, async
    input  xlen_t                              hart_id_i,        // mhartid
    // ---- Dispatch from rename -------------------------------------------------------------------
    input  logic        [Cfg.decode_width-1:0] dis_valid_i,      // slot valid (contiguous)
    input  uop_t        [Cfg.decode_width-1:0] dis_uops_i,       // renamed micro-ops
    output rob_idx_t                           rob_tail_o,       // entry of dispatch slot 0
    output logic        [       RobIdxWidth:0] rob_free_o,       // free entries (registered)
    // ---- Completion and branch resolution -------------------------------------------------------
    input  complete_t   [    Cfg.num_alus-1:0] int_cpl_i,        // ALU, branch, mul, div, CSR
    input  complete_t   [    Cfg.num_agus-1:0] mem_cpl_i,        // address pipes
    input  fpu_result_t [                 1:0] fpu_res_i,        // FPU result ports
    input  br_update_t                         br_update_i,      // branch resolution
    // ---- CSR access (ALU 0, instruction at the ROB head) ----------------------------------------
    input  csr_req_t                           csr_req_i,        // access
    output csr_rsp_t                           csr_rsp_o,        // old value, illegal (same cycle)
    input  sfence_ops_t                        sfence_ops_i,     // SFENCE.VMA rs1, rs2 values
    // ---- Safety unit ----------------------------------------------------------------------------
    output csr_req_t                           safe_csr_req_o,   // access in 0x7C0-0x7FF
    input  safety_csr_t                        safe_csr_view_i,  // value of each CSR there
    input  logic                               hw_err_i,         // take ExcHardwareError at head
    input  xlen_t                              hw_err_tval_i,    // its mtval
    output logic                               hw_err_ack_o,     // that trap decided (one cycle)
    input  logic                               halt_i,           // safe state: no head event
    output logic                               wfi_o,            // a WFI waits at the head
    // ---- Retirement -----------------------------------------------------------------------------
    output retire_map_t [Cfg.retire_width-1:0] retire_o,         // mappings to rename
    output commit_lsu_t                        lsu_o,            // loads/store retired, head
    input  logic                               sq_drained_i,     // committed stores all written
    output logic                               dc_clean_o,       // FENCE.I waits: clean D-cache
    input  logic                               dev_start_i,      // device access accepted
    // ---- Flush and redirect ---------------------------------------------------------------------
    output logic                               flush_o,          // drop every in-flight micro-op
    output redirect_t                          redirect_o,       // fetch target, with flush_o
    output logic                               ic_invalidate_o,  // FENCE.I: invalidate I-cache
    output logic                               head_valid_o,     // ROB not empty (registered)
    output bp_meta_t                           head_bp_meta_o,   // predictor state of its head
    // ---- Address translation (MMU) --------------------------------------------------------------
    output mmu_ctrl_t                          mmu_ctrl_o,       // privilege, satp, mstatus, PMP
    output logic                               mmu_flush_o,      // flush that may change context
    output sfence_req_t                        sfence_o,         // SFENCE.VMA retired
    // ---- FP state -------------------------------------------------------------------------------
    output rm_e                                frm_o,            // dynamic rounding mode
    output logic                               fp_enabled_o,     // mstatus.FS != Off
    // ---- Interrupts and time --------------------------------------------------------------------
    input  logic                               irq_m_ext_i,      // machine external (level)
    input  logic                               irq_m_timer_i,    // machine timer (level)
    input  logic                               irq_m_soft_i,     // machine software (level)
    input  logic                               irq_s_ext_i,      // supervisor external (level)
    input  logic                               irq_s_timer_i,    // supervisor timer (level)
    input  logic                               irq_s_soft_i,     // supervisor software (level)
    input  logic                               bus_err_irq_i,    // write-back bus error (pulse)
    input  xlen_t                              time_i,           // platform time
    // ---- Performance monitoring -----------------------------------------------------------------
    input  logic        [ NumHpmExtEvents-1:0] hpm_event_i,      // event pulses (hpm_event_e)
    // ---- Retire trace ---------------------------------------------------------------------------
    output trace_t      [Cfg.retire_width-1:0] trace_o           // one per retire slot
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned CntWidth = $clog2(RetireWidth + 1);

  // What the head does this cycle.
  typedef enum logic [3:0] {
    EvWait    = 4'd0,   // nothing retires (empty, not done, or waiting)
    EvRetire  = 4'd1,   // a group of plain entries retires
    EvIrq     = 4'd2,   // interrupt before the head
    EvExc     = 4'd3,   // exception of the head
    EvRefetch = 4'd4,   // flush and refetch the head
    EvMret    = 4'd5,
    EvSret    = 4'd6,
    EvWfi     = 4'd7,   // WFI retires
    EvFenceI  = 4'd8,   // FENCE.I retires, I-cache invalidated
    EvSfence  = 4'd9,   // SFENCE.VMA retires
    EvCsr     = 4'd10,  // CSR access retires alone
    EvHwErr   = 4'd11   // hardware-error exception before the head (safety unit request)
  } head_event_e;

  // ---------------------------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------------------------
  rob_slot_t       [RetireWidth-1:0] slot;
  bp_meta_t                          head_bp_meta;  // predictor state before the head
  rob_exc_t                          rob_exc;
  logic                              head_valid;
  rob_idx_t                          head_idx;
  logic                              head_valid_next;  // the ROB is not empty in the next cycle
  rob_idx_t                          head_idx_next;  // the head entry in the next cycle
  rob_trace_data_t [RetireWidth-1:0] trace_data;
  logic            [RetireWidth-1:0] trace_mem;
  logic            [   CntWidth-1:0] retire_cnt;
  logic                              flush_d;  // a head event flushes at the end of this cycle
  logic                              flush_q;  // flush cycle

  elm_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dis_valid_i      (dis_valid_i),
      .dis_uops_i       (dis_uops_i),
      .tail_o           (rob_tail_o),
      .free_o           (rob_free_o),
      .int_cpl_i        (int_cpl_i),
      .mem_cpl_i        (mem_cpl_i),
      .fpu_res_i        (fpu_res_i),
      .br_update_i      (br_update_i),
      .retire_cnt_i     (retire_cnt),
      .flush_i          (flush_d),
      .hold_i           (flush_q),
      .head_valid_o     (head_valid),
      .head_idx_o       (head_idx),
      .head_valid_next_o(head_valid_next),
      .head_idx_next_o  (head_idx_next),
      .slot_o           (slot),
      .head_bp_meta_o   (head_bp_meta),
      .exc_o            (rob_exc),
      .trace_data_o     (trace_data),
      .trace_mem_o      (trace_mem)
  );

  // ---------------------------------------------------------------------------------------------
  // CSR file and trap selection
  // ---------------------------------------------------------------------------------------------
  priv_e              priv;
  logic               mstatus_mie;
  logic               mstatus_sie;
  logic               mstatus_tw;
  logic               mstatus_tsr;
  logic               mstatus_tvm;
  logic        [16:0] mip;
  logic        [16:0] mie;
  logic        [16:0] mideleg;
  logic        [15:0] medeleg;
  xlen_t              mtvec;
  xlen_t              stvec;
  xlen_t              mepc;
  xlen_t              sepc;
  trap_event_t        trap;
  logic               mret;
  logic               sret;
  fflags_t            retire_fflags;
  logic               retire_fs_dirty;
  logic               csr_wrote_q;  // the CSR access at the head has written
  logic               csr_wrote_d;
  logic               csr_flush_q;  // that write needs a pipeline flush (csr_write_flushes)
  logic               csr_flush_d;

  elm_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .time_i       (time_i),
      .irq_m_ext_i  (irq_m_ext_i),
      .irq_m_timer_i(irq_m_timer_i),
      .irq_m_soft_i (irq_m_soft_i),
      .irq_s_ext_i  (irq_s_ext_i),
      .irq_s_timer_i(irq_s_timer_i),
      .irq_s_soft_i (irq_s_soft_i),
      .bus_err_irq_i(bus_err_irq_i),
      .csr_req_i    (csr_req_i),
      .csr_en_i     (!flush_q),
      .csr_rsp_o    (csr_rsp_o),
      .safe_req_o   (safe_csr_req_o),
      .safe_view_i  (safe_csr_view_i),
      .retire_cnt_i (retire_cnt),
      .fflags_i     (retire_fflags),
      .fs_dirty_i   (retire_fs_dirty),
      .hpm_event_i  ({flush_q, hpm_event_i}),
      .trap_i       (trap),
      .mret_i       (mret),
      .sret_i       (sret),
      .priv_o       (priv),
      .mstatus_mie_o(mstatus_mie),
      .mstatus_sie_o(mstatus_sie),
      .mstatus_tw_o (mstatus_tw),
      .mstatus_tsr_o(mstatus_tsr),
      .mstatus_tvm_o(mstatus_tvm),
      .mip_o        (mip),
      .mie_o        (mie),
      .mideleg_o    (mideleg),
      .medeleg_o    (medeleg),
      .mtvec_o      (mtvec),
      .stvec_o      (stvec),
      .mepc_o       (mepc),
      .sepc_o       (sepc),
      .frm_o        (frm_o),
      .fp_enabled_o (fp_enabled_o),
      .mmu_ctrl_o   (mmu_ctrl_o)
  );

  logic             irq_valid;
  logic       [4:0] irq_cause;
  logic             irq_to_s;
  xlen_t            irq_target;
  // The interrupt selection and its vector are registered: the head takes the interrupt chosen
  // from the CSR state of the previous cycle. Every change of that state (trap, xRET, CSR write)
  // is followed by a cycle without an interrupt (the flush cycle, or the CSR instruction still
  // at the head), so the registered choice is never stale when it is taken.
  logic             irq_valid_q;
  logic       [4:0] irq_cause_q;
  logic             irq_to_s_q;
  xlen_t            irq_target_q;
  logic             wfi_wake;
  exc_cause_e       exc_cause;
  logic             exc_to_s;
  xlen_t            exc_target;

  elm_trap u_trap (
      .priv_i       (priv),
      .mstatus_mie_i(mstatus_mie),
      .mstatus_sie_i(mstatus_sie),
      .mip_i        (mip),
      .mie_i        (mie),
      .mideleg_i    (mideleg),
      .medeleg_i    (medeleg),
      .mtvec_i      (mtvec),
      .stvec_i      (stvec),
      .irq_valid_o  (irq_valid),
      .irq_cause_o  (irq_cause),
      .irq_to_s_o   (irq_to_s),
      .irq_target_o (irq_target),
      .wfi_wake_o   (wfi_wake),
      .exc_cause_i  (exc_cause),
      .exc_to_s_o   (exc_to_s),
      .exc_target_o (exc_target)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : irq_valid_reg
    if (!rst_ni) begin
      irq_valid_q <= 1'b0;
    end else begin
      irq_valid_q <= irq_valid;
    end
  end

  always_ff @(posedge clk_i) begin : irq_data_regs
    irq_cause_q  <= irq_cause;
    irq_to_s_q   <= irq_to_s;
    irq_target_q <= irq_target;
  end

  // ---------------------------------------------------------------------------------------------
  // Head classification
  // ---------------------------------------------------------------------------------------------
  logic        interruptible;  // no side effect of the head can have started
  logic        sys_illegal;  // xRET, WFI or SFENCE.VMA not allowed at this privilege
  logic        head_exc;  // the head raises an exception
  xlen_t       exc_tval;
  xlen_t       next_pc;  // address after the head instruction
  head_event_e event_sel;

  assign next_pc = slot[0].payload.pc + (slot[0].payload.is_rvc ? 64'd2 : 64'd4);

  // At-head operations (AMO, LR, SC, SFENCE.VMA) may have executed once they had the head
  // permission; an incomplete store may be a device store under way; a completed device load
  // has had its side effect. A CSR instruction at the head may be interrupted until it writes:
  // it has not written and makes no access in this cycle (an interrupt enabled by the CSR write
  // just before it is taken here, as the privileged specification requires).
  //
  // Head permission (lsu_o.head_valid): at-head micro-ops issue, device loads and device or
  // crossing stores start only in a cycle in which it is high for their ROB entry. With a trap
  // pending, commit withdraws it (head_hold) from the first cycle of every new head: after a
  // retirement, while the ROB is empty, and while the head is one that the hold makes
  // interruptible. A head that has never had the permission (head_fresh) has no side effect
  // under way, whatever it is, and is interrupted; so a stream of AMOs, LR/SC pairs or device
  // stores, each of which must finish once started, delays an interrupt by at most the one
  // that holds the permission when the interrupt arrives.
  //
  // A load at the head that has not completed (a cacheable load waiting for its miss, or a
  // device load not yet sent) is interrupted even when it had the permission: commit withdraws
  // it (lsu_o.head_valid low from the next cycle), so that no device load can start, and in
  // that next cycle takes the trap unless a device access was accepted (dev_start_i) since the
  // head last changed: that access belongs to the head, whose side effect has happened, so it
  // must complete and retire. The load is squashed by the flush and executes again after the
  // handler. Only a device load already sent delays the trap, until it completes (bounded by
  // the bus response timeout when one is set).
  logic csr_head_clean;  // CSR instruction at the head with no write made or starting
  logic ld_head_wait;  // the head is a load still executing
  logic head_hold_q;  // head permission withdrawn in this cycle (a trap is pending)
  logic head_hold_d;
  logic head_granted_q;  // the head permission was given to the current head
  logic head_granted_d;
  logic head_fresh;  // the head has never had the permission and does not get it now
  logic head_change;  // the head entry changes at the end of this cycle
  logic head_perm_q;  // head permission (lsu_o.head_valid), registered
  logic dc_clean_q;  // D-cache clean request of a FENCE.I at the head (dc_clean_o), registered
  logic head_perm_d;
  logic dev_busy_q;  // a device access for the current head was accepted
  logic dev_busy_d;
  logic ld_head_quiet;  // the waiting head load cannot have started a device access

  assign csr_head_clean = slot[0].payload.is_csr && !csr_wrote_q && !csr_req_i.valid;
  assign ld_head_wait = slot[0].valid && slot[0].payload.is_load && !slot[0].payload.at_head
                        && !slot[0].done;
  assign head_fresh = slot[0].valid && head_hold_q && !head_granted_q;
  // With the head permission withdrawn no device access can start for the head (device loads
  // start only at the head, and a device store is performed before it retires, so none older
  // than a head load exists); an assertion checks dev_start_i.
  assign ld_head_quiet = ld_head_wait && head_hold_q && !dev_busy_q;
  assign interruptible = head_fresh
                         || (slot[0].valid
                             && (csr_head_clean || (!slot[0].payload.at_head
                                                    && !slot[0].payload.is_csr))
                             && (!(slot[0].payload.is_mem && !slot[0].done) || ld_head_quiet)
                             && !(slot[0].done && slot[0].dev_ld));

  assign head_change = flush_q || flush_d || (retire_cnt != '0);

  // The hold is kept only where it makes the head interruptible in the next cycle (or the head
  // changes, or the ROB is empty), so a head it cannot help (a store or AMO that had the
  // permission, a device load already sent) gets the permission back and completes.
  assign head_hold_d = (irq_valid_q || hw_err_i) && !flush_q && !halt_i
                       && (ld_head_wait || head_fresh || !slot[0].valid || (retire_cnt != '0));

  // The permission is registered: the LSU and the issue queues see it, and the head index, from
  // flops (their at-head checks are the path), and get both next values for flags of their own.
  assign head_perm_d = head_valid_next && !head_hold_d;

  always_comb begin : head_granted_next
    head_granted_d = head_granted_q || lsu_o.head_valid;
    if (head_change) begin
      head_granted_d = 1'b0;
    end
  end

  // Device accesses start only for the head (one at a time), so the flag holds until the head
  // changes: a retirement or a flush.
  always_comb begin : dev_busy_next
    dev_busy_d = dev_busy_q;
    if (dev_start_i) begin
      dev_busy_d = 1'b1;
    end else if (flush_q || (retire_cnt != '0)) begin
      dev_busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : head_hold_regs
    if (!rst_ni) begin
      head_hold_q    <= 1'b0;
      head_perm_q    <= 1'b0;
      head_granted_q <= 1'b0;
      dev_busy_q     <= 1'b0;
    end else begin
      head_hold_q    <= head_hold_d;
      head_perm_q    <= head_perm_d;
      head_granted_q <= head_granted_d;
      dev_busy_q     <= dev_busy_d;
    end
  end

  always_comb begin : sys_check
    unique case (slot[0].payload.sys_op)
      SysMret:   sys_illegal = (priv != PrivM);
      SysSret:   sys_illegal = (priv == PrivU) || ((priv == PrivS) && mstatus_tsr);
      SysWfi:    sys_illegal = (priv == PrivU) || ((priv != PrivM) && mstatus_tw);
      SysSfence: sys_illegal = (priv == PrivU) || ((priv == PrivS) && mstatus_tvm);
      default:   sys_illegal = 1'b0;
    endcase
  end

  assign head_exc = slot[0].exc || sys_illegal || (slot[0].payload.sys_op == SysEcall)
                    || (slot[0].payload.sys_op == SysEbreak);

  // Cause: decode exception, else ECALL/EBREAK, else illegal xRET/WFI/SFENCE, else execution.
  always_comb begin : exc_cause_sel
    exc_cause = rob_exc.cause;
    if (sys_illegal) begin
      exc_cause = ExcIllegalInsn;
    end
    if (slot[0].payload.sys_op == SysEbreak) begin
      exc_cause = ExcBreakpoint;
    end
    if (slot[0].payload.sys_op == SysEcall) begin
      exc_cause = ecall_cause(priv);
    end
    if (slot[0].payload.dec_exc && (slot[0].payload.sys_op != SysEcall)
        && (slot[0].payload.sys_op != SysEbreak)) begin
      exc_cause = slot[0].payload.dec_cause;
    end
  end

  always_comb begin : exc_tval_sel
    unique case (exc_cause)
      ExcIllegalInsn:                  exc_tval = {32'b0, slot[0].payload.insn};
      ExcBreakpoint:                   exc_tval = slot[0].payload.pc;
      ExcEcallU, ExcEcallS, ExcEcallM: exc_tval = '0;
      ExcInsnMisaligned, ExcInsnAccessFault, ExcInsnPageFault: begin
        exc_tval = rob_exc.tval;
        if (slot[0].payload.dec_exc) begin
          exc_tval = slot[0].payload.pc + (slot[0].payload.dec_exc_hi ? 64'd2 : 64'd0);
        end
      end
      default:                         exc_tval = rob_exc.tval;
    endcase
  end

  // A waiting WFI at the head (for the watchdog's pause).
  logic wfi_head;

  assign wfi_head = slot[0].valid && slot[0].done && !head_exc && !slot[0].refetch
                    && (slot[0].payload.sys_op == SysWfi);

  // To the safety unit: the hardware-error trap is decided; WFI waits (watchdog pause).
  always_comb begin : safety_status
    hw_err_ack_o = (event_sel == EvHwErr);
    wfi_o        = wfi_head && (event_sel == EvWait);
  end

  // The safety unit's halt (safe state) stops every head event: nothing retires or traps.
  always_comb begin : event_select
    event_sel = EvWait;
    if (!flush_q && slot[0].valid && !halt_i) begin
      if (wfi_head) begin
        // WFI retires as soon as an interrupt is pending in mie, or a hardware error is
        // requested; an enabled interrupt or the error is then taken before the next
        // instruction.
        event_sel = (wfi_wake || hw_err_i) ? EvWfi : EvWait;
      end else if (hw_err_i && interruptible) begin
        // Above every interrupt: an uncorrectable error with no instruction of its own.
        event_sel = EvHwErr;
      end else if (irq_valid_q && interruptible) begin
        event_sel = EvIrq;
      end else if (slot[0].done) begin
        if (head_exc) begin
          event_sel = EvExc;
        end else if (slot[0].refetch) begin
          event_sel = EvRefetch;
        end else begin
          unique case (slot[0].payload.sys_op)
            SysMret:   event_sel = EvMret;
            SysSret:   event_sel = EvSret;
            SysFenceI: event_sel = (sq_drained_i && dc_clean_q) ? EvFenceI : EvWait;
            SysSfence: event_sel = sq_drained_i ? EvSfence : EvWait;
            default:   event_sel = slot[0].payload.is_csr ? EvCsr : EvRetire;
          endcase
        end
      end
    end
  end

  // A FENCE.I ready to retire asks the LSU to write back the dirty D-cache lines first; it
  // retires when sq_drained_i reports them written. The request is registered (it holds the LSU
  // pipes and the walker port, whose lookups are the path): it rises in the cycle after the
  // FENCE.I is ready at the head and falls in the cycle after the head changes. The FENCE.I
  // waits for the registered request, so sq_drained_i counts only once the LSU has seen it.
  logic fencei_ready;  // a FENCE.I at the head is ready to retire
  logic dc_clean_d;

  assign fencei_ready = !flush_q && slot[0].valid && slot[0].done && !head_exc
                        && !slot[0].refetch && (slot[0].payload.sys_op == SysFenceI);
  assign dc_clean_d = fencei_ready && !head_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin : dc_clean_reg
    if (!rst_ni) begin
      dc_clean_q <= 1'b0;
    end else begin
      dc_clean_q <= dc_clean_d;
    end
  end

  assign dc_clean_o = dc_clean_q;

  // ---------------------------------------------------------------------------------------------
  // Retire selection: leading plain entries, at most one store
  // ---------------------------------------------------------------------------------------------
  logic [RetireWidth-1:0] retire_mask;

  always_comb begin : retire_select
    logic run;
    logic store_seen;
    run         = (event_sel == EvRetire);
    store_seen  = 1'b0;
    retire_mask = '0;
    for (int k = 0; k < RetireWidth; k++) begin
      if (!slot[k].valid || !slot[k].done || slot[k].exc || slot[k].refetch
          || (slot[k].payload.sys_op != SysNone) || slot[k].payload.is_csr
          || (slot[k].payload.is_store && store_seen)) begin
        run = 1'b0;
      end
      // While a hardware error is requested only the head retires (a head that cannot be
      // interrupted, such as a finished device load): a younger instruction may be the reader
      // of the failing register and must take the exception, not retire with the head.
      if ((k != 0) && hw_err_i) begin
        run = 1'b0;
      end
      retire_mask[k] = run;
      store_seen     = store_seen || slot[k].payload.is_store;
    end
    unique case (event_sel)
      EvMret, EvSret, EvWfi, EvFenceI, EvSfence, EvCsr: retire_mask[0] = 1'b1;
      default: ;
    endcase
  end

  always_comb begin : retire_count
    retire_cnt = '0;
    for (int k = 0; k < RetireWidth; k++) begin
      retire_cnt = retire_cnt + CntWidth'(retire_mask[k]);
    end
  end

  always_comb begin : retire_outputs
    logic [2:0] ld_count;
    ld_count        = '0;
    lsu_o.st_valid  = 1'b0;
    retire_fflags   = '0;
    retire_fs_dirty = 1'b0;
    for (int k = 0; k < RetireWidth; k++) begin
      retire_o[k].valid      = retire_mask[k];
      retire_o[k].rd_type    = slot[k].payload.rd_type;
      retire_o[k].rd         = slot[k].payload.rd;
      retire_o[k].pdst       = slot[k].payload.pdst;
      retire_o[k].stale_pdst = slot[k].payload.stale_pdst;
      if (retire_mask[k]) begin
        ld_count = ld_count + 3'(slot[k].payload.is_load);
        lsu_o.st_valid = lsu_o.st_valid || slot[k].payload.is_store;
        retire_fflags = retire_fflags | slot[k].fflags;
        retire_fs_dirty = retire_fs_dirty || (slot[k].payload.rd_type == RegFp)
                          || (slot[k].fflags != '0);
      end
    end
    lsu_o.ld_count        = ld_count;
    lsu_o.head_valid      = head_perm_q;
    lsu_o.head_idx        = head_idx;
    lsu_o.head_valid_next = head_perm_d;
    lsu_o.head_idx_next   = head_idx_next;
  end

  // ---------------------------------------------------------------------------------------------
  // Trap, return and flush
  // ---------------------------------------------------------------------------------------------
  always_comb begin : trap_event
    trap              = '0;
    trap.epc          = slot[0].payload.pc;
    trap.valid        = (event_sel == EvIrq) || (event_sel == EvExc) || (event_sel == EvHwErr);
    trap.is_interrupt = (event_sel == EvIrq);
    trap.cause        = (event_sel == EvIrq) ? irq_cause_q : 5'(exc_cause);
    trap.to_s         = (event_sel == EvIrq) ? irq_to_s_q : exc_to_s;
    trap.tval         = (event_sel == EvIrq) ? '0 : exc_tval;
    // The hardware error is never delegated (cause 19 is beyond medeleg).
    if (event_sel == EvHwErr) begin
      trap.cause = 5'(ExcHardwareError);
      trap.to_s  = 1'b0;
      trap.tval  = hw_err_tval_i;
    end
  end

  assign mret = (event_sel == EvMret);
  assign sret = (event_sel == EvSret);

  xlen_t    redirect_target_d;
  xlen_t    redirect_target_q;
  bp_meta_t redirect_bp_meta_q;  // predictor state before the flushed head instruction
  logic  ic_invalidate_q;
  logic  mmu_flush_q;  // the flush is not a refetch of the head
  logic  sfence_q;  // SFENCE.VMA retired in the previous cycle

  always_comb begin : flush_next
    flush_d           = 1'b1;
    redirect_target_d = next_pc;
    unique case (event_sel)
      EvIrq:              redirect_target_d = irq_target_q;
      EvExc:              redirect_target_d = exc_target;
      EvHwErr:            redirect_target_d = {mtvec[XLen-1:2], 2'b00};
      EvRefetch:          redirect_target_d = slot[0].payload.pc;
      EvMret:             redirect_target_d = mepc;
      EvSret:             redirect_target_d = sepc;
      EvFenceI, EvSfence: redirect_target_d = next_pc;
      EvCsr:              flush_d = csr_flush_q;
      default:            flush_d = 1'b0;
    endcase
  end

  // The CSR access at the head wrote; it flushes when it retires if the CSR is one whose new
  // value younger instructions may already have missed (csr_write_flushes).
  always_comb begin : csr_wrote_next
    csr_wrote_d = csr_wrote_q;
    csr_flush_d = csr_flush_q;
    if (csr_req_i.valid && !flush_q && csr_req_i.write && !csr_rsp_o.illegal) begin
      csr_wrote_d = 1'b1;
      csr_flush_d = csr_write_flushes(csr_req_i.addr);
    end
    if (event_sel == EvCsr || flush_d) begin
      csr_wrote_d = 1'b0;
      csr_flush_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : flush_regs
    if (!rst_ni) begin
      flush_q         <= 1'b0;
      ic_invalidate_q <= 1'b0;
      csr_wrote_q     <= 1'b0;
      csr_flush_q     <= 1'b0;
      mmu_flush_q     <= 1'b0;
      sfence_q        <= 1'b0;
    end else begin
      flush_q         <= flush_d;
      ic_invalidate_q <= (event_sel == EvFenceI);
      csr_wrote_q     <= csr_wrote_d;
      csr_flush_q     <= csr_flush_d;
      mmu_flush_q     <= flush_d && (event_sel != EvRefetch);
      sfence_q        <= (event_sel == EvSfence);
    end
  end

  always_ff @(posedge clk_i) begin : redirect_reg
    if (flush_d) begin
      redirect_target_q  <= redirect_target_d;
      redirect_bp_meta_q <= head_bp_meta;
    end
  end

  // Every flush repairs the front end's history and return stack from the predictor state
  // recorded before the head instruction (from_branch with cf_kind = CfNone: history =
  // spec_ghist, return stack pointer and top restored, no push or pop). That is the state
  // after the head as well when the head retires in the flush (xRET, fences, CSR write): none
  // of these is a branch. Without it, the history and return stack would keep the updates of
  // the squashed younger path.
  always_comb begin : redirect_out
    redirect_o             = '0;
    redirect_o.valid       = flush_q;
    redirect_o.target      = redirect_target_q;
    redirect_o.from_branch = 1'b1;
    redirect_o.bp_meta     = redirect_bp_meta_q;
    redirect_o.taken       = 1'b0;
    redirect_o.cf_kind     = CfNone;
    redirect_o.link        = '0;
  end

  assign flush_o         = flush_q;
  assign ic_invalidate_o = ic_invalidate_q;
  // The front end keeps its return stack's pushes within reach of the oldest instruction.
  assign head_valid_o    = head_valid;
  assign head_bp_meta_o  = head_bp_meta;

  // The MMU drops its fault records on a flush that may change the translation context (trap,
  // xRET, CSR write, fences); a refetch of the head keeps them, so that the refetched access
  // finds the fault of the walk its first pass started.
  assign mmu_flush_o     = mmu_flush_q;

  // SFENCE.VMA: ALU 0 executes it at the head and hands its rs1 (virtual address) and rs2 (ASID)
  // values next to the CSR path; they are kept until it retires, when the register numbers of the
  // instruction tell which forms apply (x0 or not). The fence comes with the flush, before the
  // next instruction is fetched; the store queue has drained (the head waited for sq_drained_i).
  xlen_t        sf_vaddr_q;
  logic  [15:0] sf_asid_q;
  logic         sf_rs1_nz_q;
  logic         sf_rs2_nz_q;

  always_ff @(posedge clk_i) begin : sfence_operand_regs
    if (sfence_ops_i.valid && !flush_q) begin
      sf_vaddr_q <= sfence_ops_i.vaddr;
      sf_asid_q  <= sfence_ops_i.asid;
    end
    if (event_sel == EvSfence) begin
      sf_rs1_nz_q <= (slot[0].payload.insn[19:15] != 5'd0);
      sf_rs2_nz_q <= (slot[0].payload.insn[24:20] != 5'd0);
    end
  end

  always_comb begin : sfence_out
    sfence_o        = '0;
    sfence_o.valid  = sfence_q;
    sfence_o.rs1_nz = sf_rs1_nz_q;
    sfence_o.rs2_nz = sf_rs2_nz_q;
    sfence_o.vaddr  = sf_vaddr_q;
    sfence_o.asid   = sf_asid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Retire trace: slot fields registered; data fields from the ROB trace RAMs of the same cycle
  // ---------------------------------------------------------------------------------------------
  trace_t [RetireWidth-1:0] trace_d;
  trace_t [RetireWidth-1:0] trace_q;

  always_comb begin : trace_next
    trace_d = '0;
    for (int k = 0; k < RetireWidth; k++) begin
      trace_d[k].valid     = retire_mask[k];
      trace_d[k].pc        = slot[k].payload.pc;
      trace_d[k].insn      = slot[k].payload.insn;
      trace_d[k].priv      = priv;
      trace_d[k].rd_valid  = (slot[k].payload.rd_type != RegNone);
      trace_d[k].rd_fp     = (slot[k].payload.rd_type == RegFp);
      trace_d[k].rd        = slot[k].payload.rd;
      trace_d[k].mem_valid = slot[k].payload.is_load || slot[k].payload.is_store;
      trace_d[k].mem_we    = slot[k].payload.is_store;
      trace_d[k].mem_size  = slot[k].payload.mem_size;
    end
    if (trap.valid) begin
      trace_d[0].valid     = 1'b1;
      trace_d[0].rd_valid  = 1'b0;
      trace_d[0].rd_fp     = 1'b0;
      trace_d[0].mem_valid = 1'b0;
      trace_d[0].mem_we    = 1'b0;
      trace_d[0].trap      = 1'b1;
      trace_d[0].intr      = trap.is_interrupt;
      trace_d[0].cause     = {1'b0, trap.cause};
      trace_d[0].tval      = trap.tval;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : trace_regs
    if (!rst_ni) begin
      trace_q <= '0;
    end else begin
      trace_q <= trace_d;
    end
  end

  // SC: opcode AMO, funct5 00011.
  function automatic logic is_sc(logic [4:0] funct5, logic [6:0] opcode);
    return (opcode == 7'b0101111) && (funct5 == 5'b00011);
  endfunction

  always_comb begin : trace_out
    logic sc_failed;
    sc_failed = 1'b0;
    trace_o   = trace_q;
    for (int k = 0; k < RetireWidth; k++) begin
      if (trace_q[k].valid && !trace_q[k].trap) begin
        trace_o[k].rd_wdata = trace_q[k].rd_valid ? trace_data[k].wdata : '0;
        if (trace_q[k].mem_valid && trace_mem[k]) begin
          trace_o[k].mem_addr  = trace_data[k].mem_addr;
          trace_o[k].mem_wdata = trace_q[k].mem_we ? trace_data[k].mem_wdata : '0;
        end
        // A store-conditional that failed (nonzero result) wrote nothing.
        sc_failed = is_sc(trace_q[k].insn[31:27], trace_q[k].insn[6:0]) &&
            (trace_data[k].wdata != '0);
        if (sc_failed) begin
          trace_o[k].mem_valid = 1'b0;
          trace_o[k].mem_we    = 1'b0;
          trace_o[k].mem_addr  = '0;
          trace_o[k].mem_wdata = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (RetireWidth < 1 || RetireWidth > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "elm_commit: Cfg.retire_width must be 1 to MaxWidth");
  end
  if (Cfg.num_alus < 1 || Cfg.num_agus < 1) begin : gen_chk_ports
    $fatal(1, "elm_commit: Cfg.num_alus and Cfg.num_agus must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  logic [RetireWidth-1:0] slot_is_store;
  for (genvar gk = 0; gk < RetireWidth; gk++) begin : gen_slot_store
    assign slot_is_store[gk] = slot[gk].payload.is_store;
  end

  a_flush_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |=> !flush_q)
  else $error("elm_commit: flush longer than one cycle");

  a_retire_contig :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((retire_mask & (retire_mask + 1'b1)) == '0))
  else $error("elm_commit: retire slots not contiguous from slot 0");

  a_one_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retire_mask & slot_is_store))
  else $error("elm_commit: more than one store retires");

  a_exc_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (event_sel == EvExc && slot[0].exc && !slot[0].payload.dec_exc)
      |-> (rob_exc.valid && rob_exc.idx == head_idx))
  else $error("elm_commit: head exception without its record");

  a_csr_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (csr_req_i.valid && !flush_q) |-> (slot[0].valid && slot[0].payload.is_csr && !slot[0].done))
  else $error("elm_commit: CSR access while the head is not an incomplete CSR instruction");

  a_no_event_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> (event_sel == EvWait))
  else $error("elm_commit: head event during the flush cycle");

  // The registered interrupt choice is taken only when the CSR state did not change in the
  // cycle it was made (an illegal CSR write changes nothing and leaves the head interruptible).
  a_irq_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (event_sel == EvIrq) |-> !$past(
      trap.valid || mret || sret || (csr_req_i.valid && csr_req_i.write && !csr_rsp_o.illegal)
  ))
  else $error("elm_commit: interrupt taken from a choice made before a CSR state change");

  a_hw_err_head_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hw_err_i |-> (retire_cnt <= CntWidth'(1)))
  else $error("elm_commit: a younger instruction retired while a hardware error is requested");

  a_hw_err_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hw_err_ack_o |-> (hw_err_i && !halt_i))
  else $error("elm_commit: hardware-error trap without a request");

  a_halt_no_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    halt_i |-> ((retire_mask == '0) && !trap.valid))
  else $error("elm_commit: retirement or trap while halted");

  // A waiting head load is interrupted only with the head permission withdrawn and no device
  // access under way.
  a_irq_load_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((event_sel == EvIrq || event_sel == EvHwErr) && ld_head_wait)
      |-> (head_hold_q && !dev_busy_q && !dev_start_i && !lsu_o.head_valid))
  else $error("elm_commit: waiting head load interrupted while it may access a device");

  // An at-head micro-op that may have executed, or an incomplete store that may be a device
  // store under way, is interrupted only if it never had the head permission.
  a_irq_started_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((event_sel == EvIrq || event_sel == EvHwErr)
     && ((slot[0].payload.at_head && !csr_head_clean)
         || (slot[0].payload.is_store && !slot[0].done)))
      |-> (head_hold_q && !head_granted_q && !lsu_o.head_valid))
  else $error("elm_commit: interrupt at a head that may have started its access");

  a_dev_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_start_i |-> !dev_busy_q)
  else $error("elm_commit: second device access for one head");

  a_trap_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({trap.valid, mret, sret}))
  else $error("elm_commit: trap and xRET in one cycle");

  // The registered head permission equals the compare it replaces, and the next-cycle head
  // information given to the at-head flags of the consumers is the next cycle's.
  a_head_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_o.head_valid == (head_valid && !head_hold_q))
  else $error("elm_commit: registered head permission differs from the ROB and the hold");

  a_head_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ((lsu_o.head_valid == $past(
      lsu_o.head_valid_next
  )) && (lsu_o.head_idx == $past(
      lsu_o.head_idx_next
  ))))
  else $error("elm_commit: next-cycle head information differs from the next cycle's head");

  // The registered clean request stands only while its FENCE.I is ready at the head, and the
  // FENCE.I retires only with it.
  a_dc_clean_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_clean_q |-> fencei_ready)
  else $error("elm_commit: clean request without a ready FENCE.I at the head");

  a_fencei_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (event_sel == EvFenceI) |-> dc_clean_q)
  else $error("elm_commit: FENCE.I retired without the clean request");
`endif

endmodule : elm_commit
