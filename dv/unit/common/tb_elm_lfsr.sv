// Unit test of elm_lfsr: for widths 8, 11, 12 and 17 the state, stepped with a random enable,
// must return to the seed after exactly 2**Width-1 steps (which also shows that it visits every
// non-zero state once) and never hold still while enabled; a reset mid-sequence must reload
// the seed.
module tb_elm_lfsr;

  localparam int unsigned NumDuts = 4;
  localparam int unsigned Widths[NumDuts] = '{8, 11, 12, 17};
  localparam int unsigned MaxCycles = 400_000;

  logic        clk;
  logic        rst_n;
  logic        en;
  int unsigned cycle;
  bit          done  [NumDuts];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    en    = 1'b0;
    cycle = 0;
    void'($urandom(32'h1f5e_0011));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      en <= ($urandom_range(99) < 85);
      if (done[0] && done[1] && done[2] && done[3]) begin
        $display("PASS");
        $finish;
      end
    end
  end

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    localparam int unsigned Width = Widths[gd];
    localparam logic [Width-1:0] Seed = Width'(32'h0000_5a5b);

    logic        [Width-1:0] state;
    int unsigned             steps;
    logic                    local_rst_n;

    elm_lfsr #(
        .Width(Width),
        .Seed (Seed)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (local_rst_n),
        .en_i   (en),
        .state_o(state)
    );

    // Reset once after a few hundred steps, then count one full period from the seed.
    initial begin
      local_rst_n = 1'b0;
      wait (rst_n);
      local_rst_n = 1'b1;
      repeat (300 + 50 * gd) @(posedge clk);
      #2 local_rst_n = 1'b0;
      #1;
      if (state !== Seed) $fatal(1, "W=%0d: reset did not load the seed", Width);
      #2 local_rst_n = 1'b1;
      steps = 0;
      forever begin
        logic [Width-1:0] prev_state;
        logic             stepped;
        @(posedge clk);
        prev_state = state;
        stepped = en;
        #1;
        if (stepped) begin
          steps++;
          if (state == prev_state) $fatal(1, "W=%0d: state did not change", Width);
          if (state == '0) $fatal(1, "W=%0d: state reached zero", Width);
          if (state == Seed) begin
            if (steps != (1 << Width) - 1) begin
              $fatal(1, "W=%0d: period %0d, expected %0d", Width, steps, (1 << Width) - 1);
            end
            done[gd] = 1'b1;
            steps    = 0;
          end
        end else if (state != prev_state) begin
          $fatal(1, "W=%0d: state changed without enable", Width);
        end
      end
    end
  end

endmodule
