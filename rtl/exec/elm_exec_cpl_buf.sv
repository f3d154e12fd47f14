// elm_exec_cpl_buf: completion buffer of the multiplier/divider write port.
//
// Function: the ROB has one integer completion port per ALU; multiply and divide completions,
//   which write on a port of their own, wait here (in order) for an ALU completion slot that
//   no single-cycle micro-op uses. Each entry keeps its branch mask, updated by br_update_i
//   every cycle; an entry killed by a mispredict becomes a bubble and leaves without a
//   completion; flush_i empties the buffer. stall_o (from the registered count) is high when
//   the entries left may not hold every multiply and divide that can still arrive without
//   having seen it: four multiplies selected in the four cycles before and one divide.
// Latency: an entry pushed in cycle c may leave in c + 1.
// Handshakes: push_i is accepted unconditionally (room guaranteed by stall_o, assertion);
//   out_valid_o offers the oldest live entry, taken when out_take_i is high.
module elm_exec_cpl_buf
  import elm_pkg::*;
#(
    parameter int unsigned Depth     = 8,  // entries
    parameter int unsigned StallFill = 3   // stall_o when at least this many entries are held
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic       clk_i,        // clock
    input  logic       rst_ni,       // asynchronous reset, active low
    // ---- Push (write cycle of a multiply or divide) ---------------------------------------
    input  logic       push_i,       // a completion enters
    input  rob_idx_t   push_rob_i,   // its ROB entry
    input  xlen_t      push_data_i,  // its result (retire trace)
    input  br_mask_t   push_mask_i,  // its branch mask, updated for this cycle
    output logic       stall_o,      // select no multiply and no divide
    // ---- Output to an ALU completion slot -------------------------------------------------
    output logic       out_valid_o,  // the head is a live completion
    output rob_idx_t   out_rob_o,    // its ROB entry
    output xlen_t      out_data_o,   // its result
    output br_mask_t   out_mask_o,   // its branch mask, updated for this cycle
    input  logic       out_take_i,   // the head leaves on a completion slot this cycle
    // ---- Kill -----------------------------------------------------------------------------
    input  br_update_t br_update_i,  // branch resolution
    input  logic       flush_i       // drop every entry
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CntWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;

  logic     [   Depth-1:0] live_q;  // entry holds a completion that is not killed
  logic     [   Depth-1:0] live_d;
  br_mask_t [   Depth-1:0] mask_q;
  br_mask_t [   Depth-1:0] mask_d;
  rob_idx_t [   Depth-1:0] rob_q;
  xlen_t    [   Depth-1:0] data_q;
  ptr_t                    head_q;
  ptr_t                    head_d;
  ptr_t                    tail_q;
  ptr_t                    tail_d;
  logic     [CntWidth-1:0] count_q;
  logic     [CntWidth-1:0] count_d;
  logic                    pop;

  // Pointer increment with wrap (compare, no modulo).
  function automatic ptr_t ptr_inc(ptr_t p);
    return (32'(p) == Depth - 1) ? '0 : p + 1'b1;
  endfunction

  // The head leaves when taken, or at once when it is a killed bubble.
  always_comb begin : head_out
    out_valid_o = (count_q != '0) && live_q[head_q] && !br_killed(mask_q[head_q], br_update_i) &&
        !flush_i;
    out_rob_o = rob_q[head_q];
    out_data_o = data_q[head_q];
    out_mask_o = br_mask_update(mask_q[head_q], br_update_i);
    pop = (count_q != '0) && (out_take_i || !out_valid_o);
  end

  always_comb begin : next_state
    head_d  = pop ? ptr_inc(head_q) : head_q;
    tail_d  = push_i ? ptr_inc(tail_q) : tail_q;
    count_d = count_q + CntWidth'(push_i) - CntWidth'(pop);
    for (int unsigned e = 0; e < Depth; e++) begin
      live_d[e] = live_q[e] && !br_killed(mask_q[e], br_update_i);
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
    end
    if (pop) begin
      live_d[head_q] = 1'b0;
    end
    if (push_i) begin
      live_d[tail_q] = 1'b1;
      mask_d[tail_q] = push_mask_i;
    end
    if (flush_i) begin
      live_d  = '0;
      head_d  = '0;
      tail_d  = '0;
      count_d = '0;
    end
  end

  assign stall_o = (count_q >= CntWidth'(StallFill));

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      live_q  <= '0;
      mask_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      live_q  <= live_d;
      mask_q  <= mask_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin : payload_regs
    if (push_i) begin
      rob_q[tail_q]  <= push_rob_i;
      data_q[tail_q] <= push_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (Depth < StallFill + 5) begin : gen_chk_depth
    $fatal(1, "elm_exec_cpl_buf: Depth must hold StallFill - 1 + 4 multiplies + 1 divide");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (32'(count_q) < Depth || pop))
  else $error("elm_exec_cpl_buf: push into a full buffer");
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_valid_o)
  else $error("elm_exec_cpl_buf: completion slot given without a completion");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({out_valid_o, stall_o}))
  else $error("elm_exec_cpl_buf: control output unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_exec_cpl_buf
