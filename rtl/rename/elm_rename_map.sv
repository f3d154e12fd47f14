// elm_rename_map: speculative, architectural and checkpoint map tables of one register file.
//
// Function: maps the 32 architectural registers of one file (integer or FP) to physical registers.
//   Sources and the old mapping of each destination are read from the speculative map and
//   replaced by the destination of the youngest older slot of the group that writes the same
//   register. The speculative map takes the youngest writer of each register when the group is
//   renamed; a checkpoint taken by slot i saves the map after slot i. A mispredict loads the
//   speculative map from its checkpoint, a flush from the architectural map, which retirement
//   updates. For the integer file, x0 is mapped to physical register 0 permanently.
// Latency: lookups are combinational from registers and the group's destinations; every update
//   is visible in the next cycle.
module elm_rename_map
  import elm_pkg::*;
#(
    parameter bit          IsInt          = 1'b1,  // integer file: x0 is constant
    parameter int unsigned NumPregs       = 128,   // physical registers of this file
    parameter int unsigned NumSlots       = 4,     // rename slots per cycle
    parameter int unsigned NumSrcs        = 3,     // sources per slot
    parameter int unsigned NumRetire      = 4,     // retire slots per cycle
    parameter int unsigned NumCheckpoints = 8      // map-table checkpoints
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // async reset, active low
    // ---- Lookup (rename stage) ------------------------------------------------------------------
    input logic [NumSlots-1:0][NumSrcs-1:0] src_valid_i,  // source is in this file
    input areg_t [NumSlots-1:0][NumSrcs-1:0] src_i,  // architectural sources
    output preg_t [NumSlots-1:0][NumSrcs-1:0] src_preg_o,  // physical sources (0 if not)
    input logic [NumSlots-1:0] dst_valid_i,  // destination is in this file
    input areg_t [NumSlots-1:0] dst_i,  // architectural destination
    input preg_t [NumSlots-1:0] dst_preg_i,  // new physical destination
    output preg_t [NumSlots-1:0] stale_preg_o,  // previous mapping of dst_i
    // ---- Update ---------------------------------------------------------------------------------
    input logic fire_i,  // the group is renamed
    input logic [NumSlots-1:0][NumCheckpoints-1:0] ckpt_alloc_i,  // slot takes checkpoint
    input logic restore_i,  // mispredict: load checkpoint
    input br_tag_t restore_tag_i,  // checkpoint to load
    input logic flush_i,  // load the architectural map
    // ---- Retirement -----------------------------------------------------------------------------
    input logic [NumRetire-1:0] retire_i,  // slot retires a destination
    input areg_t [NumRetire-1:0] retire_rd_i,  // its architectural register
    input preg_t [NumRetire-1:0] retire_preg_i,  // its physical register
    // ---- Free-list rebuild ----------------------------------------------------------------------
    output logic [NumPregs-1:0] arch_used_o  // registers the next arch map
                                             // holds
);

  localparam int unsigned NumArch = 32;
  localparam int unsigned CkptIdxWidth = elm_cfg_pkg::idx_width(NumCheckpoints);
  localparam int unsigned PregIdxWidth = elm_cfg_pkg::idx_width(NumPregs);

  typedef preg_t [NumArch-1:0] map_t;

  // Tag bits above the configured checkpoints are zero.
  logic unused_tag;
  assign unused_tag = ^restore_tag_i;

  // Identity mapping of reset.
  function automatic map_t identity_map();
    map_t m;
    for (int r = 0; r < NumArch; r++) begin
      m[r] = preg_t'(r);
    end
    return m;
  endfunction

  localparam map_t MapReset = identity_map();

  map_t spec_q;
  map_t spec_d;
  map_t arch_q;
  map_t arch_d;
  map_t [NumCheckpoints-1:0] ckpt_q;

  // ---------------------------------------------------------------------------------------------
  // Lookup with dependencies inside the group
  // ---------------------------------------------------------------------------------------------
  // The map read starts from registers; only the last selection waits for dst_preg_i.
  always_comb begin : lookup
    for (int i = 0; i < NumSlots; i++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        src_preg_o[i][s] = src_valid_i[i][s] ? spec_q[src_i[i][s]] : '0;
        for (int h = 0; h < i; h++) begin
          if (src_valid_i[i][s] && dst_valid_i[h] && (dst_i[h] == src_i[i][s])) begin
            src_preg_o[i][s] = dst_preg_i[h];
          end
        end
      end
      stale_preg_o[i] = dst_valid_i[i] ? spec_q[dst_i[i]] : '0;
      for (int h = 0; h < i; h++) begin
        if (dst_valid_i[i] && dst_valid_i[h] && (dst_i[h] == dst_i[i])) begin
          stale_preg_o[i] = dst_preg_i[h];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Map after each slot: the speculative map of the next cycle and the checkpoint contents
  // ---------------------------------------------------------------------------------------------
  map_t [NumSlots-1:0] map_after;

  always_comb begin : build_map_after
    map_t m;
    m = spec_q;
    for (int i = 0; i < NumSlots; i++) begin
      if (dst_valid_i[i] && (!IsInt || (dst_i[i] != '0))) begin
        m[dst_i[i]] = dst_preg_i[i];
      end
      map_after[i] = m;
    end
  end

  always_comb begin : next_spec
    spec_d = spec_q;
    if (flush_i) begin
      spec_d = arch_d;
    end else if (restore_i) begin
      spec_d = ckpt_q[restore_tag_i[CkptIdxWidth-1:0]];
    end else if (fire_i) begin
      spec_d = map_after[NumSlots-1];
    end
  end

  // Checkpoint c is loaded with the map after the slot that takes it (at most one slot).
  for (genvar gc = 0; gc < NumCheckpoints; gc++) begin : gen_ckpt
    logic take;
    map_t snapshot;

    always_comb begin : select_snapshot
      take     = 1'b0;
      snapshot = map_after[0];
      for (int i = 0; i < NumSlots; i++) begin
        if (ckpt_alloc_i[i][gc]) begin
          take     = 1'b1;
          snapshot = map_after[i];
        end
      end
    end

    // Datapath: only read while the checkpoint is busy.
    always_ff @(posedge clk_i) begin : reg_ckpt
      if (take) begin
        ckpt_q[gc] <= snapshot;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Architectural map: retire slots in program order, the youngest writer wins
  // ---------------------------------------------------------------------------------------------
  always_comb begin : next_arch
    arch_d = arch_q;
    for (int r = 0; r < NumRetire; r++) begin
      if (retire_i[r] && (!IsInt || (retire_rd_i[r] != '0))) begin
        arch_d[retire_rd_i[r]] = retire_preg_i[r];
      end
    end
  end

  always_comb begin : decode_arch_used
    arch_used_o = '0;
    for (int r = 0; r < NumArch; r++) begin
      arch_used_o[arch_d[r][PregIdxWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_maps
    if (!rst_ni) begin
      spec_q <= MapReset;
      arch_q <= MapReset;
    end else begin
      spec_q <= spec_d;
      arch_q <= arch_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumPregs < NumArch + NumSlots || NumPregs > (1 << PregWidth)) begin : gen_chk_pregs
    $fatal(1, "elm_rename_map: NumPregs must be in [32 + NumSlots, 2^PregWidth]");
  end

  if (NumCheckpoints < 1 || NumCheckpoints > $bits(br_mask_t)) begin : gen_chk_ckpt
    $fatal(1, "elm_rename_map: NumCheckpoints must be in [1, MaxCheckpoints]");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // x0 is never written and stays mapped to register 0.
  if (IsInt) begin : gen_chk_x0
    a_x0_spec :
    assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q[0] == '0);
    for (genvar gs = 0; gs < NumSlots; gs++) begin : gen_slot
      a_no_x0_dst :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dst_valid_i[gs] |-> (dst_i[gs] != '0));
    end
    for (genvar gr = 0; gr < NumRetire; gr++) begin : gen_retire
      a_no_x0_retire :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_i[gr] |-> (retire_rd_i[gr] != '0));
    end
  end

  // A checkpoint is taken by at most one slot per cycle.
  for (genvar gc = 0; gc < NumCheckpoints; gc++) begin : gen_chk_take
    logic [NumSlots-1:0] takers;
    for (genvar gs = 0; gs < NumSlots; gs++) begin : gen_col
      assign takers[gs] = ckpt_alloc_i[gs][gc];
    end
    a_take_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(takers));
  end

  a_maps_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      spec_q
  ) && !$isunknown(
      arch_q
  ));
`endif

endmodule : elm_rename_map
