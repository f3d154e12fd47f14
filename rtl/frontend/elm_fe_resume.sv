// elm_fe_resume: resume buffer, Cfg.resume_packets entries of one fetch window each.
//
// Function: F2 writes the window of a conditional branch it predicts taken, with the fall-through
//   address as the window's address and the address of the window after it (both computed at
//   allocation), into the next entry (round robin). A redirect target equal to an entry's address
//   hits: the window and its next address are returned in the same cycle (no adder after the
//   compare) and the entry is freed. commit_redirect (trap, FENCE.I, SFENCE.VMA, CSR write) clears
//   every entry; an entry is otherwise kept until used or overwritten. Instruction bytes change for
//   fetch only at FENCE.I, which comes with a commit_redirect, so an entry that matches holds the
//   current bytes.
// Latency: lookup combinational (64-bit compares); allocation visible in the next cycle.
module elm_fe_resume
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic      clk_i,         // core clock
    input  logic      rst_ni,        // asynchronous reset, active low
    // ---- Allocation (F2) -----------------------------------------------------------------------
    input  logic      alloc_i,       // keep this block
    input  fe_block_t alloc_blk_i,   // window, vaddr = fall-through address
    input  xlen_t     alloc_next_i,  // address of the window after it
    // ---- Lookup on a redirect ------------------------------------------------------------------
    input  logic      lookup_i,      // a redirect is taken this cycle
    input  xlen_t     target_i,      // its target
    output logic      hit_o,         // an entry holds the target's block from the target on
    output fe_block_t blk_o,         // that entry
    output xlen_t     next_o,        // its next-window address
    // ---- Clear ---------------------------------------------------------------------------------
    input  logic      clear_i        // drop every entry
);

  localparam int unsigned NumEntries = Cfg.resume_packets;
  localparam int unsigned IdxWidth = elm_cfg_pkg::idx_width(NumEntries);

  typedef logic [IdxWidth-1:0] idx_t;

  fe_block_t [NumEntries-1:0] blk_q;
  xlen_t     [NumEntries-1:0] next_q;
  logic      [NumEntries-1:0] valid_q;
  logic      [NumEntries-1:0] valid_d;
  idx_t                       wr_idx_q;
  logic      [NumEntries-1:0] match;
  idx_t                       hit_idx;

  for (genvar e = 0; e < NumEntries; e++) begin : gen_match
    assign match[e] = valid_q[e] && (blk_q[e].vaddr == target_i);
  end

  // Two entries can hold the same address (the same branch predicted twice); the lowest wins.
  elm_prio_enc #(
      .N(NumEntries)
  ) u_hit (
      .in_i   (match),
      .idx_o  (hit_idx),
      .valid_o(hit_o)
  );

  assign blk_o  = blk_q[hit_idx];
  assign next_o = next_q[hit_idx];

  always_comb begin : valid_next
    valid_d = valid_q;
    if (lookup_i && hit_o) begin
      valid_d[hit_idx] = 1'b0;
    end
    if (alloc_i) begin
      valid_d[wr_idx_q] = 1'b1;
    end
    if (clear_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      valid_q  <= '0;
      wr_idx_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (alloc_i) begin
        wr_idx_q <= (wr_idx_q == idx_t'(NumEntries - 1)) ? '0 : wr_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : data_reg
    if (alloc_i) begin
      blk_q[wr_idx_q]  <= alloc_blk_i;
      next_q[wr_idx_q] <= alloc_next_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumEntries < 1) begin : gen_chk_entries
    $fatal(1, "Cfg.resume_packets must be at least 1");
  end

`ifndef SYNTHESIS
  localparam int unsigned WinBytes = Cfg.fetch_bytes;

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Input contract: a kept window is a hit without a fault, marked late (fetch has not
  // followed its prediction), and its next address is the aligned window after its own.
  a_alloc_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> alloc_blk_i.hit && !alloc_blk_i.fault && alloc_blk_i.pred.late)
  else $error("elm_fe_resume: a miss, fault or non-late window kept");
  a_alloc_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (alloc_next_i[$clog2(
      WinBytes
  )-1:0] == '0) && (alloc_next_i > alloc_blk_i.vaddr) &&
      (alloc_next_i - alloc_blk_i.vaddr <= 64'(WinBytes)))
  else $error("elm_fe_resume: next-window address is not the window after the entry's");
  // State: a written entry is valid in the next cycle unless cleared; a clear empties the
  // buffer; an entry used by a redirect is freed.
  a_alloc_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_i && !clear_i) |=> valid_q[$past(
      wr_idx_q
  )])
  else $error("elm_fe_resume: allocated entry not valid");
  a_clear_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> valid_q == '0)
  else $error("elm_fe_resume: entries left after a clear");
  a_hit_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lookup_i && hit_o && !(alloc_i && wr_idx_q == hit_idx)) |=> !valid_q[$past(
      hit_idx
  )])
  else $error("elm_fe_resume: entry kept after its use");
  // Output contract: a hit names a valid entry that holds the target.
  a_hit_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_o |-> valid_q[hit_idx] && (blk_o.vaddr == target_i))
  else $error("elm_fe_resume: hit on an entry that does not hold the target");
`endif

endmodule
