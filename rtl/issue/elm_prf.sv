// elm_prf: physical register file of flops with write-through reads.
//
// Function: NumRegs x 64 bits, NumWr write ports, NumRd read ports. A read returns the data of
//   a write port of the same cycle to the same register, otherwise the array: the write buses
//   are the bypass network of the register-read stage. With ZeroReg, register 0 reads zero
//   and ignores writes. Two write ports never write one register in one cycle (every physical
//   register has one producer in flight).
// Latency: writes update the array at the next clock edge; reads are combinational.
// Storage: a packed array of flops with one enable per register (no reset: datapath).
module elm_prf
  import elm_pkg::*;
#(
    parameter int unsigned NumRegs = 128,  // physical registers
    parameter int unsigned NumRd   = 9,    // read ports
    parameter int unsigned NumWr   = 6,    // write ports
    parameter bit          ZeroReg = 1'b1  // register 0 is constant zero
) (
    // ---- Clock ----------------------------------------------------------------------------
    input  logic              clk_i,       // clock
    // ---- Write ports ----------------------------------------------------------------------
    input  logic  [NumWr-1:0] wr_valid_i,  // write this cycle
    input  preg_t [NumWr-1:0] wr_preg_i,   // register written
    input  xlen_t [NumWr-1:0] wr_data_i,   // data written
    // ---- Read ports -----------------------------------------------------------------------
    input  preg_t [NumRd-1:0] rd_preg_i,   // register read
    output xlen_t [NumRd-1:0] rd_data_o    // array value or same-cycle write data
);

  localparam int unsigned RegIdxWidth = elm_cfg_pkg::idx_width(NumRegs);

  xlen_t [NumRegs-1:0] regs_q;

  // Register number inside the file (compared one bit wider: NumRegs may be 2**PregWidth).
  function automatic logic in_range(preg_t p);
    return {1'b0, p} < (PregWidth + 1)'(NumRegs);
  endfunction

  // One enable and one data mux per register.
  for (genvar gp = 0; gp < NumRegs; gp++) begin : gen_reg
    if (ZeroReg && gp == 0) begin : gen_zero
      assign regs_q[gp] = '0;
    end else begin : gen_flop
      logic  we;
      xlen_t wdata;
      always_comb begin : write_select
        we    = 1'b0;
        wdata = '0;
        for (int unsigned w = 0; w < NumWr; w++) begin
          if (wr_valid_i[w] && (wr_preg_i[w] == preg_t'(gp))) begin
            we    = 1'b1;
            wdata = wdata | wr_data_i[w];
          end
        end
      end
      always_ff @(posedge clk_i) begin : reg_flop
        if (we) begin
          regs_q[gp] <= wdata;
        end
      end
    end
  end

  // Read with same-cycle bypass.
  always_comb begin : read_ports
    for (int unsigned r = 0; r < NumRd; r++) begin
      logic hit;
      hit          = 1'b0;
      rd_data_o[r] = '0;
      for (int unsigned w = 0; w < NumWr; w++) begin
        if (wr_valid_i[w] && (wr_preg_i[w] == rd_preg_i[r])) begin
          hit          = 1'b1;
          rd_data_o[r] = rd_data_o[r] | wr_data_i[w];
        end
      end
      if (!hit && in_range(rd_preg_i[r])) begin
        rd_data_o[r] = regs_q[rd_preg_i[r][RegIdxWidth-1:0]];
      end
      if (ZeroReg && (rd_preg_i[r] == '0)) begin
        rd_data_o[r] = '0;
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

`ifndef SYNTHESIS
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
