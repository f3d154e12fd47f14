// Maximal-length linear feedback shift register.
//
// Function: Fibonacci LFSR of Width bits (8..64). When en_i is high the state shifts left by
// one and the new bit 0 is the XOR of the tap bits; the taps come from a constant table of
// primitive polynomials, so the state walks through all 2**Width-1 non-zero values. Seed must
// be non-zero (the all-zero state locks up).
// Latency: state_o is the register; one step per enabled cycle.
module elm_lfsr #(
    parameter int unsigned             Width = 16,  // state width, 8..64
    parameter logic        [Width-1:0] Seed  = '1   // reset state, non-zero
) (
    // Clock and reset
    input  logic             clk_i,   // clock
    input  logic             rst_ni,  // asynchronous reset, active low
    // Control
    input  logic             en_i,    // advance one step
    // State
    output logic [Width-1:0] state_o  // current state
);

  // Tap mask (bit k-1 set for tap k) of a primitive polynomial per width.
  function automatic logic [63:0] tap_mask(int unsigned width);
    logic [63:0] mask;
    unique case (width)
      8:       mask = 64'h0000_0000_0000_00B8;
      9:       mask = 64'h0000_0000_0000_0110;
      10:      mask = 64'h0000_0000_0000_0240;
      11:      mask = 64'h0000_0000_0000_0500;
      12:      mask = 64'h0000_0000_0000_0829;
      13:      mask = 64'h0000_0000_0000_100D;
      14:      mask = 64'h0000_0000_0000_2015;
      15:      mask = 64'h0000_0000_0000_6000;
      16:      mask = 64'h0000_0000_0000_D008;
      17:      mask = 64'h0000_0000_0001_2000;
      18:      mask = 64'h0000_0000_0002_0400;
      19:      mask = 64'h0000_0000_0004_0023;
      20:      mask = 64'h0000_0000_0009_0000;
      21:      mask = 64'h0000_0000_0014_0000;
      22:      mask = 64'h0000_0000_0030_0000;
      23:      mask = 64'h0000_0000_0042_0000;
      24:      mask = 64'h0000_0000_00E1_0000;
      25:      mask = 64'h0000_0000_0120_0000;
      26:      mask = 64'h0000_0000_0200_0023;
      27:      mask = 64'h0000_0000_0400_0013;
      28:      mask = 64'h0000_0000_0900_0000;
      29:      mask = 64'h0000_0000_1400_0000;
      30:      mask = 64'h0000_0000_2000_0029;
      31:      mask = 64'h0000_0000_4800_0000;
      32:      mask = 64'h0000_0000_8020_0003;
      33:      mask = 64'h0000_0001_0008_0000;
      34:      mask = 64'h0000_0002_0400_0003;
      35:      mask = 64'h0000_0005_0000_0000;
      36:      mask = 64'h0000_0008_0100_0000;
      37:      mask = 64'h0000_0010_0000_001F;
      38:      mask = 64'h0000_0020_0000_0031;
      39:      mask = 64'h0000_0044_0000_0000;
      40:      mask = 64'h0000_00A0_0014_0000;
      41:      mask = 64'h0000_0120_0000_0000;
      42:      mask = 64'h0000_0300_000C_0000;
      43:      mask = 64'h0000_0630_0000_0000;
      44:      mask = 64'h0000_0C00_0003_0000;
      45:      mask = 64'h0000_1B00_0000_0000;
      46:      mask = 64'h0000_3000_0300_0000;
      47:      mask = 64'h0000_4200_0000_0000;
      48:      mask = 64'h0000_C000_0018_0000;
      49:      mask = 64'h0001_0080_0000_0000;
      50:      mask = 64'h0003_0000_00C0_0000;
      51:      mask = 64'h0006_000C_0000_0000;
      52:      mask = 64'h0009_0000_0000_0000;
      53:      mask = 64'h0018_0030_0000_0000;
      54:      mask = 64'h0030_0000_0003_0000;
      55:      mask = 64'h0040_0000_4000_0000;
      56:      mask = 64'h00C0_0006_0000_0000;
      57:      mask = 64'h0102_0000_0000_0000;
      58:      mask = 64'h0200_0040_0000_0000;
      59:      mask = 64'h0600_0030_0000_0000;
      60:      mask = 64'h0C00_0000_0000_0000;
      61:      mask = 64'h1800_3000_0000_0000;
      62:      mask = 64'h3000_0000_0000_0030;
      63:      mask = 64'h6000_0000_0000_0000;
      64:      mask = 64'hD800_0000_0000_0000;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  localparam logic [Width-1:0] Taps = Width'(tap_mask(Width));

  logic [Width-1:0] state_q;
  logic [Width-1:0] state_d;

  always_comb begin : state_next
    state_d = state_q;
    if (en_i) begin
      state_d = {state_q[Width-2:0], ^(state_q & Taps)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      state_q <= Seed;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Width < 8 || Width > 64) begin : gen_chk_width
    $fatal(1, "elm_lfsr: Width must be in 8..64");
  end
  if (Seed == '0) begin : gen_chk_seed
    $fatal(1, "elm_lfsr: Seed must be non-zero");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_state_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != '0)
  else $error("elm_lfsr: state locked at zero");
`endif

endmodule
