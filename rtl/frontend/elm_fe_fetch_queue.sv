// elm_fe_fetch_queue: instruction queue between F2 and decode.
//
// Function: a ring of Depth instruction entries (fetch_slot_t). F2 writes up to PushWidth
//   consecutive instructions per cycle at the tail; decode is offered the PopWidth oldest
//   (valid slots contiguous from slot 0) and takes every offered slot in a cycle with pop_i.
//   Entries carry their own prediction and predictor state, so a cycle's slots may come from
//   several fetch windows. flush_i empties the queue (the writes of that cycle are dropped).
// Latency: an instruction written in cycle c is offered in c + 1.
// Handshakes: push_ready_o (at least PushWidth entries free, from the registered count) must be
//   high for a write; pop_i takes the offered slots (slots_o valid bits).
module elm_fe_fetch_queue
  import elm_pkg::*;
#(
    parameter int unsigned Depth     = 32,  // instruction entries (a power of two)
    parameter int unsigned PushWidth = 8,   // instructions written per cycle
    parameter int unsigned PopWidth  = 4    // instructions offered to decode per cycle
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                                  clk_i,         // core clock
    input  logic                                  rst_ni,        // asynchronous reset, active low
    input  logic                                  flush_i,       // drop every entry
    // ---- Write (F2) ----------------------------------------------------------------------------
    output logic                                  push_ready_o,  // PushWidth entries free
    input  logic        [$clog2(PushWidth+1)-1:0] push_count_i,  // instructions written
    input  fetch_slot_t [          PushWidth-1:0] push_slots_i,  // they, from slot 0
    // ---- Read (decode) -------------------------------------------------------------------------
    output fetch_slot_t [           PopWidth-1:0] slots_o,       // oldest entries, valid from 0
    input  logic                                  pop_i          // the offered slots are taken
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PopCountWidth = $clog2(PopWidth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  fetch_slot_t [        Depth-1:0] mem_q;
  ptr_t                            head_q;
  ptr_t                            tail_q;
  count_t                          count_q;
  logic        [PopCountWidth-1:0] n_pop;
  logic                            push;

  assign push_ready_o = (count_q <= count_t'(Depth - PushWidth));
  assign push         = !flush_i && push_ready_o && (push_count_i != '0);

  // Offered slots: the oldest min(count, PopWidth) entries.
  for (genvar k = 0; k < PopWidth; k++) begin : gen_out
    always_comb begin : out_slot
      slots_o[k]       = mem_q[ptr_t'(head_q+ptr_t'(k))];
      slots_o[k].valid = (count_q > count_t'(k));
    end
  end

  always_comb begin : pop_count
    n_pop = '0;
    if (pop_i && !flush_i) begin
      n_pop = (count_q >= count_t'(PopWidth)) ? PopCountWidth'(PopWidth) : PopCountWidth'(count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + ptr_t'(n_pop);
      tail_q  <= push ? tail_q + ptr_t'(push_count_i) : tail_q;
      count_q <= count_q - count_t'(n_pop) + (push ? count_t'(push_count_i) : count_t'(0));
    end
  end

  // Entry i takes write slot (i - tail) when that slot is written.
  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    ptr_t rel;
    assign rel = ptr_t'(i) - tail_q;
    always_ff @(posedge clk_i) begin : entry_reg
      if (push && 32'(rel) < 32'(push_count_i)) begin
        mem_q[i] <= push_slots_i[rel[$clog2(PushWidth)-1:0]];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(Depth) || Depth < 2 * PushWidth) begin : gen_chk_depth
    $fatal(1, "elm_fe_fetch_queue: Depth must be a power of two, at least 2 * PushWidth");
  end
  if (!elm_cfg_pkg::is_pow2(PushWidth) || PopWidth > PushWidth) begin : gen_chk_width
    $fatal(1, "elm_fe_fetch_queue: PushWidth must be a power of two, at least PopWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("elm_fe_fetch_queue: overflow");
  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_count_i != '0 && !flush_i) |-> push_ready_o)
  else $error("elm_fe_fetch_queue: write while full");
  a_push_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (push_slots_i[0].valid && 32'(push_count_i) <= PushWidth))
  else $error("elm_fe_fetch_queue: write without slot 0");
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slots_o[0].valid && !pop_i && !flush_i) |=> $stable(
      slots_o[0]
  ))
  else $error("elm_fe_fetch_queue: offered slot changed while not taken");
`endif

endmodule
