// Unit test of elm_fifo: Depth 1, 3 (not a power of two) and 4, random push/pop with
// back-pressure, flushes and a reset under traffic, against a queue reference model.
module tb_elm_fifo;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned ResetCycle = 7000;
  localparam int unsigned NumDuts = 3;
  localparam int unsigned Depths[NumDuts] = '{1, 3, 4};

  typedef logic [15:0] data_t;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned done_pops[NumDuts];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycle watchdog and end of test.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2 * NumCycles) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    void'($urandom(32'h5eed_f1f0));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == ResetCycle);
    #2 rst_n = 1'b0;  // asynchronous reset in the middle of traffic
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    wait (cycle == NumCycles);
    for (int d = 0; d < NumDuts; d++) begin
      if (done_pops[d] < NumCycles / 8) $fatal(1, "dut %0d: too few pops (%0d)", d, done_pops[d]);
    end
    $display("PASS");
    $finish;
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    localparam int unsigned Depth = Depths[gd];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                   flush;
    logic                   push_valid;
    logic                   push_ready;
    data_t                  push_data;
    logic                   pop_valid;
    logic                   pop_ready;
    data_t                  pop_data;
    logic  [CountWidth-1:0] count;
    data_t                  model      [$];

    elm_fifo #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .flush_i     (flush),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    initial begin
      flush      = 1'b0;
      push_valid = 1'b0;
      push_data  = '0;
      pop_ready  = 1'b0;
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model.delete();
        push_valid <= 1'b0;
        flush      <= 1'b0;
      end else begin
        // Check the outputs of this cycle against the model.
        if (pop_valid !== (model.size() != 0)) begin
          $fatal(1, "dut %0d: pop_valid %b, model holds %0d", gd, pop_valid, model.size());
        end
        if (push_ready !== (model.size() < Depth)) begin
          $fatal(1, "dut %0d: push_ready %b, model holds %0d", gd, push_ready, model.size());
        end
        if (count !== CountWidth'(model.size())) begin
          $fatal(1, "dut %0d: count %0d, model %0d", gd, count, model.size());
        end
        if (pop_valid && pop_data !== model[0]) begin
          $fatal(1, "dut %0d: pop data %h, expected %h", gd, pop_data, model[0]);
        end
        // Apply this cycle's handshakes to the model.
        if (flush) begin
          model.delete();
        end else begin
          if (pop_valid && pop_ready) begin
            void'(model.pop_front());
            done_pops[gd] <= done_pops[gd] + 1;
          end
          if (push_valid && push_ready) model.push_back(push_data);
        end
        // Next inputs: a pending push is held until accepted (or flushed).
        if (!push_valid || push_ready || flush) begin
          push_valid <= ($urandom_range(99) < 60);
          push_data  <= data_t'($urandom());
        end
        pop_ready <= ($urandom_range(99) < 55);
        flush     <= ($urandom_range(999) < 8);
      end
    end
  end

endmodule
