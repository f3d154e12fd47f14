// Round-robin arbiter.
//
// Function: grants one of N requesters. A priority mask marks the requesters after the last
// accepted grant; the lowest-index request inside the mask wins, or the lowest-index request
// overall when none is inside it. advance_i (grant accepted) moves the mask past the granted
// requester, so each requester waits for at most N-1 others.
// Latency: req_i to gnt_o, gnt_idx_o and valid_o is combinational (two priority scans over N
// bits); the priority mask updates at the clock edge after advance_i.
// Handshakes: advance_i is only meaningful with valid_o; without advance_i the grant may move
// with the requests (no lock is held).
module elm_rr_arb #(
    parameter int unsigned N = 4  // number of requesters, at least 1
) (
    // Clock and reset
    input  logic                                 clk_i,      // clock
    input  logic                                 rst_ni,     // asynchronous reset, active low
    // Requests
    input  logic [                        N-1:0] req_i,      // request per requester
    input  logic                                 advance_i,  // current grant accepted
    // Grant
    output logic [                        N-1:0] gnt_o,      // one-hot grant
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o,  // index of the granted requester
    output logic                                 valid_o     // a grant is given
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  assign valid_o = |req_i;

  if (N == 1) begin : gen_single
    // A single requester needs no priority state.
    logic unused_advance;
    assign unused_advance = advance_i;
    assign gnt_o          = req_i;
    assign gnt_idx_o      = '0;
  end else begin : gen_multi
    // mask_q[i] set: requester i comes after the last accepted grant.
    logic [N-1:0] mask_q;
    logic [N-1:0] mask_d;
    logic [N-1:0] req_masked;
    logic [N-1:0] gnt_masked;
    logic [N-1:0] gnt_unmasked;

    assign req_masked = req_i & mask_q;

    // Lowest set bit of the masked and of the full request vectors.
    always_comb begin : pick_lowest
      logic seen_masked;
      logic seen_unmasked;
      seen_masked   = 1'b0;
      seen_unmasked = 1'b0;
      gnt_masked    = '0;
      gnt_unmasked  = '0;
      for (int unsigned i = 0; i < N; i++) begin
        gnt_masked[i]   = req_masked[i] & ~seen_masked;
        gnt_unmasked[i] = req_i[i] & ~seen_unmasked;
        seen_masked     = seen_masked | req_masked[i];
        seen_unmasked   = seen_unmasked | req_i[i];
      end
    end

    assign gnt_o = (|req_masked) ? gnt_masked : gnt_unmasked;

    always_comb begin : encode_idx
      gnt_idx_o = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (gnt_o[i]) begin
          gnt_idx_o = gnt_idx_o | IdxWidth'(i);
        end
      end
    end

    // After an accepted grant to requester g, requesters g+1..N-1 come first.
    always_comb begin : mask_next
      logic below;
      mask_d = mask_q;
      below  = 1'b0;
      if (advance_i && valid_o) begin
        for (int unsigned i = 0; i < N; i++) begin
          mask_d[i] = below;
          below     = below | gnt_o[i];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : mask_regs
      if (!rst_ni) begin
        mask_q <= '0;
      end else begin
        mask_q <= mask_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_rr_arb: N must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("elm_rr_arb: grant is not one-hot");
  a_gnt_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("elm_rr_arb: grant without request");
  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (|gnt_o))
  else $error("elm_rr_arb: valid_o does not match the grant");
  a_idx_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> gnt_o[gnt_idx_o])
  else $error("elm_rr_arb: grant index does not match the grant");
`endif

endmodule
