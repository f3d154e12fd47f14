// elm_lsu_pkg: types and functions shared by the stages of the load-store unit (elm_lsu,
// elm_lsu_ag, elm_lsu_dc2): the operation of a pipe stage, the stage payload, and the byte
// enable, alignment and load-value functions.
package elm_lsu_pkg;

  import elm_pkg::*;
  import elm_mem_pkg::*;

  localparam int unsigned MaxSsitW = 8;  // widest SSIT index of the store-set predictor

  typedef enum logic [3:0] {
    PipeNone     = 4'd0,
    PipeLoad     = 4'd1,  // load (first pass or replay)
    PipeStore    = 4'd2,  // store address and data
    PipeFence    = 4'd3,  // FENCE
    PipeAmo      = 4'd4,  // LR, SC, AMO from the issue unit: checks, then the head sequencer
    PipeDrain    = 4'd5,  // committed store written to the cache
    PipePrefetch = 4'd6,  // line prefetch lookup (no queue entry, no completion)
    PipeHdRd     = 4'd7,  // head sequencer read (AMO, LR, crossing load)
    PipeHdWr     = 4'd8,  // head sequencer write (AMO, SC, crossing store)
    PipeHdCpl    = 4'd9,  // head sequencer completion (no lookup)
    PipeHdXl     = 4'd10  // head sequencer translation of a crossing access's second part
  } op_e;

  // One pipe stage.
  typedef struct packed {
    op_e                 op;
    logic                replay;     // load pass from the LQ
    logic                dev;        // device access
    logic                split;      // load crossing a doubleword: performed at the ROB head
    logic                hd;         // store performed at the ROB head (device, crossing)
    amo_op_e             amo_op;     // PipeAmo
    logic                dev_data;   // device load replay: data from the device register
    logic                exc_valid;  // exception found in AG
    exc_cause_e          exc_cause;
    xlen_t               va;         // virtual address (tval, trace)
    paddr_t              pa;         // physical address
    mem_size_e           size;
    logic                sgn;        // sign-extend
    logic                fp;         // FP destination
    logic                has_rd;     // writes a register
    preg_t               pdst;
    rob_idx_t            rob;
    lq_idx_t             lq_idx;
    sq_idx_t             sq_idx;
    qpos_t               sq_pos;     // load: first younger store
    qpos_t               lq_pos;     // store: first younger load
    br_mask_t            mask;
    be_t                 be;         // store: bytes
    be_t                 be_hi;      // store crossing a doubleword: bytes of the next one
    word_t               wdata;      // store: data rotated to the byte offset
    xlen_t               st_value;   // store: value as written (trace)
    logic                squash;     // store drain squashed by an older failed drain
    logic                xl_retry;   // micro-TLB miss: completes with refetch instead of exc_valid
    logic [MaxSsitW-1:0] pc_idx;     // store: SSIT index of its PC (predictor training)
  } stage_t;

  // The ROB index of an LQ or SQ entry, as the payload of its registered ROB-head flag
  // (elm_iq_head_flag).
  typedef struct packed {rob_idx_t rob_idx;} rob_ref_t;

  // ---------------------------------------------------------------------------------------------
  // Byte enables, alignment, load values
  // ---------------------------------------------------------------------------------------------
  function automatic be_t size_be(logic [2:0] off, mem_size_e size);
    be_t m;
    unique case (size)
      SizeByte: m = 8'h01;
      SizeHalf: m = 8'h03;
      SizeWord: m = 8'h0f;
      default:  m = 8'hff;
    endcase
    return m << off;
  endfunction

  function automatic logic misaligned(logic [2:0] off, mem_size_e size);
    unique case (size)
      SizeHalf:   return off[0];
      SizeWord:   return |off[1:0];
      SizeDouble: return |off;
      default:    return 1'b0;
    endcase
  endfunction

  // Load value from the doubleword: shift, then sign/zero extension or NaN-boxing (FLW).
  function automatic xlen_t load_value(word_t dword, logic [2:0] off, mem_size_e size, logic sgn,
                                       logic fp);
    xlen_t v;
    v = dword >> (8 * off);
    unique case (size)
      SizeByte: v = {{56{sgn & v[7]}}, v[7:0]};
      SizeHalf: v = {{48{sgn & v[15]}}, v[15:0]};
      SizeWord: v = fp ? {32'hffff_ffff, v[31:0]} : {{32{sgn & v[31]}}, v[31:0]};
      default:  v = v;
    endcase
    return v;
  endfunction

  // Access crosses a doubleword boundary.
  function automatic logic crosses(logic [2:0] off, mem_size_e size);
    return ({1'b0, off} + (4'd1 << size)) > 4'd8;
  endfunction

  // Byte enables of an access over two doublewords.
  function automatic logic [2*WordBytes-1:0] size_be2(logic [2:0] off, mem_size_e size);
    logic [2*WordBytes-1:0] m;
    unique case (size)
      SizeByte: m = 16'h0001;
      SizeHalf: m = 16'h0003;
      SizeWord: m = 16'h000f;
      default:  m = 16'h00ff;
    endcase
    return m << off;
  endfunction

  // Size given to the PMP check (naturally aligned, within one doubleword) for the bytes of a
  // doubleword from granule first_hi (first byte's bit 2) to granule last_hi: one 4-byte
  // granule or both.
  function automatic logic [2:0] pmp_size(logic first_hi, logic last_hi);
    return (first_hi == last_hi) ? 3'd2 : 3'd3;
  endfunction

  // PMP size of the part of an access in its first doubleword (the whole access when it does
  // not cross one); an aligned access keeps its own size.
  /* verilator lint_off UNUSEDSIGNAL */  // only bits 3 and 2 of the last byte matter
  function automatic logic [2:0] part1_pmp_size(logic [2:0] off, mem_size_e size);
    logic [3:0] last;
    if (!misaligned(off, size)) return {1'b0, size};
    last = {1'b0, off} + (4'd1 << size) - 4'd1;
    return pmp_size(off[2], last[3] || last[2]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PMP size of the second part of an access crossing a doubleword (bytes 0 .. last).
  /* verilator lint_off UNUSEDSIGNAL */  // only bit 2 of the last byte matters
  function automatic logic [2:0] part2_pmp_size(logic [2:0] off, mem_size_e size);
    logic [3:0] last;
    last = {1'b0, off} + (4'd1 << size) - 4'd9;
    return pmp_size(1'b0, last[2]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : elm_lsu_pkg
