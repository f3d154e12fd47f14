// elm_fe_ras: return stack, a linked stack of 2 x Cfg.ras_entries entries in flops, speculative.
//
// Function: a push writes the link into entry alloc with the current top as its predecessor,
//   makes it the top and advances alloc (round robin); a pop makes the top's predecessor the
//   top; pop-then-push does both. The state {tos, tos_valid, alloc} is recorded with every
//   window and instruction. A restore (branch repair, commit flush, F3 correction, F2 retry)
//   sets the state from a recorded one, then applies the given push, pop or both. An entry is
//   written only when alloc comes round to it, and alloc stays at most Cfg.ras_entries pushes
//   ahead of the oldest instruction in flight (safe_alloc_i, the ROB head's recorded alloc): a
//   state reaches only entries of its own last Cfg.ras_entries pushes, none of which a later
//   push (on any path) can rewrite while the state can still be restored, so every restore is
//   exact. A restore writes no entry and sets no written bit.
//   push_ok_o low: an F1 push must wait (elm_frontend fetches the window again); the push of
//   a restore is dropped.
// Latency: top_o, top_valid_o, push_ok_o and state_o from registers; updates take effect in
//   the next cycle.
module elm_fe_ras
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                            clk_i,            // core clock
    input  logic                            rst_ni,           // asynchronous reset, active low
    // ---- Speculative operation (F1) ------------------------------------------------------------
    input  logic                            push_i,           // call: push link_i (push_ok_o)
    input  logic                            pop_i,            // return: pop (with push_i: both)
    input  xlen_t                           link_i,           // return address of the call
    // ---- Restore -------------------------------------------------------------------------------
    input  logic                            restore_i,        // restore (wins over push_i/pop_i)
    input  ras_state_t                      restore_state_i,  // recorded state
    input  logic                            restore_push_i,   // then push restore_link_i
    input  logic                            restore_pop_i,    // then pop (with push: both)
    input  xlen_t                           restore_link_i,   // link of that push
    // ---- Oldest instruction in flight ----------------------------------------------------------
    input  logic                            safe_valid_i,     // safe_alloc_i is given
    input  logic       [MaxRasIdxWidth-1:0] safe_alloc_i,     // its recorded alloc
    // ---- State ---------------------------------------------------------------------------------
    output logic                            push_ok_o,        // an F1 push may be made
    output ras_state_t                      state_o,          // recorded with each window
    output xlen_t                           top_o,            // top entry's return address
    output logic                            top_valid_o       // ... usable
);

  localparam int unsigned NumLive = Cfg.ras_entries;  // pushes a state reaches
  localparam int unsigned NumEntries = 2 * NumLive;  // entry array
  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned LinkWidth = BtbTargetWidth - 1;  // return address bits [38:1]

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LinkWidth-1:0] link_t;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  idx_t                   tos_q;  // top entry
  logic                   tos_valid_q;  // stack not empty
  idx_t                   alloc_q;  // entry of the next push
  idx_t                   safe_q;  // alloc recorded by the oldest instruction in flight
  logic  [NumEntries-1:0] written_q;  // entry written since reset
  link_t [NumEntries-1:0] link_q;  // return address
  idx_t  [NumEntries-1:0] prev_q;  // entry below it when it was pushed
  logic  [NumEntries-1:0] prev_valid_q;  // ... there was one

  // Age of entry e for a state with allocation pointer a: 0 for the latest push.
  function automatic idx_t age(idx_t e, idx_t a);
    return a - 1'b1 - e;
  endfunction

  // A state with allocation pointer a reaches entry e.
  function automatic logic reach(idx_t e, idx_t a);
    return written_q[e] && (32'(age(e, a)) < NumLive);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Next state: restore or the F1 operation
  // ---------------------------------------------------------------------------------------------
  idx_t  b_tos;  // state the operation starts from
  logic  b_tos_valid;
  idx_t  b_alloc;
  logic  b_usable;  // its top is reachable
  idx_t  pop_tos;  // top after a pop
  logic  pop_valid;
  logic  room;  // a push from the base state keeps alloc within NumLive of safe_q
  logic  do_push;
  logic  do_pop;
  xlen_t push_data;
  idx_t  tos_d;
  logic  tos_valid_d;
  idx_t  alloc_d;
  idx_t  safe_d;
  idx_t  new_prev;  // predecessor of the pushed entry
  logic  new_prev_valid;

  assign b_tos = restore_i ? idx_t'(restore_state_i.tos) : tos_q;
  assign b_tos_valid = restore_i ? restore_state_i.tos_valid : tos_valid_q;
  assign b_alloc = restore_i ? idx_t'(restore_state_i.alloc) : alloc_q;
  assign b_usable = b_tos_valid && reach(b_tos, b_alloc);
  assign push_data = restore_i ? restore_link_i : link_i;

  // The predecessor is reachable only if it is older than the top within the same window (an
  // entry written again since the push that linked it is younger than the top).
  assign pop_tos = prev_q[b_tos];
  assign pop_valid = b_usable && prev_valid_q[b_tos] && reach(
      pop_tos, b_alloc
  ) && (age(
      pop_tos, b_alloc
  ) > age(
      b_tos, b_alloc
  ));

  assign room = (32'(idx_t'(b_alloc - safe_q)) < NumLive);
  assign push_ok_o = (32'(idx_t'(alloc_q - safe_q)) < NumLive);
  assign do_push = restore_i ? (restore_push_i && room) : push_i;
  assign do_pop = restore_i ? restore_pop_i : pop_i;

  always_comb begin : next
    tos_d          = b_tos;
    tos_valid_d    = b_tos_valid;
    alloc_d        = b_alloc;
    new_prev       = b_tos;
    new_prev_valid = b_usable;
    if (do_pop) begin
      tos_d          = pop_tos;
      tos_valid_d    = pop_valid;
      new_prev       = pop_tos;
      new_prev_valid = pop_valid;
    end
    if (do_push) begin
      tos_d       = b_alloc;
      tos_valid_d = 1'b1;
      alloc_d     = b_alloc + 1'b1;
    end
  end

  // The ROB head's state is older than every state that may be restored; with the ROB empty the
  // last head seen stays a bound (every younger state is at or after it).
  assign safe_d = safe_valid_i ? idx_t'(safe_alloc_i) : safe_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      tos_q       <= '0;
      tos_valid_q <= 1'b0;
      alloc_q     <= '0;
      safe_q      <= '0;
      written_q   <= '0;
    end else begin
      tos_q       <= tos_d;
      tos_valid_q <= tos_valid_d;
      alloc_q     <= alloc_d;
      safe_q      <= safe_d;
      if (do_push) begin
        written_q[b_alloc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : entry_reg
    for (int i = 0; i < NumEntries; i++) begin
      if (do_push && b_alloc == idx_t'(i)) begin
        link_q[i]       <= push_data[BtbTargetWidth-1:1];
        prev_q[i]       <= new_prev;
        prev_valid_q[i] <= new_prev_valid;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_out
    state_o           = '0;
    state_o.tos       = MaxRasIdxWidth'(tos_q);
    state_o.tos_valid = tos_valid_q;
    state_o.alloc     = MaxRasIdxWidth'(alloc_q);
  end

  assign top_valid_o = tos_valid_q && reach(tos_q, alloc_q);
  assign top_o       = btb_sext({link_q[tos_q], 1'b0});

  // Return addresses above the 39-bit virtual range are not kept (as BTB targets); the
  // restored fields above the entry number are zero.
  logic unused_bits;
  assign unused_bits = ^{push_data[XLen-1:BtbTargetWidth], push_data[0], restore_state_i,
                         safe_alloc_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumLive
      ) || IdxWidth > MaxRasIdxWidth || NumLive < 2) begin : gen_chk_entries
    $fatal(1, "Cfg.ras_entries must be a power of two between 2 and 2**(MaxRasIdxWidth-1)");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // An F1 push is made only with room: no push runs more than NumLive ahead of the oldest
  // instruction in flight, which is what makes a restore exact.
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_i && !restore_i) |-> push_ok_o)
  else $error("elm_fe_ras: F1 push without room");
  a_alloc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(idx_t'(alloc_q - safe_q)) <= NumLive)
  else $error("elm_fe_ras: allocation pointer more than ras_entries ahead of the oldest state");
  a_restore_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (restore_i && !restore_push_i) |=> (written_q == $past(
      written_q
  )))
  else $error("elm_fe_ras: restore changed a written bit");
  a_top_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) top_valid_o |-> !$isunknown(top_o))
  else $error("elm_fe_ras: usable top entry unknown");
`endif

endmodule
