// elm_biu: bus interface unit, the core's one AXI4 master shared by NumPorts requesters.
//
// Function: each port is an AXI4 slave port with its own local IDs. Every request gets a free
//   external ID (lowest free to AR, highest free to AW); AR and AW are arbitrated round-robin
//   among the eligible ports and the grant is registered; W bursts follow AW order
//   (elm_biu_wseq, with fill beats for a timed-out write); R and B are routed back by ID with
//   the local ID restored (elm_biu_resp). Per-ID timers answer a requester with SLVERR when the
//   slave does not respond within timeout_i cycles and quarantine the ID until its late response
//   (elm_biu_table). While quiesced the unit grants nothing new and, after BiuDrainCycles,
//   abandons every transaction still waiting for the slave; idle_o then ignores abandoned IDs.
//   AxPROT is set at the accept by one rule (doc/units/biu.rst).
// Latency: port AR/AW valid to its ready one cycle (registered grant), to master valid two
//   (accept into the slice); master response to port valid two cycles (slice, then lookup).
//   Master channels one transfer per cycle; each port one AR and one AW every other cycle.
// Handshakes: AXI4 valid/ready on every port and on the master. Every port output comes from
//   flops (ARREADY/AWREADY are the registered grants), every master output is a flop (register
//   slices): no path from an input to an output, no ready-to-valid path.
// Ordering: transactions with one local ID are serialized (busy bits), so a requester sees its
//   per-ID order; responses of different IDs return in any order.
module elm_biu #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned NumPorts = 4,  // requester ports, 1..elm_biu_pkg::MaxBiuPorts
    parameter logic [NumPorts-1:0] InstrPorts = '0,  // ports of instruction fetches (AxPROT[2])
    parameter logic [NumPorts-1:0] PrivPorts = '0,  // ports whose AxPROT[0] is priv_i
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t  // AXI4 response channels
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Requester ports (AXI4 slave ports, local IDs) ----------------------------------------
    input axi_req_t [NumPorts-1:0] port_req_i,  // AW, W, AR and B/R ready per requester
    output axi_rsp_t [NumPorts-1:0] port_rsp_o,  // B, R and AW/W/AR ready per requester
    // ---- AXI4 master (external IDs) -----------------------------------------------------------
    output axi_req_t axi_req_o,  // AW, W, AR channels and B, R ready
    input axi_rsp_t axi_rsp_i,  // B, R channels and AW, W, AR ready
    // ---- Timers -------------------------------------------------------------------------------
    input logic [15:0] timeout_i,  // response timeout in cycles, 0 = timers off
    output elm_biu_pkg::biu_timeout_t timeout_o,  // one-cycle event per timed-out transaction
    // ---- Safe state and error events ----------------------------------------------------------
    input logic quiesce_i,  // grant no new AR or AW (open transactions finish)
    input logic priv_i,  // privilege of the access on PrivPorts: 1 S or M, 0 U (AxPROT[0])
    output logic [NumPorts-1:0] b_err_o,  // slave B with SLVERR/DECERR delivered to the port
    output elm_bus_pkg::axi_addr_t b_err_addr_o,  // AWADDR of that write (with b_err_o)
    // ---- Status -------------------------------------------------------------------------------
    output logic idle_o,  // no transaction waited for (every ID free or abandoned)
    output logic [elm_biu_pkg::BiuMaxIds-1:0] open_ids_o  // external IDs open on the master
);

  import elm_bus_pkg::AxiIdWidth;
  import elm_bus_pkg::AxiCacheDevice;
  import elm_bus_pkg::AxiCacheWriteBack;
  import elm_bus_pkg::AxiBurstIncr;
  import elm_bus_pkg::AxiBurstWrap;
  import elm_bus_pkg::axi_id_t;
  import elm_bus_pkg::axi_ax_t;
  import elm_bus_pkg::axi_w_t;
  import elm_bus_pkg::axi_r_t;
  import elm_bus_pkg::axi_b_t;
  import elm_bus_pkg::elm_axi_req_t;
  import elm_bus_pkg::elm_axi_rsp_t;
  import elm_biu_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumIds = Cfg.axi_ids;  // external IDs
  localparam int unsigned ExtIdWidth = elm_cfg_pkg::idx_width(NumIds);
  localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumPorts);
  localparam int unsigned NumLids = 2 ** AxiIdWidth;  // local IDs per direction and port
  localparam int unsigned SliceDepth = 2;  // register slice: full throughput, no through path
  localparam int unsigned SliceCountWidth = $clog2(SliceDepth + 1);
  // AR and AW slices: three entries, so that the room check of a grant, one cycle before its
  // accept, still admits one request per cycle (see "Registered grants").
  localparam int unsigned AddrSliceDepth = 3;
  localparam int unsigned AddrCountWidth = $clog2(AddrSliceDepth + 1);
  localparam int unsigned AddrRoomWidth = AddrCountWidth + 1;
  localparam int unsigned WOrderCountWidth = $clog2(NumIds + 1);
  localparam int unsigned WOrderRoomWidth = WOrderCountWidth + 1;

  typedef logic [ExtIdWidth-1:0] ext_id_t;
  typedef logic [PortIdxWidth-1:0] port_idx_t;


  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Table contents
  biu_entry_e [NumIds-1:0] tbl_state;
  logic [NumIds-1:0] tbl_write;
  logic [NumIds-1:0][PortIdxWidth-1:0] tbl_port;
  axi_id_t [NumIds-1:0] tbl_lid;
  logic [NumIds-1:0][7:0] tbl_rem;
  logic [NumIds-1:0] tbl_started;
  logic [NumIds-1:0] tbl_w_done;
  elm_bus_pkg::axi_addr_t [NumIds-1:0] tbl_addr;
  logic drain_abandon;  // safe-state drain ended
  logic [NumPorts-1:0][NumLids-1:0] busy_rd;
  logic [NumPorts-1:0][NumLids-1:0] busy_wr;

  // Register slices (master side)
  logic ar_push;
  logic ar_push_ready;
  axi_ax_t ar_push_data;
  logic [AddrCountWidth-1:0] ar_count;
  logic aw_push;
  logic aw_push_ready;
  axi_ax_t aw_push_data;
  logic [AddrCountWidth-1:0] aw_count;
  logic [SliceCountWidth-1:0] w_count;
  logic r_head_valid;
  logic r_head_ready;
  axi_r_t r_head;
  logic r_push_ready;
  logic [SliceCountWidth-1:0] r_count;
  logic b_head_valid;
  logic b_head_ready;
  axi_b_t b_head;
  logic b_push_ready;
  logic [SliceCountWidth-1:0] b_count;

  // ---------------------------------------------------------------------------------------------
  // Registered grants
  // ---------------------------------------------------------------------------------------------
  // The AR and AW grants are decided in one cycle (the grant cycle) and take effect in the next
  // (the accept cycle): the port's ARREADY/AWREADY is the registered grant, and in the accept
  // cycle the request is written into the master's slice with the external ID chosen in the
  // grant cycle, and allocated in the table. So no port ready depends on the same cycle's
  // port_req_i (the request's valid, local ID, the busy check and the arbitration stay inside
  // the unit, ending in these flops). The decision stays valid one cycle later: AXI4 keeps a
  // valid request and its payload until ready; the ID chosen is Free in the grant cycle and is
  // kept out of the next grant cycle's choice (an entry leaves Free only by allocation); the
  // local ID is checked against busy bits that the accept cycle of the same port cannot change,
  // because a port being accepted is not granted again in that cycle; room in the slice and
  // in the W-order FIFO counts the pending write.
  logic ar_acc_q;  // a read is accepted this cycle (its grant was registered)
  logic aw_acc_q;  // a write is accepted this cycle
  logic [NumPorts-1:0] ar_acc_port_q;  // one-hot: the port whose AR is accepted
  logic [NumPorts-1:0] aw_acc_port_q;  // one-hot: the port whose AW is accepted
  port_idx_t ar_acc_idx_q;  // index of that port
  port_idx_t aw_acc_idx_q;
  ext_id_t ar_acc_ext_q;  // external ID chosen for it
  ext_id_t aw_acc_ext_q;

  // ---------------------------------------------------------------------------------------------
  // Free-ID selection: lowest free ID for reads, highest for writes
  // ---------------------------------------------------------------------------------------------
  // An ID allocated in this cycle's accept is still Free in the table but no longer available.
  logic [NumIds-1:0] free_vec;
  logic [NumIds-1:0] free_vec_rev;
  logic [NumIds-1:0] wr_held_vec;
  ext_id_t free_lo;
  ext_id_t free_hi_rev;
  ext_id_t free_hi;
  logic free_any;
  logic free_any_rev;
  logic free_two;  // at least two IDs free
  logic wr_held;  // some ID is held by a write

  for (genvar e = 0; e < NumIds; e++) begin : gen_free
    logic acc_taken;  // allocated in this cycle's accept
    assign acc_taken = (ar_acc_q & (ar_acc_ext_q == ext_id_t'(e)))
                     | (aw_acc_q & (aw_acc_ext_q == ext_id_t'(e)));
    assign free_vec[e] = (tbl_state[e] == EntryFree) & ~acc_taken;
    assign free_vec_rev[NumIds-1-e] = free_vec[e];
    assign wr_held_vec[e] = ((tbl_state[e] != EntryFree) & tbl_write[e])
                          | (aw_acc_q & (aw_acc_ext_q == ext_id_t'(e)));
  end

  elm_prio_enc #(
      .N(NumIds)
  ) u_free_lo_enc (
      .in_i   (free_vec),
      .idx_o  (free_lo),
      .valid_o(free_any)
  );

  elm_prio_enc #(
      .N(NumIds)
  ) u_free_hi_enc (
      .in_i   (free_vec_rev),
      .idx_o  (free_hi_rev),
      .valid_o(free_any_rev)
  );

  // NumIds is a power of two: NumIds - 1 - x is the bit inverse of x.
  assign free_hi  = ~free_hi_rev;
  assign free_two = free_any & (free_lo != free_hi);
  assign wr_held  = |wr_held_vec;

  // ---------------------------------------------------------------------------------------------
  // AR and AW arbitration (grant cycle)
  // ---------------------------------------------------------------------------------------------
  logic      [        NumPorts-1:0] ar_elig;
  logic      [        NumPorts-1:0] aw_elig;
  logic      [        NumPorts-1:0] ar_gnt;
  logic      [        NumPorts-1:0] aw_gnt;
  port_idx_t                        ar_gnt_idx;
  port_idx_t                        aw_gnt_idx;
  logic                             ar_gnt_valid;
  logic                             aw_gnt_valid;
  logic                             ar_id_ok;
  logic                             aw_id_ok;
  logic                             ar_room;  // the AR slice has room in the accept cycle
  logic                             aw_room;  // the AW slice and the W-order FIFO have room
  logic                             wo_push_ready;  // W-order FIFO not full (assertion)
  logic      [WOrderCountWidth-1:0] wo_count;

  // Write reservation: a read takes the last free ID only while a write holds an ID and no
  // write asks for it, so reads never hold every ID and a write-back always gets one in time.
  assign aw_id_ok = free_any;
  assign ar_id_ok = free_two | (free_any & wr_held & ~(|aw_elig));

  // Room: the slice count, plus the request of this cycle's accept, stays below the depth
  // whatever the master takes (so a slice of three entries keeps one request per cycle).
  assign ar_room = (AddrRoomWidth'(ar_count) + AddrRoomWidth'(ar_acc_q))
                 < AddrRoomWidth'(AddrSliceDepth);
  assign aw_room = ((AddrRoomWidth'(aw_count) + AddrRoomWidth'(aw_acc_q))
                    < AddrRoomWidth'(AddrSliceDepth))
                 & ((WOrderRoomWidth'(wo_count) + WOrderRoomWidth'(aw_acc_q))
                    < WOrderRoomWidth'(NumIds));

  // quiesce_i (safe state) stops new grants only: accepted writes still get their W beats and
  // every open transaction its response, so the unit drains to idle. A port whose request is
  // accepted this cycle is not granted: its next request is not on the port yet.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_elig
    assign aw_elig[p] = port_req_i[p].aw_valid & ~aw_acc_port_q[p]
                      & ~busy_wr[p][port_req_i[p].aw.id] & aw_room & aw_id_ok & ~quiesce_i;
    assign ar_elig[p] = port_req_i[p].ar_valid & ~ar_acc_port_q[p]
                      & ~busy_rd[p][port_req_i[p].ar.id] & ar_room & ar_id_ok & ~quiesce_i;
  end

  // Every grant is accepted in the next cycle, so advance with valid.
  elm_rr_arb #(
      .N(NumPorts)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_elig),
      .advance_i(ar_gnt_valid),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_gnt_idx),
      .valid_o  (ar_gnt_valid)
  );

  elm_rr_arb #(
      .N(NumPorts)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_elig),
      .advance_i(aw_gnt_valid),
      .gnt_o    (aw_gnt),
      .gnt_idx_o(aw_gnt_idx),
      .valid_o  (aw_gnt_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : acc_regs
    if (!rst_ni) begin
      ar_acc_q      <= 1'b0;
      aw_acc_q      <= 1'b0;
      ar_acc_port_q <= '0;
      aw_acc_port_q <= '0;
    end else begin
      ar_acc_q      <= ar_gnt_valid;
      aw_acc_q      <= aw_gnt_valid;
      ar_acc_port_q <= ar_gnt;
      aw_acc_port_q <= aw_gnt;
    end
  end

  // Port index and external ID of the accept: meaningful only with ar_acc_q / aw_acc_q.
  always_ff @(posedge clk_i) begin : ar_acc_data_regs
    if (ar_gnt_valid) begin
      ar_acc_idx_q <= ar_gnt_idx;
      ar_acc_ext_q <= free_lo;
    end
  end

  always_ff @(posedge clk_i) begin : aw_acc_data_regs
    if (aw_gnt_valid) begin
      aw_acc_idx_q <= aw_gnt_idx;
      aw_acc_ext_q <= free_hi;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AR and AW issue (accept cycle): request into the master's slice with its external ID
  // ---------------------------------------------------------------------------------------------
  // AxPROT for each port: instruction bit and privilege by port, one security value. The
  // requesters' own AxPROT fields are not used.
  logic [NumPorts-1:0][2:0] port_prot;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_prot
    assign port_prot[p] = prot_value(InstrPorts[p], PrivPorts[p] ? priv_i : 1'b1);
  end

  always_comb begin : ar_issue
    ar_push           = ar_acc_q;
    ar_push_data      = port_req_i[ar_acc_idx_q].ar;
    ar_push_data.id   = axi_id_t'(ar_acc_ext_q);
    ar_push_data.prot = port_prot[ar_acc_idx_q];
  end

  always_comb begin : aw_issue
    aw_push           = aw_acc_q;
    aw_push_data      = port_req_i[aw_acc_idx_q].aw;
    aw_push_data.id   = axi_id_t'(aw_acc_ext_q);
    aw_push_data.prot = port_prot[aw_acc_idx_q];
  end

  elm_fifo #(
      .T    (axi_ax_t),
      .Depth(AddrSliceDepth)
  ) u_ar_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (axi_req_o.ar_valid),
      .pop_ready_i (axi_rsp_i.ar_ready),
      .pop_data_o  (axi_req_o.ar),
      .count_o     (ar_count)
  );

  elm_fifo #(
      .T    (axi_ax_t),
      .Depth(AddrSliceDepth)
  ) u_aw_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push_data),
      .pop_valid_o (axi_req_o.aw_valid),
      .pop_ready_i (axi_rsp_i.aw_ready),
      .pop_data_o  (axi_req_o.aw),
      .count_o     (aw_count)
  );

  // ---------------------------------------------------------------------------------------------
  // W sequencing: W bursts in AW order; a timed-out head write is sunk and its burst completed
  // on the master with fill beats (elm_biu_wseq)
  // ---------------------------------------------------------------------------------------------
  logic                           w_done;  // last W beat of a write accepted from its requester
  ext_id_t                        w_done_ext;
  logic    [        NumPorts-1:0] port_w_valid;
  axi_w_t  [        NumPorts-1:0] port_w;
  logic    [        NumPorts-1:0] port_w_ready;
  logic    [WOrderCountWidth-1:0] fill_count;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_w
    assign port_w_valid[p] = port_req_i[p].w_valid;
    assign port_w[p]       = port_req_i[p].w;
  end

  elm_biu_wseq #(
      .NumIds  (NumIds),
      .NumPorts(NumPorts)
  ) u_wseq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_push_i     (aw_push),
      .aw_port_i     (aw_acc_idx_q),
      .aw_ext_i      (aw_acc_ext_q),
      .aw_len_i      (port_req_i[aw_acc_idx_q].aw.len),
      .order_ready_o (wo_push_ready),
      .port_w_valid_i(port_w_valid),
      .port_w_i      (port_w),
      .port_w_ready_o(port_w_ready),
      .state_i       (tbl_state),
      .write_i       (tbl_write),
      .w_done_o      (w_done),
      .w_done_ext_o  (w_done_ext),
      .mst_w_valid_o (axi_req_o.w_valid),
      .mst_w_o       (axi_req_o.w),
      .mst_w_ready_i (axi_rsp_i.w_ready),
      .order_count_o (wo_count),
      .fill_count_o  (fill_count),
      .slice_count_o (w_count)
  );

  // ---------------------------------------------------------------------------------------------
  // R and B input slices
  // ---------------------------------------------------------------------------------------------
  logic mst_r_hs;
  logic mst_b_hs;
  logic mst_r_known;  // R ID within the configured external IDs
  logic mst_b_known;

  elm_fifo #(
      .T    (axi_r_t),
      .Depth(SliceDepth)
  ) u_r_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(axi_rsp_i.r_valid),
      .push_ready_o(r_push_ready),
      .push_data_i (axi_rsp_i.r),
      .pop_valid_o (r_head_valid),
      .pop_ready_i (r_head_ready),
      .pop_data_o  (r_head),
      .count_o     (r_count)
  );

  elm_fifo #(
      .T    (axi_b_t),
      .Depth(SliceDepth)
  ) u_b_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(axi_rsp_i.b_valid),
      .push_ready_o(b_push_ready),
      .push_data_i (axi_rsp_i.b),
      .pop_valid_o (b_head_valid),
      .pop_ready_i (b_head_ready),
      .pop_data_o  (b_head),
      .count_o     (b_count)
  );

  if (ExtIdWidth < AxiIdWidth) begin : gen_mst_id_range
    assign mst_r_known = (axi_rsp_i.r.id[AxiIdWidth-1:ExtIdWidth] == '0);
    assign mst_b_known = (axi_rsp_i.b.id[AxiIdWidth-1:ExtIdWidth] == '0);
  end else begin : gen_mst_id_full
    assign mst_r_known = 1'b1;
    assign mst_b_known = 1'b1;
  end

  assign mst_r_hs = axi_rsp_i.r_valid & r_push_ready & mst_r_known;
  assign mst_b_hs = axi_rsp_i.b_valid & b_push_ready & mst_b_known;

  // Master outputs that are not slice outputs.
  assign axi_req_o.r_ready = r_push_ready;
  assign axi_req_o.b_ready = b_push_ready;

  // ---------------------------------------------------------------------------------------------
  // ID table and response routing
  // ---------------------------------------------------------------------------------------------
  logic                   r_tbl_head_valid;
  ext_id_t                r_tbl_head_ext;
  logic                   b_tbl_head_valid;
  ext_id_t                b_tbl_head_ext;
  logic                   r_dlv;
  ext_id_t                r_dlv_ext;
  logic                   r_dlv_last;
  logic                   r_drop;
  ext_id_t                r_drop_ext;
  logic                   r_drop_last;
  logic                   r_gen_done;
  ext_id_t                r_gen_ext;
  logic                   b_dlv;
  ext_id_t                b_dlv_ext;
  logic                   b_drop;
  ext_id_t                b_drop_ext;
  logic                   b_gen_done;
  ext_id_t                b_gen_ext;
  logic    [NumPorts-1:0] port_r_valid;
  logic    [NumPorts-1:0] port_r_ready;
  axi_r_t                 port_r;
  logic    [NumPorts-1:0] port_b_valid;
  logic    [NumPorts-1:0] port_b_ready;
  axi_b_t                 port_b;

  elm_biu_table #(
      .NumIds  (NumIds),
      .NumPorts(NumPorts)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timeout_i      (timeout_i),
      .alloc_rd_i     (ar_push),
      .alloc_rd_ext_i (ar_acc_ext_q),
      .alloc_rd_port_i(ar_acc_idx_q),
      .alloc_rd_lid_i (port_req_i[ar_acc_idx_q].ar.id),
      .alloc_rd_len_i (port_req_i[ar_acc_idx_q].ar.len),
      .alloc_rd_addr_i(port_req_i[ar_acc_idx_q].ar.addr),
      .alloc_wr_i     (aw_push),
      .alloc_wr_ext_i (aw_acc_ext_q),
      .alloc_wr_port_i(aw_acc_idx_q),
      .alloc_wr_lid_i (port_req_i[aw_acc_idx_q].aw.id),
      .alloc_wr_addr_i(port_req_i[aw_acc_idx_q].aw.addr),
      .abandon_i      (drain_abandon),
      .w_done_i       (w_done),
      .w_done_ext_i   (w_done_ext),
      .mst_r_hs_i     (mst_r_hs),
      .mst_r_ext_i    (axi_rsp_i.r.id[ExtIdWidth-1:0]),
      .mst_r_last_i   (axi_rsp_i.r.last),
      .mst_r_ready_i  (r_push_ready),
      .mst_b_hs_i     (mst_b_hs),
      .mst_b_ext_i    (axi_rsp_i.b.id[ExtIdWidth-1:0]),
      .mst_b_ready_i  (b_push_ready),
      .r_head_valid_i (r_tbl_head_valid),
      .r_head_ext_i   (r_tbl_head_ext),
      .b_head_valid_i (b_tbl_head_valid),
      .b_head_ext_i   (b_tbl_head_ext),
      .r_dlv_i        (r_dlv),
      .r_dlv_ext_i    (r_dlv_ext),
      .r_dlv_last_i   (r_dlv_last),
      .r_drop_i       (r_drop),
      .r_drop_ext_i   (r_drop_ext),
      .r_drop_last_i  (r_drop_last),
      .r_gen_done_i   (r_gen_done),
      .r_gen_ext_i    (r_gen_ext),
      .b_dlv_i        (b_dlv),
      .b_dlv_ext_i    (b_dlv_ext),
      .b_drop_i       (b_drop),
      .b_drop_ext_i   (b_drop_ext),
      .b_gen_done_i   (b_gen_done),
      .b_gen_ext_i    (b_gen_ext),
      .state_o        (tbl_state),
      .write_o        (tbl_write),
      .port_o         (tbl_port),
      .lid_o          (tbl_lid),
      .rem_o          (tbl_rem),
      .started_o      (tbl_started),
      .w_done_o       (tbl_w_done),
      .addr_o         (tbl_addr),
      .busy_rd_o      (busy_rd),
      .busy_wr_o      (busy_wr),
      .timeout_o      (timeout_o)
  );

  elm_biu_resp #(
      .NumIds  (NumIds),
      .NumPorts(NumPorts)
  ) u_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .r_valid_i     (r_head_valid),
      .r_i           (r_head),
      .r_ready_o     (r_head_ready),
      .b_valid_i     (b_head_valid),
      .b_i           (b_head),
      .b_ready_o     (b_head_ready),
      .port_r_valid_o(port_r_valid),
      .port_r_o      (port_r),
      .port_r_ready_i(port_r_ready),
      .port_b_valid_o(port_b_valid),
      .port_b_o      (port_b),
      .port_b_ready_i(port_b_ready),
      .state_i       (tbl_state),
      .write_i       (tbl_write),
      .port_i        (tbl_port),
      .lid_i         (tbl_lid),
      .rem_i         (tbl_rem),
      .started_i     (tbl_started),
      .w_done_i      (tbl_w_done),
      .r_head_valid_o(r_tbl_head_valid),
      .r_head_ext_o  (r_tbl_head_ext),
      .b_head_valid_o(b_tbl_head_valid),
      .b_head_ext_o  (b_tbl_head_ext),
      .r_dlv_o       (r_dlv),
      .r_dlv_ext_o   (r_dlv_ext),
      .r_dlv_last_o  (r_dlv_last),
      .r_drop_o      (r_drop),
      .r_drop_ext_o  (r_drop_ext),
      .r_drop_last_o (r_drop_last),
      .r_gen_done_o  (r_gen_done),
      .r_gen_ext_o   (r_gen_ext),
      .b_dlv_o       (b_dlv),
      .b_dlv_ext_o   (b_dlv_ext),
      .b_drop_o      (b_drop),
      .b_drop_ext_o  (b_drop_ext),
      .b_gen_done_o  (b_gen_done),
      .b_gen_ext_o   (b_gen_ext)
  );

  // ---------------------------------------------------------------------------------------------
  // Requester port responses
  // ---------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_rsp
    assign port_r_ready[p] = port_req_i[p].r_ready;
    assign port_b_ready[p] = port_req_i[p].b_ready;

    always_comb begin : port_rsp_drive
      port_rsp_o[p]          = '0;
      port_rsp_o[p].aw_ready = aw_acc_port_q[p];
      port_rsp_o[p].w_ready  = port_w_ready[p];
      port_rsp_o[p].b        = port_b;
      port_rsp_o[p].b_valid  = port_b_valid[p];
      port_rsp_o[p].ar_ready = ar_acc_port_q[p];
      port_rsp_o[p].r        = port_r;
      port_rsp_o[p].r_valid  = port_r_valid[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus-error events: a slave B with SLVERR or DECERR delivered to its requester, registered.
  // Answers the unit generates after a timeout are not included (timeout_o reports those).
  // ---------------------------------------------------------------------------------------------
  logic                   [NumPorts-1:0] b_err_q;
  logic                   [NumPorts-1:0] b_err_d;
  elm_bus_pkg::axi_addr_t                b_err_addr_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_b_err
    assign b_err_d[p] = b_dlv & b_head.resp[1] & (tbl_port[b_dlv_ext] == port_idx_t'(p));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : b_err_regs
    if (!rst_ni) begin
      b_err_q <= '0;
    end else begin
      b_err_q <= b_err_d;
    end
  end

  always_ff @(posedge clk_i) begin : b_err_addr_reg
    if (b_dlv) begin
      b_err_addr_q <= tbl_addr[b_dlv_ext];
    end
  end

  assign b_err_o      = b_err_q;
  assign b_err_addr_o = b_err_addr_q;

  // ---------------------------------------------------------------------------------------------
  // Safe-state drain bound and idle
  // ---------------------------------------------------------------------------------------------
  // While quiesced the unit grants nothing new; the open transactions finish, time out, or, once
  // the drain counter reaches BiuDrainCycles, are abandoned (answered with SLVERR and
  // quarantined, as after a timeout), also with the timers off. Idle: every ID is free or
  // abandoned. A request or W beat of an abandoned transaction still held in a master slice
  // stays valid there (AXI4 does not allow withdrawing it), and a late response is discarded;
  // neither keeps idle_o low, so it does not fall when a late response arrives.
  logic [BiuDrainWidth-1:0] drain_q;
  logic [BiuDrainWidth-1:0] drain_d;
  logic [       NumIds-1:0] waited_vec;  // Active or Answer: the core still waits for it

  assign drain_abandon = quiesce_i & (drain_q == BiuDrainWidth'(BiuDrainCycles));

  always_comb begin : drain_next
    drain_d = drain_q;
    if (!quiesce_i) begin
      drain_d = '0;
    end else if (!drain_abandon) begin
      drain_d = drain_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : drain_regs
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain_d;
    end
  end

  for (genvar e = 0; e < NumIds; e++) begin : gen_waited
    assign waited_vec[e] = (tbl_state[e] == EntryActive) | (tbl_state[e] == EntryAnswer);
  end

  // A request in its accept cycle is not in the table yet; it keeps idle_o low as well.
  assign idle_o = ~(|waited_vec) & ~ar_acc_q & ~aw_acc_q;

  // Open IDs: every entry that is not Free (one gate per bit from the state flops). Under idle_o
  // these are the quarantined IDs only.
  for (genvar e = 0; e < BiuMaxIds; e++) begin : gen_open
    if (e < NumIds) begin : gen_used
      assign open_ids_o[e] = (tbl_state[e] != EntryFree);
    end else begin : gen_unused
      assign open_ids_o[e] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (elm_cfg_pkg::cfg_error(Cfg) != 0) begin : gen_chk_cfg
    $fatal(
        1, "elm_biu: Cfg breaks rule %0d of elm_cfg_pkg::cfg_error", elm_cfg_pkg::cfg_error(Cfg)
    );
  end
  if (NumPorts < 1 || NumPorts > MaxBiuPorts) begin : gen_chk_ports
    $fatal(1, "elm_biu: NumPorts must be 1 to elm_biu_pkg::MaxBiuPorts");
  end
  if ($bits(
          axi_req_t
      ) != $bits(
          elm_axi_req_t
      ) || $bits(
          axi_rsp_t
      ) != $bits(
          elm_axi_rsp_t
      )) begin : gen_chk_types
    $fatal(1, "elm_biu: axi_req_t/axi_rsp_t must have the layout of elm_bus_pkg's AXI structs");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Burst legality of a request from a requester: INCR or WRAP, WRAP of 2/4/8/16 beats with an
  // aligned address, INCR within a 4 KiB page, beat no wider than the bus, no exclusive access,
  // one of the two AxCACHE values the core uses.
  /* verilator lint_off UNUSEDSIGNAL */  // ID, PROT and QOS carry no burst rule
  function automatic bit ax_legal(axi_ax_t ax);
    logic [12:0] start;
    logic [12:0] bytes;
    logic [11:0] size_mask;
    size_mask = 12'((1 << ax.size) - 1);
    start     = {1'b0, ax.addr[11:0] & ~size_mask};
    bytes     = 13'((int'(ax.len) + 1) << ax.size);
    if (ax.size > 3'd4) return 1'b0;
    if (ax.lock) return 1'b0;
    if (ax.cache != AxiCacheDevice && ax.cache != AxiCacheWriteBack) return 1'b0;
    unique case (ax.burst)
      AxiBurstIncr: return (start + bytes) <= 13'h1000;
      AxiBurstWrap:
      return ((ax.len == 8'd1) || (ax.len == 8'd3) || (ax.len == 8'd7)
                            || (ax.len == 8'd15)) && ((ax.addr[11:0] & size_mask) == '0);
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_chk
    a_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_req_i[p].ar_valid && !port_rsp_o[p].ar_ready)
      |=> (port_req_i[p].ar_valid && $stable(
        port_req_i[p].ar
    )))
    else $error("elm_biu: port %0d AR changed before ARREADY", p);
    a_aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_req_i[p].aw_valid && !port_rsp_o[p].aw_ready)
      |=> (port_req_i[p].aw_valid && $stable(
        port_req_i[p].aw
    )))
    else $error("elm_biu: port %0d AW changed before AWREADY", p);
    a_w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_req_i[p].w_valid && !port_rsp_o[p].w_ready)
      |=> (port_req_i[p].w_valid && $stable(
        port_req_i[p].w
    )))
    else $error("elm_biu: port %0d W changed before WREADY", p);
    a_r_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_rsp_o[p].r_valid && !port_req_i[p].r_ready)
      |=> (port_rsp_o[p].r_valid && $stable(
        port_rsp_o[p].r
    )))
    else $error("elm_biu: port %0d R changed before RREADY", p);
    a_b_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_rsp_o[p].b_valid && !port_req_i[p].b_ready)
      |=> (port_rsp_o[p].b_valid && $stable(
        port_rsp_o[p].b
    )))
    else $error("elm_biu: port %0d B changed before BREADY", p);
    a_ar_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_req_i[p].ar_valid |-> ax_legal(
        port_req_i[p].ar
    ))
    else $error("elm_biu: port %0d AR burst is not legal", p);
    a_aw_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_req_i[p].aw_valid |-> ax_legal(
        port_req_i[p].aw
    ))
    else $error("elm_biu: port %0d AW burst is not legal", p);
  end

  // Master channels.
  a_mst_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> (axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  )))
  else $error("elm_biu: master AR changed before ARREADY");
  a_mst_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> (axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  )))
  else $error("elm_biu: master AW changed before AWREADY");
  a_mst_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.w_valid && !axi_rsp_i.w_ready) |=> (axi_req_o.w_valid && $stable(
      axi_req_o.w
  )))
  else $error("elm_biu: master W changed before WREADY");
  a_mst_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_rsp_i.r_valid && !axi_req_o.r_ready) |=> (axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  )))
  else $error("elm_biu: slave R changed before RREADY");
  a_mst_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_rsp_i.b_valid && !axi_req_o.b_ready) |=> (axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  )))
  else $error("elm_biu: slave B changed before BREADY");

  // Grants.
  a_quiesce_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiesce_i |-> !(ar_gnt_valid || aw_gnt_valid))
  else $error("elm_biu: AR or AW granted while quiesced");
  a_ar_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ar_gnt))
  else $error("elm_biu: AR grant is not one-hot");
  a_aw_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(aw_gnt))
  else $error("elm_biu: AW grant is not one-hot");
  // Registered grants: one port per accept, never granted again in its accept cycle, and the
  // room counted at the grant is there at the accept. (That the accepted request is still on
  // its port follows from a_ar_stable / a_aw_stable: its ready was low in the grant cycle.)
  a_ar_acc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ar_acc_port_q
  ) && (ar_acc_q == (|ar_acc_port_q)) && (!ar_acc_q || ar_acc_port_q[ar_acc_idx_q]))
  else $error("elm_biu: AR accept is not one port");
  a_aw_acc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      aw_acc_port_q
  ) && (aw_acc_q == (|aw_acc_port_q)) && (!aw_acc_q || aw_acc_port_q[aw_acc_idx_q]))
  else $error("elm_biu: AW accept is not one port");
  a_ar_no_regrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ar_gnt & ar_acc_port_q) == '0)
  else $error("elm_biu: AR granted to the port accepted in this cycle");
  a_aw_no_regrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aw_gnt & aw_acc_port_q) == '0)
  else $error("elm_biu: AW granted to the port accepted in this cycle");
  a_acc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!ar_push || ar_push_ready) && (!aw_push || (aw_push_ready && wo_push_ready)))
  else $error("elm_biu: request accepted without room in its slice or the W-order FIFO");
  a_acc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_gnt_valid && aw_gnt_valid) |-> (free_lo != free_hi))
  else $error("elm_biu: one external ID granted to a read and a write");
  a_rd_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&(~free_vec & ~wr_held_vec)))
  else $error("elm_biu: reads hold every external ID");
  a_free_hi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_any |-> (free_any_rev && free_vec[free_hi]))
  else $error("elm_biu: highest free ID is not free");

  // External IDs on the master: never two transactions open on one ID, and no response for an
  // ID that has none open. Tracked independently of the table.
  logic      [NumIds-1:0] mst_open_q;
  logic      [NumIds-1:0] mst_open_d;
  ext_id_t                mst_ar_ext;
  ext_id_t                mst_aw_ext;
  ext_id_t                mst_r_ext;
  ext_id_t                mst_b_ext;
  logic                   mst_ar_hs;
  logic                   mst_aw_hs;
  port_idx_t              mst_ar_port;  // requester port of the AR's entry
  port_idx_t              mst_aw_port;

  assign mst_ar_ext  = axi_req_o.ar.id[ExtIdWidth-1:0];
  assign mst_aw_ext  = axi_req_o.aw.id[ExtIdWidth-1:0];
  assign mst_r_ext   = axi_rsp_i.r.id[ExtIdWidth-1:0];
  assign mst_b_ext   = axi_rsp_i.b.id[ExtIdWidth-1:0];
  assign mst_ar_hs   = axi_req_o.ar_valid & axi_rsp_i.ar_ready;
  assign mst_aw_hs   = axi_req_o.aw_valid & axi_rsp_i.aw_ready;
  assign mst_ar_port = tbl_port[mst_ar_ext];
  assign mst_aw_port = tbl_port[mst_aw_ext];

  always_comb begin : mst_open_next
    mst_open_d = mst_open_q;
    if (mst_r_hs && axi_rsp_i.r.last) begin
      mst_open_d[mst_r_ext] = 1'b0;
    end
    if (mst_b_hs) begin
      mst_open_d[mst_b_ext] = 1'b0;
    end
    if (mst_ar_hs) begin
      mst_open_d[mst_ar_ext] = 1'b1;
    end
    if (mst_aw_hs) begin
      mst_open_d[mst_aw_ext] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mst_open_regs
    if (!rst_ni) begin
      mst_open_q <= '0;
    end else begin
      mst_open_q <= mst_open_d;
    end
  end

  a_mst_ar_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mst_ar_hs |-> !mst_open_q[mst_ar_ext])
  else $error("elm_biu: AR issued on an external ID that has a transaction open");
  a_mst_aw_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mst_aw_hs |-> !mst_open_q[mst_aw_ext])
  else $error("elm_biu: AW issued on an external ID that has a transaction open");
  a_mst_arw_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mst_ar_hs && mst_aw_hs) |-> (mst_ar_ext != mst_aw_ext))
  else $error("elm_biu: AR and AW issued on one external ID");
  a_mst_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_rsp_i.r_valid && axi_req_o.r_ready) |-> (mst_r_known && mst_open_q[mst_r_ext]))
  else $error("elm_biu: slave R for an external ID with no transaction open");
  a_mst_b_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_rsp_i.b_valid && axi_req_o.b_ready) |-> (mst_b_known && mst_open_q[mst_b_ext]))
  else $error("elm_biu: slave B for an external ID with no transaction open");
  logic [NumIds-1:0] quarantined_vec;
  for (genvar e = 0; e < NumIds; e++) begin : gen_quarantined
    assign quarantined_vec[e] = (tbl_state[e] == EntryQuarantine);
  end

  a_idle_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> ((mst_open_q & ~quarantined_vec) == '0))
  else $error("elm_biu: idle while a transaction that is not abandoned is open on the master");
  a_idle_no_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (idle_o && quiesce_i && (quarantined_vec == '0))
    |-> ((ar_count == '0) && (aw_count == '0) && (w_count == '0) && (wo_count == '0)
         && (fill_count == '0) && (r_count == '0) && (b_count == '0)))
  else $error("elm_biu: idle under quiesce with a request held and no ID abandoned");
  // Every ID open on the master is listed; while idle, only quarantined IDs are.
  a_open_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mst_open_q & ~open_ids_o[NumIds-1:0]) == '0)
  else $error("elm_biu: an ID open on the master is missing from open_ids_o");
  a_open_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (open_ids_o[NumIds-1:0] == quarantined_vec))
  else $error("elm_biu: idle with open_ids_o other than the quarantined IDs");
  // AxPROT on the master: the rule's value for the port of the transaction's entry.
  a_ar_prot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> ((axi_req_o.ar.prot[2:1] == port_prot[mst_ar_port][2:1])
                            && (PrivPorts[mst_ar_port] || axi_req_o.ar.prot[0])))
  else $error("elm_biu: ARPROT differs from the rule for its port");
  a_aw_prot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> ((axi_req_o.aw.prot[2:1] == port_prot[mst_aw_port][2:1])
                            && (PrivPorts[mst_aw_port] || axi_req_o.aw.prot[0])))
  else $error("elm_biu: AWPROT differs from the rule for its port");
  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_q <= BiuDrainWidth'(BiuDrainCycles))
  else $error("elm_biu: drain counter beyond its bound");
`endif

endmodule : elm_biu
