// elm_lsu_ssp: store-set memory dependence predictor of the load-store unit (store sets as in
// Chrysos and Emer, "Memory Dependence Prediction using Store Sets", ISCA 1998).
//
// Function: a store-set ID table (SSIT, SsitEntries entries indexed by a hash of the PC) gives
//   loads and stores their store set; a last-fetched-store table (LFST, one entry per set)
//   holds the SQ position of the youngest dispatched store of each set. At dispatch a load in a
//   set gets the LFST position as its predicted store (dis_pred_*), a store in a set replaces
//   the LFST entry; slots of one group see the stores of earlier slots. An entry is cleared
//   when its store resolves its address, and every entry on a flush or mispredict. An
//   ordering violation (train_*) puts the load and the store into one set: a new set named
//   by the store's PC hash when neither has one, else the set of the one that has one (the
//   smaller when both do). Every ClearPeriod cycles the SSIT is cleared.
// Latency: SSIT and LFST read combinationally at dispatch; writes visible the next cycle. A
//   training request is registered first, so it reaches the SSIT one cycle later.
// Handshakes: none.
module elm_lsu_ssp
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned SsitEntries = 256,  // SSIT entries (power of two)
    parameter int unsigned NumSets = 32,  // store sets, LFST entries (power of two)
    parameter int unsigned ClearBits = 16,  // the SSIT is cleared every 2^ClearBits cycles
    localparam int unsigned SsitW = $clog2(SsitEntries),
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned DecodeWidth = Cfg.decode_width
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic                               clk_i,             // clock
    input  logic                               rst_ni,            // asynchronous reset
    // ---- Dispatch -------------------------------------------------------------------------------
    input  logic  [DecodeWidth-1:0]            dis_valid_i,       // slot dispatches (not killed)
    input  uop_t  [DecodeWidth-1:0]            dis_uops_i,        // micro-ops
    input  qpos_t [DecodeWidth-1:0]            dis_sq_pos_i,      // store: its SQ position
    output logic  [DecodeWidth-1:0]            dis_pred_valid_o,  // load: waits for a store
    output qpos_t [DecodeWidth-1:0]            dis_pred_pos_o,    // ... at this SQ position
    output logic  [DecodeWidth-1:0][SsitW-1:0] dis_pc_idx_o,      // SSIT index of the PC
    // ---- Store resolution and recovery ----------------------------------------------------------
    input  logic  [    NumAgus-1:0]            st_res_valid_i,    // a store wrote its address
    input  qpos_t [    NumAgus-1:0]            st_res_pos_i,      // its SQ position
    input  logic                               clear_lfst_i,      // flush or mispredict
    // ---- Training -------------------------------------------------------------------------------
    input  logic                               train_valid_i,     // ordering violation
    input  logic  [      SsitW-1:0]            train_ld_idx_i,    // SSIT index of the load
    input  logic  [      SsitW-1:0]            train_st_idx_i,    // SSIT index of the store
    // ---- PC hash for the address pipes -----------------------------------------------------------
    input  xlen_t [    NumAgus-1:0]            ag_pc_i,           // AG: micro-op PC
    output logic  [    NumAgus-1:0][SsitW-1:0] ag_pc_idx_o        // its SSIT index
);

  localparam int unsigned SetW = $clog2(NumSets);

  typedef logic [SetW-1:0] set_t;
  typedef logic [SsitW-1:0] sidx_t;

  // SSIT (control: valid; payload: set), LFST (control: valid; payload: position)
  logic [SsitEntries-1:0] ssit_valid_q, ssit_valid_d;
  set_t [SsitEntries-1:0] ssit_set_q, ssit_set_d;
  logic [NumSets-1:0] lfst_valid_q, lfst_valid_d;
  qpos_t [NumSets-1:0] lfst_pos_q, lfst_pos_d;
  logic [ClearBits-1:0] clear_cnt_q;

  // PC hash: instruction bits [1 +: SsitW] folded with the next SsitW bits.
  /* verilator lint_off UNUSEDSIGNAL */  // the hash and the kind use a few fields only
  function automatic sidx_t pc_hash(xlen_t pc);
    return pc[1+:SsitW] ^ pc[1+SsitW+:SsitW];
  endfunction

  function automatic logic is_ld(uop_t u);
    return u.fu == FuLoad;
  endfunction

  function automatic logic is_st(uop_t u);
    return u.fu == FuStore;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Dispatch: lookups in slot order
  // ---------------------------------------------------------------------------------------------
  always_comb begin : dispatch
    lfst_valid_d = lfst_valid_q;
    lfst_pos_d   = lfst_pos_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        // The live store at an index is the youngest allocated there: index bits suffice.
        if (st_res_valid_i[p] && (lfst_pos_q[s][QIdxWidth-1:0] == st_res_pos_i[p][QIdxWidth-1:0]))
          lfst_valid_d[s] = 1'b0;
      end
    end
    for (int unsigned d = 0; d < DecodeWidth; d++) begin
      sidx_t idx;
      set_t  set;
      idx = pc_hash(dis_uops_i[d].pc);
      set = ssit_set_q[idx];
      dis_pc_idx_o[d] = idx;
      dis_pred_valid_o[d] = dis_valid_i[d] && is_ld(dis_uops_i[d]) && ssit_valid_q[idx] &&
          lfst_valid_d[set];
      dis_pred_pos_o[d] = lfst_pos_d[set];
      if (dis_valid_i[d] && is_st(dis_uops_i[d]) && ssit_valid_q[idx]) begin
        lfst_valid_d[set] = 1'b1;
        lfst_pos_d[set]   = dis_sq_pos_i[d];
      end
    end
    if (clear_lfst_i) lfst_valid_d = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Training on a violation, periodic clear
  // ---------------------------------------------------------------------------------------------
  // The training request is registered: the violation is found late in DC2, and the SSIT's
  // read and write of the two indices take a cycle of their own. Training a cycle later only
  // delays the prediction.
  logic  train_valid_q;
  sidx_t train_ld_idx_q;
  sidx_t train_st_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : train_ctrl_reg
    if (!rst_ni) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= train_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : train_payload_reg
    if (train_valid_i) begin
      train_ld_idx_q <= train_ld_idx_i;
      train_st_idx_q <= train_st_idx_i;
    end
  end

  always_comb begin : training
    logic ld_has;
    logic st_has;
    set_t ld_set;
    set_t st_set;
    set_t new_set;
    ssit_valid_d = ssit_valid_q;
    ssit_set_d   = ssit_set_q;
    ld_has       = ssit_valid_q[train_ld_idx_q];
    st_has       = ssit_valid_q[train_st_idx_q];
    ld_set       = ssit_set_q[train_ld_idx_q];
    st_set       = ssit_set_q[train_st_idx_q];
    if (ld_has && st_has) new_set = (ld_set < st_set) ? ld_set : st_set;
    else if (ld_has) new_set = ld_set;
    else if (st_has) new_set = st_set;
    else new_set = train_st_idx_q[SetW-1:0];
    if (train_valid_q) begin
      ssit_valid_d[train_ld_idx_q] = 1'b1;
      ssit_set_d[train_ld_idx_q]   = new_set;
      ssit_valid_d[train_st_idx_q] = 1'b1;
      ssit_set_d[train_st_idx_q]   = new_set;
    end
    if (clear_cnt_q == '1) ssit_valid_d = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      ssit_valid_q <= '0;
      lfst_valid_q <= '0;
      clear_cnt_q  <= '0;
    end else begin
      ssit_valid_q <= ssit_valid_d;
      lfst_valid_q <= lfst_valid_d;
      clear_cnt_q  <= clear_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : payload_regs
    ssit_set_q <= ssit_set_d;
    lfst_pos_q <= lfst_pos_d;
  end

  always_comb begin : ag_hash
    for (int unsigned p = 0; p < NumAgus; p++) ag_pc_idx_o[p] = pc_hash(ag_pc_i[p]);
  end

  // Only the PC bits of the hash and the index bits of a resolving store's position are used.
  logic unused_bits;
  always_comb begin : unused_fold
    unused_bits = 1'b0;
    for (int unsigned d = 0; d < DecodeWidth; d++) unused_bits ^= ^dis_uops_i[d];
    for (int unsigned p = 0; p < NumAgus; p++) unused_bits ^= ^{ag_pc_i[p], st_res_pos_i[p]};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (SsitEntries < 2 || (1 << SsitW) != SsitEntries) begin : gen_chk_ssit
    $fatal(1, "elm_lsu_ssp: SsitEntries must be a power of two, at least 2");
  end
  if (NumSets < 2 || (1 << SetW) != NumSets || NumSets > SsitEntries) begin : gen_chk_sets
    $fatal(1, "elm_lsu_ssp: NumSets must be a power of two in 2..SsitEntries");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar gd = 0; gd < DecodeWidth; gd++) begin : gen_chk_pred
    a_pred_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dis_pred_valid_o[gd] |-> (dis_valid_i[gd] && is_ld(
        dis_uops_i[gd]
    )))
    else $error("elm_lsu_ssp: prediction for a slot that is not a dispatched load");
  end
  // A registered training request is written in its cycle unless the periodic clear takes it.
  sidx_t chk_ld_idx_q;
  sidx_t chk_st_idx_q;

  always_ff @(posedge clk_i) begin : chk_train_regs
    chk_ld_idx_q <= train_ld_idx_q;
    chk_st_idx_q <= train_st_idx_q;
  end

  a_train_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (train_valid_q && (clear_cnt_q != '1)) |=>
      (ssit_valid_q[chk_ld_idx_q] && ssit_valid_q[chk_st_idx_q]))
  else $error("elm_lsu_ssp: a training request was not written into the SSIT");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_lsu_ssp
