// Unit test of elm_gray_sync: 4-bit (wraps often) and 9-bit counters between two unrelated
// clocks (periods 3.7 and 10.3 time units), both directions, random increments, a reset of both
// domains under traffic. The reference is the source counter's history: every destination
// value must be one the counter held within the documented latency, values never go back,
// and after the counter stops the destination reaches its final value.
module tb_elm_gray_sync;

  localparam int unsigned NumDuts = 4;
  localparam int unsigned Widths[NumDuts] = '{4, 9, 4, 9};
  localparam int SrcHalf[NumDuts] = '{1850, 1850, 5150, 5150};
  localparam int DstHalf[NumDuts] = '{5150, 5150, 1850, 1850};
  localparam longint RunTime = 6_000_000;

  logic clk_a;
  logic clk_b;
  logic rst_n;
  logic run;
  int   checks[NumDuts];

  initial begin
    clk_a = 1'b0;
    forever #1850 clk_a = ~clk_a;
  end
  initial begin
    clk_b = 1'b0;
    #777;
    forever #5150 clk_b = ~clk_b;
  end

  initial begin
    #(64'd100_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    void'($urandom(32'h6a41_0007));
    rst_n = 1'b0;
    run   = 1'b1;
    #30000 rst_n = 1'b1;
    #(RunTime / 2);
    rst_n = 1'b0;  // reset both domains in the middle of traffic
    #30000 rst_n = 1'b1;
    #(RunTime / 2);
    run = 1'b0;
    #200000;
    for (int d = 0; d < NumDuts; d++) begin
      if (checks[d] < 100) $fatal(1, "dut %0d: too few checks", d);
    end
    $display("PASS");
    $finish;
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    localparam int unsigned Width = Widths[gd];
    // 1 source + 2 destination cycles, plus one cycle of each for phase.
    localparam longint MaxLatency = 2 * 2 * SrcHalf[gd] + 3 * 2 * DstHalf[gd];

    logic               clk_src;
    logic               clk_dst;
    logic   [Width-1:0] count;
    logic   [Width-1:0] bin_dst;
    longint             total;  // increments since reset (no wrap)
    longint             hist_total                                 [$];
    longint             hist_time                                  [$];
    longint             seen_total;

    assign clk_src = (gd < 2) ? clk_a : clk_b;
    assign clk_dst = (gd < 2) ? clk_b : clk_a;

    elm_gray_sync #(
        .Width(Width)
    ) u_dut (
        .clk_src_i (clk_src),
        .rst_src_ni(rst_n),
        .bin_i     (count),
        .clk_dst_i (clk_dst),
        .rst_dst_ni(rst_n),
        .bin_o     (bin_dst)
    );

    // Source counter with random increments; its history is the reference.
    initial begin
      count = '0;
      total = 0;
      forever begin
        @(posedge clk_src or negedge rst_n);
        if (!rst_n) begin
          count = '0;
          total = 0;
          hist_total.delete();
          hist_time.delete();
          hist_total.push_back(0);
          hist_time.push_back($time);
        end else if (run && $urandom_range(99) < 60) begin
          #1;
          count = count + 1'b1;
          total++;
          hist_total.push_back(total);
          hist_time.push_back($time);
        end
      end
    end

    // Destination: the value must be a recent counter value, never older than the last seen.
    initial begin
      seen_total = 0;
      forever begin
        @(posedge clk_dst or negedge rst_n);
        if (!rst_n) begin
          seen_total = 0;
        end else begin
          longint found;
          found = -1;
          // Drop history older than the latency window, keeping the newest such entry.
          while (hist_time.size() > 1 && $time - hist_time[1] > MaxLatency) begin
            void'(hist_time.pop_front());
            void'(hist_total.pop_front());
          end
          for (int i = 0; i < hist_total.size(); i++) begin
            if (Width'(hist_total[i]) == bin_dst && hist_total[i] >= seen_total) begin
              found = hist_total[i];
              break;
            end
          end
          if (found < 0) begin
            $fatal(1, "dut %0d: destination value %0d not a recent counter value (total %0d)", gd,
                   bin_dst, total);
          end
          seen_total = found;
          checks[gd]++;
          if (!run && $time > 30000 && hist_time.size() == 1 && $time - hist_time[0] > MaxLatency
              && bin_dst !== count) begin
            $fatal(1, "dut %0d: final value %0d, counter %0d", gd, bin_dst, count);
          end
        end
      end
    end
  end

endmodule
