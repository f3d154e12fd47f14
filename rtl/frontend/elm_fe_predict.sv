// elm_fe_predict: F1 prediction of one fetch window from the BTB ways and the gshare row.
//
// Function: a way is a candidate when it hits, its branch lies at or after the window's first
//   parcel, and it is predicted taken: a conditional when its counter's upper bit is set, a
//   return (or pop-then-push) when the return stack offers a usable top, any other kind
//   always. The candidate with the lowest parcel wins and gives the target (the BTB's, or the
//   return-stack top for a return). A 32-bit branch in the window's last parcel is not taken
//   here (its upper half is in the next window): it is reported as span for F2. The winner's
//   return-stack operation is returned for F1 to apply, with the call's link address.
// Latency: combinational (F1). The target feeds the F0 address mux in the same cycle.
module elm_fe_predict
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned WinParcels = 16,  // parcels per window
    parameter int unsigned GhistBits  = 12   // history bits used by the gshare index
) (
    // ---- Window ---------------------------------------------------------------------------------
    input  xlen_t                    base_i,           // window address (aligned)
    input  xlen_t                    base_next_i,      // address of the next window
    input  wparcel_t                 start_i,          // first parcel fetched
    input  ghist_t                   ghist_i,          // history the gshare row was read with
    // ---- Predictor reads ------------------------------------------------------------------------
    input  logic     [  BtbWays-1:0] hit_i,            // BTB way hit
    input  wparcel_t [  BtbWays-1:0] off_i,            // its branch parcel
    input  cf_kind_e [  BtbWays-1:0] kind_i,           // its kind
    input  logic     [  BtbWays-1:0] rvc_i,            // 16-bit branch
    input  xlen_t    [  BtbWays-1:0] target_i,         // its target
    input  logic     [GsRowBits-1:0] row_i,            // gshare counters of the window
    input  xlen_t                    ras_top_i,        // return-stack top entry
    input  logic                     ras_top_valid_i,  // ... usable (stack not empty)
    // ---- Prediction -----------------------------------------------------------------------------
    output fe_pred_t                 pred_o,           // taken, parcel, kind, target, span
    output logic                     ras_push_o,       // the predicted branch pushes ras_link_o
    output logic                     ras_pop_o,        // the predicted branch pops
    output xlen_t                    ras_link_o        // address after the predicted call
);

  localparam int unsigned ColWidth = $clog2(WinParcels);
  localparam wparcel_t LastParcel = wparcel_t'(WinParcels - 1);

  logic [BtbWays-1:0] taken;  // way predicted taken at or after the first parcel
  logic [BtbWays-1:0] span;  // ... and it is a 32-bit branch in the last parcel
  logic [BtbWays-1:0] cand;  // taken and not crossing: may redirect in F1
  logic [BtbWays-1:0] win;  // the first candidate by parcel
  logic [BtbWays-1:0] span_win;  // the crossing one
  logic [BtbWays-1:0] cand2;  // candidate after the winner, not a call or return
  logic [BtbWays-1:0] win2;  // the first of those

  function automatic logic is_ret(cf_kind_e k);
    return (k == CfReturn) || (k == CfCallRet);
  endfunction

  for (genvar w = 0; w < BtbWays; w++) begin : gen_way
    logic [ColWidth-1:0] col;
    logic                dir;

    assign col = ColWidth'(off_i[w]) ^ ColWidth'(ghist_i);
    always_comb begin : direction
      unique case (kind_i[w])
        CfCond:              dir = row_i[2*col+1];
        CfReturn, CfCallRet: dir = ras_top_valid_i;
        CfNone:              dir = 1'b0;
        default:             dir = 1'b1;
      endcase
    end
    /* verilator lint_off CMPCONST */  // constant for the widest window
    assign taken[w] = hit_i[w] && dir && (off_i[w] >= start_i) && (off_i[w] <= LastParcel);
    /* verilator lint_on CMPCONST */
    assign span[w]  = taken[w] && (off_i[w] == LastParcel) && !rvc_i[w];
    assign cand[w]  = taken[w] && !span[w];
  end

  // First candidate by parcel (offsets are distinct per set; the lower way wins a tie).
  for (genvar w = 0; w < BtbWays; w++) begin : gen_first
    always_comb begin : first
      win[w]      = cand[w];
      span_win[w] = span[w];
      for (int v = 0; v < BtbWays; v++) begin
        if (v != w && cand[v] && (off_i[v] < off_i[w] || (off_i[v] == off_i[w] && v < w))) begin
          win[w] = 1'b0;
        end
        if (v < w && span[v]) begin
          span_win[w] = 1'b0;
        end
      end
    end
  end

  // Second candidate: after the winner by parcel, predicted without the return stack. It is
  // kept for a resumed window (the winner resolved not taken), off the F0 path.
  for (genvar w = 0; w < BtbWays; w++) begin : gen_second
    always_comb begin : second
      cand2[w] = cand[w] && !win[w] &&
                 !(kind_i[w] == CfCall || kind_i[w] == CfReturn || kind_i[w] == CfCallRet);
      for (int v = 0; v < BtbWays; v++) begin
        if (win[v] && off_i[w] <= off_i[v]) begin
          cand2[w] = 1'b0;
        end
      end
    end
  end

  for (genvar w = 0; w < BtbWays; w++) begin : gen_first2
    always_comb begin : first2
      win2[w] = cand2[w];
      for (int v = 0; v < BtbWays; v++) begin
        if (v != w && cand2[v] && (off_i[v] < off_i[w] || (off_i[v] == off_i[w] && v < w))) begin
          win2[w] = 1'b0;
        end
      end
    end
  end

  // One-hot AND-OR selects.
  always_comb begin : select
    pred_o = '0;
    for (int w = 0; w < BtbWays; w++) begin
      if (win[w]) begin
        pred_o.taken  = 1'b1;
        pred_o.off    = off_i[w];
        pred_o.kind   = kind_i[w];
        pred_o.rvc    = rvc_i[w];
        pred_o.target = is_ret(kind_i[w]) ? ras_top_i : target_i[w];
      end
      if (span_win[w]) begin
        pred_o.span        = 1'b1;
        pred_o.span_target = is_ret(kind_i[w]) ? ras_top_i : target_i[w];
        pred_o.span_kind   = kind_i[w];
      end
      if (win2[w]) begin
        pred_o.next        = 1'b1;
        pred_o.next_off    = off_i[w];
        pred_o.next_kind   = kind_i[w];
        pred_o.next_rvc    = rvc_i[w];
        pred_o.next_target = target_i[w];
      end
    end
  end

  // Return-stack operation of the predicted branch (a crossing one is applied by F2/F3).
  logic [5:0] link_off;  // byte offset of the link in the window, may reach the next window

  assign link_off = {1'b0, pred_o.off, 1'b0} + (pred_o.rvc ? 6'd2 : 6'd4);
  assign ras_push_o = pred_o.taken && (pred_o.kind == CfCall || pred_o.kind == CfCallRet);
  assign ras_pop_o = pred_o.taken && is_ret(pred_o.kind);
  assign ras_link_o = (link_off >= 6'(2 * WinParcels)) ?
      base_next_i + xlen_t'(6'(link_off - 6'(2 * WinParcels))) : base_i + xlen_t'(link_off);

  logic unused_ghist;
  assign unused_ghist = ^ghist_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (WinParcels > MaxWinParcels || GhistBits < ColWidth) begin : gen_chk
    $fatal(1, "elm_fe_predict: window wider than MaxWinParcels or history too short");
  end


endmodule
