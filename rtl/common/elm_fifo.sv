// Ready/valid FIFO with flop storage.
//
// Function: first-in first-out buffer of Depth entries of type T (any Depth >= 1, power of two
// or not). A push is accepted when push_valid_i and push_ready_o are high, a pop when
// pop_valid_o and pop_ready_i are high; both may happen in one cycle.
// Latency: a pushed entry is visible at the pop side the cycle after the push; there is no
// combinational path from any input to any output (push_ready_o and pop_valid_o depend only on
// the occupancy register, pop_data_o only on the storage and read pointer). A full FIFO
// therefore does not accept a push in the cycle it is popped.
// flush_i empties the FIFO synchronously and discards a push of the same cycle; the producer
// must treat a push in a flush cycle as cancelled.
// Handshakes: a producer holds push_valid_i and push_data_i until accepted; pop_valid_o and
// pop_data_o stay stable until popped or flushed.
module elm_fifo #(
    parameter type         T     = logic,  // payload type
    parameter int unsigned Depth = 4       // number of entries, at least 1
) (
    // Clock and reset
    input  logic                       clk_i,         // clock
    input  logic                       rst_ni,        // asynchronous reset, active low
    // Control
    input  logic                       flush_i,       // empty the FIFO (synchronous)
    // Push side
    input  logic                       push_valid_i,  // push request
    output logic                       push_ready_o,  // FIFO can accept a push
    input  T                           push_data_i,   // payload to push
    // Pop side
    output logic                       pop_valid_o,   // FIFO holds at least one entry
    input  logic                       pop_ready_i,   // consumer takes the oldest entry
    output T                           pop_data_o,    // oldest entry
    // Status
    output logic [$clog2(Depth+1)-1:0] count_o        // number of entries held
);

  // Pointer and counter widths.
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  // Last pointer value before wrapping to zero.
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  // Occupancy of a full FIFO.
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  // Storage (datapath: no reset, written only on an accepted push).
  T       mem_q    [Depth];
  ptr_t   wr_ptr_q;
  ptr_t   wr_ptr_d;
  ptr_t   rd_ptr_q;
  ptr_t   rd_ptr_d;
  count_t count_q;
  count_t count_d;
  logic   push;
  logic   pop;

  // Pointer increment with wrap at Depth (no modulo).
  function automatic ptr_t ptr_inc(ptr_t ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // Handshake status from the occupancy register only.
  assign push_ready_o = (count_q != FullCount);
  assign pop_valid_o  = (count_q != '0);
  assign push         = push_valid_i & push_ready_o & ~flush_i;
  assign pop          = pop_valid_o & pop_ready_i & ~flush_i;
  assign pop_data_o   = mem_q[rd_ptr_q];
  assign count_o      = count_q;

  // Pointer next state.
  always_comb begin : ptr_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
    end else begin
      if (push) begin
        wr_ptr_d = ptr_inc(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_d = ptr_inc(rd_ptr_q);
      end
    end
  end

  // Occupancy next state.
  always_comb begin : count_next
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Depth < 1) begin : gen_chk_depth
    $fatal(1, "elm_fifo: Depth must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  if (Depth + 1 != 2 ** CountWidth) begin : gen_chk_count
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount)
    else $error("elm_fifo: occupancy above Depth");
  end
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (count_q < FullCount))
  else $error("elm_fifo: push while full");
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (count_q != '0))
  else $error("elm_fifo: pop while empty");
  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_valid_i && !push_ready_o && !flush_i) |=> (push_valid_i && $stable(
      push_data_i
  )))
  else $error("elm_fifo: push payload changed or valid dropped before acceptance");
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pop_valid_o && !pop_ready_i && !flush_i) |=> (pop_valid_o && $stable(
      pop_data_o
  )))
  else $error("elm_fifo: pop payload changed before it was taken");
  if (Depth != 2 ** PtrWidth) begin : gen_chk_ptr
    a_ptr_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_ptr_q <= LastPtr) && (rd_ptr_q <= LastPtr))
    else $error("elm_fifo: pointer out of range");
  end
`endif

endmodule
