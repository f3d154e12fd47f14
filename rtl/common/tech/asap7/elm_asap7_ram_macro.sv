// One ASAP7 one-port RAM macro, selected by its index in elm_asap7_ram_pkg.
//
// Function: instantiates the fakeram macro MacroIdx with its clock, chip enable, write enable,
// address, write data and read data; the port widths follow the macro's shape. The macros
// have no write mask.
// Latency: read data the cycle after a read (ce_i high, we_i low); the read data is not
// specified while ce_i is low, so the wrapper above holds it.
module elm_asap7_ram_macro #(
    parameter int unsigned MacroIdx = 0,  // index into elm_asap7_ram_pkg::macro_1p
    // Macro shape, derived from MacroIdx.
    localparam elm_asap7_ram_pkg::macro_shape_t Shape = elm_asap7_ram_pkg::macro_1p(MacroIdx),
    localparam int unsigned AddrWidth = $clog2(Shape.depth),
    localparam int unsigned Width = Shape.width
) (
    // Clock
    input  logic                 clk_i,    // clock
    // Access port
    input  logic                 ce_i,     // chip enable
    input  logic                 we_i,     // write enable
    input  logic [AddrWidth-1:0] addr_i,   // word address
    input  logic [    Width-1:0] wdata_i,  // write data
    output logic [    Width-1:0] rdata_o   // read data, the cycle after a read
);

  if (MacroIdx == 0) begin : gen_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 1) begin : gen_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 2) begin : gen_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 3) begin : gen_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 4) begin : gen_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 5) begin : gen_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 6) begin : gen_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 7) begin : gen_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 8) begin : gen_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 9) begin : gen_fakeram_32x46
    fakeram_32x46 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 10) begin : gen_fakeram_64x20
    fakeram_64x20 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 11) begin : gen_fakeram_64x22
    fakeram_64x22 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 12) begin : gen_fakeram_256x64
    fakeram_256x64 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 13) begin : gen_fakeram_256x128
    fakeram_256x128 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (MacroIdx == 14) begin : gen_fakeram_512x8
    fakeram_512x8 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else begin : gen_chk_macro
    $fatal(1, "elm_asap7_ram_macro: MacroIdx %0d is not in the macro table", MacroIdx);
  end

endmodule
