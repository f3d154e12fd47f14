// Two-port synchronous RAM (one read, one write port), ASAP7 implementation.
//
// Function: NumWords x DataWidth array, no reset, read and write on the same clock. Arrays of at
// most 4,096 bits are flops unless ForceMacro marks them as a RAM; other arrays tile
// fakeregfile_32x46, the platform's one two-port macro (separate read and write ports, both clocked
// by clk_i, write mask all ones): rows of 32 words selected by the upper address bits, columns of
// 46 bits. A shape that needs more than elm_asap7_ram_pkg::MaxMacros macros stops elaboration.
// A read and a write of the same address in one cycle return the OLD data: the flop array and
// the macro simulation model both read before the write of the same edge lands.
// Latency: read data is on rd_data_o the cycle after rd_en_i and holds until the next read
// (a hold register keeps it; the macro read data is not specified while its read enable is
// low). The read-tracking flops have no reset (the wrapper has no reset port).
module elm_ram_2p #(
    parameter int unsigned NumWords   = 64,   // number of words, at least 2
    parameter int unsigned DataWidth  = 64,   // bits per word, at least 1
    parameter bit          ForceMacro = 1'b0  // 1: macros whatever the size; 0: flops to 4 Kbit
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

  localparam int unsigned AddrWidth = $clog2(NumWords);
  localparam bit UseFlops = elm_asap7_ram_pkg::use_flops(NumWords, DataWidth, ForceMacro);
  localparam int unsigned NumMacros = elm_asap7_ram_pkg::num_macros_2p(NumWords, DataWidth);

  if (UseFlops) begin : gen_flops
    logic [DataWidth-1:0] mem_q     [NumWords];
    logic [DataWidth-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin : array_regs
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin : read_regs
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end else if (NumMacros <= elm_asap7_ram_pkg::MaxMacros) begin : gen_macros
    localparam int unsigned MacroDepth = elm_asap7_ram_pkg::Regfile2pDepth;
    localparam int unsigned MacroWidth = elm_asap7_ram_pkg::Regfile2pWidth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned NumRows = elm_asap7_ram_pkg::num_tiles(NumWords, MacroDepth);
    localparam int unsigned NumCols = elm_asap7_ram_pkg::num_tiles(DataWidth, MacroWidth);
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned PaddedWidth = NumCols * MacroWidth;

    logic [MacroAddrWidth-1:0]                  rd_macro_addr;
    logic [MacroAddrWidth-1:0]                  wr_macro_addr;
    logic [      RowWidth-1:0]                  rd_row;
    logic [      RowWidth-1:0]                  wr_row;
    logic [      RowWidth-1:0]                  rd_row_q;
    logic                                       read_q;
    logic [   PaddedWidth-1:0]                  wr_data_padded;
    logic [       NumRows-1:0][PaddedWidth-1:0] row_rd_data;
    logic [   PaddedWidth-1:0]                  rd_data_sel;
    logic [     DataWidth-1:0]                  hold_q;

    if (AddrWidth > MacroAddrWidth) begin : gen_split_addr
      assign rd_macro_addr = rd_addr_i[MacroAddrWidth-1:0];
      assign wr_macro_addr = wr_addr_i[MacroAddrWidth-1:0];
      assign rd_row        = RowWidth'(rd_addr_i[AddrWidth-1:MacroAddrWidth]);
      assign wr_row        = RowWidth'(wr_addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_one_row_addr
      assign rd_macro_addr = MacroAddrWidth'(rd_addr_i);
      assign wr_macro_addr = MacroAddrWidth'(wr_addr_i);
      assign rd_row        = '0;
      assign wr_row        = '0;
    end

    assign wr_data_padded = PaddedWidth'(wr_data_i);

    for (genvar gr = 0; gr < NumRows; gr++) begin : gen_row
      logic row_rd_en;
      logic row_wr_en;
      assign row_rd_en = rd_en_i && (rd_row == RowWidth'(gr));
      assign row_wr_en = wr_en_i && (wr_row == RowWidth'(gr));
      for (genvar gc = 0; gc < NumCols; gc++) begin : gen_col
        fakeregfile_32x46 u_macro (
            .rdata_out(row_rd_data[gr][gc*MacroWidth+:MacroWidth]),
            .raddr_in (rd_macro_addr),
            .ren_in   (row_rd_en),
            .wdata_in (wr_data_padded[gc*MacroWidth+:MacroWidth]),
            .waddr_in (wr_macro_addr),
            .wen_in   (row_wr_en),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
        );
      end
    end

    always_ff @(posedge clk_i) begin : read_regs
      read_q <= rd_en_i;
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    if (NumRows > 1) begin : gen_row_mux
      assign rd_data_sel = row_rd_data[rd_row_q];
    end else begin : gen_one_row
      logic unused_row;
      assign unused_row  = ^rd_row_q;
      assign rd_data_sel = row_rd_data[0];
    end

    always_ff @(posedge clk_i) begin : hold_regs
      if (read_q) begin
        hold_q <= rd_data_sel[DataWidth-1:0];
      end
    end

    assign rd_data_o = read_q ? rd_data_sel[DataWidth-1:0] : hold_q;

    if (PaddedWidth > DataWidth) begin : gen_unused_bits
      logic unused_rd_data;
      assign unused_rd_data = ^rd_data_sel[PaddedWidth-1:DataWidth];
    end
  end else begin : gen_chk_shape
    $fatal(
        1,
        "elm_ram_2p: unsupported shape %0d words x %0d bits (over %0d macros)",
        NumWords,
        DataWidth,
        elm_asap7_ram_pkg::MaxMacros
    );
  end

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
