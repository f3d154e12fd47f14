// elm_core_top: elm_core with a shipped configuration chosen by number, and the default bus
// structs.
//
// Function: the top used for lint, elaboration, synthesis and the testbench, so that tools which
//   can only override integer parameters (-GCfgId=N) select a configuration. CfgId 0 is
//   Application, 1 is Management. Ports, latency and handshakes: those of elm_core.
module elm_core_top
  import elm_pkg::*;
  import elm_bus_pkg::*;
#(
    parameter int unsigned CfgId = 0,  // 0: Application, 1: Management
    localparam elm_cfg_pkg::elm_cfg_t Cfg = (CfgId == 1) ? elm_cfg_pkg::ElmCfgMgmt
                                                       : elm_cfg_pkg::ElmCfgApp
) (
    // ---- Clocks and resets ----
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low, asynchronous
    input logic clk_ref_i,  // safety reference clock
    input logic rst_ref_ni,  // reference-clock reset, active low
    // ---- Static configuration ----
    input xlen_t hart_id_i,  // mhartid value
    input xlen_t boot_addr_i,  // reset PC
    // ---- AXI4 master ----
    output elm_axi_req_t axi_req_o,  // AW, W, AR channels and B, R ready
    input elm_axi_rsp_t axi_rsp_i,  // B, R channels and AW, W, AR ready
    // ---- Snoop channel from the cluster L2 ----
    input elm_snoop_req_t snoop_req_i,  // snoop request and response ready
    output elm_snoop_rsp_t snoop_rsp_o,  // request ready and snoop response
    // ---- Interrupts and time ----
    input logic irq_m_ext_i,  // machine external interrupt
    input logic irq_m_timer_i,  // machine timer interrupt
    input logic irq_m_soft_i,  // machine software interrupt
    input logic irq_s_ext_i,  // supervisor external interrupt
    input logic irq_s_timer_i,  // supervisor timer interrupt
    input logic irq_s_soft_i,  // supervisor software interrupt
    input xlen_t time_i,  // platform time
    // ---- Fault reporting and safe state ----
    output logic fault_corrected_o,  // corrected error recorded
    input logic fault_corrected_ack_i,  // acknowledge of fault_corrected_o
    output logic fault_uncorrected_o,  // uncorrected, contained error recorded
    input logic fault_uncorrected_ack_i,  // acknowledge of fault_uncorrected_o
    output logic fault_fatal_o,  // fatal error recorded
    input logic fault_fatal_ack_i,  // acknowledge of fault_fatal_o
    input logic safe_state_req_i,  // safety manager requests the safe state
    output logic safe_state_grant_o,  // core halted, quiesced; open: only axi_open_ids_o
    output logic [elm_biu_pkg::BiuMaxIds-1:0] axi_open_ids_o,  // AXI IDs open on the master
    // ---- Retire trace ----
    output trace_t [Cfg.retire_width-1:0] trace_o  // one entry per retire slot
);

  elm_core #(
      .Cfg        (Cfg),
      .axi_req_t  (elm_axi_req_t),
      .axi_rsp_t  (elm_axi_rsp_t),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t)
  ) u_core (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .clk_ref_i              (clk_ref_i),
      .rst_ref_ni             (rst_ref_ni),
      .hart_id_i              (hart_id_i),
      .boot_addr_i            (boot_addr_i),
      .axi_req_o              (axi_req_o),
      .axi_rsp_i              (axi_rsp_i),
      .snoop_req_i            (snoop_req_i),
      .snoop_rsp_o            (snoop_rsp_o),
      .irq_m_ext_i            (irq_m_ext_i),
      .irq_m_timer_i          (irq_m_timer_i),
      .irq_m_soft_i           (irq_m_soft_i),
      .irq_s_ext_i            (irq_s_ext_i),
      .irq_s_timer_i          (irq_s_timer_i),
      .irq_s_soft_i           (irq_s_soft_i),
      .time_i                 (time_i),
      .fault_corrected_o      (fault_corrected_o),
      .fault_corrected_ack_i  (fault_corrected_ack_i),
      .fault_uncorrected_o    (fault_uncorrected_o),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_i),
      .fault_fatal_o          (fault_fatal_o),
      .fault_fatal_ack_i      (fault_fatal_ack_i),
      .safe_state_req_i       (safe_state_req_i),
      .safe_state_grant_o     (safe_state_grant_o),
      .axi_open_ids_o         (axi_open_ids_o),
      .trace_o                (trace_o)
  );

  if (CfgId > 1) begin : gen_cfg_id_check
    $fatal(1, "elm_core_top: CfgId must be 0 (Application) or 1 (Management)");
  end

endmodule : elm_core_top
