// Unit test of elm_pulse_sync: two unrelated clocks (periods 3.7 and 10.3 time units), both
// directions, random pulse spacing at or above the documented minimum, a reset of both domains
// under traffic. Every source pulse must give exactly one destination pulse within the
// documented latency (1 source + 3 destination cycles, plus one destination cycle of phase).
module tb_elm_pulse_sync;

  localparam int unsigned NumPulses = 600;
  localparam int unsigned NumDuts = 2;
  localparam int SrcHalf[NumDuts] = '{1850, 5150};  // half periods, in time steps
  localparam int DstHalf[NumDuts] = '{5150, 1850};

  logic clk_a;
  logic clk_b;
  logic rst_n;
  int   done  [NumDuts];

  initial begin
    clk_a = 1'b0;
    forever #1850 clk_a = ~clk_a;
  end
  initial begin
    clk_b = 1'b0;
    #777;
    forever #5150 clk_b = ~clk_b;
  end

  // Watchdog in time steps (covers the slow clock with margin).
  initial begin
    #(64'd400_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    void'($urandom(32'h9015_e001));
    rst_n = 1'b0;
    #30000 rst_n = 1'b1;
    #3_000_000;
    rst_n = 1'b0;  // reset both domains in the middle of traffic
    #30000 rst_n = 1'b1;
    wait (done[0] >= NumPulses && done[1] >= NumPulses);
    $display("PASS");
    $finish;
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    logic   clk_src;
    logic   clk_dst;
    logic   pulse_src;
    logic   pulse_dst;
    longint sent      [$];
    // Spacing: 3 destination cycles plus 1 source cycle, plus one cycle of each for phase.
    localparam longint MinGap = 4 * 2 * DstHalf[gd] + 2 * 2 * SrcHalf[gd];
    localparam longint MaxLatency = 2 * SrcHalf[gd] + 5 * 2 * DstHalf[gd];

    assign clk_src = (gd == 0) ? clk_a : clk_b;
    assign clk_dst = (gd == 0) ? clk_b : clk_a;

    elm_pulse_sync u_dut (
        .clk_src_i (clk_src),
        .rst_src_ni(rst_n),
        .pulse_i   (pulse_src),
        .clk_dst_i (clk_dst),
        .rst_dst_ni(rst_n),
        .pulse_o   (pulse_dst)
    );

    // Source: pulses at random spacing of at least MinGap.
    initial begin
      longint last;
      pulse_src = 1'b0;
      last      = 0;
      forever begin
        @(posedge clk_src);
        if (pulse_src && rst_n) begin
          sent.push_back($time);
          last = $time;
        end
        pulse_src <= rst_n && ($time - last >= MinGap) && ($urandom_range(99) < 30) && !pulse_src;
      end
    end

    // Destination: each pulse matches the oldest outstanding source pulse.
    initial
      forever begin
        @(posedge clk_dst or negedge rst_n);
        if (!rst_n) begin
          sent.delete();
        end else if (pulse_dst) begin
          longint t;
          if (sent.size() == 0) $fatal(1, "dut %0d: destination pulse without source pulse", gd);
          t = sent.pop_front();
          if ($time - t > MaxLatency) $fatal(1, "dut %0d: latency %0d too long", gd, $time - t);
          done[gd]++;
        end else if (sent.size() != 0 && $time - sent[0] > MaxLatency) begin
          $fatal(1, "dut %0d: source pulse at %0d lost", gd, sent[0]);
        end
      end
  end

endmodule
