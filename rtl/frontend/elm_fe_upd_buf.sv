// elm_fe_upd_buf: predictor update buffer. Holds each branch resolution until every older branch
//   has resolved, so that gshare and the BTB train only from branches on the correct path.
//
// Function: an update (upd_i, from the branch unit's register) that can train (a conditional,
//   or a mispredicted taken branch) enters a free entry with its mask of unresolved older
//   branches; the resolution broadcast (br_update_i) clears the bit of a correctly resolved
//   branch in every entry (and in the entering update) and drops every entry whose mask has
//   the bit of a mispredicted one; a commit flush (flush_i) drops all entries and the output.
//   Each cycle the lowest entry whose mask is clear moves into the output register. An update
//   that finds no free entry is dropped (a lost hint, as a full gshare or BTB queue drops one).
// Latency: an update whose older branches have all resolved reaches upd_o two cycles after
//   upd_i (entry, then output register); upd_o is a register gated by flush_i.
// Handshakes: none; upd_o is a one-cycle event, one per cycle at most.
module elm_fe_upd_buf
  import elm_pkg::*;
#(
    parameter int unsigned NumEntries = 8  // entries, at least 2
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic       clk_i,        // core clock
    input  logic       rst_ni,       // asynchronous reset, active low
    // ---- Resolutions ---------------------------------------------------------------------------
    input  bp_update_t upd_i,        // resolved branch with its mask of older branches
    input  br_update_t br_update_i,  // resolution broadcast of this cycle
    input  logic       flush_i,      // commit flush: every branch in flight is squashed
    // ---- Training ------------------------------------------------------------------------------
    output bp_update_t upd_o         // correct-path update to gshare and the BTB
);

  localparam int unsigned IdxWidth = (NumEntries > 1) ? $clog2(NumEntries) : 1;

  typedef logic [IdxWidth-1:0] idx_t;

  logic       [NumEntries-1:0] valid_q;
  logic       [NumEntries-1:0] valid_d;
  br_mask_t   [NumEntries-1:0] mask_q;
  br_mask_t   [NumEntries-1:0] mask_d;
  // The payload's valid and br_mask fields are not read: valid_q and mask_q hold them.
  /* verilator lint_off UNUSEDSIGNAL */
  bp_update_t [NumEntries-1:0] entry_q;
  bp_update_t                  out_data_q;
  bp_update_t                  out_data_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        out_valid_q;
  logic                        out_valid_d;

  logic                        in_useful;  // the update can change gshare or the BTB
  logic                        in_live;  // ... and is not killed in this cycle
  br_mask_t                    in_mask;  // its mask after this cycle's broadcast
  logic       [NumEntries-1:0] ready;  // entry valid with a clear mask
  logic       [NumEntries-1:0] rel_sel;  // one-hot: entry released this cycle
  logic       [NumEntries-1:0] free;  // entry may be written this cycle
  logic       [NumEntries-1:0] wr_sel;  // one-hot: entry written this cycle
  logic                        in_write;

  assign in_useful = upd_i.valid && ((upd_i.cf_kind == CfCond) ||
                                     (upd_i.mispredict && upd_i.taken &&
                                      (upd_i.cf_kind != CfNone)));
  assign in_live = in_useful && !flush_i && !br_killed(upd_i.br_mask, br_update_i);
  assign in_mask = br_mask_update(upd_i.br_mask, br_update_i);

  // Release: the lowest ready entry (masks from registers).
  always_comb begin : release_sel
    rel_sel = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      ready[e] = valid_q[e] && (mask_q[e] == '0);
      if (ready[e]) begin
        rel_sel = '0;
        rel_sel[e] = 1'b1;
      end
    end
  end

  // Allocation: the lowest entry free at the end of this cycle.
  always_comb begin : alloc_sel
    wr_sel = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      free[e] = !valid_q[e] || rel_sel[e];
      if (free[e]) begin
        wr_sel = '0;
        wr_sel[e] = 1'b1;
      end
    end
    in_write = in_live && (wr_sel != '0);
  end

  always_comb begin : entries_next
    for (int e = 0; e < NumEntries; e++) begin
      mask_d[e]  = br_mask_update(mask_q[e], br_update_i);
      valid_d[e] = valid_q[e] && !rel_sel[e] && !br_killed(mask_q[e], br_update_i) && !flush_i;
      if (in_write && wr_sel[e]) begin
        valid_d[e] = 1'b1;
        mask_d[e]  = in_mask;
      end
    end
  end

  always_comb begin : out_next
    out_data_d = '0;
    for (int e = 0; e < NumEntries; e++) begin
      if (rel_sel[e]) begin
        out_data_d = entry_q[e];
      end
    end
    out_valid_d = (rel_sel != '0) && !flush_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      valid_q     <= '0;
      mask_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      mask_q      <= mask_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Payload registers: written with an enable, never reset.
  always_ff @(posedge clk_i) begin : data_reg
    for (int e = 0; e < NumEntries; e++) begin
      if (in_write && wr_sel[e]) begin
        entry_q[e] <= upd_i;
      end
    end
    if (out_valid_d) begin
      out_data_q <= out_data_d;
    end
  end

  // A commit flush in the cycle the output is offered squashes that branch too.
  always_comb begin : out_gate
    upd_o         = out_data_q;
    upd_o.valid   = out_valid_q && !flush_i;
    upd_o.br_mask = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_fe_upd_buf: NumEntries must be at least 2");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_rel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rel_sel))
  else $error("elm_fe_upd_buf: more than one entry released");
  a_wr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_write |-> $onehot(wr_sel & free))
  else $error("elm_fe_upd_buf: update written into an entry in use");
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_d |-> !$isunknown(
      out_data_d.pc
  ))
  else $error("elm_fe_upd_buf: released update unknown");
  for (genvar e = 0; e < NumEntries; e++) begin : gen_chk_rel
    a_rel_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rel_sel[e] |-> (mask_q[e] == '0))
    else $error("elm_fe_upd_buf: update released with an older branch unresolved");
  end
`endif

endmodule
