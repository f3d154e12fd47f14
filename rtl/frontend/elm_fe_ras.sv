// elm_fe_ras: return address stack, Cfg.ras_entries entries in flops, speculative.
//
// Function: F1 pushes the link of a predicted call, pops for a predicted return, and does both
//   for the pop-then-push form (the top entry is replaced by the link). A restore (branch
//   repair, commit flush with predictor state, F2 retry or F3 correction) sets the pointer, the
//   top entry and the top entry's written bit from the recorded state, then applies the given
//   push, pop or both; a restore therefore never marks an entry written that was not written
//   when the state was recorded. The stack wraps (oldest entries are overwritten).
// Latency: top_o is the current top, from registers; updates take effect in the next cycle.
module elm_fe_ras
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic       clk_i,            // core clock
    input  logic       rst_ni,           // asynchronous reset, active low
    // ---- Speculative operation (F1) ------------------------------------------------------------
    input  logic       push_i,           // call: push link_i
    input  logic       pop_i,            // return: pop (with push_i: replace the top)
    input  xlen_t      link_i,           // return address of the call
    // ---- Restore -------------------------------------------------------------------------------
    input  logic       restore_i,        // restore from restore_state_i (wins over push_i/pop_i)
    input  ras_state_t restore_state_i,  // recorded state
    input  logic       restore_push_i,   // then push restore_link_i
    input  logic       restore_pop_i,    // then pop (with restore_push_i: replace the top)
    input  xlen_t      restore_link_i,   // link of that push
    // ---- State ---------------------------------------------------------------------------------
    output ras_state_t state_o           // pointer, top entry (zero when never written), written
);

  localparam int unsigned NumEntries = Cfg.ras_entries;
  localparam int unsigned PtrWidth = $clog2(NumEntries);

  typedef logic [PtrWidth-1:0] ptr_t;

  xlen_t [NumEntries-1:0] stack_q;
  logic  [NumEntries-1:0] valid_q;
  logic  [NumEntries-1:0] valid_d;
  ptr_t                   ptr_q;
  ptr_t                   ptr_d;
  ptr_t                   base_ptr;  // pointer the operation starts from
  logic                   do_push;
  logic                   do_pop;
  xlen_t                  push_data;
  logic                   wr0;  // restore the recorded top entry
  ptr_t                   wr0_idx;
  logic                   wr1;  // write the pushed link
  ptr_t                   wr1_idx;

  assign base_ptr  = restore_i ? ptr_t'(restore_state_i.ptr) : ptr_q;
  assign do_push   = restore_i ? restore_push_i : push_i;
  assign do_pop    = restore_i ? restore_pop_i : pop_i;
  assign push_data = restore_i ? restore_link_i : link_i;

  // Pop then push leaves the pointer and replaces the top; push alone writes one above it.
  always_comb begin : next
    ptr_d   = base_ptr;
    wr0     = restore_i;
    wr0_idx = base_ptr;
    wr1     = do_push;
    wr1_idx = base_ptr;
    if (do_push && !do_pop) begin
      ptr_d   = base_ptr + 1'b1;
      wr1_idx = base_ptr + 1'b1;
    end else if (do_pop && !do_push) begin
      ptr_d = base_ptr - 1'b1;
    end
  end

  always_comb begin : valid_next
    valid_d = valid_q;
    if (wr0) begin
      valid_d[wr0_idx] = restore_state_i.top_valid;
    end
    if (wr1) begin
      valid_d[wr1_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      ptr_q   <= '0;
      valid_q <= '0;
    end else begin
      ptr_q   <= ptr_d;
      valid_q <= valid_d;
    end
  end

  // When both writes hit one entry (pop then push after a restore) the link wins.
  always_ff @(posedge clk_i) begin : stack_reg
    for (int i = 0; i < NumEntries; i++) begin
      if (wr1 && wr1_idx == ptr_t'(i)) begin
        stack_q[i] <= push_data;
      end else if (wr0 && wr0_idx == ptr_t'(i)) begin
        stack_q[i] <= restore_state_i.top;
      end
    end
  end

  always_comb begin : state_out
    state_o           = '0;
    state_o.ptr       = MaxRasPtrWidth'(ptr_q);
    state_o.top_valid = valid_q[ptr_q];
    state_o.top       = valid_q[ptr_q] ? stack_q[ptr_q] : '0;
  end

  logic unused_ptr;
  assign unused_ptr = ^restore_state_i.ptr;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumEntries
      ) || PtrWidth > MaxRasPtrWidth || NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "Cfg.ras_entries must be a power of two between 2 and 2**MaxRasPtrWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_restore_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (restore_i && !restore_push_i) |=> (valid_q[$past(
      wr0_idx
  )] == $past(
      restore_state_i.top_valid
  )))
  else $error("elm_fe_ras: restore changed the written bit of the top entry");
`endif

endmodule
