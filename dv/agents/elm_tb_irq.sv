// elm_tb_irq: interrupt-controller model: the six interrupt lines and the 64-bit time counter.
//
// Function: each line is a level (mip order: 1 SSIP, 3 MSIP, 5 STIP, 7 MTIP, 9 SEIP, 11 MEIP).
//   With +irq_random=N, in every cycle one idle line of +irq_mask=HEX (default all six) rises
//   with a probability of N per mille, from a fixed seed (+irq_seed=S, default +axi_seed). A
//   line stays high until the core takes its interrupt (taken(), called from the retire trace)
//   and falls 1 to 32 cycles later, as the acknowledge of a real controller would clear it; one
//   rise in four is a pulse that the controller withdraws after 20 to 400 cycles whether it was
//   taken or not. time_o starts at 0 and counts up by one every TimeDiv core cycles; with
//   +irq_random it starts at a random value below 2^40 and the period is drawn from 8 to 64
//   cycles. set_lines() drives the lines directly (directed tests); all lines are low by
//   default.
// Clean-sweep trigger (+irq_clean_aw=MIN:MAX): the first write-back AW handshake on the core's
//   AXI master while its D-cache clean sweep is requested (FENCE.I; elm_core's dc_clean_req,
//   by hierarchical reference, as the core's AXI port) raises the machine external line MIN to
//   MAX cycles later (a fixed-seed draw per sweep, +irq_seed as above). One rise per completed
//   sweep: the trigger is armed again only once a sweep has ended with dc_clean_done, so the
//   FENCE.I that an interrupt ended and that runs again is not interrupted a second time. The
//   line falls 1 to 32 cycles after the core takes the interrupt. Nothing is triggered while
//   the testbench halts the core (its own clean sweep after the exit).
// Latency: a rise or fall, and set_lines(), take effect at the next clock edge.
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

  localparam int unsigned NumLines = 12;  // mip bit positions 0..11 (odd ones are lines)
  localparam int unsigned AckMin = 1;
  localparam int unsigned AckMax = 32;
  localparam int unsigned PulseMin = 20;
  localparam int unsigned PulseMax = 400;

  logic            [NumLines-1:0] lines_q = '0;
  int unsigned                    div_q;
  int unsigned                    period = TimeDiv;
  longint unsigned                time_start = 0;
  int unsigned                    random_permille = 0;
  logic            [NumLines-1:0] mask = 12'haaa;
  elm_tb_rng                      rng;
  // Cycles until a line falls (0: no fall scheduled).
  int unsigned                    fall_in              [NumLines];
  // Statistics.
  int unsigned                    num_rises = 0;
  int unsigned                    num_taken = 0;
  int unsigned                    num_withdrawn = 0;
  // Clean-sweep trigger: armed, cycles until the rise (0: none pending), delay range, count.
  bit                             aw_trig_on = 1'b0;
  bit                             aw_trig_armed = 1'b1;
  int unsigned                    aw_trig_in = 0;
  int unsigned                    aw_trig_min = 4;
  int unsigned                    aw_trig_max = 70;
  int unsigned                    num_aw_trig = 0;

  function automatic void set_lines(logic [11:0] m);
    lines_q = m;
  endfunction

  // The core took interrupt cause: its line falls after the acknowledge delay.
  function automatic void taken(int unsigned cause);
    if (cause < NumLines && lines_q[cause] && (random_permille != 0 || aw_trig_on)) begin
      num_taken++;
      if (fall_in[cause] == 0 || fall_in[cause] > AckMax) begin
        fall_in[cause] = rng.range(AckMin, AckMax);
      end
    end
  endfunction

  initial begin
    automatic longint unsigned seed = 1;
    automatic logic [63:0] m;
    if (!$value$plusargs("irq_random=%d", random_permille)) random_permille = 0;
    if (!$value$plusargs("irq_seed=%d", seed)) void'($value$plusargs("axi_seed=%d", seed));
    if ($value$plusargs("irq_mask=%h", m)) mask = m[NumLines-1:0] & 12'haaa;
    begin
      string v;
      if ($value$plusargs("irq_clean_aw=%s", v)) begin
        if ($sscanf(
                v, "%d:%d", aw_trig_min, aw_trig_max
            ) != 2 || aw_trig_min == 0 || aw_trig_min > aw_trig_max) begin
          $fatal(1, "elm_tb_irq: +irq_clean_aw=%s is not MIN:MAX with 0 < MIN <= MAX", v);
        end
        aw_trig_on = 1'b1;
      end
    end
    rng = new(seed ^ 64'h1e5);
    foreach (fall_in[i]) fall_in[i] = 0;
    if (random_permille != 0) begin
      time_start = 64'(rng.next() >> 24);
      period = rng.range(8, 64);
      $display("irq: random lines (mask %03h, %0d per mille per cycle), time from %0d every %0d %s",
               mask, random_permille, time_start, period, "cycles");
    end
  end

  function automatic void random_lines();
    for (int i = 1; i < NumLines; i += 2) begin
      if (fall_in[i] != 0) begin
        fall_in[i]--;
        if (fall_in[i] == 0) lines_q[i] = 1'b0;
      end
    end
    if (rng.range(0, 999) < random_permille) begin
      int unsigned i = 2 * rng.range(0, 5) + 1;
      if (mask[i] && !lines_q[i]) begin
        lines_q[i] = 1'b1;
        num_rises++;
        if (rng.range(0, 3) == 0) begin
          fall_in[i] = rng.range(PulseMin, PulseMax);
          num_withdrawn++;
        end
      end
    end
  endfunction

  // Clean-sweep trigger: the core's nets by hierarchical reference (tb_elm_core's u_dut).
  localparam int unsigned MeiLine = 11;
  function automatic void clean_aw_trigger();
    bit sweep = u_dut.dc_clean_req && !u_dut.core_halt;
    bit aw_hs = u_dut.axi_req_o.aw_valid && u_dut.axi_rsp_i.aw_ready;
    // (with +irq_random as well, random_lines() counts the fall down)
    if (random_permille == 0 && fall_in[MeiLine] != 0) begin
      fall_in[MeiLine]--;
      if (fall_in[MeiLine] == 0) lines_q[MeiLine] = 1'b0;
    end
    if (aw_trig_in != 0) begin
      aw_trig_in--;
      if (aw_trig_in == 0) begin
        lines_q[MeiLine] = 1'b1;
        num_rises++;
      end
    end
    if (u_dut.dc_clean_req && u_dut.dc_clean_done) aw_trig_armed = 1'b1;
    if (sweep && aw_hs && aw_trig_armed && aw_trig_in == 0 && !lines_q[MeiLine]) begin
      aw_trig_armed = 1'b0;
      aw_trig_in = rng.range(aw_trig_min, aw_trig_max);
      num_aw_trig++;
      $display("irq: clean sweep %0d, write-back AW of %h: machine external line in %0d cycles",
               num_aw_trig, u_dut.axi_req_o.aw.addr, aw_trig_in);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_o <= time_start;
      div_q  <= 0;
    end else begin
      div_q <= (div_q + 1 == period) ? 0 : div_q + 1;
      if (div_q + 1 == period) time_o <= time_o + 1;
      if (random_permille != 0) random_lines();
      if (aw_trig_on) clean_aw_trigger();
    end
  end

  assign irq_s_soft_o  = lines_q[1];
  assign irq_m_soft_o  = lines_q[3];
  assign irq_s_timer_o = lines_q[5];
  assign irq_m_timer_o = lines_q[7];
  assign irq_s_ext_o   = lines_q[9];
  assign irq_m_ext_o   = lines_q[11];
endmodule : elm_tb_irq
