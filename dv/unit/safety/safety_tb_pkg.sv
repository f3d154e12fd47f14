// safety_tb_pkg: testbench package of the safety-unit test (elm_safety).
//
// Holds the stimulus and record types and includes the testbench classes, one per file: the
// random number generator, the transaction-level reference model of the unit (records, pending
// registers and round-robin selection, CSRs, fault outputs and acknowledges, injection,
// hardware-error request, bus timeout register, safe-state sequencing), the watchdog timing
// bounds, the bus-interface model, the environment that drives and checks every cycle, and the
// tests. Expected values come from the model, written from doc/units/safety.rst; nothing is
// read from the design.
package safety_tb_pkg;

  import elm_pkg::*;
  import elm_safety_pkg::*;

  // Largest number of array error ports (the interface is sized for it).
  localparam int unsigned TbMaxPorts = MaxErrPorts;
  localparam int unsigned TbMaxSrc = TbMaxPorts + 3;  // ports, timeout, write-back, watchdog

  // Fault levels, indices of the three fault outputs and their acknowledges.
  localparam int unsigned LvlCorr = 0;
  localparam int unsigned LvlUncorr = 1;
  localparam int unsigned LvlFatal = 2;

  // Last implemented address of the range.
  localparam logic [11:0] CsrLastImpl = 12'h7CA;

  // Timing of the testbench inside a core cycle (ps after the rising edge).
  localparam int unsigned DriveDelay = 200;  // inputs change
  localparam int unsigned CheckDelay = 300;  // outputs compared (after DriveDelay)

  // Inputs of the unit in one core cycle.
  typedef struct {
    logic                      csr_valid;
    csr_op_e                   csr_op;
    logic [11:0]               csr_addr;
    logic [63:0]               csr_wdata;
    logic                      csr_read;
    logic                      csr_write;
    err_event_t                arr[TbMaxPorts];
    br_mask_t                  br_mask[TbMaxPorts];  // oldest reader's branch mask
    elm_biu_pkg::biu_timeout_t bto_ev;
    logic                      wb_err;
    logic [PAddrWidth-1:0]     wb_addr;
    logic [NumInjArrays-1:0]   inj_fire;
    logic [NumRfInj-1:0]       rf_inj_fire;          // register file wrote its corrupted register
    logic                      retire;
    logic                      wfi;
    logic                      hw_ack;
    logic                      flush;                // commit flush
    br_update_t                br_upd;               // branch resolution broadcast
    logic [2:0]                ack;                  // indexed by LvlCorr, LvlUncorr, LvlFatal
    logic                      safe_req;
    logic                      bus_idle;
  } stim_t;

  // A normalized event as the model holds it.
  typedef struct {
    err_sev_e              sev;        // highest severity of the events held
    err_sev_e              first_sev;  // severity of the event that loaded the pending register
    logic [4:0]            src;
    logic [PAddrWidth-1:0] addr;
    logic [7:0]            syn;
    int unsigned           cnt;        // occurrences held in a pending register (joined events)
  } tb_event_t;

  // One record of the model.
  typedef struct {
    logic                  valid;
    err_sev_e              sev;
    logic [4:0]            src;
    logic [PAddrWidth-1:0] addr;
    logic [7:0]            syn;
    int unsigned           count;
  } tb_record_t;

  // A status flag that may be unknown to the model for a while (set and clear in one cycle,
  // or a set whose cycle the specification leaves open).
  typedef struct {
    bit val;
    bit unk;
  } tb_flag_t;

  // Safe-state sequencer states.
  typedef enum int {
    TbSafeRun,
    TbSafeQuiesce,
    TbSafeGranted
  } tb_safe_e;

  // Severity of an array event by the rule of the specification.
  function automatic err_sev_e arr_sev(err_event_t e);
    if (!e.err.uncorrectable) return SevCorrected;
    if (e.uncontained) return SevFatal;
    return SevUncorrected;
  endfunction

  // Fault level (output index) of a severity.
  function automatic int unsigned sev_lvl(err_sev_e s);
    return (s == SevCorrected) ? LvlCorr : (s == SevUncorrected) ? LvlUncorr : LvlFatal;
  endfunction

  function automatic stim_t idle_stim();
    stim_t s;
    s.csr_valid = 1'b0;
    s.csr_op    = CsrRs;
    s.csr_addr  = CsrSafeStat;
    s.csr_wdata = '0;
    s.csr_read  = 1'b1;
    s.csr_write = 1'b0;
    for (int p = 0; p < TbMaxPorts; p++) begin
      s.arr[p]     = '0;
      s.br_mask[p] = '0;
    end
    s.bto_ev      = '0;
    s.wb_err      = 1'b0;
    s.wb_addr     = '0;
    s.inj_fire    = '0;
    s.rf_inj_fire = '0;
    s.retire      = 1'b0;
    s.wfi         = 1'b0;
    s.hw_ack      = 1'b0;
    s.flush       = 1'b0;
    s.br_upd      = '0;
    s.ack         = '0;
    s.safe_req    = 1'b0;
    s.bus_idle    = 1'b1;
    return s;
  endfunction

  `include "safety_tb_rng.svh"
  `include "safety_tb_model.svh"
  `include "safety_tb_wdt_bounds.svh"
  `include "safety_tb_bus.svh"
  `include "safety_tb_env.svh"
  `include "safety_tb_test.svh"
  `include "safety_tb_test_records.svh"
  `include "safety_tb_test_clear_race.svh"
  `include "safety_tb_test_saturate.svh"
  `include "safety_tb_test_csr.svh"
  `include "safety_tb_test_fault.svh"
  `include "safety_tb_test_inj.svh"
  `include "safety_tb_test_hwerr.svh"
  `include "safety_tb_test_hwerr_br.svh"
  `include "safety_tb_test_wdt.svh"
  `include "safety_tb_test_safe.svh"
  `include "safety_tb_test_lost.svh"
  `include "safety_tb_test_latency.svh"
  `include "safety_tb_test_random.svh"

endpackage : safety_tb_pkg
