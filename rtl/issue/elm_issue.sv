// elm_issue: issue queues, busy tables, physical register files and register read.
//
// Function: dispatch (elm_issue_dispatch: busy tables, routing) writes micro-ops into the
//   integer (elm_iq_age, one port per ALU, the ALU chosen at select), memory (elm_iq_mem,
//   oldest ready first, one port per address pipe) and FP (elm_iq_age, two ports) queues, each
//   with a payload of its own (elm_issue_pkg); sources start from the busy tables' flops, and
//   the queues add the dispatch cycle's cancels and wakeups. Wakeups: integer single-cycle at
//   select, multiplier/divider (muldiv_wakeup_i), loads in AG (ld_wakeup_i, cancelled by
//   ld_cancel_i in DC2), FPU (fpu_wakeup_i). The RF stage reads both register files with
//   same-cycle bypass of every write port and registers issue_t with final operands. Both
//   files keep a parity bit per register; a source read from the array with a parity error
//   marks an integer-queue micro-op with ExcHardwareError (uop.exc_valid: elm_exec completes
//   it with the exception) and reports one event per file (rf_err_o, registered; trap set when
//   a memory or FPU micro-op read it: the safety unit then requests the trap at the ROB head,
//   rf_err_mask_o gives the oldest such reader's branch mask).
// Latency: dispatch c, select c + 1 at the earliest, RF c + 2, issue_t valid in c + 3 (EX).
// Handshakes: dispatch is unconditional (rename checks *_iq_free_o, registered); agu_ready_i
//   and fpu_ready_i are sampled in the select cycle; div_busy_i, div_wb_req_i and
//   muldiv_stall_i from elm_exec gate selection of divides and multiplies.
module elm_issue
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                clk_i,            // clock
    input  logic                                rst_ni,           // asynchronous reset, active low
    // ---- Dispatch -------------------------------------------------------------------------
    input  logic         [Cfg.decode_width-1:0] dis_valid_i,      // slot dispatches
    input  uop_t         [Cfg.decode_width-1:0] dis_uops_i,       // renamed micro-ops
    output logic         [                 4:0] int_iq_free_o,    // free integer queue entries
    output logic         [                 4:0] mem_iq_free_o,    // free memory queue entries
    output logic         [                 4:0] fp_iq_free_o,     // free FP queue entries
    // ---- Issue to execution units ---------------------------------------------------------
    output issue_t       [    Cfg.num_alus-1:0] alu_issue_o,      // to elm_exec, one per ALU
    output issue_t       [    Cfg.num_agus-1:0] mem_issue_o,      // to the address pipes
    input  logic         [    Cfg.num_agus-1:0] agu_ready_i,      // pipe takes a micro-op
    output issue_t       [                 1:0] fp_issue_o,       // to the FPU: FMA, misc
    input  fpu_ready_t                          fpu_ready_i,      // FPU pipes that take one
    // ---- Integer execution ----------------------------------------------------------------
    input  prf_write_t   [    Cfg.num_alus-1:0] int_wr_i,         // single-cycle ALU results
    input  prf_write_t                          muldiv_wr_i,      // multiplier/divider result
    input  wakeup_t                             muldiv_wakeup_i,  // multiplier/divider wakeup
    input  logic                                div_busy_i,       // divider holds or gets one
    input  logic                                div_wb_req_i,     // divider waits for a slot
    input  logic                                muldiv_stall_i,   // completion buffer full
    // ---- Load-store unit ------------------------------------------------------------------
    input  load_result_t [    Cfg.num_agus-1:0] ld_res_i,         // load results (DC2)
    input  wakeup_t      [    Cfg.num_agus-1:0] ld_wakeup_i,      // load wakeups (AG)
    input  wakeup_t      [    Cfg.num_agus-1:0] ld_cancel_i,      // load cancels (DC2)
    // ---- FPU ------------------------------------------------------------------------------
    input  fpu_result_t  [                 1:0] fpu_res_i,        // FPU results
    input  wakeup_t      [                 1:0] fpu_wakeup_i,     // FPU wakeups
    input  wakeup_t                             fma_wakeup_i,     // early FMA wakeup (FP queue)
    // ---- Branch resolution, flush, commit -------------------------------------------------
    input  br_update_t                          br_update_i,      // resolution (from elm_exec)
    input  logic                                flush_i,          // drop every micro-op
    input  commit_lsu_t                         commit_i,         // ROB head for at_head uops
    input  rm_e                                 frm_i,            // dynamic rounding mode
    // ---- Register-file parity and injection (safety unit): [0] integer, [1] FP file -------
    input  logic         [                 1:0] rf_inj_arm_i,     // corrupt the next write
    input  preg_t        [                 1:0] rf_inj_preg_i,    // ... of this register
    input  logic         [                15:0] rf_inj_bit0_i,    // bit over {parity, data}, x 2
    input  logic         [                 1:0] rf_inj_double_i,  // also invert bit1
    input  logic         [                15:0] rf_inj_bit1_i,    // second bit, x 2
    output logic         [                 1:0] rf_inj_fire_o,    // corrupted word written
    output array_err_t   [                 1:0] rf_err_o,         // parity error read (RF + 1)
    output logic         [                 1:0] rf_err_trap_o,    // ... by a memory or FPU uop
    output br_mask_t     [                 1:0] rf_err_mask_o     // ... oldest such uop's mask
);

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned IntIqEntries = Cfg.int_iq_entries;
  localparam int unsigned MemIqEntries = Cfg.mem_iq_entries;
  localparam int unsigned FpIqEntries = Cfg.fp_iq_entries;
  localparam int unsigned NumIntPregs = Cfg.int_pregs;
  localparam int unsigned NumFpPregs = Cfg.fp_pregs;
  localparam int unsigned LastAlu = NumAlus - 1;  // multiplier and divider
  localparam int unsigned NumFpuPorts = 2;
  // Register file ports
  localparam int unsigned IntRdAgu = 2 * NumAlus;  // first address-pipe read port
  localparam int unsigned IntRdFp = 2 * NumAlus + 2 * NumAgus;  // FP misc port integer operand
  localparam int unsigned NumIntRd = IntRdFp + 1;
  localparam int unsigned IntWrMulDiv = NumAlus;  // multiplier/divider write port
  localparam int unsigned IntWrLoad = NumAlus + 1;  // first load write port
  localparam int unsigned IntWrFpu = NumAlus + 1 + NumAgus;  // FPU port 1 (integer results)
  localparam int unsigned NumIntWr = NumAlus + 1 + NumAgus + 1;
  localparam int unsigned FpRdMisc = 3;  // FP misc port: rs1, rs2 (FMA port: 0..2)
  localparam int unsigned FpRdAgu = 5;  // first store-data read port
  localparam int unsigned NumFpRd = 5 + NumAgus;
  localparam int unsigned NumFpPorts = 2;  // FP issue ports: FMA pipe, misc and divide/sqrt
  localparam int unsigned NumFpWr = NumAgus + NumFpuPorts;
  // Wakeup bus positions
  localparam int unsigned WakeSel = 0;
  localparam int unsigned WakeMulDiv = elm_cfg_pkg::MaxAlus;
  localparam int unsigned WakeLoad = elm_cfg_pkg::MaxAlus + 1;
  localparam int unsigned WakeFpu = elm_cfg_pkg::MaxAlus + 1 + elm_cfg_pkg::MaxAgus;

  // ---------------------------------------------------------------------------------------
  // Wakeup buses and cancels
  // ---------------------------------------------------------------------------------------
  spec_wakeup_t [MaxWake-1:0] wake;  // every bus but the early FMA wakeup
  spec_wakeup_t [MaxWake-1:0] wake_fp;  // with the early FMA wakeup (FP queue only)
  spec_wakeup_t [NumAlus-1:0] int_sel_wake;
  ld_dep_t                    cancel;

  always_comb begin : wake_buses
    wake   = '0;
    cancel = '0;
    for (int unsigned p = 0; p < NumAlus; p++) begin
      wake[WakeSel+p] = int_sel_wake[p];
    end
    wake[WakeMulDiv].valid = muldiv_wakeup_i.valid;
    wake[WakeMulDiv].fp    = muldiv_wakeup_i.fp;
    wake[WakeMulDiv].pdst  = muldiv_wakeup_i.pdst;
    for (int unsigned a = 0; a < NumAgus; a++) begin
      wake[WakeLoad+a].valid     = ld_wakeup_i[a].valid;
      wake[WakeLoad+a].fp        = ld_wakeup_i[a].fp;
      wake[WakeLoad+a].pdst      = ld_wakeup_i[a].pdst;
      wake[WakeLoad+a].ld_new[a] = 1'b1;
      cancel[a]                  = ld_cancel_i[a].valid;
    end
    for (int unsigned f = 0; f < NumFpuPorts; f++) begin
      wake[WakeFpu+f].valid = fpu_wakeup_i[f].valid;
      wake[WakeFpu+f].fp    = fpu_wakeup_i[f].fp;
      wake[WakeFpu+f].pdst  = fpu_wakeup_i[f].pdst;
    end
    wake[WakeFmaEarly] = '0;
    wake_fp = wake;
    wake_fp[WakeFmaEarly].valid = fma_wakeup_i.valid && fma_wakeup_i.fp;
    wake_fp[WakeFmaEarly].fp = 1'b1;
    wake_fp[WakeFmaEarly].pdst = fma_wakeup_i.pdst;
  end

  // Dispatch: per-queue allocation slots in program order, integer port assignment
  // ---------------------------------------------------------------------------------------
  logic       [DecodeWidth-1:0]      int_alloc_valid;
  uop_t       [DecodeWidth-1:0]      int_alloc_uop;
  alloc_src_t [DecodeWidth-1:0][1:0] int_alloc_src;
  logic       [DecodeWidth-1:0][1:0] int_alloc_fp;
  preg_t      [DecodeWidth-1:0][1:0] int_alloc_tag;
  logic       [DecodeWidth-1:0][1:0] int_alloc_cls;
  logic       [DecodeWidth-1:0]      int_alloc_wake;
  logic       [DecodeWidth-1:0]      mem_alloc_valid;
  uop_t       [DecodeWidth-1:0]      mem_alloc_uop;
  alloc_src_t [DecodeWidth-1:0][1:0] mem_alloc_src;
  logic       [DecodeWidth-1:0][1:0] mem_alloc_fp;
  preg_t      [DecodeWidth-1:0][1:0] mem_alloc_tag;
  logic       [DecodeWidth-1:0]      fp_alloc_valid;
  uop_t       [DecodeWidth-1:0]      fp_alloc_uop;
  alloc_src_t [DecodeWidth-1:0][2:0] fp_alloc_src;
  logic       [DecodeWidth-1:0][2:0] fp_alloc_fp;
  preg_t      [DecodeWidth-1:0][2:0] fp_alloc_tag;
  logic       [DecodeWidth-1:0][1:0] fp_alloc_cls;

  elm_issue_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dis_valid_i      (dis_valid_i),
      .dis_uops_i       (dis_uops_i),
      .wake_i           (wake),
      .cancel_i         (cancel),
      .br_update_i      (br_update_i),
      .flush_i          (flush_i),
      .int_alloc_valid_o(int_alloc_valid),
      .int_alloc_uop_o  (int_alloc_uop),
      .int_alloc_src_o  (int_alloc_src),
      .int_alloc_fp_o   (int_alloc_fp),
      .int_alloc_tag_o  (int_alloc_tag),
      .int_alloc_cls_o  (int_alloc_cls),
      .int_alloc_wake_o (int_alloc_wake),
      .mem_alloc_valid_o(mem_alloc_valid),
      .mem_alloc_uop_o  (mem_alloc_uop),
      .mem_alloc_src_o  (mem_alloc_src),
      .mem_alloc_fp_o   (mem_alloc_fp),
      .mem_alloc_tag_o  (mem_alloc_tag),
      .fp_alloc_valid_o (fp_alloc_valid),
      .fp_alloc_uop_o   (fp_alloc_uop),
      .fp_alloc_src_o   (fp_alloc_src),
      .fp_alloc_fp_o    (fp_alloc_fp),
      .fp_alloc_tag_o   (fp_alloc_tag),
      .fp_alloc_cls_o   (fp_alloc_cls)
  );

  // Queue payloads: only the fields the units behind each queue read (elm_issue_pkg).
  int_payload_t [DecodeWidth-1:0] int_alloc_pl;
  mem_payload_t [DecodeWidth-1:0] mem_alloc_pl;
  fp_payload_t  [DecodeWidth-1:0] fp_alloc_pl;

  always_comb begin : queue_payloads
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      int_alloc_pl[s] = int_payload(int_alloc_uop[s]);
      mem_alloc_pl[s] = mem_payload(mem_alloc_uop[s]);
      fp_alloc_pl[s]  = fp_payload(fp_alloc_uop[s]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Integer queue: classes per ALU, chosen at select
  // ---------------------------------------------------------------------------------------
  logic [NumAlus-1:0][3:0] int_cls_en;
  logic [NumAlus-1:0]      int_sel_valid;
  logic [NumAlus-1:0][1:0] int_sel_cls;
  logic [NumAlus-1:0]      int_rf_pending;
  logic [NumAlus-1:0][1:0] int_rf_cls;
  logic [NumAlus-1:0]      int_rf_valid;
  logic [        4:0]      int_free;

  // Every ALU takes single-cycle micro-ops; ALU 0 takes branches and CSR accesses; the last
  // ALU takes multiplies (not while the divider waits for its write slot) and divides (one at
  // a time); neither while the completion buffer may be full.
  always_comb begin : int_class_enable
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_cls_en[p]            = '0;
      int_cls_en[p][ClsSingle] = 1'b1;
      int_cls_en[p][ClsAlu0]   = (p == 0);
      if (p == LastAlu) begin
        int_cls_en[p][ClsMul] = !div_wb_req_i && !muldiv_stall_i;
        int_cls_en[p][ClsDiv] = !div_busy_i && !muldiv_stall_i &&
                                !(int_rf_pending[p] && int_rf_cls[p] == ClsDiv);
      end
    end
  end

  int_payload_t [NumAlus-1:0] int_rf_uop;  // integer payload in RF
  mem_payload_t [NumAgus-1:0] mem_rf_uop;  // memory payload in RF

  elm_iq_age #(
      .NumEntries(IntIqEntries),
      .NumPorts  (NumAlus),
      .NumAlloc  (DecodeWidth),
      .NumSrc    (2),
      .Alu0Prio  (1'b1),
      .payload_t (int_payload_t)
  ) u_int_iq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (int_alloc_valid),
      .alloc_uop_i      (int_alloc_pl),
      .alloc_src_i      (int_alloc_src),
      .alloc_fp_i       (int_alloc_fp),
      .alloc_tag_i      (int_alloc_tag),
      .alloc_cls_i      (int_alloc_cls),
      .alloc_wake_i     (int_alloc_wake),
      .free_cnt_o       (int_free),
      .wake_i           (wake),
      .cancel_i         (cancel),
      .br_update_i      (br_update_i),
      .flush_i          (flush_i),
      .head_valid_i     (commit_i.head_valid),
      .head_idx_i       (commit_i.head_idx),
      .head_valid_next_i(commit_i.head_valid_next),
      .head_idx_next_i  (commit_i.head_idx_next),
      .cls_en_i         (int_cls_en),
      .sel_valid_o      (int_sel_valid),
      .sel_cls_o        (int_sel_cls),
      .sel_wake_o       (int_sel_wake),
      .rf_pending_o     (int_rf_pending),
      .rf_cls_o         (int_rf_cls),
      .rf_valid_o       (int_rf_valid),
      .rf_uop_o         (int_rf_uop)
  );

  // ---------------------------------------------------------------------------------------
  // Memory queue
  // ---------------------------------------------------------------------------------------
  logic [NumAgus-1:0] mem_rf_valid;
  logic [        4:0] mem_free;

  elm_iq_mem #(
      .NumEntries(MemIqEntries),
      .NumPorts  (NumAgus),
      .NumAlloc  (DecodeWidth),
      .NumSrc    (2)
  ) u_mem_iq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (mem_alloc_valid),
      .alloc_uop_i      (mem_alloc_pl),
      .alloc_src_i      (mem_alloc_src),
      .alloc_fp_i       (mem_alloc_fp),
      .alloc_tag_i      (mem_alloc_tag),
      .free_cnt_o       (mem_free),
      .wake_i           (wake),
      .cancel_i         (cancel),
      .br_update_i      (br_update_i),
      .flush_i          (flush_i),
      .head_valid_i     (commit_i.head_valid),
      .head_idx_i       (commit_i.head_idx),
      .head_valid_next_i(commit_i.head_valid_next),
      .head_idx_next_i  (commit_i.head_idx_next),
      .port_ready_i     (agu_ready_i),
      .rf_valid_o       (mem_rf_valid),
      .rf_uop_o         (mem_rf_uop)
  );

  // ---------------------------------------------------------------------------------------
  // FP queue
  // ---------------------------------------------------------------------------------------
  logic         [NumFpPorts-1:0][3:0] fp_cls_en;
  logic         [NumFpPorts-1:0]      fp_sel_valid;
  logic         [NumFpPorts-1:0][1:0] fp_sel_cls;
  spec_wakeup_t [NumFpPorts-1:0]      fp_sel_wake;
  logic         [NumFpPorts-1:0]      fp_rf_pending;
  logic         [NumFpPorts-1:0][1:0] fp_rf_cls;
  logic         [NumFpPorts-1:0]      fp_rf_valid;
  logic         [           4:0]      fp_free;

  always_comb begin : fp_class_enable
    fp_cls_en                = '0;
    fp_cls_en[0][ClsFma]     = fpu_ready_i.fma;
    fp_cls_en[1][ClsMisc]    = fpu_ready_i.misc;
    fp_cls_en[1][ClsDivSqrt] = fpu_ready_i.divsqrt;
  end

  fp_payload_t [NumFpPorts-1:0] fp_rf_uop;  // payload in RF

  elm_iq_age #(
      .NumEntries(FpIqEntries),
      .NumPorts  (NumFpPorts),
      .NumAlloc  (DecodeWidth),
      .NumSrc    (3),
      .Alu0Prio  (1'b0),
      .payload_t (fp_payload_t)
  ) u_fp_iq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (fp_alloc_valid),
      .alloc_uop_i      (fp_alloc_pl),
      .alloc_src_i      (fp_alloc_src),
      .alloc_fp_i       (fp_alloc_fp),
      .alloc_tag_i      (fp_alloc_tag),
      .alloc_cls_i      (fp_alloc_cls),
      .alloc_wake_i     ('0),
      .free_cnt_o       (fp_free),
      .wake_i           (wake_fp),
      .cancel_i         (cancel),
      .br_update_i      (br_update_i),
      .flush_i          (flush_i),
      .head_valid_i     (commit_i.head_valid),
      .head_idx_i       (commit_i.head_idx),
      .head_valid_next_i(commit_i.head_valid_next),
      .head_idx_next_i  (commit_i.head_idx_next),
      .cls_en_i         (fp_cls_en),
      .sel_valid_o      (fp_sel_valid),
      .sel_cls_o        (fp_sel_cls),
      .sel_wake_o       (fp_sel_wake),
      .rf_pending_o     (fp_rf_pending),
      .rf_cls_o         (fp_rf_cls),
      .rf_valid_o       (fp_rf_valid),
      .rf_uop_o         (fp_rf_uop)
  );

  // ---------------------------------------------------------------------------------------
  // Register files: write ports are the bypass network of the RF stage
  // ---------------------------------------------------------------------------------------
  logic  [NumIntWr-1:0] int_wr_valid;
  preg_t [NumIntWr-1:0] int_wr_preg;
  xlen_t [NumIntWr-1:0] int_wr_data;
  logic  [ NumFpWr-1:0] fp_wr_valid;
  preg_t [ NumFpWr-1:0] fp_wr_preg;
  xlen_t [ NumFpWr-1:0] fp_wr_data;
  preg_t [NumIntRd-1:0] int_rd_preg;
  xlen_t [NumIntRd-1:0] int_rd_data;
  preg_t [ NumFpRd-1:0] fp_rd_preg;
  xlen_t [ NumFpRd-1:0] fp_rd_data;
  logic  [NumIntRd-1:0] int_rd_err;  // parity error of the array word read (unqualified)
  logic  [ NumFpRd-1:0] fp_rd_err;

  always_comb begin : write_ports
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_wr_valid[p] = int_wr_i[p].valid && !int_wr_i[p].fp;
      int_wr_preg[p]  = int_wr_i[p].pdst;
      int_wr_data[p]  = int_wr_i[p].data;
    end
    int_wr_valid[IntWrMulDiv] = muldiv_wr_i.valid && !muldiv_wr_i.fp;
    int_wr_preg[IntWrMulDiv]  = muldiv_wr_i.pdst;
    int_wr_data[IntWrMulDiv]  = muldiv_wr_i.data;
    for (int unsigned a = 0; a < NumAgus; a++) begin
      int_wr_valid[IntWrLoad+a] = ld_res_i[a].valid && !ld_res_i[a].fp;
      int_wr_preg[IntWrLoad+a]  = ld_res_i[a].pdst;
      int_wr_data[IntWrLoad+a]  = ld_res_i[a].data;
      fp_wr_valid[a]            = ld_res_i[a].valid && ld_res_i[a].fp;
      fp_wr_preg[a]             = ld_res_i[a].pdst;
      fp_wr_data[a]             = ld_res_i[a].data;
    end
    // FPU port 0 (FMA pipe) never has an integer destination.
    int_wr_valid[IntWrFpu] = fpu_res_i[1].valid && fpu_res_i[1].rd_valid && !fpu_res_i[1].fp;
    int_wr_preg[IntWrFpu]  = fpu_res_i[1].pdst;
    int_wr_data[IntWrFpu]  = fpu_res_i[1].data;
    for (int unsigned f = 0; f < NumFpuPorts; f++) begin
      fp_wr_valid[NumAgus+f] = fpu_res_i[f].valid && fpu_res_i[f].rd_valid && fpu_res_i[f].fp;
      fp_wr_preg[NumAgus+f]  = fpu_res_i[f].pdst;
      fp_wr_data[NumAgus+f]  = fpu_res_i[f].data;
    end
  end

  always_comb begin : read_ports
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_rd_preg[2*p]   = int_rf_uop[p].prs1;
      int_rd_preg[2*p+1] = int_rf_uop[p].prs2;
    end
    for (int unsigned a = 0; a < NumAgus; a++) begin
      int_rd_preg[IntRdAgu+2*a]   = mem_rf_uop[a].prs1;
      int_rd_preg[IntRdAgu+2*a+1] = mem_rf_uop[a].prs2;
      fp_rd_preg[FpRdAgu+a]       = mem_rf_uop[a].prs2;
    end
    int_rd_preg[IntRdFp]   = fp_rf_uop[1].prs1;
    fp_rd_preg[0]          = fp_rf_uop[0].prs1;
    fp_rd_preg[1]          = fp_rf_uop[0].prs2;
    fp_rd_preg[2]          = fp_rf_uop[0].prs3;
    fp_rd_preg[FpRdMisc]   = fp_rf_uop[1].prs1;
    fp_rd_preg[FpRdMisc+1] = fp_rf_uop[1].prs2;
  end

  elm_prf #(
      .NumRegs(NumIntPregs),
      .NumRd  (NumIntRd),
      .NumWr  (NumIntWr),
      .ZeroReg(1'b1)
  ) u_int_prf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (int_wr_valid),
      .wr_preg_i   (int_wr_preg),
      .wr_data_i   (int_wr_data),
      .rd_preg_i   (int_rd_preg),
      .rd_data_o   (int_rd_data),
      .rd_err_o    (int_rd_err),
      .inj_arm_i   (rf_inj_arm_i[0]),
      .inj_preg_i  (rf_inj_preg_i[0]),
      .inj_bit0_i  (rf_inj_bit0_i[7:0]),
      .inj_double_i(rf_inj_double_i[0]),
      .inj_bit1_i  (rf_inj_bit1_i[7:0]),
      .inj_fire_o  (rf_inj_fire_o[0])
  );

  elm_prf #(
      .NumRegs(NumFpPregs),
      .NumRd  (NumFpRd),
      .NumWr  (NumFpWr),
      .ZeroReg(1'b0)
  ) u_fp_prf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (fp_wr_valid),
      .wr_preg_i   (fp_wr_preg),
      .wr_data_i   (fp_wr_data),
      .rd_preg_i   (fp_rd_preg),
      .rd_data_o   (fp_rd_data),
      .rd_err_o    (fp_rd_err),
      .inj_arm_i   (rf_inj_arm_i[1]),
      .inj_preg_i  (rf_inj_preg_i[1]),
      .inj_bit0_i  (rf_inj_bit0_i[15:8]),
      .inj_double_i(rf_inj_double_i[1]),
      .inj_bit1_i  (rf_inj_bit1_i[15:8]),
      .inj_fire_o  (rf_inj_fire_o[1])
  );

  // Operand by register file of the source (zero without a source).
  function automatic xlen_t operand(reg_type_e t, xlen_t int_val, xlen_t fp_val);
    unique case (t)
      RegInt:  return int_val;
      RegFp:   return fp_val;
      default: return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // FMA to dependent: an FP source in RF whose tag is the destination of the early FMA wakeup
  // of two cycles ago takes the FPU's port-0 result register in its first FPU cycle
  // ---------------------------------------------------------------------------------------
  wakeup_t                       fma_wake_q1;  // early FMA wakeup of one cycle ago
  wakeup_t                       fma_wake_q2;  // ... of two cycles ago (result next cycle)
  logic    [NumFpPorts-1:0][2:0] fp_byp;

  always_comb begin : fma_bypass
    for (int unsigned f = 0; f < NumFpPorts; f++) begin
      fp_byp[f][0] = fma_wake_q2.valid && fp_rf_uop[f].rs1_type == RegFp &&
                     fp_rf_uop[f].prs1 == fma_wake_q2.pdst;
      fp_byp[f][1] = fma_wake_q2.valid && fp_rf_uop[f].rs2_type == RegFp &&
                     fp_rf_uop[f].prs2 == fma_wake_q2.pdst;
      fp_byp[f][2] = fma_wake_q2.valid && fp_rf_uop[f].rs3_type == RegFp &&
                     fp_rf_uop[f].prs3 == fma_wake_q2.pdst && (f == 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fma_wake_regs
    if (!rst_ni) begin
      fma_wake_q1 <= '0;
      fma_wake_q2 <= '0;
    end else begin
      fma_wake_q1.valid <= fma_wakeup_i.valid && fma_wakeup_i.fp && !flush_i;
      fma_wake_q1.fp    <= 1'b1;
      fma_wake_q1.pdst  <= fma_wakeup_i.pdst;
      fma_wake_q2.valid <= fma_wake_q1.valid && !flush_i;
      fma_wake_q2.fp    <= 1'b1;
      fma_wake_q2.pdst  <= fma_wake_q1.pdst;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register-file parity (safety): qualify the read ports' parity flags
  // ---------------------------------------------------------------------------------------
  // A flag counts only for a source the micro-op uses from that file, for a micro-op that
  // leaves RF valid (a micro-op cancelled behind a load read a register not yet written) and
  // not for an FP operand taken from the FMA result bypass (the array word is stale). The
  // flags come from the array read and a 65-bit XOR tree beside the bypass multiplexer; they
  // end in the issue register (uop.exc_valid) and in the event register below.
  logic [NumIntRd-1:0] int_err_q_rd;  // qualified integer read-port errors
  logic [ NumFpRd-1:0] fp_err_q_rd;  // qualified FP read-port errors
  logic [ NumAlus-1:0] alu_rf_err;  // integer-queue micro-op read a failing register

  always_comb begin : rf_err_qualify
    int_err_q_rd = '0;
    fp_err_q_rd  = '0;
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_err_q_rd[2*p] = int_rf_valid[p] && (int_rf_uop[p].rs1_type == RegInt) && int_rd_err[2*p];
      int_err_q_rd[2*p+1] = int_rf_valid[p] && (int_rf_uop[p].rs2_type == RegInt) &&
                            int_rd_err[2*p+1];
      alu_rf_err[p] = int_err_q_rd[2*p] || int_err_q_rd[2*p+1];
    end
    for (int unsigned a = 0; a < NumAgus; a++) begin
      int_err_q_rd[IntRdAgu+2*a] = mem_rf_valid[a] && (mem_rf_uop[a].rs1_type == RegInt) &&
                                   int_rd_err[IntRdAgu+2*a];
      int_err_q_rd[IntRdAgu+2*a+1] = mem_rf_valid[a] && (mem_rf_uop[a].rs2_type == RegInt) &&
                                     int_rd_err[IntRdAgu+2*a+1];
      fp_err_q_rd[FpRdAgu+a] = mem_rf_valid[a] && (mem_rf_uop[a].rs2_type == RegFp) &&
                               fp_rd_err[FpRdAgu+a];
    end
    int_err_q_rd[IntRdFp] = fp_rf_valid[1] && (fp_rf_uop[1].rs1_type == RegInt) &&
                            int_rd_err[IntRdFp];
    fp_err_q_rd[0] = fp_rf_valid[0] && (fp_rf_uop[0].rs1_type == RegFp) && !fp_byp[0][0] &&
                     fp_rd_err[0];
    fp_err_q_rd[1] = fp_rf_valid[0] && (fp_rf_uop[0].rs2_type == RegFp) && !fp_byp[0][1] &&
                     fp_rd_err[1];
    fp_err_q_rd[2] = fp_rf_valid[0] && (fp_rf_uop[0].rs3_type == RegFp) && !fp_byp[0][2] &&
                     fp_rd_err[2];
    fp_err_q_rd[FpRdMisc] = fp_rf_valid[1] && (fp_rf_uop[1].rs1_type == RegFp) &&
                            !fp_byp[1][0] && fp_rd_err[FpRdMisc];
    fp_err_q_rd[FpRdMisc+1] = fp_rf_valid[1] && (fp_rf_uop[1].rs2_type == RegFp) &&
                              !fp_byp[1][1] && fp_rd_err[FpRdMisc+1];
  end

  // One event per file and cycle: the lowest failing read port (its register is the record's
  // address, the port its syndrome). Every micro-op that read a failing register still traps.
  localparam int unsigned IntRdIdxW = (NumIntRd > 1) ? $clog2(NumIntRd) : 1;
  localparam int unsigned FpRdIdxW = (NumFpRd > 1) ? $clog2(NumFpRd) : 1;

  logic       [IntRdIdxW-1:0] int_err_port;
  logic                       int_err_any;
  logic       [ FpRdIdxW-1:0] fp_err_port;
  logic                       fp_err_any;
  array_err_t [          1:0] rf_err_d;
  logic       [          1:0] rf_err_trap_d;
  logic       [          1:0] rf_err_vld_q;
  array_err_t [          1:0] rf_err_q;  // payload (valid bit unused)
  logic       [          1:0] rf_err_trap_q;
  br_mask_t   [          1:0] rf_err_mask_d;  // AND of the trapping readers' branch masks
  br_mask_t   [          1:0] rf_err_mask_q;

  elm_prio_enc #(
      .N(NumIntRd)
  ) u_int_err_port (
      .in_i   (int_err_q_rd),
      .idx_o  (int_err_port),
      .valid_o(int_err_any)
  );

  elm_prio_enc #(
      .N(NumFpRd)
  ) u_fp_err_port (
      .in_i   (fp_err_q_rd),
      .idx_o  (fp_err_port),
      .valid_o(fp_err_any)
  );

  always_comb begin : rf_err_event
    rf_err_d                  = '0;
    rf_err_d[0].valid         = int_err_any;
    rf_err_d[0].uncorrectable = 1'b1;
    rf_err_d[0].addr          = PAddrWidth'(int_rd_preg[int_err_port]);
    rf_err_d[0].syndrome      = 8'(int_err_port);
    rf_err_d[1].valid         = fp_err_any;
    rf_err_d[1].uncorrectable = 1'b1;
    rf_err_d[1].addr          = PAddrWidth'(fp_rd_preg[fp_err_port]);
    rf_err_d[1].syndrome      = 8'(fp_err_port);
    // Memory and FPU completions carry no hardware-error cause: those readers get the trap
    // at the ROB head from the safety unit.
    rf_err_trap_d[0]          = (int_err_q_rd[NumIntRd-1:IntRdAgu] != '0);
    rf_err_trap_d[1]          = fp_err_any;
  end

  // The safety unit's request follows the readers that need it (memory and FPU micro-ops): per
  // file the AND of their branch masks (after this cycle's resolution, as rf_uop_o gives them).
  // Masks of micro-ops in flight nest, so the AND is the oldest reader's; all ones with no
  // trapping reader (trap 0).
  always_comb begin : rf_err_reader_mask
    rf_err_mask_d = '1;
    for (int unsigned a = 0; a < NumAgus; a++) begin
      if (int_err_q_rd[IntRdAgu+2*a] || int_err_q_rd[IntRdAgu+2*a+1]) begin
        rf_err_mask_d[0] &= mem_rf_uop[a].br_mask;
      end
      if (fp_err_q_rd[FpRdAgu+a]) begin
        rf_err_mask_d[1] &= mem_rf_uop[a].br_mask;
      end
    end
    if (int_err_q_rd[IntRdFp]) begin
      rf_err_mask_d[0] &= fp_rf_uop[1].br_mask;
    end
    if (fp_err_q_rd[2:0] != '0) begin
      rf_err_mask_d[1] &= fp_rf_uop[0].br_mask;
    end
    if (fp_err_q_rd[FpRdMisc+1:FpRdMisc] != '0) begin
      rf_err_mask_d[1] &= fp_rf_uop[1].br_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rf_err_ctrl_regs
    if (!rst_ni) begin
      rf_err_vld_q <= '0;
    end else begin
      rf_err_vld_q <= {rf_err_d[1].valid, rf_err_d[0].valid};
    end
  end

  always_ff @(posedge clk_i) begin : rf_err_data_regs
    for (int unsigned f = 0; f < 2; f++) begin
      if (rf_err_d[f].valid) begin
        rf_err_q[f]      <= rf_err_d[f];
        rf_err_trap_q[f] <= rf_err_trap_d[f];
        rf_err_mask_q[f] <= rf_err_mask_d[f];
      end
    end
  end

  always_comb begin : rf_err_out
    rf_err_o = rf_err_q;
    for (int unsigned f = 0; f < 2; f++) begin
      rf_err_o[f].valid = rf_err_vld_q[f];
    end
  end

  assign rf_err_trap_o = rf_err_trap_q;
  assign rf_err_mask_o = rf_err_mask_q;

  // ---------------------------------------------------------------------------------------
  // Issue registers (end of RF)
  // ---------------------------------------------------------------------------------------
  issue_t [NumAlus-1:0] alu_issue_q, alu_issue_d;
  issue_t [NumAgus-1:0] mem_issue_q, mem_issue_d;
  issue_t [NumFpPorts-1:0] fp_issue_q, fp_issue_d;

  always_comb begin : issue_next
    for (int unsigned p = 0; p < NumAlus; p++) begin
      alu_issue_d[p].valid    = int_rf_valid[p];
      alu_issue_d[p].uop      = int_uop(int_rf_uop[p]);
      alu_issue_d[p].rs1_data = operand(int_rf_uop[p].rs1_type, int_rd_data[2*p], '0);
      alu_issue_d[p].rs2_data = operand(int_rf_uop[p].rs2_type, int_rd_data[2*p+1], '0);
      alu_issue_d[p].rs3_data = '0;
      alu_issue_d[p].rm       = RmRne;  // FP issue only
      alu_issue_d[p].fp_byp   = '0;
      // Register-file parity (safety): elm_exec completes the micro-op with the exception.
      if (alu_rf_err[p]) begin
        alu_issue_d[p].uop.exc_valid = 1'b1;
        alu_issue_d[p].uop.exc_cause = ExcHardwareError;
      end
    end
    for (int unsigned a = 0; a < NumAgus; a++) begin
      mem_issue_d[a].valid = mem_rf_valid[a];
      mem_issue_d[a].uop = mem_uop(mem_rf_uop[a]);
      mem_issue_d[a].rs1_data = operand(mem_rf_uop[a].rs1_type, int_rd_data[IntRdAgu+2*a], '0);
      mem_issue_d[a].rs2_data =
          operand(mem_rf_uop[a].rs2_type, int_rd_data[IntRdAgu+2*a+1], fp_rd_data[FpRdAgu+a]);
      mem_issue_d[a].rs3_data = '0;
      mem_issue_d[a].rm = RmRne;  // FP issue only
      mem_issue_d[a].fp_byp = '0;
    end
    for (int unsigned f = 0; f < NumFpPorts; f++) begin
      fp_issue_d[f].valid  = fp_rf_valid[f];
      fp_issue_d[f].uop    = fp_uop(fp_rf_uop[f]);
      fp_issue_d[f].rm     = (fp_rf_uop[f].rm == RmDyn) ? frm_i : fp_rf_uop[f].rm;
      fp_issue_d[f].fp_byp = fp_byp[f];
    end
    fp_issue_d[0].rs1_data = operand(fp_rf_uop[0].rs1_type, '0, fp_rd_data[0]);
    fp_issue_d[0].rs2_data = operand(fp_rf_uop[0].rs2_type, '0, fp_rd_data[1]);
    fp_issue_d[0].rs3_data = operand(fp_rf_uop[0].rs3_type, '0, fp_rd_data[2]);
    fp_issue_d[1].rs1_data =
        operand(fp_rf_uop[1].rs1_type, int_rd_data[IntRdFp], fp_rd_data[FpRdMisc]);
    fp_issue_d[1].rs2_data = operand(fp_rf_uop[1].rs2_type, '0, fp_rd_data[FpRdMisc+1]);
    fp_issue_d[1].rs3_data = '0;
  end

  logic [NumAlus-1:0] alu_valid_q;
  logic [NumAgus-1:0] mem_valid_q;
  logic [NumFpPorts-1:0] fp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      alu_valid_q <= '0;
      mem_valid_q <= '0;
      fp_valid_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NumAlus; p++) begin
        alu_valid_q[p] <= alu_issue_d[p].valid;
      end
      for (int unsigned a = 0; a < NumAgus; a++) begin
        mem_valid_q[a] <= mem_issue_d[a].valid;
      end
      for (int unsigned f = 0; f < NumFpPorts; f++) begin
        fp_valid_q[f] <= fp_issue_d[f].valid;
      end
    end
  end

  // Operands and micro-op: datapath, loaded when the stage holds a micro-op.
  always_ff @(posedge clk_i) begin : issue_payload_regs
    for (int unsigned p = 0; p < NumAlus; p++) begin
      if (alu_issue_d[p].valid) begin
        alu_issue_q[p] <= alu_issue_d[p];
      end
    end
    for (int unsigned a = 0; a < NumAgus; a++) begin
      if (mem_issue_d[a].valid) begin
        mem_issue_q[a] <= mem_issue_d[a];
      end
    end
    for (int unsigned f = 0; f < NumFpPorts; f++) begin
      if (fp_issue_d[f].valid) begin
        fp_issue_q[f] <= fp_issue_d[f];
      end
    end
  end

  always_comb begin : issue_outputs
    alu_issue_o = alu_issue_q;
    mem_issue_o = mem_issue_q;
    fp_issue_o  = fp_issue_q;
    for (int unsigned p = 0; p < NumAlus; p++) begin
      alu_issue_o[p].valid = alu_valid_q[p];
    end
    for (int unsigned a = 0; a < NumAgus; a++) begin
      mem_issue_o[a].valid = mem_valid_q[a];
    end
    for (int unsigned f = 0; f < NumFpPorts; f++) begin
      fp_issue_o[f].valid = fp_valid_q[f];
    end
  end

  // Status bits of the FP queue and of commit that this unit does not use.
  logic unused_status;
  assign unused_status = ^{fp_sel_wake, fp_rf_pending, fp_rf_cls, commit_i.ld_count,
                           commit_i.st_valid, int_sel_valid, int_sel_cls,
                           fma_wake_q1.fp, fma_wake_q2.fp};

  // Free counts are registered inside the queues.
  assign int_iq_free_o = int_free;
  assign mem_iq_free_o = mem_free;
  assign fp_iq_free_o = fp_free;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumAlus < 1 || NumAlus > elm_cfg_pkg::MaxAlus) begin : gen_chk_alus
    $fatal(1, "elm_issue: Cfg.num_alus must be in 1..MaxAlus");
  end
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_issue: Cfg.num_agus must be in 1..MaxAgus");
  end
  if (IntIqEntries < DecodeWidth || MemIqEntries < DecodeWidth ||
      FpIqEntries < DecodeWidth) begin : gen_chk_iq
    $fatal(1, "elm_issue: every issue queue must hold at least Cfg.decode_width entries");
  end

`ifndef SYNTHESIS
  // The integer queue's select does not see the branch update, so a grant that the update
  // kills still drives its select-time wakeup (the grant is cleared only at the RF register's
  // input). That wakeup must reach no live consumer: a source naming its destination sits in
  // an entry or allocation slot that the same update kills (a consumer is younger than its
  // producer, so it carries the mispredicted branch too), and the register itself returns to
  // rename's free list. The queues' state is read through the instance hierarchy. Integer
  // register 0 is the constant, never a destination anything waits for.
  logic [NumAlus-1:0] chk_kwake_live;  // a killed grant's wakeup names a live source

  // Source (register file fp, tag) of a live entry or slot names integer register pdst.
  function automatic logic chk_names(logic live, logic fp, preg_t tag, preg_t pdst);
    return live && !fp && (tag == pdst);
  endfunction

  always_comb begin : chk_killed_wakeup
    for (int unsigned p = 0; p < NumAlus; p++) begin
      preg_t d;
      logic  live;
      d = int_sel_wake[p].pdst;
      live = 1'b0;
      chk_kwake_live[p] = 1'b0;
      if (int_sel_wake[p].valid && u_int_iq.sel_brk[p] && (d != '0)) begin
        for (int unsigned e = 0; e < IntIqEntries; e++) begin
          live = u_int_iq.valid_q[e] && !br_killed(u_int_iq.mask_q[e], br_update_i);
          for (int unsigned s = 0; s < 2; s++) begin
            chk_kwake_live[p] |=
                chk_names(live, u_int_iq.u_src.fp_q[e][s], u_int_iq.u_src.tag_q[e][s], d);
          end
        end
        for (int unsigned e = 0; e < MemIqEntries; e++) begin
          live = u_mem_iq.valid_q[e] && !br_killed(u_mem_iq.mask_q[e], br_update_i);
          for (int unsigned s = 0; s < 2; s++) begin
            chk_kwake_live[p] |=
                chk_names(live, u_mem_iq.u_src.fp_q[e][s], u_mem_iq.u_src.tag_q[e][s], d);
          end
        end
        for (int unsigned e = 0; e < FpIqEntries; e++) begin
          live = u_fp_iq.valid_q[e] && !br_killed(u_fp_iq.mask_q[e], br_update_i);
          for (int unsigned s = 0; s < 3; s++) begin
            chk_kwake_live[p] |=
                chk_names(live, u_fp_iq.u_src.fp_q[e][s], u_fp_iq.u_src.tag_q[e][s], d);
          end
        end
        // Surviving allocation slots that take the dispatch cycle's wakeups.
        for (int unsigned k = 0; k < DecodeWidth; k++) begin
          for (int unsigned s = 0; s < 2; s++) begin
            live = int_alloc_valid[k] && int_alloc_src[k][s].match;
            chk_kwake_live[p] |= chk_names(live, int_alloc_fp[k][s], int_alloc_tag[k][s], d);
            live = mem_alloc_valid[k] && mem_alloc_src[k][s].match;
            chk_kwake_live[p] |= chk_names(live, mem_alloc_fp[k][s], mem_alloc_tag[k][s], d);
          end
          for (int unsigned s = 0; s < 3; s++) begin
            live = fp_alloc_valid[k] && fp_alloc_src[k][s].match;
            chk_kwake_live[p] |= chk_names(live, fp_alloc_fp[k][s], fp_alloc_tag[k][s], d);
          end
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gp = 0; gp < NumAlus; gp++) begin : gen_chk_kwake
    a_killed_wake_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_kwake_live[gp])
    else $error("elm_issue: ALU %0d: a killed grant wakes a register a live source names", gp);
  end
  for (genvar gi = 0; gi < DecodeWidth; gi++) begin : gen_chk_dis
    a_none_no_dst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dis_valid_i[gi] && dis_uops_i[gi].iq == IqNone) |-> (dis_uops_i[gi].rd_type == RegNone))
    else $error("elm_issue: a micro-op without a queue has a destination");
  end
  for (genvar ga = 0; ga < NumAgus; ga++) begin : gen_chk_cancel
    // The cancel names the register woken on the same pipe two cycles earlier.
    a_cancel_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ld_cancel_i[ga].valid |-> ($past(
        ld_wakeup_i[ga].valid, 2
    ) && $past(
        ld_wakeup_i[ga].pdst, 2
    ) == ld_cancel_i[ga].pdst))
    else $error("elm_issue: load cancel without the wakeup two cycles earlier");
  end
  for (genvar gf = 0; gf < NumFpPorts; gf++) begin : gen_chk_fp
    a_fp_issue_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fp_sel_valid[gf] |-> fp_cls_en[gf][fp_sel_cls[gf]])
    else $error("elm_issue: FP micro-op selected for a pipe that is not ready");
  end
  a_fma_no_int_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fpu_res_i[0].valid && fpu_res_i[0].rd_valid) |-> fpu_res_i[0].fp)
  else $error("elm_issue: FMA-pipe result with an integer destination");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_issue
