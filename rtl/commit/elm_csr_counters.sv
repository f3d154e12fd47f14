// elm_csr_counters: architectural counters and their CSRs.
//
// Function: mcycle, minstret and mcountinhibit, their unprivileged views cycle, time and
//   instret, and the hardware performance counters: mhpmcounter3..10 / hpmcounter3..10 count
//   the event their mhpmevent3..10 selects (elm_commit_pkg::hpm_event_e); counters and events
//   11..31 read zero and ignore writes. hit_o and rdata_o answer a read of addr_i; privilege
//   and counter-enable checks are made by elm_csr. The event pulses are registered once before
//   the event select and the 64-bit increment, so an event counts one cycle after its pulse.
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
    input  logic                                     clk_i,         // core clock
    input  logic                                     rst_ni,        // reset, active low, async
    // ---- CSR access ----
    input  logic  [                            11:0] addr_i,        // CSR address
    output logic                                     hit_o,         // addr_i is a counter CSR
    output xlen_t                                    rdata_o,       // its value
    input  logic                                     we_i,          // legal write of addr_i
    input  xlen_t                                    wdata_i,       // value written
    // ---- Events ----
    input  logic  [  $clog2(Cfg.retire_width+1)-1:0] retire_cnt_i,  // instructions retired
    input  logic                                     trap_i,        // a trap is taken
    input  logic  [elm_commit_pkg::NumHpmEvents-1:0] hpm_event_i,   // event pulses
    input  xlen_t                                    time_i         // platform time
);

  import elm_commit_pkg::NumHpmCounters;
  import elm_commit_pkg::NumHpmEvents;
  import elm_commit_pkg::HpmEventWidth;

  localparam int unsigned CntWidth = $clog2(Cfg.retire_width + 1);
  localparam logic [11:0] AddrMcountinhibit = 12'h320;
  localparam logic [11:0] AddrMcycle = 12'hB00;
  localparam logic [11:0] AddrMinstret = 12'hB02;
  localparam logic [11:0] AddrCycle = 12'hC00;
  localparam logic [11:0] AddrTime = 12'hC01;
  localparam logic [11:0] AddrInstret = 12'hC02;
  localparam int unsigned FirstHpm = 3;  // mhpmcounter3 is the first performance counter
  localparam int unsigned LastHpm = FirstHpm + NumHpmCounters - 1;

  typedef logic [HpmEventWidth-1:0] hpm_sel_t;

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
  xlen_t [NumHpmCounters-1:0] hpm_cnt_q;
  xlen_t [NumHpmCounters-1:0] hpm_cnt_d;
  hpm_sel_t [NumHpmCounters-1:0] hpm_sel_q;  // mhpmevent: event number, 0 = none
  hpm_sel_t [NumHpmCounters-1:0] hpm_sel_d;
  logic [NumHpmCounters-1:0] inhibit_hpm_q;  // mcountinhibit bits 3..10
  logic [NumHpmCounters-1:0] inhibit_hpm_d;
  logic [NumHpmEvents-1:0] hpm_event_q;  // event pulses of the previous cycle

  // Counter 3..31 of a group: mhpmcounter (0xB03-), hpmcounter (0xC03-), mhpmevent (0x323-).
  logic is_hpm;

  // Implemented performance counter or event: number 3..10 of its group.
  logic is_cnt_grp;  // mhpmcounter or hpmcounter
  logic is_evt_grp;  // mhpmevent
  logic hpm_impl;
  logic [4:0] hpm_num;
  logic [2:0] hpm_idx;  // counter index (hpm_num - 3)

  assign is_cnt_grp = (addr_i[11:5] == 7'b1011_000) || (addr_i[11:5] == 7'b1100_000);
  assign is_evt_grp = (addr_i[11:5] == 7'b0011_001);
  assign hpm_num    = addr_i[4:0];
  assign is_hpm     = (is_cnt_grp || is_evt_grp) && (hpm_num >= 5'(FirstHpm));
  assign hpm_impl   = is_hpm && (hpm_num <= 5'(LastHpm));
  assign hpm_idx    = 3'(hpm_num - 5'(FirstHpm));

  xlen_t inhibit_val;
  always_comb begin : inhibit_view
    inhibit_val = '0;
    inhibit_val[0] = inhibit_cy_q;
    inhibit_val[2] = inhibit_ir_q;
    inhibit_val[LastHpm:FirstHpm] = inhibit_hpm_q;
  end

  always_comb begin : read_mux
    hit_o   = 1'b1;
    rdata_o = '0;
    unique case (addr_i)
      AddrMcountinhibit: rdata_o = inhibit_val;
      AddrMcycle, AddrCycle: rdata_o = mcycle_q;
      AddrMinstret, AddrInstret: rdata_o = minstret_q;
      AddrTime: rdata_o = time_i;
      default: begin
        // Counters and events 3..10; 11..31 read zero.
        hit_o = is_hpm;
        if (hpm_impl && is_cnt_grp) begin
          rdata_o = hpm_cnt_q[hpm_idx];
        end else if (hpm_impl) begin
          rdata_o = xlen_t'(hpm_sel_q[hpm_idx]);
        end
      end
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
        default:    ;  // read-only views, performance counters below
      endcase
    end
  end

  // Performance counters: the event the counter's mhpmevent selects, registered pulses; a write
  // of mhpmcounter (0xB03-0xB0A) replaces that cycle's count. mhpmevent is WARL: a number
  // above NumHpmEvents is stored as 0 (no event).
  logic hpm_cnt_we;
  logic hpm_sel_we;
  logic [2**HpmEventWidth-1:0] hpm_ev_num;  // pulse by event number (0 and unused numbers: 0)

  assign hpm_ev_num = (2 ** HpmEventWidth)'({hpm_event_q, 1'b0});

  assign hpm_cnt_we = we_i && hpm_impl && (addr_i[11:5] == 7'b1011_000);
  assign hpm_sel_we = we_i && hpm_impl && is_evt_grp;

  always_comb begin : hpm_next
    inhibit_hpm_d = inhibit_hpm_q;
    if (we_i && (addr_i == AddrMcountinhibit)) begin
      inhibit_hpm_d = wdata_i[LastHpm:FirstHpm];
    end
    for (int unsigned k = 0; k < NumHpmCounters; k++) begin
      hpm_cnt_d[k] = hpm_cnt_q[k] + xlen_t'(hpm_ev_num[hpm_sel_q[k]] && !inhibit_hpm_q[k]);
      hpm_sel_d[k] = hpm_sel_q[k];
      if (hpm_cnt_we && (hpm_idx == 3'(k))) begin
        hpm_cnt_d[k] = wdata_i;
      end
      if (hpm_sel_we && (hpm_idx == 3'(k))) begin
        hpm_sel_d[k] = (wdata_i <= xlen_t'(NumHpmEvents)) ? hpm_sel_t'(wdata_i) : '0;
      end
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
      hpm_cnt_q      <= '0;
      hpm_sel_q      <= '0;
      inhibit_hpm_q  <= '0;
      hpm_event_q    <= '0;
    end else begin
      mcycle_q       <= mcycle_d;
      minstret_q     <= minstret_d;
      inhibit_cy_q   <= inhibit_cy_d;
      inhibit_ir_q   <= inhibit_ir_d;
      instret_skip_q <= instret_skip_d;
      retire_cnt_q   <= retire_cnt_i;
      trap_q         <= trap_i;
      hpm_cnt_q      <= hpm_cnt_d;
      hpm_sel_q      <= hpm_sel_d;
      inhibit_hpm_q  <= inhibit_hpm_d;
      hpm_event_q    <= hpm_event_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Cfg.retire_width < 1 || Cfg.retire_width > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "elm_csr_counters: Cfg.retire_width must be 1 to MaxWidth");
  end
  if (NumHpmCounters < 1 || LastHpm > 31 || NumHpmCounters > 8) begin : gen_chk_hpm
    $fatal(1, "elm_csr_counters: NumHpmCounters must be 1 to 8 (index field of 3 bits)");
  end
  if (NumHpmEvents >= 2 ** HpmEventWidth) begin : gen_chk_events
    $fatal(1, "elm_csr_counters: NumHpmEvents does not fit the mhpmevent field");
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
  for (genvar k = 0; k < NumHpmCounters; k++) begin : gen_chk_sel
    a_sel_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(hpm_sel_q[k]) <= NumHpmEvents)
    else $error("elm_csr_counters: mhpmevent holds an event number that does not exist");
  end
  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(hpm_event_i))
  else $error("elm_csr_counters: performance event pulses unknown");
`endif

endmodule : elm_csr_counters
