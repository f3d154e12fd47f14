// safety_tb_if: the signals of elm_safety as the testbench drives and samples them (testbench
// only). Sized for the largest number of array error ports; the top connects the first
// NumErrPorts of them.
interface safety_tb_if;
  import elm_pkg::*;
  import elm_safety_pkg::*;

  // Clocks and resets
  logic clk;
  logic clk_ref;
  logic rst_n;
  logic rst_ref_n;
  // CSR access
  csr_req_t csr_req;
  csr_rsp_t csr_rsp;
  // Error events
  err_event_t arr_err[MaxErrPorts];
  br_mask_t err_br_mask[MaxErrPorts];  // branch mask of a register-file event's oldest reader
  elm_biu_pkg::biu_timeout_t bus_timeout_ev;
  logic wb_err;
  logic [PAddrWidth-1:0] wb_err_addr;
  // Bus interface
  logic [BusTimeoutWidth-1:0] bus_timeout;
  logic bus_quiesce;
  logic bus_idle;
  // Injection
  inj_req_t inj[NumInjArrays];
  logic [NumInjArrays-1:0] inj_fire;
  rf_inj_req_t rf_inj[NumRfInj];  // register-file injection (0 integer, 1 FP)
  logic [NumRfInj-1:0] rf_inj_fire;
  // Commit
  logic retire;
  logic wfi;
  hw_err_req_t hw_err_req;
  logic hw_err_ack;
  logic flush;  // commit flush
  br_update_t br_update;  // branch resolution broadcast
  logic core_halt;
  // Fault reporting and safe state
  logic [2:0] fault;  // corrected, uncorrected, fatal
  logic [2:0] fault_ack;
  logic safe_req;
  logic safe_grant;
endinterface
