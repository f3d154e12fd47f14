// elm_mem_pkg: structs between the load-store unit (elm_lsu) and the L1 data cache
// (elm_dcache), and the cache geometry shared by both.
//
// The protocols are specified in doc/units/lsu.rst and doc/units/dcache.rst: one lookup request
// per address pipe in AG (dc_req_t), its response in DC2 (dc_rsp_t), a DC2 kill per pipe, a
// level status of the MSHRs (dc_status_t) and the device port (dc_dev_req_t valid/ready,
// dc_dev_rsp_t one-cycle response).
package elm_mem_pkg;

  import elm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Geometry (64-byte lines, 64-bit words, 16-byte bus beats)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LineBytes = 64;  // cache line
  localparam int unsigned WordBytes = 8;  // SECDED word
  localparam int unsigned LineWords = LineBytes / WordBytes;  // words (banks) per line
  localparam int unsigned BeatBytes = 16;  // AXI beat
  localparam int unsigned LineBeats = LineBytes / BeatBytes;  // refill beats per line
  localparam int unsigned WordsPerBeat = BeatBytes / WordBytes;  // words per refill beat
  localparam int unsigned SetIdxLsb = 6;  // PA[11:6] is the set index
  localparam int unsigned BankLsb = 3;  // PA[5:3] is the bank
  localparam int unsigned TagLsb = PageOffsetWidth;  // PA[55:12] is the tag
  localparam int unsigned TagWidth = PAddrWidth - TagLsb;  // 44 tag bits
  localparam int unsigned CodeWidth = 72;  // SECDED code word
  localparam int unsigned MaxMshrs = 8;  // largest Cfg.mshr_entries
  localparam int unsigned MaxWbbEntries = 4;  // largest Cfg.wbb_entries
  localparam int unsigned MshrIdxWidth = elm_cfg_pkg::idx_width(MaxMshrs);

  typedef logic [PAddrWidth-1:0] paddr_t;  // physical address
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;  // MSHR number
  typedef logic [$clog2(LineBeats)-1:0] chunk_t;  // 16-byte chunk of a line
  typedef logic [WordBytes-1:0] be_t;  // byte enables of a doubleword
  typedef logic [8*WordBytes-1:0] word_t;  // doubleword

  // ---------------------------------------------------------------------------------------------
  // Lookup port (one per address pipe)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DcOpLoad  = 2'd0,  // read one doubleword
    DcOpStore = 2'd1,  // store drain or AMO write: read, merge be/wdata, write in DC3
    DcOpLr    = 2'd2,  // load-reserved: read, and on a hit reserve the line
    DcOpSc    = 2'd3   // store-conditional: write only on a hit of the reserved line
  } dc_op_e;

  // Request, AG cycle (combinational from the LSU).
  typedef struct packed {
    logic   valid;  // a lookup this cycle
    dc_op_e op;     // load or store drain
    paddr_t pa;     // physical address (PA[2:0] ignored)
    be_t    be;     // store drain: bytes written
    word_t  wdata;  // store drain: data aligned in the doubleword
  } dc_req_t;

  typedef enum logic [1:0] {
    DcHit      = 2'd0,  // data valid (load) or write done in DC3 (store drain)
    DcMiss     = 2'd1,  // wait for MSHR mshr_idx (free, or the chunk written)
    DcNoMshr   = 2'd2,  // no MSHR or write-back buffer entry: wait for mshr_avail
    DcConflict = 2'd3   // port conflict: retry at once
  } dc_status_e;

  // Response, DC2 cycle (for the request of two cycles earlier).
  typedef struct packed {
    logic       valid;     // answer to a valid request
    dc_status_e status;    // outcome
    word_t      data;      // corrected doubleword (loads, DcHit)
    logic       ecc_err;   // uncorrectable (double-bit) error in the word (DcHit)
    logic       poisoned;  // the line was refilled with a bus error (DcHit)
    logic       sc_fail;   // store-conditional: no reservation, nothing written (DcHit)
    mshr_idx_t  mshr_idx;  // MSHR to wait for (DcMiss)
  } dc_rsp_t;

  // Level status of the miss handling, every cycle.
  typedef struct packed {
    logic [MaxMshrs-1:0]                busy;        // MSHR holds a line
    logic [MaxMshrs-1:0][LineBeats-1:0] chunk_done;  // chunks already written to the array
    logic                               mshr_avail;  // an MSHR and a WBB entry are free
  } dc_status_t;

  // Line removed by another agent, every cycle: the D-cache drives it in the cycle a snoop
  // invalidates a line (invalidate, clean-and-invalidate) or drops a line being refilled. The LSU
  // searches its LQ for loads of that line that already returned data while an older load of
  // the same line has not (load-load ordering, doc/units/lsu.rst), and the D-cache clears an
  // LR reservation on it.
  typedef struct packed {
    logic   valid;  // a line was invalidated this cycle
    paddr_t line;   // its physical address (the low six bits are zero)
  } dc_snoop_inv_t;

  // ---------------------------------------------------------------------------------------------
  // Load queue entry states (doc/units/lsu.rst, "Load replay states")
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LqIssue     = 3'd0,  // waits for its first pass from the issue unit
    LqWaitMshr  = 3'd1,  // waits for an MSHR (free, or the load's chunk written)
    LqWaitAvail = 3'd2,  // waits for a free MSHR and write-back buffer entry
    LqReady     = 3'd3,  // replays on the next free slot
    LqInPipe    = 3'd4,  // a pass is in the pipe
    LqWaitHead  = 3'd5,  // device or line-crossing load: waits for the ROB head
    LqDevWait   = 3'd6,  // device load: request sent; crossing load: in the head sequencer
    LqDone      = 3'd7   // data delivered or exception completed
  } lq_state_e;

  // ---------------------------------------------------------------------------------------------
  // Device port (one access at a time)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;  // request (held until ready)
    logic      we;     // store
    paddr_t    addr;   // byte address
    mem_size_e size;   // access size
    be_t       be;     // store: byte enables within the doubleword
    word_t     wdata;  // store: data aligned in the doubleword
  } dc_dev_req_t;

  typedef struct packed {
    logic  valid;  // one-cycle response
    logic  we;     // response to a store
    word_t rdata;  // load: the doubleword holding the address
    logic  err;    // SLVERR or DECERR
  } dc_dev_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Head sequencer of the LSU (elm_lsu_hu): operations and the DC2 outcome of a pass
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    HkAmo     = 3'd0,  // AMO: read, compute, write
    HkLr      = 3'd1,  // LR: read and reserve
    HkSc      = 3'd2,  // SC: conditional write
    HkLdSplit = 3'd3,  // load crossing a doubleword: read both, merge
    HkStSplit = 3'd4,  // store crossing a doubleword: write both
    HkDevSt   = 3'd5   // device store: one access on the device port, B response waited for
  } hd_kind_e;

  typedef enum logic [2:0] {
    HeNone  = 3'd0,  // no pass in DC2
    HeDone  = 3'd1,  // completed
    HeNext  = 3'd2,  // next part (second doubleword, AMO write)
    HeCalc  = 3'd3,  // AMO old value read
    HeRetry = 3'd4,  // port conflict: send again
    HeMshr  = 3'd5,  // miss: wait for the MSHR
    HeAvail = 3'd6,  // no MSHR: wait for one
    HeCpl   = 3'd7   // ordering marks sent: the completion follows in its own pass
  } hd_ev_e;

  // Store data is kept rotated to its byte offset, so the bytes of both doublewords of a
  // crossing store sit at their own byte positions of one word.
  function automatic word_t rotl_bytes(xlen_t v, logic [2:0] off);
    return word_t'({v, v} >> (8 * (4'd8 - {1'b0, off})));
  endfunction

  function automatic xlen_t rotr_bytes(word_t v, logic [2:0] off);
    return xlen_t'({v, v} >> (8 * off));
  endfunction

  // Value cut to the access size (zero-extended).
  function automatic xlen_t cut_size(xlen_t v, mem_size_e size);
    unique case (size)
      SizeByte: return {56'b0, v[7:0]};
      SizeHalf: return {48'b0, v[15:0]};
      SizeWord: return {32'b0, v[31:0]};
      default:  return v;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queue positions of the LQ and SQ: {phase, index}; the phase flips when the index wraps
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QIdxWidth = (LqIdxWidth > SqIdxWidth) ? LqIdxWidth : SqIdxWidth;

  typedef logic [QIdxWidth:0] qpos_t;  // bit QIdxWidth is the phase

  // a is older than b, for a from b - entries up to b + entries - 1. The far end matters: in a
  // full queue the head entry is exactly `entries` positions before the tail (equal indices,
  // phases differ), and it is older than a micro-op that recorded the tail as its position.
  function automatic logic pos_older(qpos_t a, qpos_t b);
    if (a[QIdxWidth] == b[QIdxWidth]) return a[QIdxWidth-1:0] < b[QIdxWidth-1:0];
    return a[QIdxWidth-1:0] >= b[QIdxWidth-1:0];
  endfunction

  // Position n entries after p in a queue of the given size (n < entries).
  function automatic qpos_t pos_add(qpos_t p, logic [QIdxWidth:0] n, logic [QIdxWidth:0] entries);
    logic [QIdxWidth:0] sum;
    sum = {1'b0, p[QIdxWidth-1:0]} + n;
    if (sum >= entries) begin
      return {~p[QIdxWidth], QIdxWidth'(sum - entries)};
    end
    return {p[QIdxWidth], sum[QIdxWidth-1:0]};
  endfunction

  // Entries from head up to (not including) tail.
  function automatic logic [QIdxWidth:0] pos_count(qpos_t head, qpos_t tail,
                                                   logic [QIdxWidth:0] entries);
    if (head[QIdxWidth] == tail[QIdxWidth]) begin
      return {1'b0, tail[QIdxWidth-1:0]} - {1'b0, head[QIdxWidth-1:0]};
    end
    return entries - {1'b0, head[QIdxWidth-1:0]} + {1'b0, tail[QIdxWidth-1:0]};
  endfunction

  // Position of an index handed out by rename from the tail in the same cycle.
  function automatic qpos_t pos_of_idx(logic [QIdxWidth-1:0] idx, qpos_t tail);
    return {(idx < tail[QIdxWidth-1:0]) ? ~tail[QIdxWidth] : tail[QIdxWidth], idx};
  endfunction

endpackage : elm_mem_pkg
