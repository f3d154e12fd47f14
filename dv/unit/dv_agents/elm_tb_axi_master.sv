// elm_tb_axi_master: testbench-only AXI4 master that exercises the slave model and the protocol
// checker in their self-test.
//
// Function: phase 1 writes NumTxn random bursts (INCR and WRAP, sizes 1 to 16 bytes, random IDs,
//   write data sometimes ahead of the address) into disjoint 256-byte slots and keeps a
//   reference image; phase 2 reads every slot back with other random bursts and compares each
//   beat's lanes; phase 3 reads and writes error ranges and checks SLVERR and DECERR; phase 4
//   checks that a read and a write the slave was told to drop are never answered. Inject
//   selects one protocol violation for the checker's negative test (0: none, 1: AW payload
//   changed before AWREADY, 2: WLAST one beat early, 3: INCR burst across 4 KiB, 4: WRAP of
//   three beats, 5: RREADY held low for ever is legal and must not fire: not used).
// Handshakes: AXI4 valid/ready; done_o rises when all phases are over, errors counts failures.
module elm_tb_axi_master #(
    parameter type req_t = elm_bus_pkg::elm_axi_req_t,  // master-to-slave channels
    parameter type rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // slave-to-master channels
    parameter int unsigned NumIds = 16,  // IDs used
    parameter int unsigned NumTxn = 200,  // bursts per phase
    parameter int unsigned Inject = 0,  // protocol violation to make (see above)
    parameter longint unsigned Seed = 7  // generator seed
) (
    input  logic clk_i,   // clock
    input  logic rst_ni,  // reset, active low
    output req_t req_o,   // AW, W, AR, B and R ready
    input  rsp_t rsp_i,   // slave responses
    output logic done_o   // all phases finished
);
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  localparam longint unsigned Base = 64'h8010_0000;
  localparam longint unsigned SlvErrBase = 64'h2000_0000;
  localparam longint unsigned DecErrBase = 64'h3000_0000;

  typedef struct {
    axi_ax_t   ax;
    axi_resp_e exp_resp;
  } exp_t;

  elm_tb_rng rng;
  elm_tb_mem ref_mem;
  int unsigned errors = 0;
  axi_ax_t aw_q[$];
  axi_w_t  w_q[$];
  axi_ax_t ar_q[$];
  exp_t    wr_exp[NumIds][$];
  exp_t    rd_exp[NumIds][$];
  int unsigned rd_beat[NumIds];
  int unsigned outstanding = 0;
  int unsigned b_seen = 0;
  int unsigned r_seen = 0;

  function automatic axi_ax_t rand_ax(longint unsigned slot, bit allow_wrap);
    axi_ax_t ax = '0;
    int unsigned size = rng.range(0, 4);
    longint unsigned bytes = 64'd1 << size;
    ax.id = axi_id_t'(rng.range(0, NumIds - 1));
    ax.size = 3'(size);
    ax.cache = AxiCacheWriteBack;
    if (allow_wrap && rng.chance(40)) begin
      int unsigned lens[4] = '{1, 3, 7, 15};
      int unsigned len = lens[rng.range(0, 3)];
      longint unsigned total = bytes * (len + 1);
      ax.burst = AxiBurstWrap;
      ax.len = 8'(len);
      // Any aligned start inside the wrap window, which lies inside the 256-byte slot.
      ax.addr = axi_addr_t'(slot + (64'(rng.range(0, 255)) & ~(total - 1)) +
                            (64'(rng.range(0, int'(total / bytes) - 1)) * bytes));
    end else begin
      longint unsigned off = 64'(rng.range(0, 255));
      longint unsigned max_beats = (256 - (off & ~(bytes - 1))) / bytes;
      ax.burst = AxiBurstIncr;
      ax.len   = 8'(rng.range(0, int'(max_beats) - 1));
      ax.addr  = axi_addr_t'(slot + off);
    end
    return ax;
  endfunction

  function automatic logic [15:0] lanes(axi_ax_t ax, longint unsigned a);
    longint unsigned bytes = 64'd1 << ax.size;
    logic [15:0] m = '0;
    for (longint unsigned b = a; b < (a & ~(bytes - 1)) + bytes; b++) m[b%16] = 1'b1;
    return m;
  endfunction

  function automatic longint unsigned beat_addr(axi_ax_t ax, int unsigned n);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned start = 64'(ax.addr);
    longint unsigned total = bytes * (64'(ax.len) + 1);
    longint unsigned a = (n == 0) ? start : (start & ~(bytes - 1)) + bytes * n;
    if (ax.burst == AxiBurstWrap && a >= (start & ~(total - 1)) + total) a -= total;
    return a;
  endfunction

  // Queue one write burst with random data; the reference image is updated at once (slots are
  // disjoint and every read of a slot starts after all writes have their B).
  task automatic queue_write(axi_ax_t ax, axi_resp_e exp_resp);
    for (int unsigned n = 0; n <= ax.len; n++) begin
      axi_w_t w;
      longint unsigned a = beat_addr(ax, n);
      w.data = {rng.next(), rng.next()};
      w.strb = lanes(ax, a) & 16'(rng.next() | 64'h1 << (a % 16));
      w.last = (n == ax.len);
      if (Inject == 2 && n + 1 == ax.len) w.last = 1'b1;
      if (exp_resp == AxiRespOkay) ref_mem.write128(a, w.data, w.strb);
      w_q.push_back(w);
      if (Inject == 2 && w.last) break;
    end
    aw_q.push_back(ax);
    wr_exp[ax.id].push_back('{ax: ax, exp_resp: exp_resp});
    outstanding++;
  endtask

  task automatic queue_read(axi_ax_t ax, axi_resp_e exp_resp);
    ar_q.push_back(ax);
    rd_exp[ax.id].push_back('{ax: ax, exp_resp: exp_resp});
    outstanding++;
  endtask

  // Wait until fewer than n transactions are outstanding (bounded: a broken set must end).
  task automatic wait_below(int unsigned n);
    int unsigned k = 0;
    while (outstanding > n && k < 20000) begin
      @(posedge clk_i);
      k++;
    end
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned n = 0;
    while (outstanding != 0 && n < limit) begin
      @(posedge clk_i);
      n++;
    end
    if (outstanding != 0) begin
      errors++;
      $display("%m: %0d transactions not answered after %0d cycles", outstanding, limit);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Channel drivers
  // ---------------------------------------------------------------------------------------------
  logic aw_lead;  // let W data run ahead of its address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else begin
      automatic req_t nxt = req_o;
      if (req_o.aw_valid && rsp_i.aw_ready) nxt.aw_valid = 1'b0;
      if (req_o.w_valid && rsp_i.w_ready) nxt.w_valid = 1'b0;
      if (req_o.ar_valid && rsp_i.ar_ready) nxt.ar_valid = 1'b0;
      if (Inject == 1 && req_o.aw_valid && !rsp_i.aw_ready) nxt.aw.addr[4] = ~req_o.aw.addr[4];
      if (!nxt.aw_valid && aw_q.size() != 0 && rng.chance(70)) begin
        nxt.aw = aw_q.pop_front();
        nxt.aw_valid = 1'b1;
      end
      if (!nxt.w_valid && w_q.size() != 0 && rng.chance(70)) begin
        nxt.w = w_q.pop_front();
        nxt.w_valid = 1'b1;
      end
      if (!nxt.ar_valid && ar_q.size() != 0 && rng.chance(70)) begin
        nxt.ar = ar_q.pop_front();
        nxt.ar_valid = 1'b1;
      end
      nxt.b_ready = rng.chance(75);
      nxt.r_ready = rng.chance(75);
      req_o <= nxt;
      // Responses.
      if (rsp_i.b_valid && req_o.b_ready) begin
        b_seen++;
        if (wr_exp[rsp_i.b.id].size() == 0) begin
          errors++;
          $display("%m: unexpected B ID %0d", rsp_i.b.id);
        end else begin
          automatic exp_t e = wr_exp[rsp_i.b.id].pop_front();
          if (rsp_i.b.resp != e.exp_resp) begin
            errors++;
            $display("%m: B resp %0d, expected %0d (addr %h)", rsp_i.b.resp, e.exp_resp, e.ax.addr);
          end
          outstanding--;
        end
      end
      if (rsp_i.r_valid && req_o.r_ready) begin
        r_seen++;
        if (rd_exp[rsp_i.r.id].size() == 0) begin
          errors++;
          $display("%m: unexpected R ID %0d", rsp_i.r.id);
        end else begin
          automatic exp_t e = rd_exp[rsp_i.r.id][0];
          automatic longint unsigned a = beat_addr(e.ax, rd_beat[rsp_i.r.id]);
          automatic logic [15:0] m = lanes(e.ax, a);
          automatic logic [127:0] want = ref_mem.read128(a);
          if (rsp_i.r.resp != e.exp_resp) begin
            errors++;
            $display("%m: R resp %0d, expected %0d (addr %h)", rsp_i.r.resp, e.exp_resp, a);
          end
          for (int b = 0; b < 16; b++) begin
            if (e.exp_resp == AxiRespOkay && m[b] && rsp_i.r.data[8*b+:8] != want[8*b+:8]) begin
              errors++;
              $display("%m: read %h byte %0d = %h, expected %h", a, b, rsp_i.r.data[8*b+:8],
                       want[8*b+:8]);
              break;
            end
          end
          rd_beat[rsp_i.r.id]++;
          if (rsp_i.r.last) begin
            void'(rd_exp[rsp_i.r.id].pop_front());
            rd_beat[rsp_i.r.id] = 0;
            outstanding--;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------
  initial begin
    axi_ax_t ax;
    rng = new(Seed);
    ref_mem = new();
    done_o = 1'b0;
    foreach (rd_beat[i]) rd_beat[i] = 0;
    @(posedge rst_ni);
    repeat (2) @(posedge clk_i);
    // Phase 1: writes.
    for (int unsigned t = 0; t < NumTxn; t++) begin
      ax = rand_ax(Base + 256 * t, 1'b1);
      if (Inject == 3 && t == 3) begin
        ax.burst = AxiBurstIncr;
        ax.size  = 3'd4;
        ax.len   = 8'd3;
        ax.addr  = axi_addr_t'(Base + 4096 - 32);
      end
      if (Inject == 4 && t == 3) begin
        ax.burst = AxiBurstWrap;
        ax.len   = 8'd2;
        ax.addr  = axi_addr_t'({ax.addr[55:4], 4'h0}) & ~(axi_addr_t'((64'd1 << ax.size) - 1));
      end
      queue_write(ax, AxiRespOkay);
      wait_below(12);
    end
    wait_idle(20000);
    // Phase 2: read back.
    for (int unsigned t = 0; t < NumTxn; t++) begin
      queue_read(rand_ax(Base + 256 * t, 1'b1), AxiRespOkay);
      wait_below(12);
    end
    wait_idle(20000);
    // Phase 3: error responses.
    for (int unsigned t = 0; t < 8; t++) begin
      queue_read(rand_ax(SlvErrBase + 256 * t, 1'b1), AxiRespSlverr);
      queue_read(rand_ax(DecErrBase + 256 * t, 1'b1), AxiRespDecerr);
      queue_write(rand_ax(SlvErrBase + 256 * t, 1'b1), AxiRespSlverr);
      queue_write(rand_ax(DecErrBase + 256 * t, 1'b1), AxiRespDecerr);
    end
    wait_idle(20000);
    // Phase 4: the slave drops the read of Base and the B of the write to Base + 256.
    ax = rand_ax(Base, 1'b0);
    ax.addr = axi_addr_t'(Base);
    ax.len = 0;
    queue_read(ax, AxiRespOkay);
    ax.addr = axi_addr_t'(Base + 256);
    queue_write(ax, AxiRespOkay);
    repeat (2000) @(posedge clk_i);
    if (outstanding != 2) begin
      errors++;
      $display("%m: %0d dropped transactions outstanding, expected 2", outstanding);
    end
    done_o = 1'b1;
  end
endmodule : elm_tb_axi_master
