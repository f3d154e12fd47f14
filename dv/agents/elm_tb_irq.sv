// elm_tb_irq: interrupt-controller model: the six interrupt lines and the 64-bit time counter.
//
// Function: time_o counts up by one every TimeDiv core cycles from reset. Each line is a level
//   that set_lines() drives (a bit mask in mip order: 1 SSIP, 3 MSIP, 5 STIP, 7 MTIP, 9 SEIP,
//   11 MEIP); with +irq_random=<percent> the lines toggle at random from a fixed seed. All lines
//   are low by default.
// Latency: set_lines() takes effect at the next clock edge.
module elm_tb_irq #(
    parameter int unsigned TimeDiv = 40  // core cycles per time tick (10 MHz at 400 MHz)
) (
    input  logic        clk_i,          // core clock
    input  logic        rst_ni,         // reset, active low
    output logic        irq_m_ext_o,    // machine external interrupt
    output logic        irq_m_timer_o,  // machine timer interrupt
    output logic        irq_m_soft_o,   // machine software interrupt
    output logic        irq_s_ext_o,    // supervisor external interrupt
    output logic        irq_s_timer_o,  // supervisor timer interrupt
    output logic        irq_s_soft_o,   // supervisor software interrupt
    output logic [63:0] time_o          // platform time
);
  import elm_tb_pkg::*;

  logic [11:0] lines_q = '0;
  int unsigned div_q;
  int unsigned random_pct = 0;
  elm_tb_rng rng;

  function automatic void set_lines(logic [11:0] mask);
    lines_q = mask;
  endfunction

  initial begin
    if (!$value$plusargs("irq_random=%d", random_pct)) random_pct = 0;
    rng = new(64'h1e5);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_o <= '0;
      div_q  <= 0;
    end else begin
      div_q <= (div_q + 1 == TimeDiv) ? 0 : div_q + 1;
      if (div_q + 1 == TimeDiv) time_o <= time_o + 1;
      if (random_pct != 0 && rng.chance(random_pct)) begin
        lines_q[2*rng.range(0, 5)+1] ^= 1'b1;
      end
    end
  end

  assign irq_s_soft_o  = lines_q[1];
  assign irq_m_soft_o  = lines_q[3];
  assign irq_s_timer_o = lines_q[5];
  assign irq_m_timer_o = lines_q[7];
  assign irq_s_ext_o   = lines_q[9];
  assign irq_m_ext_o   = lines_q[11];
endmodule : elm_tb_irq
