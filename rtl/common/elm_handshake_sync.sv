// Multi-bit value crossing with a four-phase request/acknowledge handshake.
//
// Function: the source accepts a value (src_valid_i and src_ready_o), stores it in a source
// register and raises a request. The request crosses to the destination through elm_sync; its
// rising edge copies the stored value (stable since before the request rose) into a
// destination register and pulses dst_valid_o for one cycle. The synchronized request returns
// as the acknowledge; the source lowers the request when it sees the acknowledge and becomes
// ready again once the acknowledge has fallen.
// Latency: 1 source cycle plus 3 destination cycles from acceptance to dst_valid_o; a new value
// is accepted about 2 x (2 source + 2 destination) cycles after the previous one.
// Handshakes: src ready/valid, the producer holds src_valid_i and src_data_i until accepted.
// dst_valid_o is a one-cycle pulse with no back-pressure; dst_data_o holds the last value
// until the next transfer.
module elm_handshake_sync #(
    parameter type T = logic  // payload type
) (
    // Source domain
    input  logic clk_src_i,    // source clock
    input  logic rst_src_ni,   // source asynchronous reset, active low
    input  logic src_valid_i,  // source offers a value
    output logic src_ready_o,  // crossing is idle and accepts the value
    input  T     src_data_i,   // value to send
    // Destination domain
    input  logic clk_dst_i,    // destination clock
    input  logic rst_dst_ni,   // destination asynchronous reset, active low
    output logic dst_valid_o,  // one-cycle pulse: a new value arrived
    output T     dst_data_o    // last value received
);

  // Source domain state.
  logic src_accept;
  logic req_src_q;
  logic req_src_d;
  logic ack_src;
  T     data_src_q;

  // Destination domain state.
  logic req_dst;
  logic req_dst_q;
  logic req_rise;
  logic valid_dst_q;
  T     data_dst_q;

  // ---------------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------------
  assign src_ready_o = ~req_src_q & ~ack_src;
  assign src_accept  = src_valid_i & src_ready_o;

  always_comb begin : req_next
    req_src_d = req_src_q;
    if (src_accept) begin
      req_src_d = 1'b1;
    end else if (ack_src) begin
      req_src_d = 1'b0;
    end
  end

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin : src_ctrl_regs
    if (!rst_src_ni) begin
      req_src_q <= 1'b0;
    end else begin
      req_src_q <= req_src_d;
    end
  end

  always_ff @(posedge clk_src_i) begin : src_data_regs
    if (src_accept) begin
      data_src_q <= src_data_i;
    end
  end

  elm_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_ack (
      .clk_i (clk_src_i),
      .rst_ni(rst_src_ni),
      .d_i   (req_dst),
      .q_o   (ack_src)
  );

  // ---------------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------------
  elm_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .d_i   (req_src_q),
      .q_o   (req_dst)
  );

  assign req_rise = req_dst & ~req_dst_q;

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin : dst_ctrl_regs
    if (!rst_dst_ni) begin
      req_dst_q   <= 1'b0;
      valid_dst_q <= 1'b0;
    end else begin
      req_dst_q   <= req_dst;
      valid_dst_q <= req_rise;
    end
  end

  // data_src_q is stable from before the request rose until the acknowledge returns.
  always_ff @(posedge clk_dst_i) begin : dst_data_regs
    if (req_rise) begin
      data_dst_q <= data_src_q;
    end
  end

  assign dst_valid_o = valid_dst_q;
  assign dst_data_o  = data_dst_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_src_stable :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni)
    (src_valid_i && !src_ready_o) |=> (src_valid_i && $stable(
      src_data_i
  )))
  else $error("elm_handshake_sync: source payload changed or valid dropped before acceptance");
  a_data_held :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni)
    (req_src_q || ack_src) |=> $stable(
      data_src_q
  ))
  else $error("elm_handshake_sync: stored value changed during the handshake");
  a_dst_pulse :
  assert property (@(posedge clk_dst_i) disable iff (!rst_dst_ni) dst_valid_o |=> !dst_valid_o)
  else $error("elm_handshake_sync: destination valid longer than one cycle");
`endif

endmodule
