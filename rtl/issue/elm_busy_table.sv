// elm_busy_table: ready state of every physical register of one register file.
//
// Function: a register allocated by dispatch (alloc_*) becomes busy; a wakeup on any bus makes
//   it ready with the producer's load dependence; a cancel of that dependence makes it busy
//   again (elm_issue_pkg::src_next). rd_state_o returns the registered state of the read
//   register, without this cycle's wakeups, cancels and allocations: the queue that takes the
//   source applies this cycle's cancels and wakeups (elm_iq_src), and dispatch checks
//   dependences inside its own group. rd_match_o tells whether the register takes wakeups
//   (in range and not the constant zero).
//   With ZeroReg, register 0 is the constant zero: always ready, never allocated.
//   flush_i makes every register ready: afterwards only architectural mappings are live.
// Latency: allocations and wakeups update the state at the next clock edge; reads are a
//   multiplexer of the state flops.
module elm_busy_table
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter int unsigned NumRegs  = 128,   // physical registers
    parameter int unsigned NumAlloc = 4,     // allocation ports (dispatch slots)
    parameter int unsigned NumRd    = 12,    // read ports
    parameter bit          FpFile   = 1'b0,  // wakeups with this fp bit belong to this file
    parameter bit          ZeroReg  = 1'b1   // register 0 is constant zero
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                        clk_i,          // clock
    input  logic                        rst_ni,         // asynchronous reset, active low
    // ---- Allocation by dispatch -----------------------------------------------------------
    input  logic         [NumAlloc-1:0] alloc_valid_i,  // slot allocates a destination
    input  preg_t        [NumAlloc-1:0] alloc_preg_i,   // destination register of the slot
    // ---- Wakeup and cancel ----------------------------------------------------------------
    input  spec_wakeup_t [ MaxWake-1:0] wake_i,         // wakeup buses
    input  ld_dep_t                     cancel_i,       // load cancel per address pipe
    input  logic                        flush_i,        // every register ready
    // ---- Dispatch reads -------------------------------------------------------------------
    input  preg_t        [   NumRd-1:0] rd_preg_i,      // register to read
    output src_state_t   [   NumRd-1:0] rd_state_o,     // its registered state
    output logic         [   NumRd-1:0] rd_match_o      // it takes wakeups
);

  localparam int unsigned RegIdxWidth = elm_cfg_pkg::idx_width(NumRegs);

  // Register number inside the file (compared one bit wider: NumRegs may be 2**PregWidth).
  function automatic logic in_range(preg_t p);
    return {1'b0, p} < (PregWidth + 1)'(NumRegs);
  endfunction

  src_state_t [NumRegs-1:0] state_q;
  src_state_t [NumRegs-1:0] state_d;
  src_state_t [NumRegs-1:0] state_wake;  // next state before allocations

  // Wakeups and cancels of this cycle.
  always_comb begin : wake_next
    for (int unsigned p = 0; p < NumRegs; p++) begin
      if (ZeroReg && p == 0) begin
        state_wake[p] = SrcReady;
      end else begin
        state_wake[p] = src_next(state_q[p], FpFile, preg_t'(p), wake_i, cancel_i);
      end
    end
  end

  // Allocations take priority: the register was free, nothing can legally wake it.
  always_comb begin : alloc_next
    state_d = state_wake;
    for (int unsigned s = 0; s < NumAlloc; s++) begin
      for (int unsigned p = 0; p < NumRegs; p++) begin
        if (alloc_valid_i[s] && (alloc_preg_i[s][RegIdxWidth-1:0] == RegIdxWidth'(p)) &&
            !(ZeroReg && p == 0)) begin
          state_d[p] = SrcBusy;
        end
      end
    end
    if (flush_i) begin
      state_d = {NumRegs{SrcReady}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      state_q <= {NumRegs{SrcReady}};
    end else begin
      state_q <= state_d;
    end
  end

  // Dispatch reads: the state flops only. The wakeups and cancels of this cycle reach the
  // source in the queue, so the select-time wakeup and the D-cache's cancel do not pass this
  // multiplexer.
  always_comb begin : read_ports
    for (int unsigned r = 0; r < NumRd; r++) begin
      rd_state_o[r] = SrcReady;
      rd_match_o[r] = 1'b0;
      if (in_range(rd_preg_i[r]) && !(ZeroReg && rd_preg_i[r] == '0)) begin
        rd_state_o[r] = state_q[rd_preg_i[r][RegIdxWidth-1:0]];
        rd_match_o[r] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumRegs < 2 || NumRegs > 2 ** PregWidth) begin : gen_chk_regs
    $fatal(1, "elm_busy_table: NumRegs must be in 2..2**PregWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gs = 0; gs < NumAlloc; gs++) begin : gen_chk_alloc
    a_alloc_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i[gs] |-> in_range(
        alloc_preg_i[gs]
    ))
    else $error("elm_busy_table: allocated register out of range");
    if (ZeroReg) begin : gen_zero
      a_alloc_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[gs] |-> (alloc_preg_i[gs] != '0))
      else $error("elm_busy_table: register 0 allocated");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_busy_table
