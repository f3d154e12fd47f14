// Unit test of elm_credit_counter: 3 and 4 credits, random takes (only with a credit) and gives
// (only with a credit outstanding), both in one cycle, a reset under traffic, against a counter
// reference model.
module tb_elm_credit_counter;

  localparam int unsigned NumCycles = 10000;
  localparam int unsigned ResetCycle = 4000;
  localparam int unsigned NumDuts = 2;
  localparam int unsigned Credits[NumDuts] = '{3, 4};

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
    void'($urandom(32'hc4ed_0003));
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
    localparam int unsigned NumCredits = Credits[gd];
    localparam int unsigned CountWidth = $clog2(NumCredits + 1);

    logic                         take;
    logic                         give;
    logic                         available;
    logic        [CountWidth-1:0] credits;
    int unsigned                  model;
    int unsigned                  empty_seen;

    elm_credit_counter #(
        .NumCredits(NumCredits)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .take_i     (take),
        .give_i     (give),
        .available_o(available),
        .credits_o  (credits)
    );

    initial begin
      take       = 1'b0;
      give       = 1'b0;
      empty_seen = 0;
    end

    initial
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          model = NumCredits;
          take <= 1'b0;
          give <= 1'b0;
        end else begin
          if (credits !== CountWidth'(model) || available !== (model != 0)) begin
            $fatal(1, "C=%0d: credits %0d available %b, model %0d", NumCredits, credits, available,
                   model);
          end
          if (model == 0) empty_seen++;
          if (take && !give) model--;
          if (give && !take) model++;
          // Next cycle: take only with a credit, give only with one outstanding.
          take <= (model != 0) && ($urandom_range(99) < 55);
          give <= (model != NumCredits) && ($urandom_range(99) < 45);
        end
      end

    final begin
      if (empty_seen == 0) $fatal(1, "C=%0d: the counter never ran empty", NumCredits);
    end
  end

endmodule
