// Unit test of elm_age_matrix: 8 and 24 entries, up to 4 allocations and 2 request vectors per
// cycle, random allocation, freeing and requests, a reset under traffic. The reference model
// numbers every allocation in program order; the expected oldest entry of a vector is the
// requesting entry with the smallest number.
module tb_elm_age_matrix;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned ResetCycle = 11000;
  localparam int unsigned NumDuts = 2;
  localparam int unsigned Entries[NumDuts] = '{8, 24};
  localparam int unsigned NumAlloc = 4;
  localparam int unsigned NumReq = 2;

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
    void'($urandom(32'h00a9_e3a7));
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
    localparam int unsigned NumEntries = Entries[gd];
    localparam int unsigned IdxWidth = $clog2(NumEntries);

    logic            [NumAlloc-1:0]                 alloc_valid;
    logic            [NumAlloc-1:0][  IdxWidth-1:0] alloc_idx;
    logic            [  NumReq-1:0][NumEntries-1:0] req;
    logic            [  NumReq-1:0][NumEntries-1:0] oldest;
    // Model: live entries and their allocation numbers.
    bit                                             live        [NumEntries];
    longint unsigned                                order       [NumEntries];
    longint unsigned                                next_order;
    int unsigned                                    checks;

    elm_age_matrix #(
        .NumEntries(NumEntries),
        .NumAlloc  (NumAlloc),
        .NumReq    (NumReq)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .alloc_valid_i(alloc_valid),
        .alloc_idx_i  (alloc_idx),
        .req_i        (req),
        .oldest_o     (oldest),
        .older_o      ()              // the order itself is not checked here
    );

    initial begin
      alloc_valid = '0;
      alloc_idx   = '0;
      req         = '0;
      next_order  = 0;
      checks      = 0;
    end

    initial
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          for (int e = 0; e < NumEntries; e++) live[e] = 1'b0;
          alloc_valid <= '0;
          req         <= '0;
        end else begin
          logic [NumAlloc-1:0]                 next_valid;
          logic [NumAlloc-1:0][  IdxWidth-1:0] next_idx;
          logic [  NumReq-1:0][NumEntries-1:0] next_req;
          bit                                  taken      [NumEntries];
          // Check this cycle's selection.
          for (int r = 0; r < NumReq; r++) begin
            int best;
            best = -1;
            for (int e = 0; e < NumEntries; e++) begin
              if (req[r][e] && (best < 0 || order[e] < order[best])) best = e;
            end
            if (best < 0 && oldest[r] !== '0)
              $fatal(1, "E=%0d: oldest without request", NumEntries);
            if (best >= 0 && oldest[r] !== (NumEntries'(1) << best)) begin
              $fatal(1, "E=%0d vec %0d: req %h oldest %h, expected entry %0d", NumEntries, r,
                     req[r], oldest[r], best);
            end
            if (best >= 0) checks++;
          end
          // Apply this cycle's allocations (slot order is program order).
          for (int s = 0; s < NumAlloc; s++) begin
            if (alloc_valid[s]) begin
              live[alloc_idx[s]]  = 1'b1;
              order[alloc_idx[s]] = next_order;
              next_order++;
            end
          end
          // Free some live entries (no input to the design).
          for (int e = 0; e < NumEntries; e++) begin
            if (live[e] && $urandom_range(99) < 12) live[e] = 1'b0;
          end
          // Next allocations: distinct free entries.
          for (int e = 0; e < NumEntries; e++) taken[e] = live[e];
          next_valid = '0;
          next_idx   = '0;
          for (int s = 0; s < NumAlloc; s++) begin
            if ($urandom_range(99) < 50) begin
              logic [IdxWidth-1:0] e;
              e = IdxWidth'($urandom_range(NumEntries - 1));
              if (!taken[e]) begin
                taken[e]      = 1'b1;
                next_valid[s] = 1'b1;
                next_idx[s]   = e;
              end
            end
          end
          // Next requests: random subsets of the live entries.
          for (int r = 0; r < NumReq; r++) begin
            for (int e = 0; e < NumEntries; e++) begin
              next_req[r][e] = live[e] && ($urandom_range(99) < 35);
            end
          end
          alloc_valid <= next_valid;
          alloc_idx   <= next_idx;
          req         <= next_req;
        end
      end

    final begin
      if (checks < NumCycles / 2) $fatal(1, "E=%0d: too few checks (%0d)", NumEntries, checks);
    end
  end

endmodule
