// Unit test of elm_handshake_sync: 32-bit values between two unrelated clocks (periods 3.7 and
// 10.3 time units), both directions, random source valid with the value held until accepted,
// a reset of both domains under traffic. Every accepted value must arrive once, in order,
// with a one-cycle dst_valid_o pulse, within the documented latency, and dst_data_o must hold
// between transfers.
module tb_elm_handshake_sync;

  localparam int unsigned NumValues = 400;
  localparam int unsigned NumDuts = 2;
  localparam int SrcHalf[NumDuts] = '{1850, 5150};
  localparam int DstHalf[NumDuts] = '{5150, 1850};

  typedef logic [31:0] data_t;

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

  initial begin
    #(64'd400_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    void'($urandom(32'h4a5d_0005));
    rst_n = 1'b0;
    #30000 rst_n = 1'b1;
    #2_000_000;
    rst_n = 1'b0;  // reset both domains in the middle of traffic
    #30000 rst_n = 1'b1;
    wait (done[0] >= NumValues && done[1] >= NumValues);
    $display("PASS");
    $finish;
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    logic clk_src;
    logic clk_dst;
    logic src_valid;
    logic src_ready;
    data_t src_data;
    logic dst_valid;
    data_t dst_data;
    data_t sent[$];
    longint sent_time[$];
    data_t last_data;
    logic have_last;
    // 1 source + 3 destination cycles, plus one cycle of each for phase.
    localparam longint MaxLatency = 2 * 2 * SrcHalf[gd] + 4 * 2 * DstHalf[gd];

    assign clk_src = (gd == 0) ? clk_a : clk_b;
    assign clk_dst = (gd == 0) ? clk_b : clk_a;

    elm_handshake_sync #(
        .T(data_t)
    ) u_dut (
        .clk_src_i  (clk_src),
        .rst_src_ni (rst_n),
        .src_valid_i(src_valid),
        .src_ready_o(src_ready),
        .src_data_i (src_data),
        .clk_dst_i  (clk_dst),
        .rst_dst_ni (rst_n),
        .dst_valid_o(dst_valid),
        .dst_data_o (dst_data)
    );

    // Source: random offers, held until accepted.
    initial begin
      src_valid = 1'b0;
      src_data  = '0;
      forever begin
        @(posedge clk_src or negedge rst_n);
        if (!rst_n) begin
          src_valid <= 1'b0;
        end else begin
          if (src_valid && src_ready) begin
            sent.push_back(src_data);
            sent_time.push_back($time);
          end
          if (!src_valid || src_ready) begin
            src_valid <= ($urandom_range(99) < 50);
            src_data  <= $urandom();
          end
        end
      end
    end

    // Destination: values in order, one-cycle pulses, data held between transfers.
    initial begin
      have_last = 1'b0;
      forever begin
        @(posedge clk_dst or negedge rst_n);
        if (!rst_n) begin
          sent.delete();
          sent_time.delete();
          have_last = 1'b0;
        end else if (dst_valid) begin
          if (sent.size() == 0) $fatal(1, "dut %0d: value without a source transfer", gd);
          if (dst_data !== sent[0]) begin
            $fatal(1, "dut %0d: received %h, expected %h", gd, dst_data, sent[0]);
          end
          if ($time - sent_time[0] > MaxLatency) $fatal(1, "dut %0d: latency too long", gd);
          void'(sent.pop_front());
          void'(sent_time.pop_front());
          last_data = dst_data;
          have_last = 1'b1;
          done[gd]++;
          @(posedge clk_dst);
          if (dst_valid && rst_n) $fatal(1, "dut %0d: dst_valid_o longer than one cycle", gd);
          if (dst_data !== last_data && rst_n) $fatal(1, "dut %0d: data not held", gd);
        end else begin
          if (have_last && dst_data !== last_data) $fatal(1, "dut %0d: data not held", gd);
          if (sent_time.size() != 0 && $time - sent_time[0] > MaxLatency) begin
            $fatal(1, "dut %0d: transfer lost", gd);
          end
        end
      end
    end
  end

endmodule
