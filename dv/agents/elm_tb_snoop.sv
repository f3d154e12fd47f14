// elm_tb_snoop: snoop-channel model of the inclusive cluster L2.
//
// Function: off by default (req_valid low). With +snoop_pct=<percent> it issues random
//   Clean and CleanInvalidate requests on lines of [clean_lo, clean_hi] and Invalidate requests
//   on lines of [inval_lo, inval_hi] (a range the program never writes, since Invalidate
//   discards dirty data). A request stays valid until the core raises req_ready (the model
//   waits for ever if it never does). It checks exactly one response per request, in order,
//   within RspTimeout cycles, and accepts responses with rsp_ready at random.
// Handshakes: req_valid/req_ready, rsp_valid/rsp_ready.
module elm_tb_snoop #(
    parameter type req_t = elm_bus_pkg::elm_snoop_req_t,  // L2 to core
    parameter type rsp_t = elm_bus_pkg::elm_snoop_rsp_t,  // core to L2
    parameter int unsigned RspTimeout = 10000  // cycles from request to response
) (
    input  logic clk_i,   // core clock
    input  logic rst_ni,  // reset, active low
    output req_t req_o,   // snoop request and response ready
    input  rsp_t rsp_i    // request ready and snoop response
);
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  int unsigned     pct = 0;
  longint unsigned clean_lo = 64'h8000_0000;
  longint unsigned clean_hi = 64'h8000_ffff;
  longint unsigned inval_lo = 64'h8000_0000;
  longint unsigned inval_hi = 64'h8000_0fff;
  elm_tb_rng       rng;
  longint unsigned sent_cycle               [$];
  longint unsigned cycle = 0;
  int unsigned     num_req = 0;
  int unsigned     num_rsp = 0;
  int unsigned     num_errors = 0;

  initial begin
    if (!$value$plusargs("snoop_pct=%d", pct)) pct = 0;
    rng = new(64'h5e0e);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      sent_cycle.delete();
    end else begin
      automatic req_t nxt = req_o;
      cycle++;
      if (req_o.req_valid && rsp_i.req_ready) begin
        nxt.req_valid = 1'b0;
        sent_cycle.push_back(cycle);
        num_req++;
      end
      if (req_o.rsp_ready && rsp_i.rsp_valid) begin
        if (sent_cycle.size() == 0) begin
          num_errors++;
          $display("SNOOP: response without an outstanding request");
        end else begin
          void'(sent_cycle.pop_front());
          num_rsp++;
        end
      end
      if (sent_cycle.size() != 0 && cycle - sent_cycle[0] > RspTimeout) begin
        num_errors++;
        $display("SNOOP: no response within %0d cycles", RspTimeout);
        void'(sent_cycle.pop_front());
      end
      if (!nxt.req_valid && pct != 0 && rng.chance(pct)) begin
        automatic int unsigned k = rng.range(0, 2);
        automatic longint unsigned lo = (k == 0) ? inval_lo : clean_lo;
        automatic longint unsigned hi = (k == 0) ? inval_hi : clean_hi;
        nxt.req_valid = 1'b1;
        nxt.op = (k == 0) ? SnoopInvalidate : (k == 1) ? SnoopClean : SnoopCleanInvalidate;
        nxt.addr = axi_addr_t'((lo + 64'(rng.range(0, int'((hi - lo) >> 6))) * 64) & ~64'h3f);
      end
      nxt.rsp_ready = rng.chance(80);
      req_o <= nxt;
    end
  end
endmodule : elm_tb_snoop
