// elm_trap: interrupt selection, trap delegation and trap vectors.
//
// Function: from the CSR state, selects the interrupt to take (M-level before S-level; within a
//   level MEI, MSI, MTI, SEI, SSI, STI, then the bus-error interrupt 16), decides whether an
//   exception with cause exc_cause_i is delegated to S, and computes the vector of both.
// Latency: combinational, from registers of elm_csr.
// Handshakes: none.
module elm_trap
  import elm_pkg::*;
(
    // ---- CSR state ------------------------------------------------------------------------------
    input  priv_e        priv_i,         // current privilege level
    input  logic         mstatus_mie_i,  // mstatus.MIE
    input  logic         mstatus_sie_i,  // mstatus.SIE
    input  logic  [16:0] mip_i,          // pending interrupts (lines ORed in)
    input  logic  [16:0] mie_i,          // interrupt enables
    input  logic  [16:0] mideleg_i,      // interrupt delegation
    input  logic  [15:0] medeleg_i,      // exception delegation
    input  xlen_t        mtvec_i,        // M trap vector (bit 1 zero)
    input  xlen_t        stvec_i,        // S trap vector (bit 1 zero)
    // ---- Interrupt ------------------------------------------------------------------------------
    output logic         irq_valid_o,    // an enabled interrupt is pending
    output logic  [ 4:0] irq_cause_o,    // its code
    output logic         irq_to_s_o,     // taken in S mode
    output xlen_t        irq_target_o,   // its vector
    output logic         wfi_wake_o,     // some interrupt is pending and enabled in mie
    // ---- Exception ------------------------------------------------------------------------------
    input  logic  [ 4:0] exc_cause_i,    // cause of the exception at the head
    output logic         exc_to_s_o,     // taken in S mode
    output xlen_t        exc_target_o    // its vector
);

  localparam int unsigned NumPrio = 7;
  // Interrupt codes in decreasing priority within a level.
  localparam logic [NumPrio-1:0][4:0] PrioOrder = {
    5'(IrqBusErr),
    5'(IrqSTimer),
    5'(IrqSSoft),
    5'(IrqSExt),
    5'(IrqMTimer),
    5'(IrqMSoft),
    5'(IrqMExt)
  };

  logic        m_enabled;  // M-level interrupts are globally enabled
  logic        s_enabled;  // S-level interrupts are globally enabled
  logic [16:0] pending;  // pending and enabled in mie
  logic [16:0] m_pending;  // ... not delegated, M globally enabled
  logic [16:0] s_pending;  // ... delegated, S globally enabled

  assign m_enabled = (priv_i != PrivM) || mstatus_mie_i;
  assign s_enabled = (priv_i == PrivU) || ((priv_i == PrivS) && mstatus_sie_i);
  assign pending = mip_i & mie_i;
  assign m_pending = pending & ~mideleg_i & {17{m_enabled}};
  assign s_pending = pending & mideleg_i & {17{s_enabled}};
  assign wfi_wake_o = (pending != '0);

  always_comb begin : irq_select
    irq_valid_o = 1'b0;
    irq_cause_o = '0;
    irq_to_s_o  = 1'b0;
    // Lowest priority first, so that the highest pending one is the last assignment.
    for (int i = NumPrio - 1; i >= 0; i--) begin
      if (s_pending[PrioOrder[i]]) begin
        irq_valid_o = 1'b1;
        irq_cause_o = PrioOrder[i];
        irq_to_s_o  = 1'b1;
      end
    end
    for (int i = NumPrio - 1; i >= 0; i--) begin
      if (m_pending[PrioOrder[i]]) begin
        irq_valid_o = 1'b1;
        irq_cause_o = PrioOrder[i];
        irq_to_s_o  = 1'b0;
      end
    end
  end

  assign exc_to_s_o = (priv_i != PrivM) && !exc_cause_i[4] && medeleg_i[exc_cause_i[3:0]];

  // Vector: base, plus 4 x cause for interrupts in vectored mode (xtvec[0] = 1).
  always_comb begin : vectors
    logic [XLen-3:0] irq_base;
    logic            irq_vectored;
    irq_base     = irq_to_s_o ? stvec_i[XLen-1:2] : mtvec_i[XLen-1:2];
    irq_vectored = irq_to_s_o ? stvec_i[0] : mtvec_i[0];
    irq_target_o = {irq_base, 2'b00};
    if (irq_vectored) begin
      irq_target_o = irq_target_o + {{(XLen - 7) {1'b0}}, irq_cause_o, 2'b00};
    end
    exc_target_o = exc_to_s_o ? {stvec_i[XLen-1:2], 2'b00} : {mtvec_i[XLen-1:2], 2'b00};
  end

  // Bit 1 of a vector register is always zero; bits of the cause beyond 15 are never
  // delegated (medeleg has 16 bits).
  logic unused_tvec;
  assign unused_tvec = mtvec_i[1] ^ stvec_i[1];

  // ---------------------------------------------------------------------------------------------
  // Assertions: combinational module without parameters; the commit unit checks its use.
  // ---------------------------------------------------------------------------------------------

endmodule : elm_trap
