// One-port synchronous RAM, ASAP7 implementation.
//
// Function: NumWords x DataWidth array, no reset, no byte enables (callers read-modify-write).
// Arrays of at most 4,096 bits are flops unless ForceMacro marks them as a RAM (a flop bit
// costs a write mux and a read mux tree). Other arrays tile the best-fitting fakeram macro
// (elm_asap7_ram_pkg::best_macro_1p): words beyond one macro's depth go to further rows
// selected by the upper address bits (only the addressed row is enabled), bits beyond its
// width to further columns written and read together. A shape that needs more than
// elm_asap7_ram_pkg::MaxMacros macros stops elaboration.
// Latency: read data is on rdata_o the cycle after the read request and holds until the next
// read request; a write does not change rdata_o. The row of a read is registered to select the
// macro output; a hold register keeps the data afterwards, because the macro read data is not
// specified while its chip enable is low.
// The read-tracking flops have no reset (the wrapper has no reset port): rdata_o is undefined
// until the first read, as it is for the array content.
module elm_ram_1p #(
    parameter int unsigned NumWords   = 256,  // number of words, at least 2
    parameter int unsigned DataWidth  = 64,   // bits per word, at least 1
    parameter bit          ForceMacro = 1'b0  // 1: macros whatever the size; 0: flops to 4 Kbit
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

  localparam int unsigned AddrWidth = $clog2(NumWords);
  localparam bit UseFlops = elm_asap7_ram_pkg::use_flops(NumWords, DataWidth, ForceMacro);
  localparam int unsigned MacroIdx = elm_asap7_ram_pkg::best_macro_1p(NumWords, DataWidth);

  if (UseFlops) begin : gen_flops
    logic [DataWidth-1:0] mem_q[NumWords];
    logic [DataWidth-1:0] rdata_q;

    always_ff @(posedge clk_i) begin : array_regs
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin : read_regs
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else if (MacroIdx != elm_asap7_ram_pkg::NoMacro) begin : gen_macros
    localparam elm_asap7_ram_pkg::macro_shape_t Shape = elm_asap7_ram_pkg::macro_1p(MacroIdx);
    localparam int unsigned MacroDepth = Shape.depth;
    localparam int unsigned MacroWidth = Shape.width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned NumRows = elm_asap7_ram_pkg::num_tiles(NumWords, MacroDepth);
    localparam int unsigned NumCols = elm_asap7_ram_pkg::num_tiles(DataWidth, MacroWidth);
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned PaddedWidth = NumCols * MacroWidth;

    logic [MacroAddrWidth-1:0]                  macro_addr;
    logic [      RowWidth-1:0]                  row;
    logic [      RowWidth-1:0]                  row_q;
    logic                                       read_q;
    logic [   PaddedWidth-1:0]                  wdata_padded;
    logic [       NumRows-1:0][PaddedWidth-1:0] row_rdata;
    logic [   PaddedWidth-1:0]                  rdata_sel;
    logic [     DataWidth-1:0]                  hold_q;

    // Word address inside a macro and row select from the upper address bits.
    if (AddrWidth > MacroAddrWidth) begin : gen_split_addr
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row        = RowWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_one_row_addr
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row        = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    for (genvar gr = 0; gr < NumRows; gr++) begin : gen_row
      logic row_ce;
      assign row_ce = req_i && (row == RowWidth'(gr));
      for (genvar gc = 0; gc < NumCols; gc++) begin : gen_col
        elm_asap7_ram_macro #(
            .MacroIdx(MacroIdx)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[gc*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[gr][gc*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row and read flag of the last request, registered to steer the read data.
    always_ff @(posedge clk_i) begin : read_regs
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    if (NumRows > 1) begin : gen_row_mux
      assign rdata_sel = row_rdata[row_q];
    end else begin : gen_one_row
      logic unused_row;
      assign unused_row = ^row_q;
      assign rdata_sel  = row_rdata[0];
    end

    // Keep the data of the last read while the macros are idle or writing.
    always_ff @(posedge clk_i) begin : hold_regs
      if (read_q) begin
        hold_q <= rdata_sel[DataWidth-1:0];
      end
    end

    assign rdata_o = read_q ? rdata_sel[DataWidth-1:0] : hold_q;

    if (PaddedWidth > DataWidth) begin : gen_unused_bits
      logic unused_rdata;
      assign unused_rdata = ^rdata_sel[PaddedWidth-1:DataWidth];
    end
  end else begin : gen_chk_shape
    $fatal(
        1,
        "elm_ram_1p: unsupported shape %0d words x %0d bits (over %0d macros)",
        NumWords,
        DataWidth,
        elm_asap7_ram_pkg::MaxMacros
    );
  end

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
`endif

endmodule
