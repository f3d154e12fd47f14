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
  // Assertions: output properties that hold for every CSR state
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Interrupt codes this module takes (a constant: no evaluation order at time 0).
  function automatic logic [16:0] impl_mask();
    logic [16:0] m;
    m = '0;
    for (int i = 0; i < NumPrio; i++) begin
      m[PrioOrder[i]] = 1'b1;
    end
    return m;
  endfunction

  localparam logic [16:0] ChkImpl = impl_mask();
  // Takeable interrupts per level, restated from the privileged specification's rule (a level
  // is enabled below its privilege, or at it with its xIE bit) instead of the logic above.
  logic [16:0] chk_take_m;
  logic [16:0] chk_take_s;

  assign chk_take_m = mip_i & mie_i & ~mideleg_i & ChkImpl &
      {17{(priv_i == PrivU) || (priv_i == PrivS) || mstatus_mie_i}};
  assign chk_take_s = mip_i & mie_i & mideleg_i & ChkImpl &
      {17{(priv_i == PrivU) || ((priv_i == PrivS) && mstatus_sie_i)}};

  // Checked for a defined privilege level only (the register is random before reset).
  logic chk_priv_defined;

  assign chk_priv_defined = (priv_i == PrivU) || (priv_i == PrivS) || (priv_i == PrivM);

  always_comb begin : chk_trap
    if (chk_priv_defined && !$isunknown(
            {
              priv_i,
              mstatus_mie_i,
              mstatus_sie_i,
              mip_i,
              mie_i,
              mideleg_i,
              medeleg_i,
              mtvec_i,
              stvec_i,
              exc_cause_i
            }
        )) begin
      a_known :
      assert (!$isunknown(
          {irq_valid_o, irq_cause_o, irq_to_s_o, irq_target_o, wfi_wake_o, exc_to_s_o, exc_target_o}
      ))
      else $error("elm_trap: outputs unknown with known CSR state");
      // The interrupt taken is implemented, pending and enabled.
      a_irq_pending :
      assert (!irq_valid_o || (ChkImpl[irq_cause_o] && mip_i[irq_cause_o] && mie_i[irq_cause_o]))
      else $error("elm_trap: interrupt taken that is not pending and enabled");
      a_irq_exists :
      assert (irq_valid_o == ((chk_take_m | chk_take_s) != '0))
      else $error("elm_trap: an interrupt is takeable but none is taken, or the reverse");
      a_irq_wakes :
      assert (!irq_valid_o || wfi_wake_o)
      else $error("elm_trap: interrupt taken without a WFI wake-up");
      // M-level interrupts come before S-level ones; delegation follows mideleg.
      a_irq_level :
      assert (!irq_valid_o || (irq_to_s_o == mideleg_i[irq_cause_o]))
      else $error("elm_trap: interrupt level differs from its delegation");
      a_irq_m_first :
      assert (!irq_to_s_o || (chk_take_m == '0))
      else $error("elm_trap: S-level interrupt taken while an M-level one is takeable");
      a_to_s_priv :
      assert (!(irq_to_s_o || exc_to_s_o) || (priv_i != PrivM))
      else $error("elm_trap: trap from M mode delegated to S");
      a_exc_deleg :
      assert (!exc_to_s_o || (!exc_cause_i[4] && medeleg_i[exc_cause_i[3:0]]))
      else $error("elm_trap: exception delegated without its medeleg bit");
      a_vector_aligned :
      assert ((irq_target_o[1:0] == 2'b00) && (exc_target_o[1:0] == 2'b00))
      else $error("elm_trap: trap vector not 4-byte aligned");
      // Exceptions always go to the base; an interrupt in direct mode too.
      a_exc_base :
      assert (exc_target_o[XLen-1:2] == (exc_to_s_o ? stvec_i[XLen-1:2] : mtvec_i[XLen-1:2]))
      else $error("elm_trap: exception vector is not the base of its level");
      a_irq_direct :
      assert ((irq_to_s_o ? stvec_i[0] : mtvec_i[0]) ||
              (irq_target_o[XLen-1:2] == (irq_to_s_o ? stvec_i[XLen-1:2] : mtvec_i[XLen-1:2])))
      else $error("elm_trap: direct-mode interrupt vector is not the base");
    end
  end
`endif

endmodule : elm_trap
