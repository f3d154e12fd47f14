// elm_decode: decode stage (D) of Elmwood-CPU.
//
// Function: decodes one fetch packet per cycle, one elm_decoder per slot (RVC expansion, RV64GC
//   decode, illegal-instruction detection), into the registered micro-op group for rename.
// Latency: one cycle; the output register is the decode-to-rename pipeline register.
// Handshakes: fetch_valid_i/fetch_ready_o move one packet; the register loads when it is empty or
//   rename takes its group in the same cycle (fetch_ready_o = !valid || dec_ready_i).
//   dec_valid_o/dec_ready_i: rename takes the whole group or none of it; the group is held stable
//   while not taken. flush_i clears the register and drops the packet offered in that cycle.
module elm_decode
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic                               clk_i,          // core clock
    input  logic                               rst_ni,         // asynchronous reset, active low
    // ---- Fetch packet from the front end --------------------------------------------------------
    input  logic                               fetch_valid_i,  // a packet is offered
    output logic                               fetch_ready_o,  // the packet is taken this cycle
    input  fetch_slot_t [ Cfg.fetch_width-1:0] fetch_slots_i,  // slots in program order
    // ---- Micro-ops to rename --------------------------------------------------------------------
    output logic        [Cfg.decode_width-1:0] dec_valid_o,    // slot holds a micro-op
    output uop_t        [Cfg.decode_width-1:0] dec_uops_o,     // decoded micro-ops, program order
    input  logic                               dec_ready_i,    // rename takes the whole group
    // ---- Control --------------------------------------------------------------------------------
    input  logic                               flush_i,        // drop everything in decode
    input  logic                               fp_enabled_i    // mstatus.FS != Off
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned DecodeWidth = Cfg.decode_width;

  // ---------------------------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------------------------
  logic [DecodeWidth-1:0] slot_valid;  // offered slot holds an instruction
  uop_t [DecodeWidth-1:0] uop_dec;  // decoded micro-ops

  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_slot
    if (gs < FetchWidth) begin : gen_decoder
      assign slot_valid[gs] = fetch_valid_i && fetch_slots_i[gs].valid;

      elm_decoder u_decoder (
          .slot_i      (fetch_slots_i[gs]),
          .fp_enabled_i(fp_enabled_i),
          .uop_o       (uop_dec[gs])
      );
    end else begin : gen_unused
      assign slot_valid[gs] = 1'b0;
      assign uop_dec[gs]    = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------------------------
  logic [DecodeWidth-1:0] valid_d;
  logic [DecodeWidth-1:0] valid_q;
  uop_t [DecodeWidth-1:0] uop_q;
  logic                   load;  // a new packet enters the register

  // The register is free when empty or when rename takes the group in this cycle.
  assign fetch_ready_o = !(|valid_q) || dec_ready_i;
  assign load = fetch_ready_o && !flush_i;

  always_comb begin : next_valid
    valid_d = valid_q;
    if (flush_i) begin
      valid_d = '0;
    end else if (load) begin
      valid_d = slot_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_valid
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Datapath register: loaded with each packet, no reset.
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_uop_reg
    always_ff @(posedge clk_i) begin : reg_uop
      if (load && slot_valid[gs]) begin
        uop_q[gs] <= uop_dec[gs];
      end
    end
  end

  assign dec_valid_o = valid_q;
  assign dec_uops_o  = uop_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (FetchWidth > DecodeWidth) begin : gen_chk_width
    $fatal(1, "elm_decode: Cfg.fetch_width must not exceed Cfg.decode_width");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Valid slots are contiguous from slot 0.
  function automatic logic contiguous(logic [DecodeWidth-1:0] v);
    logic [DecodeWidth:0] ext;
    ext = {1'b0, v};
    return ((ext + 1'b1) & ext) == '0;
  endfunction

  a_out_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contiguous(valid_q));

  // A group not taken stays unchanged.
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|valid_q && !dec_ready_i && !flush_i) |=> (valid_q == $past(
      valid_q
  )) && (uop_q == $past(
      uop_q
  )));

  // The output is known after reset.
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_q));

  // Every micro-op either goes to a queue or carries a system operation or an exception.
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_chk_slot
    a_routed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[gs] |-> (uop_q[gs].iq != IqNone) || (uop_q[gs].sys_op != SysNone) ||
                      uop_q[gs].exc_valid);
  end
`endif

endmodule : elm_decode
