// elm_biu_wseq: write-data sequencing of the bus interface: W bursts in AW order on the master.
//
// Function: each AW accept pushes (port, external ID, AWLEN) into the W-order FIFO; W beats are
//   taken only from the port at its head, a whole burst at a time, into the master's two-entry
//   W slice, and the head is popped with the requester's WLAST. A head write whose table entry
//   is in Answer (timed out or abandoned) is sunk: its requester's remaining beats are accepted
//   and discarded, so it can be answered although the slave may never take another W beat, and
//   the beats its burst still owes the master are queued in the fill FIFO (one entry per sunk
//   burst). Fill beats (zero data, WSTRB = 0, WLAST on beat AWLEN) go into the W slice before
//   any later burst's beats, so the slave always receives AWLEN + 1 beats per AW and the next
//   write's data is never taken for the sunk one's.
// Latency: a requester beat reaches the master W channel the cycle after its handshake (slice).
// Handshakes: port WREADY depends on flops only (head, entry state, FIFO and slice status);
//   master W valid and payload are slice flops.
module elm_biu_wseq #(
    parameter int unsigned NumIds = 16,  // external IDs, power of two, 2..16
    parameter int unsigned NumPorts = 4,  // requester ports, 1..elm_biu_pkg::MaxBiuPorts
    // Derived widths (not to be set)
    localparam int unsigned ExtIdWidth = elm_cfg_pkg::idx_width(NumIds),  // external ID index
    localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumPorts),  // port index
    localparam int unsigned OrderCountWidth = $clog2(NumIds + 1),  // W-order and fill counts
    localparam int unsigned SliceCountWidth = $clog2(3)  // two-entry W slice count
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- AW accept ----------------------------------------------------------------------------
    input logic aw_push_i,  // an AW is accepted this cycle
    input logic [PortIdxWidth-1:0] aw_port_i,  // its requester port
    input logic [ExtIdWidth-1:0] aw_ext_i,  // its external ID
    input logic [7:0] aw_len_i,  // its AWLEN
    output logic order_ready_o,  // room in the W-order FIFO (AW eligibility)
    // ---- Requester W channels -----------------------------------------------------------------
    input logic [NumPorts-1:0] port_w_valid_i,  // W valid per port
    input elm_bus_pkg::axi_w_t [NumPorts-1:0] port_w_i,  // W payload per port
    output logic [NumPorts-1:0] port_w_ready_o,  // W ready per port
    // ---- External-ID table --------------------------------------------------------------------
    input elm_biu_pkg::biu_entry_e [NumIds-1:0] state_i,  // entry state
    input logic [NumIds-1:0] write_i,  // entry holds a write (assertions)
    output logic w_done_o,  // last W beat of the head write accepted from its requester
    output logic [ExtIdWidth-1:0] w_done_ext_o,  // its external ID
    // ---- Master W channel ---------------------------------------------------------------------
    output logic mst_w_valid_o,  // WVALID
    output elm_bus_pkg::axi_w_t mst_w_o,  // W payload
    input logic mst_w_ready_i,  // WREADY
    // ---- Occupancy (assertions of elm_biu) ----------------------------------------------------
    output logic [OrderCountWidth-1:0] order_count_o,  // W-order FIFO entries
    output logic [OrderCountWidth-1:0] fill_count_o,  // fill FIFO entries
    output logic [SliceCountWidth-1:0] slice_count_o  // W slice entries
);

  import elm_bus_pkg::axi_w_t;
  import elm_biu_pkg::*;

  localparam int unsigned SliceDepth = 2;  // register slice: full throughput, no through path

  typedef logic [ExtIdWidth-1:0] ext_id_t;
  typedef logic [PortIdxWidth-1:0] port_idx_t;

  // W-order FIFO entry: the write whose W burst comes next.
  typedef struct packed {
    port_idx_t  port;  // requester port
    ext_id_t    ext;   // external ID
    logic [7:0] len;   // AWLEN
  } w_order_t;

  // ---------------------------------------------------------------------------------------------
  // W-order FIFO
  // ---------------------------------------------------------------------------------------------
  w_order_t order_push_data;
  w_order_t head;
  logic     head_valid;
  logic     head_pop;

  assign order_push_data.port = aw_port_i;
  assign order_push_data.ext  = aw_ext_i;
  assign order_push_data.len  = aw_len_i;

  elm_fifo #(
      .T    (w_order_t),
      .Depth(NumIds)
  ) u_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_push_i),
      .push_ready_o(order_ready_o),
      .push_data_i (order_push_data),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (order_count_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Head port: forwarded, or discarded while the head write is sunk
  // ---------------------------------------------------------------------------------------------
  logic       slice_ready;  // room in the W slice
  logic       fill_valid;  // fill beats owed to the master
  logic       sink;  // head write timed out: discard its requester's beats
  logic       req_valid;  // head port presents a beat
  logic       req_ready;  // head port's beat is taken (forwarded or discarded)
  logic       req_last;  // the head write's last beat is taken
  logic       fwd;  // head port's beat forwarded to the master
  logic [7:0] head_beats_q;  // beats of the head write forwarded to the master
  logic [7:0] head_beats_d;

  assign sink      = head_valid & (state_i[head.ext] == EntryAnswer);
  assign req_valid = head_valid & port_w_valid_i[head.port];
  assign req_ready = head_valid & (sink | (slice_ready & ~fill_valid));
  assign req_last  = req_valid & req_ready & port_w_i[head.port].last;
  assign fwd       = req_valid & ~sink & ~fill_valid & slice_ready;
  assign head_pop  = req_last;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_ready
    assign port_w_ready_o[p] = req_ready & (head.port == port_idx_t'(p));
  end

  always_comb begin : head_beats_next
    head_beats_d = head_beats_q;
    if (req_last) begin
      head_beats_d = '0;
    end else if (fwd) begin
      head_beats_d = head_beats_q + 8'd1;
    end
  end

  assign w_done_o     = req_last;
  assign w_done_ext_o = head.ext;

  // ---------------------------------------------------------------------------------------------
  // Fill FIFO: beats a sunk burst still owes the master (AWLEN + 1 - forwarded, at least one)
  // ---------------------------------------------------------------------------------------------
  // A sunk write keeps its ID (Answer, then Quarantine) until the slave's B, which cannot come
  // before its last fill beat, so at most NumIds entries are ever queued.
  logic       fill_push;
  logic       fill_push_ready;
  logic [7:0] fill_push_len;  // fill beats owed minus one
  logic [7:0] fill_len;  // fill beats of the oldest entry minus one
  logic       fill_send;  // a fill beat goes into the W slice
  logic       fill_pop;  // ... and it is the oldest entry's last
  logic [7:0] fill_beat_q;  // fill beats of the oldest entry already sent
  logic [7:0] fill_beat_d;

  assign fill_push     = req_last & sink;
  assign fill_push_len = head.len - head_beats_q;

  elm_fifo #(
      .T    (logic [7:0]),
      .Depth(NumIds)
  ) u_w_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(fill_push),
      .push_ready_o(fill_push_ready),
      .push_data_i (fill_push_len),
      .pop_valid_o (fill_valid),
      .pop_ready_i (fill_pop),
      .pop_data_o  (fill_len),
      .count_o     (fill_count_o)
  );

  assign fill_send = fill_valid & slice_ready;
  assign fill_pop  = fill_send & (fill_beat_q == fill_len);

  always_comb begin : fill_beat_next
    fill_beat_d = fill_beat_q;
    if (fill_pop) begin
      fill_beat_d = '0;
    end else if (fill_send) begin
      fill_beat_d = fill_beat_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_regs
    if (!rst_ni) begin
      head_beats_q <= '0;
      fill_beat_q  <= '0;
    end else begin
      head_beats_q <= head_beats_d;
      fill_beat_q  <= fill_beat_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W slice: fill beats first (they belong to earlier bursts), then the head port's beats
  // ---------------------------------------------------------------------------------------------
  logic   slice_push;
  axi_w_t slice_data;

  always_comb begin : slice_source
    slice_push = fill_send | fwd;
    slice_data = port_w_i[head.port];
    if (fill_valid) begin
      slice_data      = '0;
      slice_data.last = (fill_beat_q == fill_len);
    end
  end

  elm_fifo #(
      .T    (axi_w_t),
      .Depth(SliceDepth)
  ) u_w_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(slice_push),
      .push_ready_o(slice_ready),
      .push_data_i (slice_data),
      .pop_valid_o (mst_w_valid_o),
      .pop_ready_i (mst_w_ready_i),
      .pop_data_o  (mst_w_o),
      .count_o     (slice_count_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumIds
      ) || NumIds < 2 || NumIds > elm_cfg_pkg::MaxAxiIds) begin : gen_chk_ids
    $fatal(1, "elm_biu_wseq: NumIds must be a power of two from 2 to 16");
  end
  if (NumPorts < 1 || NumPorts > MaxBiuPorts) begin : gen_chk_ports
    $fatal(1, "elm_biu_wseq: NumPorts must be 1 to elm_biu_pkg::MaxBiuPorts");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // The head is an open write: a write leaves Answer only once its last W beat is taken.
  a_head_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid |-> (write_i[head.ext] && ((state_i[head.ext] == EntryActive)
                                          || (state_i[head.ext] == EntryAnswer))))
  else $error("elm_biu_wseq: W-order head is not an open write");
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push_i |-> order_ready_o)
  else $error("elm_biu_wseq: AW accepted with the W-order FIFO full");
  a_fill_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_push |-> fill_push_ready)
  else $error("elm_biu_wseq: fill FIFO full when a W burst is sunk");
  a_head_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> (head_beats_q <= head.len))
  else $error("elm_biu_wseq: more beats forwarded than the head burst has");
  // WLAST exactly on beat AWLEN of the head write (forwarded and discarded beats alike).
  logic [7:0] taken_q;  // beats of the head write taken from its requester
  always_ff @(posedge clk_i or negedge rst_ni) begin : taken_regs
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (req_valid && req_ready) begin
      taken_q <= req_last ? 8'd0 : taken_q + 8'd1;
    end
  end
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_valid && req_ready) |-> (port_w_i[head.port].last == (taken_q == head.len)))
  else $error("elm_biu_wseq: WLAST from port %0d does not match AWLEN", head.port);
  a_port_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_w_ready_o))
  else $error("elm_biu_wseq: W ready to more than one port");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_biu_wseq
