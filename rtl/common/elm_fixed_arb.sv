// Fixed-priority arbiter.
//
// Function: grants the lowest-index requester.
// Latency: combinational (one priority scan over N bits).
module elm_fixed_arb #(
    parameter int unsigned N = 4  // number of requesters, at least 1
) (
    // Requests
    input  logic [                        N-1:0] req_i,      // request per requester
    // Grant
    output logic [                        N-1:0] gnt_o,      // one-hot grant
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o,  // index of the granted requester
    output logic                                 valid_o     // a grant is given
);

  always_comb begin : pick_lowest
    logic seen;
    seen  = 1'b0;
    gnt_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i] = req_i[i] & ~seen;
      seen     = seen | req_i[i];
    end
  end

  elm_prio_enc #(
      .N(N)
  ) u_prio_enc (
      .in_i   (req_i),
      .idx_o  (gnt_idx_o),
      .valid_o(valid_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_fixed_arb: N must be at least 1");
  end

`ifndef SYNTHESIS
  always_comb begin : chk_grant
    a_gnt_onehot :
    assert ($onehot0(gnt_o) || $isunknown(req_i))
    else $error("elm_fixed_arb: grant is not one-hot");
    a_gnt_subset :
    assert (((gnt_o & ~req_i) == '0) || $isunknown(req_i))
    else $error("elm_fixed_arb: grant without request");
  end
`endif

endmodule
