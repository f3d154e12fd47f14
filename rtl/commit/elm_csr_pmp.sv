// elm_csr_pmp: physical memory protection CSRs pmpcfg0, pmpcfg2 and pmpaddr0..15 (RV64).
//
// Function: holds the 16 pmpcfg bytes and the 16 pmpaddr registers (address bits [55:2]) with
//   the write rules of the privileged specification: a locked entry (L = 1) ignores writes to
//   its pmpcfg byte and its pmpaddr; pmpaddr[i] also ignores writes while entry i + 1 is locked
//   and in TOR mode; W = 1 with R = 0 is stored as W = 0; the reserved bits [6:5] read zero.
//   The granularity is 4 bytes, so every mode is kept as written. hit_o and rdata_o answer a
//   read of addr_i; privilege checks are made by elm_csr (the CSRs are M-mode only).
// Latency: reads combinational; a write (we_i) takes effect at the next edge. pmp_o is a
//   register output, the level that the MMU's PMP checkers use.
// Handshakes: none.
module elm_csr_pmp
  import elm_pkg::*;
  import elm_mmu_pkg::*;
(
    // ---- Clock and reset ----
    input  logic            clk_i,    // core clock
    input  logic            rst_ni,   // reset, active low, async
    // ---- CSR access ----
    input  logic     [11:0] addr_i,   // CSR address
    output logic            hit_o,    // addr_i is a PMP CSR
    output xlen_t           rdata_o,  // its value
    input  logic            we_i,     // legal write of addr_i
    input  xlen_t           wdata_i,  // value written
    // ---- PMP registers to the MMU ----
    output pmp_csr_t        pmp_o     // pmpcfg and pmpaddr after the write rules
);

  localparam logic [11:0] AddrPmpcfg0 = 12'h3A0;
  localparam logic [11:0] AddrPmpcfg2 = 12'h3A2;
  localparam logic [7:0] AddrPmpaddrHi = 8'h3B;  // pmpaddr0..15: 0x3B0..0x3BF
  localparam int unsigned CfgPerReg = 8;  // pmpcfg bytes per RV64 pmpcfg register

  pmp_csr_t pmp_q;
  pmp_csr_t pmp_d;

  // ---------------------------------------------------------------------------------------------
  // Decode and read
  // ---------------------------------------------------------------------------------------------
  logic is_cfg0;
  logic is_cfg2;
  logic is_addr;
  logic [3:0] addr_idx;

  assign is_cfg0  = (addr_i == AddrPmpcfg0);
  assign is_cfg2  = (addr_i == AddrPmpcfg2);
  assign is_addr  = (addr_i[11:4] == AddrPmpaddrHi);
  assign addr_idx = addr_i[3:0];
  assign hit_o    = is_cfg0 || is_cfg2 || is_addr;

  always_comb begin : read_mux
    rdata_o = '0;
    if (is_cfg0) rdata_o = xlen_t'(pmp_q.cfg[CfgPerReg-1:0]);
    if (is_cfg2) rdata_o = xlen_t'(pmp_q.cfg[MaxPmpRegions-1:CfgPerReg]);
    if (is_addr) rdata_o = xlen_t'(pmp_q.addr[addr_idx]);
  end

  // ---------------------------------------------------------------------------------------------
  // Write rules
  // ---------------------------------------------------------------------------------------------
  // The reserved combination W = 1, R = 0 is stored as W = 0; bits [6:5] are zero.
  function automatic pmp_cfg_t legal_cfg(logic [7:0] b);
    pmp_cfg_t c;
    c      = pmp_cfg_t'(b);
    c.zero = '0;
    if (c.w && !c.r) c.w = 1'b0;
    return c;
  endfunction

  // pmpaddr[i] is locked by its own L bit, or by entry i + 1 locked in TOR mode.
  logic [MaxPmpRegions-1:0] addr_locked;

  always_comb begin : addr_lock
    for (int unsigned i = 0; i < MaxPmpRegions; i++) begin
      addr_locked[i] = pmp_q.cfg[i].l;
      if (i + 1 < MaxPmpRegions) begin
        addr_locked[i] = addr_locked[i] || (pmp_q.cfg[i+1].l && (pmp_q.cfg[i+1].mode == PmpTor));
      end
    end
  end

  always_comb begin : write_next
    pmp_d = pmp_q;
    if (we_i) begin
      for (int unsigned i = 0; i < MaxPmpRegions; i++) begin
        if (((is_cfg0 && (i < CfgPerReg)) || (is_cfg2 && (i >= CfgPerReg))) && !pmp_q.cfg[i].l)
        begin
          pmp_d.cfg[i] = legal_cfg(wdata_i[8*(i%CfgPerReg)+:8]);
        end
        if (is_addr && (addr_idx == 4'(i)) && !addr_locked[i]) begin
          pmp_d.addr[i] = wdata_i[PmpAddrWidth-1:0];
        end
      end
    end
  end

  // Every entry resets to OFF and unlocked (M mode then has full access, S and U none).
  always_ff @(posedge clk_i or negedge rst_ni) begin : pmp_regs
    if (!rst_ni) pmp_q <= '0;
    else pmp_q <= pmp_d;
  end

  assign pmp_o = pmp_q;

  // Only the address bits the registers hold are written.
  logic unused_wdata;
  assign unused_wdata = ^wdata_i[XLen-1:PmpAddrWidth];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pmp_q))
  else $error("elm_csr_pmp: PMP registers unknown");

  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      addr_i
  ) |-> !$isunknown(
      {hit_o, rdata_o}
  ))
  else $error("elm_csr_pmp: read unknown with a known address");

  // Nothing changes without a write.
  a_write_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !we_i |=> (pmp_q == $past(pmp_q)))
  else $error("elm_csr_pmp: PMP registers changed without a write");

  for (genvar gi = 0; gi < MaxPmpRegions; gi++) begin : gen_chk_entry
    // Stored configurations are legal: bits [6:5] zero, never W = 1 with R = 0.
    a_cfg_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pmp_q.cfg[gi].zero == '0) && !(pmp_q.cfg[gi].w && !pmp_q.cfg[gi].r))
    else $error("elm_csr_pmp: pmpcfg%0d holds a reserved value", gi);

    // A locked entry keeps its configuration and address until reset.
    a_cfg_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pmp_q.cfg[gi].l |=> (pmp_q.cfg[gi] == $past(
        pmp_q.cfg[gi]
    )))
    else $error("elm_csr_pmp: locked pmpcfg%0d changed", gi);

    a_addr_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      addr_locked[gi] |=> (pmp_q.addr[gi] == $past(
        pmp_q.addr[gi]
    )))
    else $error("elm_csr_pmp: locked pmpaddr%0d changed", gi);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_csr_pmp
