// Two-port synchronous RAM (one read, one write port), behavioral model (generic technology).
//
// Function: NumWords x DataWidth array without reset; one read and one write per cycle on the
// same clock. A read and a write of the same address in one cycle return the OLD data (the
// write takes effect after the read).
// Latency: read data is on rd_data_o the cycle after rd_en_i and holds until the next read.
// Content after reset is unknown (random in Verilator with +verilator+rand+reset+2).
// ForceMacro is accepted for the technology wrappers' sake and changes nothing in this model.
// Fault injection (simulation only): flip_bit(word, bitpos) inverts one stored bit; tests call
// it hierarchically.
module elm_ram_2p #(
    parameter int unsigned NumWords   = 64,   // number of words, at least 2
    parameter int unsigned DataWidth  = 64,   // bits per word, at least 1
    // ForceMacro only selects a technology's implementation: unused by this model.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          ForceMacro = 1'b0  // technology choice (RAM macro); no effect here
    /* verilator lint_on UNUSEDPARAM */
) (
    // Clock
    input  logic                        clk_i,      // clock
    // Read port
    input  logic                        rd_en_i,    // read this cycle
    input  logic [$clog2(NumWords)-1:0] rd_addr_i,  // read address
    output logic [       DataWidth-1:0] rd_data_o,  // read data, the cycle after rd_en_i
    // Write port
    input  logic                        wr_en_i,    // write this cycle
    input  logic [$clog2(NumWords)-1:0] wr_addr_i,  // write address
    input  logic [       DataWidth-1:0] wr_data_i   // write data
);

  logic [DataWidth-1:0] mem[NumWords];
  logic [DataWidth-1:0] rd_data_q;

  // Plain always block: flip_bit writes the same array from the testbench.
  always @(posedge clk_i) begin : array
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
  end

  // Reads the array before the write of the same edge lands: old data on a collision.
  always_ff @(posedge clk_i) begin : read_regs
    if (rd_en_i) begin
      rd_data_q <= mem[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  // Invert one stored bit (fault injection).
  task automatic flip_bit(input int unsigned word, input int unsigned bitpos);
    if (word >= NumWords || bitpos >= DataWidth) begin
      $fatal(1, "flip_bit: word %0d bit %0d outside the array", word, bitpos);
    end
    mem[word][bitpos] = ~mem[word][bitpos];
  endtask
`endif

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWords < 2) begin : gen_chk_words
    $fatal(1, "elm_ram_2p: NumWords must be at least 2");
  end
  if (DataWidth < 1) begin : gen_chk_width
    $fatal(1, "elm_ram_2p: DataWidth must be at least 1");
  end

`ifndef SYNTHESIS
  // The checks start at the second clock edge: the first samples the power-up state of the
  // users' control flops, which a simulator without a reset edge clears only at that edge.
  a_rd_addr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 rd_en_i |-> (32'(rd_addr_i) < NumWords))
  else $error("elm_ram_2p: read address beyond NumWords");
  a_wr_addr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 wr_en_i |-> (32'(wr_addr_i) < NumWords))
  else $error("elm_ram_2p: write address beyond NumWords");
`endif

endmodule
