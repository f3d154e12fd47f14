// ASAP7 RAM macro table and best-fit selection for the RAM wrappers.
//
// Function: decides flops or macros (flops for arrays of at most MaxFlopBits bits unless the caller
// marks the array as a RAM with ForceMacro), lists the one-port fakeram macro shapes of the ASAP7
// platform (words x bits) with their placed area, and picks for a logical NumWords x DataWidth
// array the macro whose tiling (ceil(words/depth) rows by ceil(bits/width) columns) takes the least
// area; ties go to fewer macros, then to the lower table index. Area is the LEF footprint grown by
// the flow's 2 um macro placement halo on every side, in units of 0.01 um^2. fakeregfile_64x64 and
// fakeregfile_128x64 are left out: their LEF and Liberty views have two-port pins while their
// black-box Verilog has one-port pins, so no instance could match both.
// Latency: constants only (evaluated at elaboration).
package elm_asap7_ram_pkg;

  // Arrays up to this many bits stay in flops unless the caller marks them as a RAM (the
  // flow's inferred-memory limit).
  localparam int unsigned MaxFlopBits = 4096;
  // Largest number of macros one wrapper may tile; a larger tiling is an unsupported shape.
  localparam int unsigned MaxMacros = 64;
  // Number of one-port macro shapes in the table.
  localparam int unsigned NumMacros1p = 15;
  // Index returned when no macro tiling fits within MaxMacros.
  localparam int unsigned NoMacro = NumMacros1p;

  // Shape of the one two-port macro, fakeregfile_32x46.
  localparam int unsigned Regfile2pDepth = 32;
  localparam int unsigned Regfile2pWidth = 46;

  // One macro shape.
  typedef struct packed {
    logic [31:0] depth;  // words
    logic [31:0] width;  // bits per word
    logic [31:0] area;   // footprint with halo, 0.01 um^2
  } macro_shape_t;

  // Macro table; the index selects the macro module in elm_asap7_ram_macro.
  function automatic macro_shape_t macro_1p(int unsigned idx);
    macro_shape_t shape;
    unique case (idx)
      0:       shape = '{depth: 64, width: 21, area: 14455};  // fakeram7_64x21
      1:       shape = '{depth: 64, width: 25, area: 17110};  // fakeram7_64x25
      2:       shape = '{depth: 64, width: 28, area: 18630};  // fakeram7_64x28
      3:       shape = '{depth: 64, width: 256, area: 189230};  // fakeram7_64x256
      4:       shape = '{depth: 128, width: 64, area: 53043};  // fakeram7_128x64
      5:       shape = '{depth: 256, width: 32, area: 56856};  // fakeram7_256x32
      6:       shape = '{depth: 256, width: 34, area: 59478};  // fakeram7_256x34
      7:       shape = '{depth: 256, width: 256, area: 327800};  // fakeram7_256x256
      8:       shape = '{depth: 2048, width: 39, area: 415070};  // fakeram7_2048x39
      9:       shape = '{depth: 32, width: 46, area: 15322};  // fakeram_32x46
      10:      shape = '{depth: 64, width: 20, area: 14166};  // fakeram_64x20
      11:      shape = '{depth: 64, width: 22, area: 15033};  // fakeram_64x22
      12:      shape = '{depth: 256, width: 64, area: 95312};  // fakeram_256x64
      13:      shape = '{depth: 256, width: 128, area: 182336};  // fakeram_256x128
      14:      shape = '{depth: 512, width: 8, area: 37628};  // fakeram_512x8
      default: shape = '{depth: 1, width: 1, area: 0};
    endcase
    return shape;
  endfunction

  // Rows (depth tiles) and columns (width tiles) of a tiling.
  function automatic int unsigned num_tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // Arrays that stay in flops: small enough and not marked as a RAM by the caller.
  function automatic bit use_flops(int unsigned words, int unsigned bits, bit force_macro);
    return !force_macro && (words * bits <= MaxFlopBits);
  endfunction

  // Number of fakeregfile_32x46 macros a two-port array tiles onto.
  function automatic int unsigned num_macros_2p(int unsigned words, int unsigned bits);
    return num_tiles(words, Regfile2pDepth) * num_tiles(bits, Regfile2pWidth);
  endfunction

  // Best-fitting one-port macro for a logical shape, or NoMacro.
  function automatic int unsigned best_macro_1p(int unsigned words, int unsigned bits);
    int unsigned     best;
    longint unsigned best_area;
    int unsigned     best_count;
    best       = NoMacro;
    best_area  = 0;
    best_count = 0;
    for (int unsigned idx = 0; idx < NumMacros1p; idx++) begin
      macro_shape_t    shape;
      int unsigned     count;
      longint unsigned area;
      shape = macro_1p(idx);
      count = num_tiles(words, shape.depth) * num_tiles(bits, shape.width);
      area  = longint'(count) * longint'(shape.area);
      if (count <= MaxMacros && (best == NoMacro || area < best_area
                                 || (area == best_area && count < best_count))) begin
        best       = idx;
        best_area  = area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage
