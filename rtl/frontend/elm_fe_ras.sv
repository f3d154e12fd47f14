// elm_fe_ras: return address stack, Cfg.ras_entries entries in flops, speculative.
//
// Function: F2 pushes the link of a call and pops for a return. A redirect from a branch
//   restores the pointer and the top entry from the branch's bp_meta, then applies the branch's
//   own push (call: link) or pop (return). The stack wraps (oldest entries are overwritten).
//   Entries carry a valid bit (reset) so that an unwritten entry is never used as a target.
// Latency: top_o is the current top, from registers; updates take effect in the next cycle.
module elm_fe_ras
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                          clk_i,          // core clock
    input  logic                          rst_ni,         // asynchronous reset, active low
    // ---- Speculative operation (F2) ------------------------------------------------------------
    input  logic                          push_i,         // call: push link_i
    input  logic                          pop_i,          // return: pop
    input  xlen_t                         link_i,         // return address of the call
    // ---- Repair --------------------------------------------------------------------------------
    input  logic                          repair_i,       // restore from the branch's state
    input  logic     [MaxRasPtrWidth-1:0] repair_ptr_i,   // pointer before the branch
    input  xlen_t                         repair_top_i,   // top entry before the branch
    input  cf_kind_e                      repair_kind_i,  // branch kind (call pushes, return pops)
    input  xlen_t                         repair_link_i,  // link the branch pushes
    // ---- State ---------------------------------------------------------------------------------
    output logic     [MaxRasPtrWidth-1:0] ptr_o,          // top pointer (for bp_meta)
    output xlen_t                         top_o,          // top entry (zero when never written)
    output logic                          top_valid_o     // top entry written since reset
);

  localparam int unsigned NumEntries = Cfg.ras_entries;
  localparam int unsigned PtrWidth = $clog2(NumEntries);

  typedef logic [PtrWidth-1:0] ptr_t;

  xlen_t [NumEntries-1:0] stack_q;
  logic  [NumEntries-1:0] valid_q;
  logic  [NumEntries-1:0] valid_d;
  ptr_t                   ptr_q;
  ptr_t                   ptr_d;
  logic                   wr0;  // restore the top entry
  ptr_t                   wr0_idx;
  xlen_t                  wr0_data;
  logic                   wr1;  // push
  ptr_t                   wr1_idx;
  xlen_t                  wr1_data;

  always_comb begin : next
    ptr_d    = ptr_q;
    wr0      = 1'b0;
    wr0_idx  = ptr_t'(repair_ptr_i);
    wr0_data = repair_top_i;
    wr1      = 1'b0;
    wr1_idx  = ptr_q + 1'b1;
    wr1_data = link_i;
    if (repair_i) begin
      wr0 = 1'b1;
      unique case (repair_kind_i)
        CfCall: begin
          ptr_d    = ptr_t'(repair_ptr_i) + 1'b1;
          wr1      = 1'b1;
          wr1_idx  = ptr_t'(repair_ptr_i) + 1'b1;
          wr1_data = repair_link_i;
        end
        CfReturn: ptr_d = ptr_t'(repair_ptr_i) - 1'b1;
        default:  ptr_d = ptr_t'(repair_ptr_i);
      endcase
    end else if (push_i) begin
      ptr_d = ptr_q + 1'b1;
      wr1   = 1'b1;
    end else if (pop_i) begin
      ptr_d = ptr_q - 1'b1;
    end
  end

  always_comb begin : valid_next
    valid_d = valid_q;
    if (wr0) begin
      valid_d[wr0_idx] = 1'b1;
    end
    if (wr1) begin
      valid_d[wr1_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      ptr_q   <= '0;
      valid_q <= '0;
    end else begin
      ptr_q   <= ptr_d;
      valid_q <= valid_d;
    end
  end

  // A push after a restore lands one entry above it (different index), so both writes can
  // happen in one cycle.
  always_ff @(posedge clk_i) begin : stack_reg
    for (int i = 0; i < NumEntries; i++) begin
      if (wr1 && wr1_idx == ptr_t'(i)) begin
        stack_q[i] <= wr1_data;
      end else if (wr0 && wr0_idx == ptr_t'(i)) begin
        stack_q[i] <= wr0_data;
      end
    end
  end

  assign ptr_o       = MaxRasPtrWidth'(ptr_q);
  assign top_valid_o = valid_q[ptr_q];
  assign top_o       = valid_q[ptr_q] ? stack_q[ptr_q] : '0;

  logic unused_ptr;
  assign unused_ptr = ^repair_ptr_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumEntries
      ) || PtrWidth > MaxRasPtrWidth || NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "Cfg.ras_entries must be a power of two between 2 and 2**MaxRasPtrWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && pop_i))
  else $error("elm_fe_ras: push and pop in one cycle");
`endif

endmodule
