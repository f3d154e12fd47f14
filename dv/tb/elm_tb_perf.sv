// elm_tb_perf: latency monitor of the testbench: branch resolution to correct-path rename.
//
// Function: a mispredicted branch resolves in the cycle the execution unit's redirect is valid
//   (resolve_i, with the correct-path address target_i). The latency of that event is the
//   number of cycles until the first dispatch slot of rename carries a micro-op whose PC is
//   that address (the first correct-path instruction renamed). A newer redirect before then
//   replaces the pending one; a commit flush drops it. An event during which the I-cache sent
//   a read to the bus (icache_read_i: its correct path, or a prefetch, missed) is counted
//   apart: its latency includes the memory's. report() prints the count, minimum, maximum and
//   mean of the latencies of the events without an I-cache read resolved in a cycle range,
//   and the count and maximum of the others.
// Latency and handshakes: passive; cycles are counted as the testbench counts them (rising
//   edges with reset released).
module elm_tb_perf #(
    parameter int unsigned Width = 4  // dispatch slots
) (
    input logic                clk_i,         // core clock
    input logic                rst_ni,        // core reset, active low
    input logic                resolve_i,     // mispredict redirect valid
    input logic [        63:0] target_i,      // correct-path address
    input logic                flush_i,       // commit flush
    input logic [   Width-1:0] dis_valid_i,   // rename dispatch slots valid
    input logic [Width*64-1:0] dis_pc_i,      // PC of each dispatch slot
    input logic                icache_read_i  // I-cache read address valid on its bus port
);
  timeunit 1ps; timeprecision 1ps;

  longint unsigned cycle = 0;
  bit              pending = 1'b0;
  longint unsigned pend_cycle = 0;
  longint unsigned pend_target = 0;
  bit              pend_miss = 1'b0;
  longint unsigned ev_cycle         [$];  // resolution cycle of each completed event
  int unsigned     ev_lat           [$];  // its latency in cycles
  bit              ev_miss          [$];  // an I-cache read was sent during it

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (pending) begin
        if (icache_read_i) pend_miss = 1'b1;
        for (int unsigned i = 0; i < Width; i++) begin
          if (pending && dis_valid_i[i] && dis_pc_i[64*i+:64] == pend_target) begin
            ev_cycle.push_back(pend_cycle);
            ev_lat.push_back(int'(cycle - pend_cycle));
            ev_miss.push_back(pend_miss);
            pending = 1'b0;
          end
        end
      end
      if (flush_i) pending = 1'b0;
      if (resolve_i) begin
        pending = 1'b1;
        pend_cycle = cycle;
        pend_target = target_i;
        pend_miss = icache_read_i;
      end
    end else begin
      pending = 1'b0;
    end
  end

  // Print the events resolved in cycles [lo, hi]; returns the maximum latency of those without
  // an I-cache read (0 if none).
  function automatic int unsigned report(string label, longint unsigned lo, longint unsigned hi);
    int unsigned n = 0;
    int unsigned mn = '1;
    int unsigned mx = 0;
    int unsigned n_miss = 0;
    int unsigned mx_miss = 0;
    longint unsigned sum = 0;
    foreach (ev_lat[i]) begin
      if (ev_cycle[i] >= lo && ev_cycle[i] <= hi && ev_miss[i]) begin
        n_miss++;
        if (ev_lat[i] > mx_miss) mx_miss = ev_lat[i];
      end else if (ev_cycle[i] >= lo && ev_cycle[i] <= hi) begin
        n++;
        sum += longint'(ev_lat[i]);
        if (ev_lat[i] < mn) mn = ev_lat[i];
        if (ev_lat[i] > mx) mx = ev_lat[i];
      end
    end
    if (n == 0) $display("redirect to rename %s: 0 events", label);
    else
      $display(
          "redirect to rename %s: %0d events, min %0d, max %0d, mean %0.2f cycles",
          label,
          n,
          mn,
          mx,
          real'(sum) / real'(n)
      );
    if (n_miss != 0) begin
      $display("redirect to rename %s with an I-cache read: %0d events, max %0d cycles", label,
               n_miss, mx_miss);
    end
    return mx;
  endfunction
endmodule : elm_tb_perf
