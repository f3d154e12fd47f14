// Formal harness of elm_fifo: occupancy, handshake flags and data order against a shadow queue.
//
// Function: drives elm_fifo with free pushes, pops, flushes and data, keeps a shadow queue of
// the accepted pushes (oldest in slot 0) and checks, every cycle, that the FIFO's count, its
// push_ready_o and pop_valid_o follow the shadow occupancy and that pop_data_o is the oldest
// accepted entry. Each property is written twice: as an immediate assertion, which SymbiYosys
// proves (make formal), and as concurrent SVA, checked in simulation under random stimulus
// (tb_elm_formal_sim). The reset is assumed low in the first cycle of a proof.
// Latency: none (checker only). Handshakes: those of elm_fifo.
module elm_fifo_fv #(
    parameter int unsigned Depth = 3,  // entries (not a power of two: the wrap is exercised)
    parameter int unsigned Width = 4   // payload bits
) (
    input logic             clk_i,         // clock
    input logic             rst_ni,        // asynchronous reset, active low
    input logic             flush_i,       // free flush
    input logic             push_valid_i,  // free push request
    input logic [Width-1:0] push_data_i,   // free payload
    input logic             pop_ready_i    // free pop acceptance
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  typedef logic [Width-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   push_ready;
  logic   pop_valid;
  data_t  pop_data;
  count_t count;

  elm_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // Shadow queue: slot 0 is the oldest entry.
  data_t shadow_q[Depth];
  count_t shadow_count_q;
  logic push;
  logic pop;

  assign push = push_valid_i && (shadow_count_q != count_t'(Depth)) && !flush_i;
  assign pop  = pop_ready_i && (shadow_count_q != '0) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : shadow_count_regs
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else if (flush_i) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + count_t'(push) - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin : shadow_data_regs
    for (int unsigned i = 0; i < Depth; i++) begin
      // After a pop every entry moves one slot toward the head; a push fills the first free
      // slot (behind the entries left after the pop).
      if (pop) begin
        shadow_q[i] <= (i + 1 < Depth) ? shadow_q[i+1] : shadow_q[i];
      end
      if (push && (count_t'(i) == shadow_count_q - count_t'(pop))) begin
        shadow_q[i] <= push_data_i;
      end
    end
  end

  logic p_count;
  logic p_ready;
  logic p_valid;
  logic p_data;

  always_comb begin : properties
    p_count = count == shadow_count_q;
    p_ready = push_ready == (shadow_count_q != count_t'(Depth));
    p_valid = pop_valid == (shadow_count_q != '0);
    p_data  = !pop_valid || (pop_data == shadow_q[0]);
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin : proofs
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assert (p_count);
      assert (p_ready);
      assert (p_valid);
      assert (p_data);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == shadow_count_q);
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_ready == (shadow_count_q != count_t'(Depth)));
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid == (shadow_count_q != '0));
  a_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> pop_data == shadow_q[0]);
`endif

endmodule
