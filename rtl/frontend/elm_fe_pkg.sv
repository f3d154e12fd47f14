// elm_fe_pkg: records passed between the front-end stages.
//
// A fetch window is one I-cache response (Cfg.fetch_bytes, aligned) together with the F1
// prediction made for it from the BTB and gshare reads. It is held in the block buffer, the
// resume buffer and F2. Widths are those of the widest window (elm_pkg MaxWinParcels); a
// 16-byte window uses the lower half.
package elm_fe_pkg;

  import elm_pkg::*;

  localparam int unsigned WinParcelIdxWidth = $clog2(MaxWinParcels);  // parcel in a window
  localparam int unsigned GsRowBits = 2 * MaxWinParcels;  // counters of one window
  localparam int unsigned BtbTargetWidth = VAddrWidth;  // stored target, sign-extended on read
  localparam int unsigned BtbWays = 4;  // BTB ways read per window
  localparam int unsigned WinGrans = MaxWinParcels / 2;  // 4-byte PMP granules of a window

  typedef logic [WinParcelIdxWidth-1:0] wparcel_t;
  typedef logic [MaxGhistWidth-1:0] ghist_t;

  // Return-stack state recorded with a window (before its F1 operation).
  typedef struct packed {
    logic [MaxRasIdxWidth-1:0] tos;        // entry at the top
    logic                      tos_valid;  // the stack is not empty
    logic [MaxRasIdxWidth-1:0] alloc;      // entry the next push writes
  } ras_state_t;

  // F1 prediction of a window.
  typedef struct packed {
    logic     late;         // fetch did not follow the prediction yet (a resumed window): F2
                            // redirects through F3 when it accepts it
    logic     taken;        // F1 redirected fetch to target
    wparcel_t off;          // parcel of the predicted branch
    cf_kind_e kind;         // its kind (from the BTB)
    logic     rvc;          // it is a 16-bit instruction
    xlen_t    target;       // predicted target
    logic     span;         // a taken 32-bit branch starts in the window's last parcel
    cf_kind_e span_kind;    // its kind
    xlen_t    span_target;  // its target (not redirected in F1)
    logic     next;         // a second taken branch after the predicted one (not a call or
                            // return): the prediction of a resumed window
    wparcel_t next_off;
    cf_kind_e next_kind;
    logic     next_rvc;
    xlen_t    next_target;
  } fe_pred_t;

  // One fetch window and its prediction.
  typedef struct packed {
    logic                         hit;          // data valid (else: retry this address)
    xlen_t                        vaddr;        // fetch address: its parcel is the first one
    logic [16*MaxWinParcels-1:0]  data;         // the window's bytes
    logic [MaxWinParcels-1:0]     pd_is32;      // predecode: 32-bit instruction starts here
    cf_kind_e [MaxWinParcels-1:0] pd_cf;        // predecode: branch kind
    logic                         fault;        // fetch fault of the first parcel needed
    exc_cause_e                   fault_cause;
    logic [WinGrans-1:0]          pmp_fault;    // per 4-byte granule: fetch PMP fails
    fe_pred_t                     pred;         // F1 prediction
    ghist_t                       ghist;        // history the gshare row was read with
    ras_state_t                   ras;          // return stack before the window's F1
  } fe_block_t;

  // Low parcel of a 32-bit instruction that starts in the last parcel of a window.
  typedef struct packed {
    logic        valid;
    logic [15:0] parcel;  // bits [15:0] of the instruction
    xlen_t       pc;      // its address
    logic        taken;   // F1 found it in the BTB, predicted taken
    cf_kind_e    kind;    // the BTB entry's kind
    xlen_t       target;  // its predicted target
    ghist_t      ghist;   // history of its window's gshare read
  } fe_pend_t;

  // Registered redirect from F2 (taken effect in the next cycle, F3).
  typedef struct packed {
    logic       valid;
    xlen_t      target;     // next fetch address
    ras_state_t ras;        // return stack to restore
    logic       push;       // then push link (a call across a window end)
    logic       pop;        // then pop (a return across a window end)
    xlen_t      link;       // the call's return address
    logic       keep_pend;  // the pending low parcel stays (continuation of the window)
  } fe_f3_t;

  // Sign-extend a stored BTB target.
  function automatic xlen_t btb_sext(logic [BtbTargetWidth-1:0] t);
    return {{(XLen - BtbTargetWidth) {t[BtbTargetWidth-1]}}, t};
  endfunction

endpackage : elm_fe_pkg
