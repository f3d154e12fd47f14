// elm_csr_counters: architectural counters and their CSRs.
//
// Function: mcycle, minstret and mcountinhibit, their unprivileged views cycle, time and
//   instret, and the hardware performance counters mhpmcounter3..31 / hpmcounter3..31 with
//   mhpmevent3..31 (no events are implemented: they read zero and ignore writes). hit_o and
//   rdata_o answer a read of addr_i; privilege and counter-enable checks are made by elm_csr.
// Latency: reads combinational; a write (we_i) takes effect at the next edge and replaces that
//   cycle's count. Retirements reach minstret one cycle late (the count is registered first, to
//   keep the 64-bit add off the retire-selection path); a CSR instruction issues at least two
//   cycles after the older instructions retired, so its read sees them all. The CSR instruction
//   that writes minstret is not counted when it retires.
// Handshakes: none.
module elm_csr_counters
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ----
    input  logic                                   clk_i,         // core clock
    input  logic                                   rst_ni,        // reset, active low, async
    // ---- CSR access ----
    input  logic  [                          11:0] addr_i,        // CSR address
    output logic                                   hit_o,         // addr_i is a counter CSR
    output xlen_t                                  rdata_o,       // its value
    input  logic                                   we_i,          // legal write of addr_i
    input  xlen_t                                  wdata_i,       // value written
    // ---- Events ----
    input  logic  [$clog2(Cfg.retire_width+1)-1:0] retire_cnt_i,  // instructions retired
    input  logic                                   trap_i,        // a trap is taken
    input  xlen_t                                  time_i         // platform time
);

  localparam int unsigned CntWidth = $clog2(Cfg.retire_width + 1);
  localparam logic [11:0] AddrMcountinhibit = 12'h320;
  localparam logic [11:0] AddrMcycle = 12'hB00;
  localparam logic [11:0] AddrMinstret = 12'hB02;
  localparam logic [11:0] AddrCycle = 12'hC00;
  localparam logic [11:0] AddrTime = 12'hC01;
  localparam logic [11:0] AddrInstret = 12'hC02;

  xlen_t mcycle_q;
  xlen_t mcycle_d;
  xlen_t minstret_q;
  xlen_t minstret_d;
  logic inhibit_cy_q;
  logic inhibit_cy_d;
  logic inhibit_ir_q;
  logic inhibit_ir_d;
  logic instret_skip_q;  // the CSR instruction at the head wrote minstret
  logic instret_skip_d;
  logic [CntWidth-1:0] retire_cnt_q;  // retired in the previous cycle
  logic trap_q;  // trap taken in the previous cycle

  // Counter 3..31 of a group: mhpmcounter (0xB03-), hpmcounter (0xC03-), mhpmevent (0x323-).
  logic is_hpm;

  assign is_hpm = ((addr_i[11:5] == 7'b1011_000) || (addr_i[11:5] == 7'b1100_000)
                   || (addr_i[11:5] == 7'b0011_001)) && (addr_i[4:0] >= 5'd3);

  always_comb begin : read_mux
    hit_o   = 1'b1;
    rdata_o = '0;
    unique case (addr_i)
      AddrMcountinhibit: rdata_o = {61'b0, inhibit_ir_q, 1'b0, inhibit_cy_q};
      AddrMcycle, AddrCycle: rdata_o = mcycle_q;
      AddrMinstret, AddrInstret: rdata_o = minstret_q;
      AddrTime: rdata_o = time_i;
      default: hit_o = is_hpm;  // performance counters and events read zero
    endcase
  end

  // Instructions to count: the retired ones, less the CSR instruction that wrote minstret
  // (retire_cnt_q >= 1 whenever it is used, so the difference never wraps).
  logic [CntWidth-1:0] instret_inc;
  assign instret_inc = retire_cnt_q - CntWidth'(instret_skip_q);

  always_comb begin : counters_next
    mcycle_d       = inhibit_cy_q ? mcycle_q : mcycle_q + 64'd1;
    minstret_d     = minstret_q;
    instret_skip_d = instret_skip_q;
    inhibit_cy_d   = inhibit_cy_q;
    inhibit_ir_d   = inhibit_ir_q;
    if (retire_cnt_q != '0) begin
      if (!inhibit_ir_q) begin
        minstret_d = minstret_q + xlen_t'(instret_inc);
      end
      instret_skip_d = 1'b0;
    end
    if (trap_q) begin
      instret_skip_d = 1'b0;
    end
    if (we_i) begin
      unique case (addr_i)
        AddrMcycle: mcycle_d = wdata_i;
        AddrMinstret: begin
          minstret_d     = wdata_i;
          instret_skip_d = 1'b1;
        end
        AddrMcountinhibit: begin
          inhibit_cy_d = wdata_i[0];
          inhibit_ir_d = wdata_i[2];
        end
        default:    ;  // read-only views and read-zero counters
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : counter_regs
    if (!rst_ni) begin
      mcycle_q       <= '0;
      minstret_q     <= '0;
      inhibit_cy_q   <= 1'b0;
      inhibit_ir_q   <= 1'b0;
      instret_skip_q <= 1'b0;
      retire_cnt_q   <= '0;
      trap_q         <= 1'b0;
    end else begin
      mcycle_q       <= mcycle_d;
      minstret_q     <= minstret_d;
      inhibit_cy_q   <= inhibit_cy_d;
      inhibit_ir_q   <= inhibit_ir_d;
      instret_skip_q <= instret_skip_d;
      retire_cnt_q   <= retire_cnt_i;
      trap_q         <= trap_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Cfg.retire_width < 1 || Cfg.retire_width > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "elm_csr_counters: Cfg.retire_width must be 1 to MaxWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // A CSR instruction executes at the head, so no retirement is counted in the cycle of its
  // write (the instruction before it retired two or more cycles earlier).
  logic retire_pending;
  assign retire_pending = (retire_cnt_i != '0) || (retire_cnt_q != '0);
  a_no_retire_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !retire_pending)
  else $error("elm_csr_counters: retirement counted in the cycle of a counter write");
`endif

endmodule : elm_csr_counters
