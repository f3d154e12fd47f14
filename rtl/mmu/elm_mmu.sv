// elm_mmu: the memory management unit: instruction and data micro-TLBs (elm_utlb, with a PMP
// checker per lookup port) and the shared second level (elm_mmu_l2: L2 TLB, walk cache,
// walkers).
//
// Function: Sv39 translation, page permissions and PMP for one fetch port and one data port per
//   address pipe; misses are walked by the second level, which reads page tables through the
//   walker port of the D-cache. SFENCE.VMA and the control levels go to every structure.
// Latency: lookup responses one cycle after the request (t + 1: the LSU's DC1 stage for the
//   data ports, see doc/units/mmu.rst); a micro-TLB miss refills
//   6 cycles after its request is accepted on an L2 TLB hit, plus the walk on a miss.
// Handshakes: lookups have no back-pressure (a miss answers TlbMiss or TlbMissFull and the
//   requester looks up again when the status allows); *_kill_i in t + 1 drops a lookup;
//   ptw_req_o valid/ready with the payload held; ptw_rsp_i one cycle, tagged by walker.
//   Every array is checked (elm_mmu_prot_pkg): *err_o report entries found in error (corrected,
//   recovered by translating again); inj_i[a] corrupts the next entry written into array a and
//   inj_fire_o[a] pulses with that write.
module elm_mmu
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumDataPorts = Cfg.num_agus  // one data lookup port per address pipe
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Control -------------------------------------------------------------------------------
    input mmu_ctrl_t ctrl_i,  // privilege, satp, mstatus, PMP
    input logic flush_i,  // context flush (trap, xRET, CSR write, fence)
    input sfence_req_t sfence_i,  // SFENCE.VMA retires
    // ---- Fetch lookup (I-cache) ----------------------------------------------------------------
    input tlb_lookup_req_t if_req_i,  // cycle t
    input logic if_kill_i,  // cycle t + 1: drop the lookup
    output tlb_lookup_rsp_t if_rsp_o,  // cycle t + 1
    output tlb_status_t if_status_o,  // miss slot levels
    // ---- Data lookup (LSU address pipes) -------------------------------------------------------
    input tlb_lookup_req_t [NumDataPorts-1:0] ls_req_i,  // AG cycle t
    input logic [NumDataPorts-1:0] ls_kill_i,  // cycle t + 1: drop the lookup
    output tlb_lookup_rsp_t [NumDataPorts-1:0] ls_rsp_o,  // cycle t + 1
    output tlb_status_t ls_status_o,  // miss slot levels
    input logic [NumDataPorts-1:0] ls_wait_i,  // a live load waits for the miss slot's outcome
    // ---- Walker port (D-cache) -----------------------------------------------------------------
    output ptw_req_t ptw_req_o,  // PTE read or A/D compare-and-set
    input logic ptw_ready_i,  // request taken
    input ptw_rsp_t ptw_rsp_i,  // response
    // ---- Fault injection (default: none) and errors --------------------------------------------
    input mmu_inj_t [NumMmuArrays-1:0] inj_i = '0,  // per array: MmuArrItlb .. MmuArrWc
    output logic [NumMmuArrays-1:0] inj_fire_o,  // the array stored the corrupted entry
    output array_err_t err_o,  // L2 TLB way found in error
    output array_err_t itlb_err_o,  // instruction micro-TLB entry found in error
    output array_err_t dtlb_err_o,  // data micro-TLB entry found in error
    output array_err_t wc_err_o,  // walk cache entry found in error
    // ---- Status --------------------------------------------------------------------------------
    output logic busy_o  // a walk or invalidation runs
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DataSlots = NumDataPorts;  // one miss slot per address pipe

  // ---------------------------------------------------------------------------------------------
  // Micro-TLBs
  // ---------------------------------------------------------------------------------------------
  // A change of satp (mode, ASID or root PPN) against a registered copy: queued walk requests
  // of the old context are answered Retry (elm_utlb marks its slots, elm_mmu_l2 the request
  // offered in the cycle of the change).
  typedef struct packed {
    logic  sv39;
    asid_t asid;
    ppn_t  root_ppn;
  } satp_ctx_t;

  satp_ctx_t satp_ctx_q;
  satp_ctx_t satp_ctx;
  logic      satp_change;

  assign satp_ctx    = '{sv39: ctrl_i.sv39, asid: ctrl_i.asid, root_ppn: ctrl_i.root_ppn};
  assign satp_change = (satp_ctx_q != satp_ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin : satp_ctx_reg
    if (!rst_ni) begin
      satp_ctx_q <= '0;
    end else begin
      satp_ctx_q <= satp_ctx;
    end
  end

  utlb_miss_req_t itlb_miss;
  logic           itlb_ready;
  utlb_refill_t   itlb_refill;
  utlb_miss_req_t dtlb_miss;
  logic           dtlb_ready;
  utlb_refill_t   dtlb_refill;

  elm_utlb #(
      .Cfg     (Cfg),
      .Entries (Cfg.itlb_entries),
      .NumPorts(1),
      .NumSlots(1),
      .IsInsn  (1'b1)
  ) u_itlb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .satp_change_i(satp_change),
      .flush_i      (flush_i),
      .sfence_i     (sfence_i),
      .lookup_req_i (if_req_i),
      .lookup_kill_i(if_kill_i),
      .lookup_rsp_o (if_rsp_o),
      .status_o     (if_status_o),
      .wait_i       (1'b0),
      .miss_req_o   (itlb_miss),
      .miss_ready_i (itlb_ready),
      .refill_i     (itlb_refill),
      .inj_i        (inj_i[MmuArrItlb]),
      .inj_fire_o   (inj_fire_o[MmuArrItlb]),
      .err_o        (itlb_err_o)
  );

  elm_utlb #(
      .Cfg       (Cfg),
      .Entries   (Cfg.dtlb_entries),
      .NumPorts  (NumDataPorts),
      .NumSlots  (DataSlots),
      .IsInsn    (1'b0),
      .CombLookup(1'b0)
  ) u_dtlb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .satp_change_i(satp_change),
      .flush_i      (flush_i),
      .sfence_i     (sfence_i),
      .lookup_req_i (ls_req_i),
      .lookup_kill_i(ls_kill_i),
      .lookup_rsp_o (ls_rsp_o),
      .status_o     (ls_status_o),
      .wait_i       (ls_wait_i),
      .miss_req_o   (dtlb_miss),
      .miss_ready_i (dtlb_ready),
      .refill_i     (dtlb_refill),
      .inj_i        (inj_i[MmuArrDtlb]),
      .inj_fire_o   (inj_fire_o[MmuArrDtlb]),
      .err_o        (dtlb_err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Second level: L2 TLB, walk cache, walkers
  // ---------------------------------------------------------------------------------------------
  elm_mmu_l2 #(
      .Cfg(Cfg)
  ) u_l2 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .satp_change_i(satp_change),
      .sfence_i     (sfence_i),
      .itlb_req_i   (itlb_miss),
      .itlb_ready_o (itlb_ready),
      .itlb_refill_o(itlb_refill),
      .dtlb_req_i   (dtlb_miss),
      .dtlb_ready_o (dtlb_ready),
      .dtlb_refill_o(dtlb_refill),
      .ptw_req_o    (ptw_req_o),
      .ptw_ready_i  (ptw_ready_i),
      .ptw_rsp_i    (ptw_rsp_i),
      .l2tlb_inj_i  (inj_i[MmuArrL2tlb]),
      .l2tlb_fire_o (inj_fire_o[MmuArrL2tlb]),
      .wc_inj_i     (inj_i[MmuArrWc]),
      .wc_fire_o    (inj_fire_o[MmuArrWc]),
      .err_o        (err_o),
      .wc_err_o     (wc_err_o),
      .busy_o       (busy_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if (NumDataPorts < 1 || NumDataPorts > MaxTlbSlots) begin : gen_chk_ports
    $fatal(1, "elm_mmu: Cfg.num_agus must be 1..MaxTlbSlots");
  end
  if (Cfg.pmp_regions != MaxPmpRegions) begin : gen_chk_pmp
    $fatal(1, "elm_mmu: Cfg.pmp_regions must be 16 (the PMP checker implements 16 regions)");
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar ga = 0; ga < NumMmuArrays; ga++) begin : gen_inj_sva
    a_fire_armed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inj_fire_o[ga] |-> inj_i[ga].arm)
    else $error("elm_mmu: an array stored a corrupted entry without an armed injection");
  end
  a_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {err_o.valid, itlb_err_o.valid, dtlb_err_o.valid, wc_err_o.valid, inj_fire_o, busy_o}
  ))
  else $error("elm_mmu: unknown error, injection or busy output");
`endif

endmodule : elm_mmu
