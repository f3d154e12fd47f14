// elm_biu_table: external-ID table, local-ID busy bits and response timers of the bus interface.
//
// Function: one entry per external AXI ID (state, read/write, requester port and local ID, beats
//   still owed, burst started, write data complete, final response arrived, late response seen,
//   16-bit timer). Entries change only on the one-cycle events from elm_biu (allocation, last W
//   accepted, master handshakes) and from elm_biu_resp (delivery, discard, generated answer).
//   Busy bits mark every (port, direction, local ID) with a transaction open toward the requester.
//   Timers: started at allocation (the AR or AW accept), restarted by each R beat on the master,
//   stopped by the final response, paused while the BIU back-pressures the response channel. An
//   Active entry whose timer reached timeout, or any Active entry still waiting while abandon_i
//   is high, expires (lowest ID first, one per cycle) and moves to Answer; timeout_o reports it,
//   with the transaction's address, one cycle later.
// Latency: all outputs come from flops; the events take effect at the next clock edge.
// Handshakes: none (events are single-cycle strobes, checked against the entry state below).
module elm_biu_table #(
    parameter int unsigned NumIds = 16,  // external IDs, power of two, 2..16
    parameter int unsigned NumPorts = 4,  // requester ports, 1..elm_biu_pkg::MaxBiuPorts
    // Derived widths (not to be set)
    localparam int unsigned ExtIdWidth = elm_cfg_pkg::idx_width(NumIds),  // external ID index
    localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumPorts),  // port index
    localparam int unsigned NumLids = 2 ** elm_bus_pkg::AxiIdWidth  // local IDs per direction
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Configuration ------------------------------------------------------------------------
    input logic [15:0] timeout_i,  // response timeout, 0 = off
    // ---- Allocation (from the AR and AW arbiters) ---------------------------------------------
    input logic alloc_rd_i,  // read allocated this cycle
    input logic [ExtIdWidth-1:0] alloc_rd_ext_i,  // its external ID
    input logic [PortIdxWidth-1:0] alloc_rd_port_i,  // its requester port
    input elm_bus_pkg::axi_id_t alloc_rd_lid_i,  // its local ID
    input logic [7:0] alloc_rd_len_i,  // its burst length minus one
    input elm_bus_pkg::axi_addr_t alloc_rd_addr_i,  // its address
    input logic alloc_wr_i,  // write allocated this cycle
    input logic [ExtIdWidth-1:0] alloc_wr_ext_i,  // its external ID
    input logic [PortIdxWidth-1:0] alloc_wr_port_i,  // its requester port
    input elm_bus_pkg::axi_id_t alloc_wr_lid_i,  // its local ID
    input elm_bus_pkg::axi_addr_t alloc_wr_addr_i,  // its address
    // ---- Safe-state drain ---------------------------------------------------------------------
    input logic abandon_i,  // drain bound ended: every waiting entry expires
    // ---- Write data ---------------------------------------------------------------------------
    input logic w_done_i,  // last W beat accepted
    input logic [ExtIdWidth-1:0] w_done_ext_i,  // external ID of that write
    // ---- Master response channels ---------------------------------------------------------------
    input logic mst_r_hs_i,  // R beat accepted on the master
    input logic [ExtIdWidth-1:0] mst_r_ext_i,  // its external ID
    input logic mst_r_last_i,  // it is the last beat
    input logic mst_r_ready_i,  // master RREADY (timer pause)
    input logic mst_b_hs_i,  // B accepted on the master
    input logic [ExtIdWidth-1:0] mst_b_ext_i,  // its external ID
    input logic mst_b_ready_i,  // master BREADY (timer pause)
    // ---- Heads of the response slices (their entries do not expire) ---------------------------
    input logic r_head_valid_i,  // R slice holds a beat
    input logic [ExtIdWidth-1:0] r_head_ext_i,  // external ID of that beat
    input logic b_head_valid_i,  // B slice holds a response
    input logic [ExtIdWidth-1:0] b_head_ext_i,  // external ID of that response
    // ---- Response events (from elm_biu_resp) ----------------------------------------------------
    input logic r_dlv_i,  // slave R beat delivered
    input logic [ExtIdWidth-1:0] r_dlv_ext_i,  // its external ID
    input logic r_dlv_last_i,  // it was the last beat
    input logic r_drop_i,  // late R beat discarded
    input logic [ExtIdWidth-1:0] r_drop_ext_i,  // its external ID
    input logic r_drop_last_i,  // it was the last beat
    input logic r_gen_done_i,  // generated R burst finished
    input logic [ExtIdWidth-1:0] r_gen_ext_i,  // its external ID
    input logic b_dlv_i,  // slave B delivered
    input logic [ExtIdWidth-1:0] b_dlv_ext_i,  // its external ID
    input logic b_drop_i,  // late B discarded
    input logic [ExtIdWidth-1:0] b_drop_ext_i,  // its external ID
    input logic b_gen_done_i,  // generated B accepted
    input logic [ExtIdWidth-1:0] b_gen_ext_i,  // its external ID
    // ---- Table contents -------------------------------------------------------------------------
    output elm_biu_pkg::biu_entry_e [NumIds-1:0] state_o,  // entry state
    output logic [NumIds-1:0] write_o,  // entry holds a write
    output logic [NumIds-1:0][PortIdxWidth-1:0] port_o,  // requester port
    output elm_bus_pkg::axi_id_t [NumIds-1:0] lid_o,  // requester's local ID
    output logic [NumIds-1:0][7:0] rem_o,  // R beats owed minus one
    output logic [NumIds-1:0] started_o,  // R burst partly delivered
    output logic [NumIds-1:0] w_done_o,  // write: last W beat accepted from the requester
    output elm_bus_pkg::axi_addr_t [NumIds-1:0] addr_o,  // transaction address
    // ---- Local-ID busy bits ---------------------------------------------------------------------
    output logic [NumPorts-1:0][NumLids-1:0] busy_rd_o,  // read open per local ID
    output logic [NumPorts-1:0][NumLids-1:0] busy_wr_o,  // write open per local ID
    // ---- Timeout event --------------------------------------------------------------------------
    output elm_biu_pkg::biu_timeout_t timeout_o  // one cycle per timed-out transaction
);

  import elm_biu_pkg::*;

  localparam int unsigned TimerWidth = 16;

  typedef logic [ExtIdWidth-1:0] ext_id_t;
  typedef logic [TimerWidth-1:0] timer_t;

  localparam timer_t TimerMax = '1;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  biu_entry_e [NumIds-1:0] state_q;
  biu_entry_e [NumIds-1:0] state_d;
  logic [NumIds-1:0] started_q;
  logic [NumIds-1:0] started_d;
  logic [NumIds-1:0] late_q;  // late response complete while in Answer
  logic [NumIds-1:0] late_d;
  logic [NumIds-1:0] w_done_q;  // write: last W beat accepted
  logic [NumIds-1:0] w_done_d;
  logic [NumIds-1:0] arrived_q;  // final R beat or B accepted on the master
  logic [NumIds-1:0] arrived_d;
  timer_t [NumIds-1:0] timer_q;
  timer_t [NumIds-1:0] timer_d;
  // Datapath fields, loaded at allocation (meaningful only while the entry is not Free).
  logic [NumIds-1:0] write_q;
  logic [NumIds-1:0][PortIdxWidth-1:0] port_q;
  elm_bus_pkg::axi_id_t [NumIds-1:0] lid_q;
  elm_bus_pkg::axi_addr_t [NumIds-1:0] addr_q;
  logic [NumIds-1:0][7:0] rem_q;
  logic [NumIds-1:0][7:0] rem_d;
  logic [NumIds-1:0] rem_en;
  // Busy bits and timeout event.
  logic [NumPorts-1:0][NumLids-1:0] busy_rd_q;
  logic [NumPorts-1:0][NumLids-1:0] busy_rd_d;
  logic [NumPorts-1:0][NumLids-1:0] busy_wr_q;
  logic [NumPorts-1:0][NumLids-1:0] busy_wr_d;
  biu_timeout_t timeout_event_q;
  biu_timeout_t timeout_event_d;

  // ---------------------------------------------------------------------------------------------
  // Timer control and expiry selection
  // ---------------------------------------------------------------------------------------------
  logic timer_on;
  logic [NumIds-1:0] waiting;  // Active entry waiting for the slave (AW, W, R or B)
  logic [NumIds-1:0] counting;  // its timer advances this cycle
  logic [NumIds-1:0] head_block;  // its response is at a slice head
  logic [NumIds-1:0] expire_cand;  // timer reached the timeout
  logic [NumIds-1:0] expire_hit;  // the one entry that expires this cycle
  ext_id_t expire_idx;
  logic expire_valid;

  // timeout_i is used as it comes: it is a register outside (in elm_core the safety unit's
  // msafebto flop). A copy here would be a flop fed straight from the port, with no logic to
  // cover the clock skew for hold at the fast corner, and no gain for setup: the compare and the
  // expiry choice fit in the input's half of the period.
  assign timer_on = (timeout_i != '0);

  for (genvar e = 0; e < NumIds; e++) begin : gen_timer_ctrl
    // A write waits from its AW accept: an AW or W that the slave never accepts also times out.
    assign waiting[e] = (state_q[e] == EntryActive) & ~arrived_q[e];
    assign counting[e] = waiting[e] & timer_on & (write_q[e] ? mst_b_ready_i : mst_r_ready_i);
    assign head_block[e] = (r_head_valid_i & (r_head_ext_i == ext_id_t'(e)))
                         | (b_head_valid_i & (b_head_ext_i == ext_id_t'(e)));
    assign expire_cand[e] = waiting[e] & ~head_block[e]
                          & ((timer_on & (timer_q[e] >= timeout_i)) | abandon_i);
    assign expire_hit[e] = expire_valid & (expire_idx == ext_id_t'(e));
  end

  elm_prio_enc #(
      .N(NumIds)
  ) u_expire_enc (
      .in_i   (expire_cand),
      .idx_o  (expire_idx),
      .valid_o(expire_valid)
  );

  always_comb begin : timeout_event_next
    timeout_event_d       = '0;
    timeout_event_d.valid = expire_valid;
    timeout_event_d.write = write_q[expire_idx];
    timeout_event_d.port  = biu_port_t'(port_q[expire_idx]);
    timeout_event_d.id    = lid_q[expire_idx];
    timeout_event_d.addr  = addr_q[expire_idx];
  end

  // ---------------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumIds; e++) begin : gen_entry
    logic alloc_rd_hit;
    logic alloc_wr_hit;
    logic r_dlv_hit;
    logic r_drop_last_hit;
    logic b_dlv_hit;
    logic b_drop_hit;
    logic gen_done_hit;
    logic late_done_hit;  // the late response ends this cycle
    logic mst_r_hit;
    logic mst_b_hit;
    logic w_done_hit;

    assign alloc_rd_hit = alloc_rd_i & (alloc_rd_ext_i == ext_id_t'(e));
    assign alloc_wr_hit = alloc_wr_i & (alloc_wr_ext_i == ext_id_t'(e));
    assign r_dlv_hit = r_dlv_i & (r_dlv_ext_i == ext_id_t'(e));
    assign r_drop_last_hit = r_drop_i & r_drop_last_i & (r_drop_ext_i == ext_id_t'(e));
    assign b_dlv_hit = b_dlv_i & (b_dlv_ext_i == ext_id_t'(e));
    assign b_drop_hit = b_drop_i & (b_drop_ext_i == ext_id_t'(e));
    assign gen_done_hit    = (r_gen_done_i & (r_gen_ext_i == ext_id_t'(e)))
                           | (b_gen_done_i & (b_gen_ext_i == ext_id_t'(e)));
    assign late_done_hit = r_drop_last_hit | b_drop_hit;
    assign mst_r_hit = mst_r_hs_i & (mst_r_ext_i == ext_id_t'(e));
    assign mst_b_hit = mst_b_hs_i & (mst_b_ext_i == ext_id_t'(e));
    assign w_done_hit = w_done_i & (w_done_ext_i == ext_id_t'(e));

    // State: Free -> Active -> Free, or Active -> Answer -> (Quarantine ->) Free.
    always_comb begin : state_next
      state_d[e] = state_q[e];
      late_d[e]  = late_q[e];
      unique case (state_q[e])
        EntryFree: begin
          if (alloc_rd_hit || alloc_wr_hit) begin
            state_d[e] = EntryActive;
          end
        end
        EntryActive: begin
          if ((r_dlv_hit && r_dlv_last_i) || b_dlv_hit) begin
            state_d[e] = EntryFree;
          end else if (expire_hit[e]) begin
            state_d[e] = EntryAnswer;
            late_d[e]  = 1'b0;
          end
        end
        EntryAnswer: begin
          if (gen_done_hit) begin
            state_d[e] = (late_q[e] || late_done_hit) ? EntryFree : EntryQuarantine;
          end else if (late_done_hit) begin
            late_d[e] = 1'b1;
          end
        end
        EntryQuarantine: begin
          if (late_done_hit) begin
            state_d[e] = EntryFree;
          end
        end
        default: begin
          state_d[e] = EntryFree;
        end
      endcase
    end

    // Burst started: set by a delivered beat that is not the last, cleared when the requester
    // has the whole burst (delivered last beat or generated remainder).
    always_comb begin : started_next
      started_d[e] = started_q[e];
      if (alloc_rd_hit || alloc_wr_hit) begin
        started_d[e] = 1'b0;
      end else if (r_dlv_hit) begin
        started_d[e] = ~r_dlv_last_i;
      end else if (gen_done_hit) begin
        started_d[e] = 1'b0;
      end
    end

    // Beats owed: loaded with the burst length, one less per delivered beat.
    always_comb begin : rem_next
      rem_en[e] = 1'b0;
      rem_d[e]  = rem_q[e] - 8'd1;
      if (alloc_rd_hit) begin
        rem_en[e] = 1'b1;
        rem_d[e]  = alloc_rd_len_i;
      end else if (r_dlv_hit && !r_dlv_last_i) begin
        rem_en[e] = 1'b1;
      end
    end

    // Write data complete and final response arrived.
    always_comb begin : flags_next
      w_done_d[e]  = w_done_q[e];
      arrived_d[e] = arrived_q[e];
      if (alloc_rd_hit || alloc_wr_hit) begin
        w_done_d[e]  = 1'b0;
        arrived_d[e] = 1'b0;
      end else begin
        if (w_done_hit) begin
          w_done_d[e] = 1'b1;
        end
        if ((mst_r_hit && mst_r_last_i) || mst_b_hit) begin
          arrived_d[e] = 1'b1;
        end
      end
    end

    // Timer: restart on allocation and on every R beat; saturating count.
    always_comb begin : timer_next
      timer_d[e] = timer_q[e];
      if (alloc_rd_hit || alloc_wr_hit || mst_r_hit) begin
        timer_d[e] = '0;
      end else if (counting[e] && (timer_q[e] != TimerMax)) begin
        timer_d[e] = timer_q[e] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
      if (!rst_ni) begin
        state_q[e]   <= EntryFree;
        started_q[e] <= 1'b0;
        late_q[e]    <= 1'b0;
        w_done_q[e]  <= 1'b0;
        arrived_q[e] <= 1'b0;
        timer_q[e]   <= '0;
      end else begin
        state_q[e]   <= state_d[e];
        started_q[e] <= started_d[e];
        late_q[e]    <= late_d[e];
        w_done_q[e]  <= w_done_d[e];
        arrived_q[e] <= arrived_d[e];
        timer_q[e]   <= timer_d[e];
      end
    end

    // Requester fields: loaded at allocation.
    always_ff @(posedge clk_i) begin : alloc_regs
      if (alloc_rd_hit) begin
        write_q[e] <= 1'b0;
        port_q[e]  <= alloc_rd_port_i;
        lid_q[e]   <= alloc_rd_lid_i;
        addr_q[e]  <= alloc_rd_addr_i;
      end else if (alloc_wr_hit) begin
        write_q[e] <= 1'b1;
        port_q[e]  <= alloc_wr_port_i;
        lid_q[e]   <= alloc_wr_lid_i;
        addr_q[e]  <= alloc_wr_addr_i;
      end
    end

    always_ff @(posedge clk_i) begin : rem_regs
      if (rem_en[e]) begin
        rem_q[e] <= rem_d[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Local-ID busy bits: set at allocation, cleared when the requester has its final response
  // ---------------------------------------------------------------------------------------------
  logic    clr_rd;
  ext_id_t clr_rd_ext;
  logic    clr_wr;
  ext_id_t clr_wr_ext;

  // A slave delivery and a generated answer never share a cycle on one channel.
  assign clr_rd     = (r_dlv_i & r_dlv_last_i) | r_gen_done_i;
  assign clr_rd_ext = r_dlv_i ? r_dlv_ext_i : r_gen_ext_i;
  assign clr_wr     = b_dlv_i | b_gen_done_i;
  assign clr_wr_ext = b_dlv_i ? b_dlv_ext_i : b_gen_ext_i;

  always_comb begin : busy_next
    busy_rd_d = busy_rd_q;
    busy_wr_d = busy_wr_q;
    if (clr_rd) begin
      busy_rd_d[port_q[clr_rd_ext]][lid_q[clr_rd_ext]] = 1'b0;
    end
    if (clr_wr) begin
      busy_wr_d[port_q[clr_wr_ext]][lid_q[clr_wr_ext]] = 1'b0;
    end
    if (alloc_rd_i) begin
      busy_rd_d[alloc_rd_port_i][alloc_rd_lid_i] = 1'b1;
    end
    if (alloc_wr_i) begin
      busy_wr_d[alloc_wr_port_i][alloc_wr_lid_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : misc_regs
    if (!rst_ni) begin
      busy_rd_q       <= '0;
      busy_wr_q       <= '0;
      timeout_event_q <= '0;
    end else begin
      busy_rd_q       <= busy_rd_d;
      busy_wr_q       <= busy_wr_d;
      timeout_event_q <= timeout_event_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign state_o   = state_q;
  assign write_o   = write_q;
  assign port_o    = port_q;
  assign lid_o     = lid_q;
  assign rem_o     = rem_q;
  assign started_o = started_q;
  assign w_done_o  = w_done_q;
  assign addr_o    = addr_q;
  assign busy_rd_o = busy_rd_q;
  assign busy_wr_o = busy_wr_q;
  assign timeout_o = timeout_event_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(
          NumIds
      ) || NumIds < 2 || NumIds > elm_cfg_pkg::MaxAxiIds) begin : gen_chk_ids
    $fatal(1, "elm_biu_table: NumIds must be a power of two from 2 to 16");
  end
  if (NumPorts < 1 || NumPorts > MaxBiuPorts) begin : gen_chk_ports
    $fatal(1, "elm_biu_table: NumPorts must be 1 to elm_biu_pkg::MaxBiuPorts");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Count of open (port, direction, local ID) pairs against the entries that owe an answer.
  logic [NumIds-1:0] owes_answer;
  for (genvar e = 0; e < NumIds; e++) begin : gen_owes
    assign owes_answer[e] = (state_q[e] == EntryActive) | (state_q[e] == EntryAnswer);
  end

  a_alloc_rd_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_rd_i |-> (state_q[alloc_rd_ext_i] == EntryFree))
  else $error("elm_biu_table: read allocated to an external ID in use");
  a_alloc_wr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_wr_i |-> (state_q[alloc_wr_ext_i] == EntryFree))
  else $error("elm_biu_table: write allocated to an external ID in use");
  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_rd_i && alloc_wr_i) |-> (alloc_rd_ext_i != alloc_wr_ext_i))
  else $error("elm_biu_table: one external ID allocated to a read and a write");
  a_alloc_rd_lid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_rd_i |-> !busy_rd_q[alloc_rd_port_i][alloc_rd_lid_i])
  else $error("elm_biu_table: read allocated on a busy local ID");
  a_alloc_wr_lid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_wr_i |-> !busy_wr_q[alloc_wr_port_i][alloc_wr_lid_i])
  else $error("elm_biu_table: write allocated on a busy local ID");
  a_r_dlv_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_dlv_i |-> ((state_q[r_dlv_ext_i] == EntryActive) && !write_q[r_dlv_ext_i]))
  else $error("elm_biu_table: R beat delivered for an entry that is not an open read");
  a_r_dlv_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_dlv_i |-> (r_dlv_last_i == (rem_q[r_dlv_ext_i] == 8'd0)))
  else $error("elm_biu_table: RLAST from the slave does not match the burst length");
  a_r_drop_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_drop_i |-> (((state_q[r_drop_ext_i] == EntryAnswer)
                   || (state_q[r_drop_ext_i] == EntryQuarantine)) && !write_q[r_drop_ext_i]))
  else $error("elm_biu_table: R beat discarded for an entry that did not time out");
  a_r_gen_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_gen_done_i |-> ((state_q[r_gen_ext_i] == EntryAnswer) && !write_q[r_gen_ext_i]))
  else $error("elm_biu_table: generated R answer for an entry not in Answer");
  a_b_dlv_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_dlv_i |-> ((state_q[b_dlv_ext_i] == EntryActive) && write_q[b_dlv_ext_i]))
  else $error("elm_biu_table: B delivered for an entry that is not an open write");
  a_b_drop_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_drop_i |-> (((state_q[b_drop_ext_i] == EntryAnswer)
                   || (state_q[b_drop_ext_i] == EntryQuarantine)) && write_q[b_drop_ext_i]))
  else $error("elm_biu_table: B discarded for an entry that did not time out");
  a_b_gen_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_gen_done_i |-> ((state_q[b_gen_ext_i] == EntryAnswer) && write_q[b_gen_ext_i]))
  else $error("elm_biu_table: generated B answer for an entry not in Answer");
  a_r_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_dlv_i && r_gen_done_i))
  else $error("elm_biu_table: slave R beat and generated R beat in one cycle");
  a_b_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(b_dlv_i && b_gen_done_i))
  else $error("elm_biu_table: slave B and generated B in one cycle");
  a_w_done_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_done_i |-> (write_q[w_done_ext_i] && !w_done_q[w_done_ext_i]
                  && (state_q[w_done_ext_i] != EntryFree)))
  else $error("elm_biu_table: last W beat for an entry that is not an open write");
  a_busy_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(
      busy_rd_q
  ) + $countones(
      busy_wr_q
  )) == $countones(
      owes_answer
  ))
  else $error("elm_biu_table: busy bits do not match the entries that owe an answer");
  a_timeout_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(expire_hit))
  else $error("elm_biu_table: more than one entry expires in a cycle");

  for (genvar e = 0; e < NumIds; e++) begin : gen_entry_chk
    a_busy_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      owes_answer[e] |-> (write_q[e] ? busy_wr_q[port_q[e]][lid_q[e]]
                                     : busy_rd_q[port_q[e]][lid_q[e]]))
    else $error("elm_biu_table: entry owes an answer but its local ID is not busy");
    a_started_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q[e] |-> (!write_q[e] && owes_answer[e]))
    else $error("elm_biu_table: started flag on an entry that is not an open read");
  end
`endif

endmodule : elm_biu_table
