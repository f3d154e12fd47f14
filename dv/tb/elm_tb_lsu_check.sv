// elm_tb_lsu_check: device-space read checks, fence-order check and LSU case counters.
//
// Function: (1) Every AXI read of device space (an address outside main memory) is counted and
//   must be a single beat with AxCACHE 0 from the bus interface's device port, the device load
//   performed at the ROB head (printed in every log; any other read fails the test). With
//   +dev_read_count the number of such reads must equal the number of retired loads of device
//   addresses on the trace (machine mode without translation: the trace address is physical),
//   and each retired load of the AXI model's read-sensitive register (+dev_count_reg) must
//   return its own read count: 1 for the first, one more for each load after it.
//   (2) +fence_probe=LO:HI names lines that only loads behind a FENCE read: at the AR handshake
//   of a demand read of such a line the store queue must hold no committed store (every store
//   older than the fence has been written). (3) Counters of LSU cases, printed in every log;
//   +lsu_case=NAME[,NAME...] fails each named counter that stayed zero. Core signals by
//   hierarchical reference (u_dut, u_perf).
// Latency and handshakes: passive; report() prints and returns the number of failed checks.
module elm_tb_lsu_check #(
    parameter int unsigned RetireWidth = 4,  // trace slots
    parameter int unsigned NumAgus = 2,  // LSU address pipes
    parameter int unsigned NumLq = 32,  // load-queue entries
    parameter longint unsigned MemBase = 64'h8000_0000,  // main memory
    parameter longint unsigned MemSize = 64'h8000_0000  // ... its size in bytes
) (
    input logic                                        clk_i,      // core clock
    input logic                                        rst_ni,     // core reset, active low
    input elm_bus_pkg::elm_axi_req_t                   axi_req_i,  // core's AXI master port
    input elm_bus_pkg::elm_axi_rsp_t                   axi_rsp_i,  // ... and its responses
    input elm_pkg::trace_t           [RetireWidth-1:0] trace_i     // retire trace
);
  timeunit 1ps; timeprecision 1ps;
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_lsu_pkg::*;

  localparam int unsigned LineLsb = 6;
  localparam int unsigned SrcDemand = 1;  // elm_tb_perf's read source of a demand load

  function automatic bit in_ram(longint unsigned a);
    return a >= MemBase && a - MemBase < MemSize;
  endfunction

  longint unsigned cycle = 0;

  // ---------------------------------------------------------------------------------------------
  // Device-space reads
  // ---------------------------------------------------------------------------------------------
  longint unsigned dev_reads = 0;  // AXI reads of device space
  longint unsigned dev_bad = 0;  // ... not a single non-cacheable beat of the device port
  longint unsigned dev_loads = 0;  // retired loads of device addresses
  longint unsigned reg_loads = 0;  // retired loads of the read-sensitive register
  longint unsigned reg_bad = 0;  // ... whose value was not their read count

  always @(posedge clk_i) begin : dev_read_check
    if (rst_ni) begin
      cycle++;
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready && !in_ram(64'(axi_req_i.ar.addr))) begin
        automatic int unsigned id = int'(axi_req_i.ar.id);
        automatic
        bit
        dev_port = id < $size(
            u_dut.u_biu.u_table.port_q
        ) && int'(u_dut.u_biu.u_table.port_q[id]) == int'(u_dut.BiuPortDevice);
        dev_reads++;
        if (axi_req_i.ar.len != 0 || axi_req_i.ar.cache != 0 || !dev_port) begin
          dev_bad++;
          // Not a diagnostic line of the runner: the count at the end is the failure reason.
          if (dev_bad <= 8) begin
            $display("device-space read: cycle %0d: AR %h len %0d size %0d burst %0d cache %h %s",
                     cycle, axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size,
                     axi_req_i.ar.burst, axi_req_i.ar.cache,
                     $sformatf("prot %0d, %s port", axi_req_i.ar.prot,
                               dev_port ? "device" : "not the device"));
          end
        end
      end
      for (int unsigned i = 0; i < RetireWidth; i++) begin
        if (trace_i[i].valid && !trace_i[i].trap && trace_i[i].mem_valid && !trace_i[i].mem_we &&
            !in_ram(
                64'(trace_i[i].mem_addr)
            )) begin
          dev_loads++;
          if ((64'(trace_i[i].mem_addr) & ~64'h7) == u_axi.dev_count_addr) begin
            reg_loads++;
            if (trace_i[i].rd_wdata != reg_loads) begin
              reg_bad++;
              if (reg_bad <= 8) begin
                $display("device register: cycle %0d: load %0d at pc %h returned %0d", cycle,
                         reg_loads, trace_i[i].pc, trace_i[i].rd_wdata);
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fence order: reads of +fence_probe lines with committed stores still queued
  // ---------------------------------------------------------------------------------------------
  longint unsigned probe_lo = 1;
  longint unsigned probe_hi = 0;
  bit probe_on = 1'b0;
  longint unsigned probe_reads = 0;  // demand reads of probe lines
  longint unsigned probe_early = 0;  // ... with committed stores in the store queue
  int unsigned probe_most = 0;  // most committed stores queued at such a read

  initial begin
    string v;
    if ($value$plusargs("fence_probe=%s", v)) begin
      probe_on = 1'b1;
      if ($sscanf(v, "%h:%h", probe_lo, probe_hi) != 2) begin
        probe_lo = 1;
        probe_hi = 0;
      end
    end
  end

  always @(posedge clk_i) begin : fence_probe_check
    if (rst_ni && probe_on && axi_req_i.ar_valid && axi_rsp_i.ar_ready &&
        64'(axi_req_i.ar.addr) >= probe_lo && 64'(axi_req_i.ar.addr) <= probe_hi &&
        int'(u_perf.read_source(
            int'(axi_req_i.ar.id)
        )) == SrcDemand) begin
      automatic int unsigned queued = 0;
      for (int unsigned e = 0; e < $size(u_dut.u_lsu.u_sq.valid_q); e++) begin
        if (u_dut.u_lsu.u_sq.valid_q[e] && u_dut.u_lsu.u_sq.committed_q[e]) queued++;
      end
      probe_reads++;
      if (queued != 0) begin
        probe_early++;
        if (queued > probe_most) probe_most = queued;
        if (probe_early <= 8) begin
          $display("fence order: cycle %0d: read of %h behind a fence, %0d committed %s", cycle,
                   axi_req_i.ar.addr, queued, "stores still in the store queue");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // LSU case counters
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumCases = 8;
  typedef enum int unsigned {
    LcDevBranch = 0,
    LcDevFlush  = 1,
    LcFaultKill = 2,
    LcInvDc1    = 3,
    LcDevMarked = 4,
    LcFenceFull = 5,
    LcStaleAmo  = 6,
    LcAmoStWait = 7
  } lsu_case_e;

  longint unsigned case_cnt[NumCases];
  bit issue_marked[NumLq];  // marked on an invalidation while waiting for its first pass
  bit dev_seen_q[NumLq];

  function automatic string case_name(int unsigned i);
    unique case (i)
      LcDevBranch: return "dev_dc1_branch";  // first-pass device load killed in DC1 by a branch
      LcDevFlush: return "dev_dc1_flush";  // ... by a commit flush
      LcFaultKill: return "fault_dc1_kill";  // first-pass faulting or TLB-miss load killed in DC1
      LcInvDc1: return "inv_load_dc1";  // line invalidated with a load of it in DC1
      LcDevMarked: return "dev_issue_marked";  // marked before its first pass, then a device load
      LcFenceFull: return "fence_full_sq";  // head fence checked with a full SQ at its position
      LcStaleAmo: return "stale_amo";  // LR/AMO in DC2 with a stale PipeAmo in an invalid stage
      default: return "amo_store_wait";  // AMO drained but for a committed store not yet written
    endcase
  endfunction

  initial begin
    foreach (case_cnt[i]) case_cnt[i] = 0;
    foreach (issue_marked[e]) issue_marked[e] = 1'b0;
    foreach (dev_seen_q[e]) dev_seen_q[e] = 1'b0;
  end

  always @(posedge clk_i) begin : lsu_cases
    if (!rst_ni) begin
      foreach (issue_marked[e]) issue_marked[e] = 1'b0;
      foreach (dev_seen_q[e]) dev_seen_q[e] = 1'b0;
    end else begin
      for (int unsigned p = 0; p < NumAgus; p++) begin
        automatic
        bit
        first = u_dut.u_lsu.s1_vld_q[p] && u_dut.u_lsu.s1_q[p].op == PipeLoad &&
            !u_dut.u_lsu.s1_q[p].replay;
        automatic bit killed = !u_dut.u_lsu.s2_vld_d[p];
        if (first && killed && u_dut.u_lsu.s1x[p].dev && !u_dut.u_lsu.s1x[p].exc_valid) begin
          if (u_dut.u_lsu.flush_i) case_cnt[LcDevFlush]++;
          else case_cnt[LcDevBranch]++;
        end
        if (first && killed && (u_dut.u_lsu.s1x[p].exc_valid || u_dut.u_lsu.s1x[p].xl_retry)) begin
          case_cnt[LcFaultKill]++;
        end
        if (u_dut.dc_snoop_inv.valid && u_dut.u_lsu.s1_vld_q[p] &&
            u_dut.u_lsu.s1_q[p].op == PipeLoad &&
            u_dut.u_lsu.s1x[p].pa[PAddrWidth-1:LineLsb] ==
            u_dut.dc_snoop_inv.line[PAddrWidth-1:LineLsb]) begin
          case_cnt[LcInvDc1]++;
        end
        if (u_dut.u_lsu.s2_vld_q[p] && u_dut.u_lsu.s2_q[p].op == PipeAmo) begin
          for (int unsigned q = 0; q < NumAgus; q++) begin
            if (q != p && !u_dut.u_lsu.s2_vld_q[q] && u_dut.u_lsu.s2_q[q].op == PipeAmo) begin
              case_cnt[LcStaleAmo]++;
            end
          end
        end
      end
      // A load marked on a line invalidation while it waited for its first pass (LqIssue),
      // which that pass then finds to be a device access.
      for (int unsigned e = 0; e < NumLq; e++) begin
        automatic bit dev = u_dut.u_lsu.u_lq.valid_q[e] && u_dut.u_lsu.u_lq.dev_q[e];
        if (!u_dut.u_lsu.u_lq.valid_q[e] || u_dut.u_lsu.flush_i) issue_marked[e] = 1'b0;
        if (dev && !dev_seen_q[e] && issue_marked[e]) case_cnt[LcDevMarked]++;
        if (u_dut.u_lsu.u_lq.snoop_valid_i && u_dut.u_lsu.u_lq.snoop_mark[e] &&
            u_dut.u_lsu.u_lq.valid_q[e] && 3'(u_dut.u_lsu.u_lq.state_q[e]) == 3'(LqIssue)) begin
          issue_marked[e] = 1'b1;
        end
        dev_seen_q[e] = dev;
      end
      if (u_dut.u_lsu.fq_valid_q[u_dut.u_lsu.fq_head_q] && u_dut.u_lsu.sq_full && $bits(
              u_dut.u_lsu.sq_head_idx
          )'(u_dut.u_lsu.fq_sq_q[u_dut.u_lsu.fq_head_q]) == u_dut.u_lsu.sq_head_idx) begin
        case_cnt[LcFenceFull]++;
      end
      // Cycles in which the head sequencer's AMO waits only for older committed stores.
      if (u_dut.u_lsu.hu_busy && u_dut.u_lsu.hu_kind == elm_mem_pkg::HkAmo &&
          u_dut.u_lsu.hu_quiet && u_dut.u_lsu.hu_pipes_empty && !u_dut.u_lsu.sq_drained) begin
        case_cnt[LcAmoStWait]++;
      end
    end
  end

  // Print the checks and counters; returns the number of failed checks.
  function automatic int unsigned report();
    int unsigned bad = 0;
    string want;
    string names[$];
    longint unsigned counts[$];
    bit named[$];
    string line = "lsu cases:";
    foreach (case_cnt[i]) line = {line, $sformatf(" %s %0d", case_name(i), case_cnt[i])};
    $display("%s", line);
    $display("device-space reads: %0d, %0d of them not a single non-cacheable %s; %0d %s",
             dev_reads, dev_bad, "device-port beat", dev_loads, "retired device loads");
    if (dev_bad != 0) begin
      $display("tb: %0d AXI reads of device space not a single non-cacheable device beat", dev_bad);
      bad++;
    end
    if ($test$plusargs("dev_read_count") && dev_reads != dev_loads) begin
      $display("tb: %0d AXI reads of device space for %0d retired device loads", dev_reads,
               dev_loads);
      bad++;
    end
    if (u_axi.dev_count_addr != '1) begin
      $display("read-sensitive register: %0d retired loads, %0d of them %s", reg_loads, reg_bad,
               "not returning their read count");
      if (reg_bad != 0) begin
        $display("tb: %0d loads of the read-sensitive register did not return their read count",
                 reg_bad);
        bad++;
      end else if (reg_loads == 0) begin
        $display("tb: +dev_count_reg given, but no load of the register retired");
        bad++;
      end
    end
    if (probe_on) begin
      $display("fence order: %0d reads of +fence_probe lines, %0d %s (at most %0d)", probe_reads,
               probe_early, "with committed stores still queued", probe_most);
      if (probe_lo > probe_hi) begin
        $display("tb: +fence_probe: unparsed or empty range");
        bad++;
      end else if (probe_reads == 0) begin
        $display("tb: +fence_probe given, but no demand read of a probe line");
        bad++;
      end else if (probe_early != 0) begin
        $display("tb: %0d reads behind a fence with committed stores still queued", probe_early);
        bad++;
      end
    end
    if (!$value$plusargs("lsu_case=%s", want)) return bad;
    foreach (case_cnt[i]) begin
      names.push_back(case_name(i));
      counts.push_back(case_cnt[i]);
    end
    return bad + elm_tb_pkg::check_named_counters(
        want, "lsu_case", "lsu case", names, counts, named
    );
  endfunction
endmodule : elm_tb_lsu_check
