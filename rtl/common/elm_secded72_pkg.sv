// Hsiao (72,64) SECDED code: parity-check matrix shared by encoder and decoder.
//
// Function: the code word is {check[7:0], data[63:0]}. Every column of the parity-check matrix
// has odd weight: the 8 check bits have weight-1 columns, the 64 data bits take all 56 weight-3
// columns (in lexicographic order of their three set rows) followed by 8 weight-5 columns made
// of five cyclically consecutive rows starting at row 0..7. Each row then covers 26 data bits,
// so the eight check-bit XOR trees have equal depth. A single-bit error gives an odd-weight
// syndrome equal to the column of the failing bit; a double-bit error gives a non-zero
// even-weight syndrome.
// Latency: constants only.
package elm_secded72_pkg;

  // Number of data bits.
  localparam int unsigned DataWidth = 64;
  // Number of check bits.
  localparam int unsigned CheckWidth = 8;
  // Code word width.
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  // Number of weight-3 columns (8 choose 3).
  localparam int unsigned NumWeight3Columns = 56;

  // Syndrome and column type.
  typedef logic [CheckWidth-1:0] syndrome_t;
  // Code word type.
  typedef logic [CodeWidth-1:0] code_t;

  // Column of the parity-check matrix for each data bit.
  function automatic logic [DataWidth-1:0][CheckWidth-1:0] data_columns();
    logic        [DataWidth-1:0][CheckWidth-1:0] columns;
    int unsigned                                 idx;
    columns = '0;
    idx     = 0;
    for (int unsigned a = 0; a < CheckWidth; a++) begin
      for (int unsigned b = a + 1; b < CheckWidth; b++) begin
        for (int unsigned c = b + 1; c < CheckWidth; c++) begin
          columns[idx][a] = 1'b1;
          columns[idx][b] = 1'b1;
          columns[idx][c] = 1'b1;
          idx++;
        end
      end
    end
    for (int unsigned k = 0; k < DataWidth - NumWeight3Columns; k++) begin
      for (int unsigned j = 0; j < 5; j++) begin
        columns[NumWeight3Columns+k][(k+j)&(CheckWidth-1)] = 1'b1;
      end
    end
    return columns;
  endfunction

  // Data bits covered by each check bit (rows of the parity-check matrix).
  function automatic logic [CheckWidth-1:0][DataWidth-1:0] row_masks(
      logic [DataWidth-1:0][CheckWidth-1:0] columns);
    logic [CheckWidth-1:0][DataWidth-1:0] rows;
    for (int unsigned r = 0; r < CheckWidth; r++) begin
      for (int unsigned i = 0; i < DataWidth; i++) begin
        rows[r][i] = columns[i][r];
      end
    end
    return rows;
  endfunction

  // Parity-check matrix columns of the data bits.
  localparam logic [DataWidth-1:0][CheckWidth-1:0] DataColumns = data_columns();
  // Parity-check matrix rows over the data bits.
  localparam logic [CheckWidth-1:0][DataWidth-1:0] RowMasks = row_masks(DataColumns);

  // Check bits of a data word.
  function automatic syndrome_t check_bits(logic [DataWidth-1:0] data);
    syndrome_t check;
    for (int unsigned r = 0; r < CheckWidth; r++) begin
      check[r] = ^(data & RowMasks[r]);
    end
    return check;
  endfunction

endpackage
