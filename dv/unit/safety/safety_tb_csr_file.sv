// safety_tb_csr_file: the CSR file's side of the safety unit's CSR window, as elm_csr does it,
// for the unit benches (testbench only).
//
// Function: answers the bench's access with the addressed word of the unit's CSR view and
//   illegal from the window's address map (elm_safety_pkg::safe_csr_illegal), and forwards the
//   access to the unit, valid only when legal.
// Latency: combinational.
// Handshakes: none (csr_req_i.valid passes through, gated by illegal).
module safety_tb_csr_file
  import elm_safety_pkg::*;
(
    input  elm_pkg::csr_req_t csr_req_i,   // the bench's access
    output elm_pkg::csr_rsp_t csr_rsp_o,   // its old value and illegal
    input  safety_csr_t       csr_view_i,  // the unit's CSR values
    output elm_pkg::csr_req_t dut_req_o    // the access forwarded to the unit
);
  logic illegal;

  assign illegal = safe_csr_illegal(csr_req_i.addr, csr_req_i.write);
  assign csr_rsp_o.illegal = illegal;
  assign csr_rsp_o.rdata = illegal ? '0 : csr_view_i[csr_req_i.addr[3:0]];

  always_comb begin : forward
    dut_req_o       = csr_req_i;
    dut_req_o.valid = csr_req_i.valid && !illegal;
  end
endmodule : safety_tb_csr_file
