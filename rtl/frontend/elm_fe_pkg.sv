// elm_fe_pkg: records passed between the front-end stages.
//
// A fetch block is one I-cache response together with the BTB and gshare reads made for it in
// F0/F1. It is held in the block buffer, the resume buffer and F2. Widths are fixed by the
// 16-byte fetch block and the largest gshare (elm_pkg MaxGhistWidth).
package elm_fe_pkg;

  import elm_pkg::*;

  localparam int unsigned ParcelIdxWidth = $clog2(FetchParcels);  // parcel in a block
  localparam int unsigned GsRowBits = 2 * FetchParcels;  // counters of one block
  localparam int unsigned BtbTargetWidth = VAddrWidth;  // stored target, sign-extended on read
  localparam int unsigned BtbBanks = 2;  // BTB ways (banks) read per fetch block

  typedef logic [ParcelIdxWidth-1:0] parcel_idx_t;
  typedef logic [MaxGhistWidth-1:0] ghist_t;

  // One fetch block and its predictor reads.
  typedef struct packed {
    logic                         hit;          // data valid (else: retry this address)
    xlen_t                        vaddr;        // fetch address; [3:1] is the first parcel
    logic [8*FetchBlockBytes-1:0] data;         // 16 bytes
    logic [FetchParcels-1:0]      pd_is32;      // predecode: 32-bit instruction starts here
    cf_kind_e [FetchParcels-1:0]  pd_cf;        // predecode: branch kind
    logic                         fault;        // fetch fault for the block
    exc_cause_e                   fault_cause;
    logic [BtbBanks-1:0]          btb_hit;      // BTB entries for this block, one per bank
    parcel_idx_t [BtbBanks-1:0]   btb_off;      // parcel of the branch an entry describes
    cf_kind_e [BtbBanks-1:0]      btb_kind;     // its kind
    xlen_t [BtbBanks-1:0]         btb_target;   // its target
    logic [GsRowBits-1:0]         gs_row;       // gshare counters read for the block
    ghist_t                       ghist;        // history the row was read with
  } fe_block_t;

  // Low parcel of a 32-bit instruction that starts in the last parcel of a block.
  typedef struct packed {
    logic        valid;
    logic [15:0] parcel;      // bits [15:0] of the instruction
    xlen_t       pc;          // its address
    logic        btb_match;   // the BTB entry of its block names it
    cf_kind_e    btb_kind;
    xlen_t       btb_target;
    logic [1:0]  counter;     // its gshare counter
    ghist_t      ghist;       // history of its block's row
  } fe_pend_t;

  // Sign-extend a stored BTB target.
  function automatic xlen_t btb_sext(logic [BtbTargetWidth-1:0] t);
    return {{(XLen - BtbTargetWidth) {t[BtbTargetWidth-1]}}, t};
  endfunction

endpackage : elm_fe_pkg
