// One-port synchronous RAM, behavioral model (generic technology).
//
// Function: NumWords x DataWidth array without reset and without byte enables (callers
// read-modify-write). A request with we_i high writes wdata_i; a request with we_i low reads.
// Latency: read data is on rdata_o the cycle after the read request and holds until the next
// read request; a write does not change rdata_o.
// Content after reset is unknown (random in Verilator with +verilator+rand+reset+2).
// ForceMacro is accepted for the technology wrappers' sake and changes nothing in this model.
// Fault injection (simulation only): flip_bit(word, bitpos) inverts one stored bit; tests call
// it hierarchically.
module elm_ram_1p #(
    parameter int unsigned NumWords   = 256,  // number of words, at least 2
    parameter int unsigned DataWidth  = 64,   // bits per word, at least 1
    // ForceMacro only selects a technology's implementation: unused by this model.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          ForceMacro = 1'b0  // technology choice (RAM macro); no effect here
    /* verilator lint_on UNUSEDPARAM */
) (
    // Clock
    input  logic                        clk_i,    // clock
    // Access port
    input  logic                        req_i,    // chip enable: read or write this cycle
    input  logic                        we_i,     // write enable (with req_i)
    input  logic [$clog2(NumWords)-1:0] addr_i,   // word address
    input  logic [       DataWidth-1:0] wdata_i,  // write data
    output logic [       DataWidth-1:0] rdata_o   // read data, the cycle after a read
);

  logic [DataWidth-1:0] mem[NumWords];
  logic [DataWidth-1:0] rdata_q;

  // Plain always block: flip_bit writes the same array from the testbench.
  always @(posedge clk_i) begin : array
    if (req_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin : read_regs
    if (req_i && !we_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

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
    $fatal(1, "elm_ram_1p: NumWords must be at least 2");
  end
  if (DataWidth < 1) begin : gen_chk_width
    $fatal(1, "elm_ram_1p: DataWidth must be at least 1");
  end

`ifndef SYNTHESIS
  // The checks start at the second clock edge: the first samples the power-up state of the
  // users' control flops, which a simulator without a reset edge clears only at that edge.
  a_addr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 req_i |-> (32'(addr_i) < NumWords))
  else $error("elm_ram_1p: address beyond NumWords");
  a_ctrl_known :
  assert property (@(posedge clk_i) 1'b1 ##1 !$isunknown(req_i))
  else $error("elm_ram_1p: unknown chip enable");
`endif

endmodule
