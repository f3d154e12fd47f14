// elm_mul: three-stage pipelined 64 x 64 multiplier (MUL, MULH, MULHSU, MULHU, MULW).
//
// Function: M1 (the EX cycle) forms sixteen 16 x 16 unsigned partial products and the sign
//   correction corr = (a signed and negative ? b : 0) + (b signed and negative ? a : 0).
//   M2 packs the products into eight non-overlapping 128-bit rows, adds the row ~corr << 64
//   and a one at bit 64 (minus corr << 64), reduces the nine rows to two with a 3:2
//   carry-save tree and adds the low 64 bits. M3 adds the high 64 bits with the low carry and
//   selects the result. The signed high product is the unsigned one minus corr << 64.
// Latency: 3 cycles (result in M3, two cycles after the EX cycle); one multiply per cycle.
//   A stage whose micro-op is killed by a mispredict or flush drops it.
module elm_mul
  import elm_pkg::*;
(
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic       clk_i,          // clock
    input  logic       rst_ni,         // asynchronous reset, active low
    // ---- Input (EX cycle) -----------------------------------------------------------------
    input  logic       in_valid_i,     // a multiply enters M1
    input  mul_op_e    in_op_i,        // operation
    input  logic       in_word_i,      // MULW
    input  xlen_t      in_a_i,         // rs1
    input  xlen_t      in_b_i,         // rs2
    input  logic       in_rd_i,        // writes an integer register
    input  preg_t      in_pdst_i,      // destination
    input  rob_idx_t   in_rob_idx_i,   // reorder buffer entry
    input  br_mask_t   in_br_mask_i,   // branch mask (already updated for this cycle)
    // ---- Kill -----------------------------------------------------------------------------
    input  br_update_t br_update_i,    // branch resolution
    input  logic       flush_i,        // drop everything
    // ---- Output (M3) ----------------------------------------------------------------------
    output logic       out_valid_o,    // a result this cycle (not killed)
    output xlen_t      out_data_o,     // result
    output logic       out_rd_o,       // writes an integer register
    output preg_t      out_pdst_o,     // destination
    output rob_idx_t   out_rob_idx_o,  // reorder buffer entry
    output br_mask_t   out_br_mask_o,  // branch mask (updated for this cycle)
    output logic       busy_m3_o       // M3 holds a multiply (valid before the kill)
);

  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned NumChunks = 4;  // operand chunks (XLen = NumChunks * ChunkWidth)
  localparam int unsigned ProdWidth = 2 * XLen;

  typedef logic [ProdWidth-1:0] prod_t;

  typedef struct packed {
    mul_op_e  op;
    logic     word;
    logic     rd;
    preg_t    pdst;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
  } meta_t;

  // 3:2 carry-save adder on 128-bit rows.
  function automatic prod_t csa_sum(prod_t x, prod_t y, prod_t z);
    return x ^ y ^ z;
  endfunction

  function automatic prod_t csa_carry(prod_t x, prod_t y, prod_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // ---- M1: partial products and sign correction -----------------------------------------
  logic  [NumChunks-1:0][NumChunks-1:0][2*ChunkWidth-1:0] pp_d;
  xlen_t                                                  corr_d;
  meta_t                                                  meta_in;

  always_comb begin : m1_products
    logic a_neg;
    logic b_neg;
    for (int unsigned i = 0; i < NumChunks; i++) begin
      for (int unsigned j = 0; j < NumChunks; j++) begin
        pp_d[i][j] = in_a_i[ChunkWidth*i+:ChunkWidth] * in_b_i[ChunkWidth*j+:ChunkWidth];
      end
    end
    a_neg  = in_a_i[XLen-1] && (in_op_i == MulHigh || in_op_i == MulHighSu);
    b_neg  = in_b_i[XLen-1] && (in_op_i == MulHigh);
    corr_d = (a_neg ? in_b_i : '0) + (b_neg ? in_a_i : '0);
  end

  assign meta_in = '{
          op: in_op_i,
          word: in_word_i,
          rd: in_rd_i,
          pdst: in_pdst_i,
          rob_idx: in_rob_idx_i,
          br_mask: br_mask_update(in_br_mask_i, br_update_i)
      };

  logic                                                   m2_valid_q;
  logic  [NumChunks-1:0][NumChunks-1:0][2*ChunkWidth-1:0] pp_q;
  xlen_t                                                  corr_q;
  meta_t                                                  m2_meta_q;

  // ---- M2: carry-save tree and low add --------------------------------------------------
  prod_t [          8:0]                                  rows;
  prod_t [          5:0]                                  lvl1;
  prod_t [          3:0]                                  lvl2;
  prod_t [          2:0]                                  lvl3;
  prod_t [          1:0]                                  lvl4;
  logic  [       XLen:0]                                  lo_sum;
  logic                                                   m2_kill;
  meta_t                                                  m2_meta_upd;

  always_comb begin : m2_rows
    for (int unsigned i = 0; i < NumChunks; i++) begin
      rows[2*i]   = (prod_t'(pp_q[i][0]) << (ChunkWidth * i)) |
                    (prod_t'(pp_q[i][2]) << (ChunkWidth * (i + 2)));
      rows[2*i+1] = (prod_t'(pp_q[i][1]) << (ChunkWidth * (i + 1))) |
                    (prod_t'(pp_q[i][3]) << (ChunkWidth * (i + 3)));
    end
    rows[0][XLen] = 1'b1;  // +1 of the two's complement of corr << 64 (bit 64 of row 0 free)
    rows[8]       = {~corr_q, {XLen{1'b0}}};
  end

  always_comb begin : m2_tree
    for (int unsigned k = 0; k < 3; k++) begin
      lvl1[2*k]   = csa_sum(rows[3*k], rows[3*k+1], rows[3*k+2]);
      lvl1[2*k+1] = csa_carry(rows[3*k], rows[3*k+1], rows[3*k+2]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      lvl2[2*k]   = csa_sum(lvl1[3*k], lvl1[3*k+1], lvl1[3*k+2]);
      lvl2[2*k+1] = csa_carry(lvl1[3*k], lvl1[3*k+1], lvl1[3*k+2]);
    end
    lvl3[0] = csa_sum(lvl2[0], lvl2[1], lvl2[2]);
    lvl3[1] = csa_carry(lvl2[0], lvl2[1], lvl2[2]);
    lvl3[2] = lvl2[3];
    lvl4[0] = csa_sum(lvl3[0], lvl3[1], lvl3[2]);
    lvl4[1] = csa_carry(lvl3[0], lvl3[1], lvl3[2]);
    lo_sum  = {1'b0, lvl4[0][XLen-1:0]} + {1'b0, lvl4[1][XLen-1:0]};
  end

  always_comb begin : m2_mask
    m2_kill             = br_killed(m2_meta_q.br_mask, br_update_i) || flush_i;
    m2_meta_upd         = m2_meta_q;
    m2_meta_upd.br_mask = br_mask_update(m2_meta_q.br_mask, br_update_i);
  end

  logic  m3_valid_q;
  xlen_t s_hi_q;
  xlen_t c_hi_q;
  xlen_t lo_q;
  logic  lo_carry_q;
  meta_t m3_meta_q;

  // ---- M3: high add and result select ---------------------------------------------------
  xlen_t hi;
  logic  m3_kill;

  assign hi      = s_hi_q + c_hi_q + XLen'(lo_carry_q);
  assign m3_kill = br_killed(m3_meta_q.br_mask, br_update_i) || flush_i;

  always_comb begin : m3_result
    unique case (m3_meta_q.op)
      MulLow:  out_data_o = m3_meta_q.word ? {{32{lo_q[31]}}, lo_q[31:0]} : lo_q;
      default: out_data_o = hi;
    endcase
  end

  assign out_valid_o   = m3_valid_q && !m3_kill;
  assign out_rd_o      = m3_meta_q.rd;
  assign out_pdst_o    = m3_meta_q.pdst;
  assign out_rob_idx_o = m3_meta_q.rob_idx;
  assign out_br_mask_o = br_mask_update(m3_meta_q.br_mask, br_update_i);
  assign busy_m3_o     = m3_valid_q;

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= in_valid_i && !br_killed(in_br_mask_i, br_update_i) && !flush_i;
      m3_valid_q <= m2_valid_q && !m2_kill;
    end
  end

  // Datapath and micro-op information; the masks are refreshed with the stage.
  always_ff @(posedge clk_i) begin : data_regs
    if (in_valid_i) begin
      pp_q      <= pp_d;
      corr_q    <= corr_d;
      m2_meta_q <= meta_in;
    end
    if (m2_valid_q) begin
      s_hi_q     <= lvl4[0][ProdWidth-1:XLen];
      c_hi_q     <= lvl4[1][ProdWidth-1:XLen];
      lo_q       <= lo_sum[XLen-1:0];
      lo_carry_q <= lo_sum[XLen];
      m3_meta_q  <= m2_meta_upd;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (XLen != NumChunks * ChunkWidth || NumChunks != 4) begin : gen_chk_chunks
    $fatal(1, "elm_mul: the row packing assumes four 16-bit chunks per operand");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Reference product of the language's multiply, on the operands that entered M1 two cycles
  // before (the pipeline never stalls).
  function automatic xlen_t ref_product(mul_op_e op, logic word, xlen_t a, xlen_t b);
    logic signed [  ProdWidth:0] sa;
    logic signed [  ProdWidth:0] sb;
    logic        [ProdWidth-1:0] p;
    sa = (op == MulHigh || op == MulHighSu) ? (ProdWidth + 1)'($signed(a)) : {65'b0, a};
    sb = (op == MulHigh) ? (ProdWidth + 1)'($signed(b)) : {65'b0, b};
    p  = ProdWidth'(sa * sb);
    if (op == MulLow) begin
      return word ? {{32{p[31]}}, p[31:0]} : p[XLen-1:0];
    end
    return p[ProdWidth-1:XLen];
  endfunction

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {m2_valid_q, m3_valid_q, out_valid_o}
  ))
  else $error("elm_mul: stage valid unknown");

  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_data_o, out_rd_o, out_pdst_o, out_rob_idx_o}
  ))
  else $error("elm_mul: result unknown while valid");

  // Input contract: only MUL has a W form.
  a_word_is_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (!in_word_i || (in_op_i == MulLow)))
  else $error("elm_mul: W form of a high multiply");

  // A result leaves exactly two cycles after its operands entered, with their product.
  a_result_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
      in_valid_i, 2
  ) && (out_data_o == ref_product(
      m3_meta_q.op, m3_meta_q.word, $past(in_a_i, 2), $past(in_b_i, 2)
  )))
  else $error("elm_mul: result is not the product of the operands of two cycles before");

  // A flush empties the pipeline.
  a_flush_kills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !m2_valid_q && !m3_valid_q)
  else $error("elm_mul: a stage survives a flush");

  // A mispredict kills every younger micro-op in M3.
  a_mispredict_kills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (br_update_i.valid && br_update_i.mispredict && m3_valid_q &&
     m3_meta_q.br_mask[br_update_i.br_tag]) |-> !out_valid_o)
  else $error("elm_mul: result of a killed micro-op");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_mul
