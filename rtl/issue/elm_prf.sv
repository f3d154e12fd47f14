// elm_prf: physical register file of flops with write-through reads and a parity bit per register.
//
// Function: NumRegs x 64 bits plus even parity, NumWr write ports, NumRd read ports. A read
//   returns the data of a write port of the same cycle to the same register, otherwise the
//   array: the write buses are the bypass network of the register-read stage. The parity bit
//   is generated per write port and stored with the word; every read from the array checks it
//   (rd_err_o); a bypassed read is not checked. With ZeroReg, register 0 reads zero, ignores
//   writes and never flags. Two write ports never write one register in one cycle. Injection:
//   while inj_arm_i is high, the next write to register inj_preg_i stores its word with bit
//   inj_bit0_i (and inj_bit1_i with inj_double_i) inverted, counting over {parity, data} (bit
//   64 is the parity bit, 65 and up flip nothing), and pulses inj_fire_o in that cycle.
//   A register not written since reset holds an unspecified word (random initial state) and
//   never flags: a written bit per register, reset, qualifies the check.
// Latency: writes update the array at the next clock edge; reads and rd_err_o are
//   combinational (the parity tree runs beside the bypass multiplexer).
// Storage: a packed array of flops with one enable per register (no reset: datapath); the
//   written bits are control state (reset).
module elm_prf
  import elm_pkg::*;
#(
    parameter int unsigned NumRegs = 128,  // physical registers
    parameter int unsigned NumRd   = 9,    // read ports
    parameter int unsigned NumWr   = 6,    // write ports
    parameter bit          ZeroReg = 1'b1  // register 0 is constant zero
) (
    // ---- Clock ----------------------------------------------------------------------------
    input  logic              clk_i,         // clock
    input  logic              rst_ni,        // asynchronous reset, active low
    // ---- Write ports ----------------------------------------------------------------------
    input  logic  [NumWr-1:0] wr_valid_i,    // write this cycle
    input  preg_t [NumWr-1:0] wr_preg_i,     // register written
    input  xlen_t [NumWr-1:0] wr_data_i,     // data written
    // ---- Read ports -----------------------------------------------------------------------
    input  preg_t [NumRd-1:0] rd_preg_i,     // register read
    output xlen_t [NumRd-1:0] rd_data_o,     // array value or same-cycle write data
    output logic  [NumRd-1:0] rd_err_o,      // the array word failed its parity check
    // ---- Fault injection (one shot, from the safety unit) ---------------------------------
    input  logic              inj_arm_i,     // corrupt the next write to inj_preg_i
    input  preg_t             inj_preg_i,    // register to corrupt
    input  logic  [      7:0] inj_bit0_i,    // first bit position over {parity, data}
    input  logic              inj_double_i,  // also invert inj_bit1_i
    input  logic  [      7:0] inj_bit1_i,    // second bit position
    output logic              inj_fire_o     // the corrupted word is written this cycle
);

  localparam int unsigned RegIdxWidth = elm_cfg_pkg::idx_width(NumRegs);
  localparam int unsigned WordWidth = XLen + 1;  // stored word: {parity, data}

  typedef logic [WordWidth-1:0] word_t;

  word_t [NumRegs-1:0] regs_q;

  // Register number inside the file (compared one bit wider: NumRegs may be 2**PregWidth).
  function automatic logic in_range(preg_t p);
    return {1'b0, p} < (PregWidth + 1)'(NumRegs);
  endfunction

  // Parity per write port, beside the write-select multiplexers.
  logic [NumWr-1:0] wr_par;

  for (genvar gw = 0; gw < NumWr; gw++) begin : gen_wr_par
    elm_parity_gen #(
        .Width(XLen)
    ) u_par (
        .data_i  (wr_data_i[gw]),
        .parity_o(wr_par[gw])
    );
  end

  // Injection: the bits to invert (a position past the word flips nothing) and the write that
  // takes them.
  word_t inj_mask;
  logic  inj_hit;

  always_comb begin : inject_mask
    inj_mask = '0;
    for (int unsigned b = 0; b < WordWidth; b++) begin
      if ((inj_bit0_i == 8'(b)) || (inj_double_i && (inj_bit1_i == 8'(b)))) begin
        inj_mask[b] = 1'b1;
      end
    end
  end

  always_comb begin : inject_hit
    inj_hit = 1'b0;
    for (int unsigned w = 0; w < NumWr; w++) begin
      if (wr_valid_i[w] && (wr_preg_i[w] == inj_preg_i) && in_range(
              inj_preg_i
          ) && !(ZeroReg && (inj_preg_i == '0))) begin
        inj_hit = 1'b1;
      end
    end
  end

  assign inj_fire_o = inj_arm_i && inj_hit;

  // Written since reset: an unwritten register's word (and parity) is whatever the flops
  // powered up with, so its parity check means nothing. Set by the register's write enable.
  logic [NumRegs-1:0] written_q;

  // One enable and one data mux per register.
  for (genvar gp = 0; gp < NumRegs; gp++) begin : gen_reg
    if (ZeroReg && gp == 0) begin : gen_zero
      assign regs_q[gp]    = '0;
      assign written_q[gp] = 1'b0;
    end else begin : gen_flop
      logic  we;
      word_t wdata;
      always_comb begin : write_select
        we    = 1'b0;
        wdata = '0;
        for (int unsigned w = 0; w < NumWr; w++) begin
          if (wr_valid_i[w] && (wr_preg_i[w] == preg_t'(gp))) begin
            we    = 1'b1;
            wdata = wdata | {wr_par[w], wr_data_i[w]};
          end
        end
        if (inj_arm_i && (inj_preg_i == preg_t'(gp))) begin
          wdata = wdata ^ inj_mask;
        end
      end
      always_ff @(posedge clk_i) begin : reg_flop
        if (we) begin
          regs_q[gp] <= wdata;
        end
      end
      always_ff @(posedge clk_i or negedge rst_ni) begin : written_flop
        if (!rst_ni) begin
          written_q[gp] <= 1'b0;
        end else if (we) begin
          written_q[gp] <= 1'b1;
        end
      end
    end
  end

  // Read with same-cycle bypass; the parity of the array word is checked in parallel.
  always_comb begin : read_ports
    for (int unsigned r = 0; r < NumRd; r++) begin
      logic  hit;
      logic  written;
      word_t word;
      hit          = 1'b0;
      written      = 1'b0;
      word         = '0;
      rd_data_o[r] = '0;
      for (int unsigned w = 0; w < NumWr; w++) begin
        if (wr_valid_i[w] && (wr_preg_i[w] == rd_preg_i[r])) begin
          hit          = 1'b1;
          rd_data_o[r] = rd_data_o[r] | wr_data_i[w];
        end
      end
      if (in_range(rd_preg_i[r])) begin
        word    = regs_q[rd_preg_i[r][RegIdxWidth-1:0]];
        written = written_q[rd_preg_i[r][RegIdxWidth-1:0]];
      end
      if (!hit) begin
        rd_data_o[r] = word[XLen-1:0];
      end
      rd_err_o[r] = !hit && written && (^word);
      if (ZeroReg && (rd_preg_i[r] == '0)) begin
        rd_data_o[r] = '0;
        rd_err_o[r]  = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumRegs < 2 || NumRegs > 2 ** PregWidth) begin : gen_chk_regs
    $fatal(1, "elm_prf: NumRegs must be in 2..2**PregWidth");
  end
  if (NumRd < 1 || NumWr < 1) begin : gen_chk_ports
    $fatal(1, "elm_prf: NumRd and NumWr must be at least 1");
  end
  if (WordWidth > 256) begin : gen_chk_inj
    $fatal(1, "elm_prf: the stored word must fit the 8-bit injection bit positions");
  end

`ifndef SYNTHESIS
  a_inj_fire_armed :
  assert property (@(posedge clk_i) inj_fire_o |-> inj_arm_i)
  else $error("elm_prf: injection fired without being armed");
  for (genvar gw = 0; gw < NumWr; gw++) begin : gen_chk_wr
    a_wr_range :
    assert property (@(posedge clk_i) wr_valid_i[gw] |-> in_range(wr_preg_i[gw]))
    else $error("elm_prf: write to a register out of range");
    for (genvar gv = gw + 1; gv < NumWr; gv++) begin : gen_pair
      a_wr_distinct :
      assert property (@(posedge clk_i)
        (wr_valid_i[gw] && wr_valid_i[gv] && !(ZeroReg && wr_preg_i[gw] == '0)) |->
        (wr_preg_i[gw] != wr_preg_i[gv]))
      else $error("elm_prf: two writes to one register in one cycle");
    end
  end
`endif

endmodule : elm_prf
