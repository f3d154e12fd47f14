// Simulation of the formal harnesses' concurrent assertions under random stimulus.
//
// Function: drives elm_rr_arb_fv, elm_fifo_fv, elm_credit_counter_fv and elm_age_matrix_fv
// with random inputs for NumCycles cycles, with a reset in the middle of the run, so that the
// concurrent form of every property that make formal proves is checked in simulation. An assertion failure stops the simulation
// with an error; otherwise the test prints PASS.
// Latency: none. Handshakes: none.
module tb_elm_formal_sim;

  localparam int unsigned NumCycles = 20000;

  logic            clk;
  logic            rst_n;
  logic [3:0]      arb_req;
  logic            arb_advance;
  logic            fifo_flush;
  logic            fifo_push;
  logic [3:0]      fifo_data;
  logic            fifo_pop;
  logic            fifo_taken;  // the push of the previous cycle was accepted or flushed
  logic            cc_take;
  logic            cc_give;
  logic [1:0]      am_alloc;
  logic [1:0][1:0] am_idx;
  logic [3:0]      am_free;
  logic [3:0]      am_req;

  elm_rr_arb_fv #(
      .N(4)
  ) u_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb_req),
      .advance_i(arb_advance)
  );

  elm_fifo_fv #(
      .Depth(3),
      .Width(4)
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (fifo_flush),
      .push_valid_i(fifo_push),
      .push_data_i (fifo_data),
      .pop_ready_i (fifo_pop)
  );

  elm_credit_counter_fv #(
      .NumCredits(5)
  ) u_cc (
      .clk_i (clk),
      .rst_ni(rst_n),
      .take_i(cc_take),
      .give_i(cc_give)
  );

  elm_age_matrix_fv #(
      .NumEntries(4),
      .NumAlloc  (2)
  ) u_age (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_valid_i(am_alloc),
      .alloc_idx_i  (am_idx),
      .free_i       (am_free),
      .req_i        (am_req)
  );

  initial begin : clock
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin : stimulus
    rst_n = 1'b0;
    {arb_req, arb_advance, fifo_flush, fifo_push, fifo_data, fifo_pop, cc_take, cc_give} = '0;
    fifo_taken = 1'b1;
    {am_alloc, am_idx, am_free, am_req} = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < NumCycles; c++) begin
      @(negedge clk);
      arb_req     = 4'($urandom);
      arb_advance = ($urandom_range(3) != 0);
      fifo_flush  = ($urandom_range(63) == 0);
      // The FIFO's producer contract: a push is held, with its data, until accepted (or
      // cancelled by a flush in its cycle).
      if (!fifo_push || fifo_taken) begin
        fifo_push = $urandom_range(1) == 1;
        fifo_data = 4'($urandom);
      end
      fifo_pop = $urandom_range(1) == 1;
      cc_take  = $urandom_range(1) == 1;
      cc_give  = $urandom_range(1) == 1;
      am_alloc = 2'($urandom);
      am_idx   = 4'($urandom);
      am_free  = 4'($urandom) & 4'($urandom);
      am_req   = 4'($urandom);
      if (c == NumCycles / 2) rst_n = 1'b0;
      if (c == NumCycles / 2 + 2) rst_n = 1'b1;
      #1 fifo_taken = u_fifo.push_ready || fifo_flush;
    end
    $display("PASS");
    $finish;
  end

endmodule
