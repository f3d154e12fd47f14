// elm_biu_resp: response routing and error-response generation of the bus interface.
//
// Function: looks up the ID of the R and B slice heads in the external-ID table. A response for
//   an Active entry is presented to that entry's port with the local ID restored (resp passes
//   unchanged); a response for a timed-out entry (Answer, Quarantine) is discarded; a response
//   for any other ID is discarded and flagged by an assertion. For entries in Answer the unit
//   answers the requester itself: the owed R beats (zero data, SLVERR, RLAST on the final one) or
//   one B with SLVERR. A generated R burst starts only while no other burst is open toward that
//   port and goes out whole; generated and slave responses share each channel, one per cycle.
// Latency: slice head to port valid is combinational; a generated answer starts the cycle after
//   its entry entered Answer, or later.
// Handshakes: port valid and payload are held until the port's ready (a presented slave beat is
//   remembered in r_hold_q/b_hold_q so that a generated answer cannot displace it). The slice
//   pop (r_ready_o, b_ready_o) is the port's ready or the discard; valid never depends on ready.
module elm_biu_resp #(
    parameter int unsigned NumIds = 16,  // external IDs, power of two, 2..16
    parameter int unsigned NumPorts = 4,  // requester ports, 1..elm_biu_pkg::MaxBiuPorts
    // Derived widths (not to be set)
    localparam int unsigned ExtIdWidth = elm_cfg_pkg::idx_width(NumIds),  // external ID index
    localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumPorts)  // port index
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- R and B slice heads ------------------------------------------------------------------
    input logic r_valid_i,  // R beat from the slave
    input elm_bus_pkg::axi_r_t r_i,  // its payload (external ID)
    output logic r_ready_o,  // R beat taken (pop)
    input logic b_valid_i,  // B from the slave
    input elm_bus_pkg::axi_b_t b_i,  // its payload (external ID)
    output logic b_ready_o,  // B taken (pop)
    // ---- Requester response channels ----------------------------------------------------------
    output logic [NumPorts-1:0] port_r_valid_o,  // R valid per port
    output elm_bus_pkg::axi_r_t port_r_o,  // R payload (local ID), all ports
    input logic [NumPorts-1:0] port_r_ready_i,  // R ready per port
    output logic [NumPorts-1:0] port_b_valid_o,  // B valid per port
    output elm_bus_pkg::axi_b_t port_b_o,  // B payload (local ID), all ports
    input logic [NumPorts-1:0] port_b_ready_i,  // B ready per port
    // ---- External-ID table --------------------------------------------------------------------
    input elm_biu_pkg::biu_entry_e [NumIds-1:0] state_i,  // entry state
    input logic [NumIds-1:0] write_i,  // entry holds a write
    input logic [NumIds-1:0][PortIdxWidth-1:0] port_i,  // requester port
    input elm_bus_pkg::axi_id_t [NumIds-1:0] lid_i,  // requester's local ID
    input logic [NumIds-1:0][7:0] rem_i,  // R beats owed minus one
    input logic [NumIds-1:0] started_i,  // R burst partly delivered
    input logic [NumIds-1:0] w_done_i,  // write: requester's last W beat accepted
    // ---- Slice heads for the timers -----------------------------------------------------------
    output logic r_head_valid_o,  // R head holds a known ID
    output logic [ExtIdWidth-1:0] r_head_ext_o,  // its external ID
    output logic b_head_valid_o,  // B head holds a known ID
    output logic [ExtIdWidth-1:0] b_head_ext_o,  // its external ID
    // ---- Events to the table ------------------------------------------------------------------
    output logic r_dlv_o,  // slave R beat delivered
    output logic [ExtIdWidth-1:0] r_dlv_ext_o,  // its external ID
    output logic r_dlv_last_o,  // it was the last beat
    output logic r_drop_o,  // late R beat discarded
    output logic [ExtIdWidth-1:0] r_drop_ext_o,  // its external ID
    output logic r_drop_last_o,  // it was the last beat
    output logic r_gen_done_o,  // generated R burst finished
    output logic [ExtIdWidth-1:0] r_gen_ext_o,  // its external ID
    output logic b_dlv_o,  // slave B delivered
    output logic [ExtIdWidth-1:0] b_dlv_ext_o,  // its external ID
    output logic b_drop_o,  // late B discarded
    output logic [ExtIdWidth-1:0] b_drop_ext_o,  // its external ID
    output logic b_gen_done_o,  // generated B accepted
    output logic [ExtIdWidth-1:0] b_gen_ext_o  // its external ID
);

  import elm_bus_pkg::AxiIdWidth;
  import elm_bus_pkg::AxiRespSlverr;
  import elm_bus_pkg::axi_id_t;
  import elm_biu_pkg::*;

  typedef logic [ExtIdWidth-1:0] ext_id_t;
  typedef logic [PortIdxWidth-1:0] port_idx_t;

  // ---------------------------------------------------------------------------------------------
  // Slice-head lookup
  // ---------------------------------------------------------------------------------------------
  ext_id_t   r_ext;
  logic      r_id_known;  // ID within the configured external IDs
  logic      r_for_open;  // beat for an open read: deliver
  logic      r_for_late;  // beat for a timed-out read: discard
  logic      r_stray;  // beat for no read at all: discard (slave protocol error)
  port_idx_t r_port;
  ext_id_t   b_ext;
  logic      b_id_known;
  logic      b_for_open;
  logic      b_for_late;
  logic      b_stray;
  port_idx_t b_port;

  assign r_ext = r_i.id[ExtIdWidth-1:0];
  assign b_ext = b_i.id[ExtIdWidth-1:0];

  if (ExtIdWidth < AxiIdWidth) begin : gen_id_range
    assign r_id_known = (r_i.id[AxiIdWidth-1:ExtIdWidth] == '0);
    assign b_id_known = (b_i.id[AxiIdWidth-1:ExtIdWidth] == '0);
  end else begin : gen_id_full
    assign r_id_known = 1'b1;
    assign b_id_known = 1'b1;
  end

  assign r_port = port_i[r_ext];
  assign r_for_open = r_valid_i & r_id_known & (state_i[r_ext] == EntryActive) & ~write_i[r_ext];
  assign r_for_late = r_valid_i & r_id_known & ~write_i[r_ext]
                    & ((state_i[r_ext] == EntryAnswer) | (state_i[r_ext] == EntryQuarantine));
  assign r_stray = r_valid_i & ~r_for_open & ~r_for_late;

  assign b_port = port_i[b_ext];
  assign b_for_open = b_valid_i & b_id_known & (state_i[b_ext] == EntryActive) & write_i[b_ext];
  assign b_for_late = b_valid_i & b_id_known & write_i[b_ext]
                    & ((state_i[b_ext] == EntryAnswer) | (state_i[b_ext] == EntryQuarantine));
  assign b_stray = b_valid_i & ~b_for_open & ~b_for_late;

  assign r_head_valid_o = r_valid_i & r_id_known;
  assign r_head_ext_o = r_ext;
  assign b_head_valid_o = b_valid_i & b_id_known;
  assign b_head_ext_o = b_ext;

  // ---------------------------------------------------------------------------------------------
  // Generated R answer: choice of the entry
  // ---------------------------------------------------------------------------------------------
  // A port has an open burst while any entry toward it has delivered some but not all beats.
  // An entry in Answer may start its generated burst if it is that open burst itself or the port
  // has none, so that generated beats never land inside another burst.
  logic    [NumPorts-1:0] port_open;
  logic    [  NumIds-1:0] r_gen_cand;
  ext_id_t                r_gen_pick;
  logic                   r_gen_any;

  always_comb begin : port_open_reduce
    port_open = '0;
    for (int unsigned e = 0; e < NumIds; e++) begin
      if (started_i[e]) begin
        port_open[port_i[e]] = 1'b1;
      end
    end
  end

  for (genvar e = 0; e < NumIds; e++) begin : gen_r_cand
    assign r_gen_cand[e] = (state_i[e] == EntryAnswer) & ~write_i[e]
                         & (started_i[e] | ~port_open[port_i[e]]);
  end

  elm_prio_enc #(
      .N(NumIds)
  ) u_r_gen_enc (
      .in_i   (r_gen_cand),
      .idx_o  (r_gen_pick),
      .valid_o(r_gen_any)
  );

  // ---------------------------------------------------------------------------------------------
  // R channel: generated burst or slave beat, one per cycle
  // ---------------------------------------------------------------------------------------------
  logic            r_gen_active_q;  // a generated burst is being sent
  logic            r_gen_active_d;
  ext_id_t         r_gen_ext_q;
  port_idx_t       r_gen_port_q;
  axi_id_t         r_gen_lid_q;
  logic      [7:0] r_gen_cnt_q;  // generated beats still to send minus one
  logic      [7:0] r_gen_cnt_d;
  logic            r_gen_load;  // capture the chosen entry
  logic            r_gen_start;
  logic            r_gen_accept;  // port took a generated beat
  logic            r_hold_q;  // a slave beat is presented and not yet taken
  logic            r_hold_d;
  logic            r_present;  // slave beat presented this cycle
  logic            r_accept;  // port took the slave beat

  // A presented slave beat keeps the channel until taken; otherwise a waiting answer goes first.
  assign r_gen_start  = ~r_gen_active_q & ~r_hold_q & r_gen_any;
  assign r_present    = ~r_gen_active_q & ~r_gen_start & r_for_open;
  assign r_accept     = r_present & port_r_ready_i[r_port];
  assign r_hold_d     = r_present & ~port_r_ready_i[r_port];
  assign r_gen_accept = r_gen_active_q & port_r_ready_i[r_gen_port_q];
  assign r_gen_load   = r_gen_start;

  always_comb begin : r_gen_next
    r_gen_active_d = r_gen_active_q;
    r_gen_cnt_d    = r_gen_cnt_q;
    if (r_gen_start) begin
      r_gen_active_d = 1'b1;
      r_gen_cnt_d    = rem_i[r_gen_pick];
    end else if (r_gen_accept) begin
      if (r_gen_cnt_q == 8'd0) begin
        r_gen_active_d = 1'b0;
      end else begin
        r_gen_cnt_d = r_gen_cnt_q - 8'd1;
      end
    end
  end

  always_comb begin : r_port_drive
    port_r_valid_o = '0;
    port_r_o       = r_i;
    if (r_gen_active_q) begin
      port_r_valid_o[r_gen_port_q] = 1'b1;
      port_r_o.id = r_gen_lid_q;
      port_r_o.data = '0;
      port_r_o.resp = AxiRespSlverr;
      port_r_o.last = (r_gen_cnt_q == 8'd0);
    end else begin
      port_r_valid_o[r_port] = r_present;
      port_r_o.id = lid_i[r_ext];
    end
  end

  assign r_ready_o     = r_accept | r_for_late | r_stray;
  assign r_dlv_o       = r_accept;
  assign r_dlv_ext_o   = r_ext;
  assign r_dlv_last_o  = r_i.last;
  assign r_drop_o      = r_for_late;
  assign r_drop_ext_o  = r_ext;
  assign r_drop_last_o = r_i.last;
  assign r_gen_done_o  = r_gen_accept & (r_gen_cnt_q == 8'd0);
  assign r_gen_ext_o   = r_gen_ext_q;

  // ---------------------------------------------------------------------------------------------
  // B channel: generated answer or slave response, one per cycle
  // ---------------------------------------------------------------------------------------------
  logic      [NumIds-1:0] b_gen_cand;
  ext_id_t                b_gen_pick;
  logic                   b_gen_any;
  logic                   b_gen_active_q;
  logic                   b_gen_active_d;
  ext_id_t                b_gen_ext_q;
  port_idx_t              b_gen_port_q;
  axi_id_t                b_gen_lid_q;
  logic                   b_gen_start;
  logic                   b_gen_accept;
  logic                   b_hold_q;
  logic                   b_hold_d;
  logic                   b_present;
  logic                   b_accept;

  for (genvar e = 0; e < NumIds; e++) begin : gen_b_cand
    // A write that expired before its requester delivered the last W beat is answered only
    // after it (a B never precedes the write data on the requester's port).
    assign b_gen_cand[e] = (state_i[e] == EntryAnswer) & write_i[e] & w_done_i[e];
  end

  elm_prio_enc #(
      .N(NumIds)
  ) u_b_gen_enc (
      .in_i   (b_gen_cand),
      .idx_o  (b_gen_pick),
      .valid_o(b_gen_any)
  );

  assign b_gen_start  = ~b_gen_active_q & ~b_hold_q & b_gen_any;
  assign b_present    = ~b_gen_active_q & ~b_gen_start & b_for_open;
  assign b_accept     = b_present & port_b_ready_i[b_port];
  assign b_hold_d     = b_present & ~port_b_ready_i[b_port];
  assign b_gen_accept = b_gen_active_q & port_b_ready_i[b_gen_port_q];

  always_comb begin : b_gen_next
    b_gen_active_d = b_gen_active_q;
    if (b_gen_start) begin
      b_gen_active_d = 1'b1;
    end else if (b_gen_accept) begin
      b_gen_active_d = 1'b0;
    end
  end

  always_comb begin : b_port_drive
    port_b_valid_o = '0;
    port_b_o       = b_i;
    if (b_gen_active_q) begin
      port_b_valid_o[b_gen_port_q] = 1'b1;
      port_b_o.id = b_gen_lid_q;
      port_b_o.resp = AxiRespSlverr;
    end else begin
      port_b_valid_o[b_port] = b_present;
      port_b_o.id = lid_i[b_ext];
    end
  end

  assign b_ready_o    = b_accept | b_for_late | b_stray;
  assign b_dlv_o      = b_accept;
  assign b_dlv_ext_o  = b_ext;
  assign b_drop_o     = b_for_late;
  assign b_drop_ext_o = b_ext;
  assign b_gen_done_o = b_gen_accept;
  assign b_gen_ext_o  = b_gen_ext_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      r_gen_active_q <= 1'b0;
      r_hold_q       <= 1'b0;
      b_gen_active_q <= 1'b0;
      b_hold_q       <= 1'b0;
    end else begin
      r_gen_active_q <= r_gen_active_d;
      r_hold_q       <= r_hold_d;
      b_gen_active_q <= b_gen_active_d;
      b_hold_q       <= b_hold_d;
    end
  end

  // Generated-answer fields: loaded when an answer starts.
  always_ff @(posedge clk_i) begin : r_gen_regs
    if (r_gen_load) begin
      r_gen_ext_q  <= r_gen_pick;
      r_gen_port_q <= port_i[r_gen_pick];
      r_gen_lid_q  <= lid_i[r_gen_pick];
    end
  end

  always_ff @(posedge clk_i) begin : r_gen_cnt_regs
    if (r_gen_start || r_gen_accept) begin
      r_gen_cnt_q <= r_gen_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin : b_gen_regs
    if (b_gen_start) begin
      b_gen_ext_q  <= b_gen_pick;
      b_gen_port_q <= port_i[b_gen_pick];
      b_gen_lid_q  <= lid_i[b_gen_pick];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumIds
      ) || NumIds < 2 || NumIds > elm_cfg_pkg::MaxAxiIds) begin : gen_chk_ids
    $fatal(1, "elm_biu_resp: NumIds must be a power of two from 2 to 16");
  end
  if (NumPorts < 1 || NumPorts > MaxBiuPorts) begin : gen_chk_ports
    $fatal(1, "elm_biu_resp: NumPorts must be 1 to elm_biu_pkg::MaxBiuPorts");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_r_valid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_r_valid_o))
  else $error("elm_biu_resp: R valid to more than one port");
  a_b_valid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_b_valid_o))
  else $error("elm_biu_resp: B valid to more than one port");
  a_r_no_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_stray)
  else $error("elm_biu_resp: R beat with an ID that has no read open");
  a_b_no_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_stray)
  else $error("elm_biu_resp: B with an ID that has no write open");
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_hold_q |-> r_present)
  else $error("elm_biu_resp: presented R beat withdrawn before it was taken");
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hold_q |-> b_present)
  else $error("elm_biu_resp: presented B withdrawn before it was taken");
  a_r_gen_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_gen_active_q |-> (state_i[r_gen_ext_q] == EntryAnswer))
  else $error("elm_biu_resp: generated R burst for an entry that left Answer");
  a_b_gen_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_gen_active_q |-> (state_i[b_gen_ext_q] == EntryAnswer))
  else $error("elm_biu_resp: generated B for an entry that left Answer");
`endif

endmodule : elm_biu_resp
