// elm_safety_csr: the custom machine-mode CSRs of the safety unit (0x7C0-0x7CA).
//
// Function: shows the value of every CSR of the unit on csr_view_o (the CSR file selects the
//   addressed one), decodes the forwarded CSR access and applies the read-modify-write of
//   CSRRW/CSRRS/CSRRC itself. Holds the record select, the injection
//   control (ARM clears itself when the selected array fires), the two register-file
//   injection registers (the same, per file, with a register field), the bus response timeout, the
//   watchdog timeout (WARL: 1..15 stored as 16) and the control register. msafeclr writes are
//   registered into one-cycle clear commands.
// Latency: csr_view_o is combinational from registers only; writes take effect at the next edge,
//   clear commands one cycle later.
// Handshakes: csr_req_i.valid means the access may take effect (the CSR file has checked the
//   privilege, elm_safety_pkg::safe_csr_illegal and that no flush is in progress).
module elm_safety_csr
  import elm_safety_pkg::*;
#(
    parameter type csr_req_t = elm_pkg::csr_req_t  // CSR access from the CSR file
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- CSR access ---------------------------------------------------------------------------
    input csr_req_t csr_req_i,  // forwarded access in 0x7C0-0x7FF
    output safety_csr_t csr_view_o,  // value of each CSR (registers only)
    // ---- State shown in the CSRs --------------------------------------------------------------
    input err_record_t [NumRecords-1:0] rec_i,  // the records
    input safe_status_t status_i,  // status flags (msafestat[17:8])
    // ---- Clear commands -----------------------------------------------------------------------
    output logic [NumRecords-1:0] clr_rec_o,  // free these records
    output logic clr_overflow_o,  // clear the overflow flag
    output logic clr_merged_o,  // clear the merged flag
    output logic clr_wdt_o,  // clear the watchdog-expired flag
    // ---- Fault injection ----------------------------------------------------------------------
    output inj_req_t [NumInjArrays-1:0] inj_o,  // one request per array ID
    input logic [NumInjArrays-1:0] inj_fire_i,  // the array took the injection
    output rf_inj_req_t [NumRfInj-1:0] rf_inj_o,  // register-file injection, 0 int, 1 FP
    input logic [NumRfInj-1:0] rf_inj_fire_i,  // the file wrote the corrupted register
    // ---- Timeouts and control -----------------------------------------------------------------
    output logic [BusTimeoutWidth-1:0] bus_timeout_o,  // bus response timeout, 0 = off
    output logic [WdtWidth-1:0] wdt_timeout_o,  // watchdog timeout, 0 = off
    output logic wdt_timeout_we_o,  // wdt_timeout_o changes at the next edge
    output logic fatal_safe_o  // a fatal event requests the safe state
);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ClrWidth = ClrWdtBit + 1;

  logic           [    RecIdxWidth-1:0] sel_q;
  logic           [    RecIdxWidth-1:0] sel_d;
  logic                                 inj_arm_q;
  logic                                 inj_arm_d;
  logic                                 inj_double_q;
  logic                                 inj_double_d;
  logic                                 inj_fired_q;
  logic                                 inj_fired_d;
  logic           [     InjIdWidth-1:0] inj_id_q;
  logic           [     InjIdWidth-1:0] inj_id_d;
  logic           [    InjBitWidth-1:0] inj_bit0_q;
  logic           [    InjBitWidth-1:0] inj_bit0_d;
  logic           [    InjBitWidth-1:0] inj_bit1_q;
  logic           [    InjBitWidth-1:0] inj_bit1_d;
  logic           [BusTimeoutWidth-1:0] bto_q;
  logic           [BusTimeoutWidth-1:0] bto_d;
  logic           [       WdtWidth-1:0] wdt_q;
  logic           [       WdtWidth-1:0] wdt_d;
  logic                                 fatal_safe_q;
  logic                                 fatal_safe_d;
  logic           [       ClrWidth-1:0] clr_q;
  logic           [       ClrWidth-1:0] clr_d;
  rf_inj_req_t    [       NumRfInj-1:0] rf_inj_q;  // ARM and fields per register file
  rf_inj_req_t    [       NumRfInj-1:0] rf_inj_d;
  logic           [       NumRfInj-1:0] rf_fired_q;
  logic           [       NumRfInj-1:0] rf_fired_d;
  logic           [       NumRfInj-1:0] rf_inj_we;  // msafeinjx / msafeinjf written

  // ---------------------------------------------------------------------------------------------
  // Decode and CSR values
  // ---------------------------------------------------------------------------------------------
  logic           [               11:0] addr;
  logic                                 illegal;
  elm_pkg::xlen_t                       rdata;  // old value of the addressed CSR
  safety_csr_t                          view;  // value of each CSR
  err_record_t                          sel_rec;  // selected record, zero when invalid
  elm_pkg::xlen_t                       info;
  elm_pkg::xlen_t                       inj_rd;
  elm_pkg::xlen_t [       NumRfInj-1:0] rf_inj_rd;

  logic           [     NumRecords-1:0] rec_valid;  // valid bit of each record

  assign addr = csr_req_i.addr;

  for (genvar k = 0; k < NumRecords; k++) begin : gen_rec_valid
    assign rec_valid[k] = rec_i[k].valid;
  end

  always_comb begin : select_record
    sel_rec = rec_i[sel_q];
    if (!rec_valid[sel_q]) begin
      sel_rec = '0;
    end
  end

  always_comb begin : record_view
    info        = '0;
    info[0]     = rec_valid[sel_q];
    info[3:2]   = sel_rec.sev;
    info[12:8]  = sel_rec.src;
    info[23:16] = sel_rec.syndrome;
    info[47:32] = sel_rec.count;
  end

  always_comb begin : inj_view
    inj_rd        = '0;
    inj_rd[0]     = inj_arm_q;
    inj_rd[1]     = inj_double_q;
    inj_rd[2]     = inj_fired_q;
    inj_rd[11:8]  = inj_id_q;
    inj_rd[23:16] = inj_bit0_q;
    inj_rd[31:24] = inj_bit1_q;
  end

  // msafeinjx/f: the msafeinj layout with the physical register in [15:8].
  always_comb begin : rf_inj_view
    for (int f = 0; f < NumRfInj; f++) begin
      rf_inj_rd[f]        = '0;
      rf_inj_rd[f][0]     = rf_inj_q[f].arm;
      rf_inj_rd[f][1]     = rf_inj_q[f].double_flip;
      rf_inj_rd[f][2]     = rf_fired_q[f];
      rf_inj_rd[f][15:8]  = rf_inj_q[f].preg;
      rf_inj_rd[f][23:16] = rf_inj_q[f].bit0;
      rf_inj_rd[f][31:24] = rf_inj_q[f].bit1;
    end
  end

  always_comb begin : csr_values
    view                                              = '0;
    view[CsrSafeStat-CsrSafeStat][7:0]                = rec_valid;
    view[CsrSafeStat-CsrSafeStat][17:8]               = status_i;
    view[CsrSafeSel-CsrSafeStat][RecIdxWidth-1:0]     = sel_q;
    view[CsrSafeInfo-CsrSafeStat]                     = info;
    view[CsrSafeAddr-CsrSafeStat]                     = elm_pkg::xlen_t'(sel_rec.addr);
    view[CsrSafeInj-CsrSafeStat]                      = inj_rd;
    view[CsrSafeBto-CsrSafeStat][BusTimeoutWidth-1:0] = bto_q;
    view[CsrSafeWdt-CsrSafeStat][WdtWidth-1:0]        = wdt_q;
    view[CsrSafeCtl-CsrSafeStat][0]                   = fatal_safe_q;
    view[CsrSafeInjX-CsrSafeStat]                     = rf_inj_rd[0];
    view[CsrSafeInjF-CsrSafeStat]                     = rf_inj_rd[1];
  end

  // The old value feeds only the read-modify-write into the unit's registers; an access that
  // elm_safety_pkg::safe_csr_illegal refuses writes nothing.
  assign illegal = safe_csr_illegal(addr, csr_req_i.write);
  assign rdata = illegal ? '0 : view[addr[3:0]];
  assign csr_view_o = view;

  // No CSR of the unit has a read side effect; the valid bit of sel_rec is read as rec_valid.
  logic unused_read;
  assign unused_read = csr_req_i.read ^ sel_rec.valid;

  // ---------------------------------------------------------------------------------------------
  // Write value
  // ---------------------------------------------------------------------------------------------
  logic           we;  // a legal write takes effect this cycle
  elm_pkg::xlen_t wval;  // new value of the addressed CSR

  assign we = csr_req_i.valid && csr_req_i.write && !illegal;

  // Every writable field lies in bits 31:0.
  logic unused_wval;
  assign unused_wval = ^wval[63:32];

  always_comb begin : write_value
    unique case (csr_req_i.op)
      elm_pkg::CsrRs: wval = rdata | csr_req_i.wdata;
      elm_pkg::CsrRc: wval = rdata & ~csr_req_i.wdata;
      default:        wval = csr_req_i.wdata;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : config_next
    sel_d        = sel_q;
    bto_d        = bto_q;
    wdt_d        = wdt_q;
    fatal_safe_d = fatal_safe_q;
    clr_d        = '0;
    if (we) begin
      unique case (addr)
        CsrSafeClr: clr_d = wval[ClrWidth-1:0];
        CsrSafeSel: sel_d = wval[RecIdxWidth-1:0];
        CsrSafeBto: bto_d = wval[BusTimeoutWidth-1:0];
        CsrSafeWdt: begin
          wdt_d = wval[WdtWidth-1:0];
          if ((wdt_d != '0) && (wdt_d < WdtWidth'(WdtMinTimeout))) begin
            wdt_d = WdtWidth'(WdtMinTimeout);
          end
        end
        CsrSafeCtl: fatal_safe_d = wval[0];
        default: ;
      endcase
    end
  end

  // A write of msafeinj replaces the whole injection setup; a fire of the armed array in the
  // same cycle belongs to the old setup and does not disarm the new one.
  always_comb begin : inj_next
    inj_arm_d    = inj_arm_q;
    inj_double_d = inj_double_q;
    inj_fired_d  = inj_fired_q;
    inj_id_d     = inj_id_q;
    inj_bit0_d   = inj_bit0_q;
    inj_bit1_d   = inj_bit1_q;
    if (we && (addr == CsrSafeInj)) begin
      inj_arm_d    = wval[0];
      inj_double_d = wval[1];
      inj_id_d     = wval[11:8];
      inj_bit0_d   = wval[23:16];
      inj_bit1_d   = wval[31:24];
      if (wval[0]) begin
        inj_fired_d = 1'b0;
      end
    end else if (inj_arm_q && inj_fire_i[inj_id_q]) begin
      inj_arm_d   = 1'b0;
      inj_fired_d = 1'b1;
    end
  end

  // Register-file injection: as msafeinj, one register per file.
  assign rf_inj_we[0] = we && (addr == CsrSafeInjX);
  assign rf_inj_we[1] = we && (addr == CsrSafeInjF);

  always_comb begin : rf_inj_next
    for (int f = 0; f < NumRfInj; f++) begin
      rf_inj_d[f]   = rf_inj_q[f];
      rf_fired_d[f] = rf_fired_q[f];
      if (rf_inj_we[f]) begin
        rf_inj_d[f].arm         = wval[0];
        rf_inj_d[f].double_flip = wval[1];
        rf_inj_d[f].preg        = wval[15:8];
        rf_inj_d[f].bit0        = wval[23:16];
        rf_inj_d[f].bit1        = wval[31:24];
        if (wval[0]) begin
          rf_fired_d[f] = 1'b0;
        end
      end else if (rf_inj_q[f].arm && rf_inj_fire_i[f]) begin
        rf_inj_d[f].arm = 1'b0;
        rf_fired_d[f]   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rf_inj_regs
    if (!rst_ni) begin
      rf_inj_q   <= '0;
      rf_fired_q <= '0;
    end else begin
      rf_inj_q   <= rf_inj_d;
      rf_fired_q <= rf_fired_d;
    end
  end

  assign rf_inj_o = rf_inj_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : regs
    if (!rst_ni) begin
      sel_q        <= '0;
      inj_arm_q    <= 1'b0;
      inj_double_q <= 1'b0;
      inj_fired_q  <= 1'b0;
      inj_id_q     <= '0;
      inj_bit0_q   <= '0;
      inj_bit1_q   <= '0;
      bto_q        <= '0;
      wdt_q        <= '0;
      fatal_safe_q <= 1'b1;
      clr_q        <= '0;
    end else begin
      sel_q        <= sel_d;
      inj_arm_q    <= inj_arm_d;
      inj_double_q <= inj_double_d;
      inj_fired_q  <= inj_fired_d;
      inj_id_q     <= inj_id_d;
      inj_bit0_q   <= inj_bit0_d;
      inj_bit1_q   <= inj_bit1_d;
      bto_q        <= bto_d;
      wdt_q        <= wdt_d;
      fatal_safe_q <= fatal_safe_d;
      clr_q        <= clr_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  for (genvar k = 0; k < NumInjArrays; k++) begin : gen_inj
    assign inj_o[k].arm         = inj_arm_q && (inj_id_q == InjIdWidth'(k));
    assign inj_o[k].bit0        = inj_bit0_q;
    assign inj_o[k].double_flip = inj_double_q;
    assign inj_o[k].bit1        = inj_bit1_q;
  end

  assign clr_rec_o        = clr_q[NumRecords-1:0];
  assign clr_overflow_o   = clr_q[ClrOverflowBit];
  assign clr_merged_o     = clr_q[ClrMergedBit];
  assign clr_wdt_o        = clr_q[ClrWdtBit];
  assign bus_timeout_o    = bto_q;
  assign wdt_timeout_o    = wdt_q;
  assign wdt_timeout_we_o = we && (addr == CsrSafeWdt);
  assign fatal_safe_o     = fatal_safe_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (2 ** InjIdWidth != NumInjArrays) begin : gen_chk_inj
    $fatal(1, "elm_safety_csr: NumInjArrays must equal 2**InjIdWidth");
  end
  if (ClrOverflowBit != NumRecords) begin : gen_chk_clr
    $fatal(1, "elm_safety_csr: msafeclr flag bits must follow the record bits");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  logic [NumInjArrays-1:0] inj_arm_vec;
  for (genvar k = 0; k < NumInjArrays; k++) begin : gen_arm_vec
    assign inj_arm_vec[k] = inj_o[k].arm;
  end

  a_arm_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(inj_arm_vec))
  else $error("elm_safety_csr: more than one array armed");
  a_fire_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (inj_fire_i & ~inj_arm_vec) == '0)
  else $error("elm_safety_csr: an array fired an injection it was not armed for");
  a_fire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (inj_arm_q && inj_fire_i[inj_id_q] && !we) |=> !inj_arm_q)
  else $error("elm_safety_csr: ARM still set after the injection fired");
  a_rf_fire_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rf_inj_fire_i & ~{rf_inj_q[1].arm, rf_inj_q[0].arm}) == '0)
  else $error("elm_safety_csr: a register file fired an injection it was not armed for");
  a_wdt_warl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wdt_q == '0) || (wdt_q >= WdtWidth'(WdtMinTimeout)))
  else $error("elm_safety_csr: watchdog timeout below the minimum");
  a_view_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(csr_view_o))
  else $error("elm_safety_csr: unknown CSR value");
  a_valid_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_req_i.valid |-> !illegal)
  else $error("elm_safety_csr: the CSR file forwarded an illegal access as valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_safety_csr
