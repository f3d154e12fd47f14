// elm_mmu_prot_pkg: check code and fault injection of the MMU arrays.
//
// Function: a distance-3 code of CheckWidth check bits over an entry of at most MaxDataWidth
//   bits. Data bit i has the column CodeCols[i], the (i + 1)-th CheckWidth-bit value with at
//   least two bits set; check bit j has the column 1 << j. The check bits of an entry are the
//   XOR of its data bits per column bit; the syndrome of a stored word is its check bits XOR
//   the check bits recomputed from its entry: zero for a good word, never zero for one or two
//   flipped bits. The injection request of one array and its flip mask over a stored word
//   {check bits, entry} (bit positions past MaskWidth flip nothing). Specified in
//   doc/units/mmu.rst, "Error protection and fault injection".
// Latency: combinational functions.
// Handshakes: none.
package elm_mmu_prot_pkg;

  // ---------------------------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CheckWidth = 7;  // check bits per entry
  localparam int unsigned MaxDataWidth = 120;  // CheckWidth-bit values with two or more bits set
  localparam int unsigned MaskWidth = 128;  // injection positions over a stored word

  typedef logic [CheckWidth-1:0] check_t;
  typedef logic [MaxDataWidth-1:0] code_data_t;

  // Columns of the data bits in increasing order of their value.
  function automatic logic [MaxDataWidth-1:0][CheckWidth-1:0] code_columns();
    logic        [MaxDataWidth-1:0][CheckWidth-1:0] cols;
    int unsigned                                    n;
    cols = '0;
    n    = 0;
    for (int unsigned v = 1; v < (1 << CheckWidth); v++) begin
      if (($countones(v) >= 2) && (n < MaxDataWidth)) begin
        cols[n] = check_t'(v);
        n++;
      end
    end
    return cols;
  endfunction

  localparam logic [MaxDataWidth-1:0][CheckWidth-1:0] CodeCols = code_columns();

  // Per check bit, the data bits whose column has that bit set.
  function automatic logic [CheckWidth-1:0][MaxDataWidth-1:0] code_masks();
    logic [CheckWidth-1:0][MaxDataWidth-1:0] masks;
    for (int unsigned j = 0; j < CheckWidth; j++) begin
      for (int unsigned i = 0; i < MaxDataWidth; i++) begin
        masks[j][i] = CodeCols[i][j];
      end
    end
    return masks;
  endfunction

  localparam logic [CheckWidth-1:0][MaxDataWidth-1:0] CodeMasks = code_masks();

  // Check bits of an entry (zero-extended to MaxDataWidth bits by the caller).
  function automatic check_t code_check(code_data_t data);
    check_t c;
    for (int unsigned j = 0; j < CheckWidth; j++) begin
      c[j] = ^(data & CodeMasks[j]);
    end
    return c;
  endfunction

  // Syndrome of a stored word: zero when the entry and its check bits agree.
  function automatic check_t code_syndrome(code_data_t data, check_t check);
    return check ^ code_check(data);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------------------------
  // Array indices of elm_mmu's injection and error ports (msafeinj array IDs 4-7 in this order).
  localparam int unsigned MmuArrItlb = 0;  // instruction micro-TLB
  localparam int unsigned MmuArrDtlb = 1;  // data micro-TLB
  localparam int unsigned MmuArrL2tlb = 2;  // L2 TLB
  localparam int unsigned MmuArrWc = 3;  // walk cache
  localparam int unsigned NumMmuArrays = 4;

  // While arm is high, the next entry written into the array is stored with bit0 (and bit1 when
  // double_flip) of its stored word inverted, after its check bits are computed; the array
  // pulses its fire output in the cycle of that write.
  typedef struct packed {
    logic       arm;          // inject into the next entry written
    logic [7:0] bit0;         // first bit position in the stored word
    logic       double_flip;  // also invert bit1
    logic [7:0] bit1;         // second bit position
  } mmu_inj_t;

  // Flip mask over a stored word, positions 0..MaskWidth-1 (the caller keeps its word's bits);
  // zero while the request is not armed.
  function automatic logic [MaskWidth-1:0] inj_mask(mmu_inj_t inj);
    logic [MaskWidth-1:0] m;
    for (int unsigned k = 0; k < MaskWidth; k++) begin
      m[k] = inj.arm && ((32'(inj.bit0) == k) || (inj.double_flip && (32'(inj.bit1) == k)));
    end
    return m;
  endfunction

endpackage : elm_mmu_prot_pkg
