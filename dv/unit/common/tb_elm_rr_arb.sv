// Unit test of elm_rr_arb: N = 5 and N = 1, random requests and grant acceptance, a reset under
// traffic, against a rotating-pointer reference model; also checks that a requester that keeps
// requesting is granted within N accepted grants.
module tb_elm_rr_arb;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned ResetCycle = 9000;
  localparam int unsigned NumDuts = 2;
  localparam int unsigned Sizes[NumDuts] = '{5, 1};

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2 * NumCycles) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    void'($urandom(32'h0a2b_0001));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == ResetCycle);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    wait (cycle == NumCycles);
    $display("PASS");
    $finish;
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    localparam int unsigned N = Sizes[gd];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

    logic [N-1:0] req;
    logic advance;
    logic [N-1:0] gnt;
    logic [IdxWidth-1:0] gnt_idx;
    logic valid;
    int unsigned start;  // model: first index in priority order
    int unsigned wait_count[N];  // accepted grants to others while requesting

    elm_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .advance_i(advance),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );

    initial begin
      req     = '0;
      advance = 1'b0;
    end

    always @(posedge clk or negedge rst_n) begin
      int expected;
      if (!rst_n) begin
        start <= 0;
        req   <= '0;
        for (int i = 0; i < N; i++) wait_count[i] <= 0;
      end else begin
        expected = -1;
        for (int k = 0; k < N; k++) begin
          int i;
          i = (start + k) % N;
          if (expected < 0 && req[i]) expected = i;
        end
        if (valid !== (expected >= 0)) $fatal(1, "N=%0d: valid %b, req %b", N, valid, req);
        if (expected >= 0) begin
          if (gnt !== (N'(1) << expected) || gnt_idx !== IdxWidth'(expected)) begin
            $fatal(1, "N=%0d: req %b start %0d: gnt %b idx %0d, expected %0d", N, req, start, gnt,
                   gnt_idx, expected);
          end
        end else if (gnt !== '0) begin
          $fatal(1, "N=%0d: grant %b without request", N, gnt);
        end
        if (valid && advance) begin
          start <= (expected + 1) % N;
          for (int i = 0; i < N; i++) begin
            if (i == expected) begin
              wait_count[i] <= 0;
            end else if (req[i]) begin
              if (wait_count[i] + 1 >= N) $fatal(1, "N=%0d: requester %0d starved", N, i);
              wait_count[i] <= wait_count[i] + 1;
            end
          end
        end
        // Requests persist until granted (like a real requester), new ones arrive at random.
        for (int i = 0; i < N; i++) begin
          if (!req[i]) begin
            req[i] <= ($urandom_range(99) < 40);
          end else if (valid && advance && i == expected) begin
            req[i] <= ($urandom_range(99) < 30);
          end
        end
        advance <= ($urandom_range(99) < 70);
      end
    end
  end

endmodule
