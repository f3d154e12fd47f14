// elm_rob_bank: one payload bank of the reorder buffer.
//
// Function: an elm_ram_2p of NumWords x DataWidth (RAM macros on ASAP7, whatever the size) that
//   is read every cycle, with write-to-read forwarding: when the row being read is written in
//   the same cycle, the written data is returned instead of the old content.
// Latency: rd_data_o is the content of rd_addr_i of the previous cycle, including a write made
//   in that cycle.
// Handshakes: none; one read and one write per cycle.
module elm_rob_bank #(
    parameter int unsigned NumWords  = 24,  // rows, at least 2
    parameter int unsigned DataWidth = 64   // bits per row
) (
    // ---- Clock and reset ----
    input  logic                        clk_i,      // clock
    input  logic                        rst_ni,     // reset, active low, asynchronous
    // ---- Read port ----
    input  logic [$clog2(NumWords)-1:0] rd_addr_i,  // row read this cycle
    output logic [       DataWidth-1:0] rd_data_o,  // its content, next cycle
    // ---- Write port ----
    input  logic                        wr_en_i,    // write this cycle
    input  logic [$clog2(NumWords)-1:0] wr_addr_i,  // row written
    input  logic [       DataWidth-1:0] wr_data_i   // data written
);

  logic [DataWidth-1:0] ram_rdata;
  logic                 fwd_d;
  logic                 fwd_q;
  logic [DataWidth-1:0] fwd_data_q;

  // A RAM macro whatever the size: the bank is read every cycle, and the retire selection's
  // budget counts its read data 0.22 ns after the clock.
  elm_ram_2p #(
      .NumWords  (NumWords),
      .DataWidth (DataWidth),
      .ForceMacro(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(ram_rdata),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i)
  );

  // The RAM returns old data on a same-row read and write: forward the written word.
  assign fwd_d = wr_en_i && (wr_addr_i == rd_addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : fwd_reg
    if (!rst_ni) begin
      fwd_q <= 1'b0;
    end else begin
      fwd_q <= fwd_d;
    end
  end

  always_ff @(posedge clk_i) begin : fwd_data_reg
    if (fwd_d) begin
      fwd_data_q <= wr_data_i;
    end
  end

  assign rd_data_o = fwd_q ? fwd_data_q : ram_rdata;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWords < 2) begin : gen_chk_words
    $fatal(1, "elm_rob_bank: NumWords must be at least 2");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_rd_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_addr_i) < NumWords)
  else $error("elm_rob_bank: read row beyond NumWords");
`endif

endmodule : elm_rob_bank
