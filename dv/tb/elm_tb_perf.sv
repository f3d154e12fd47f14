// elm_tb_perf: latency monitor and event counters of the testbench.
//
// Function: (1) branch resolution to correct-path rename: cycles from a mispredicted branch's
//   redirect (resolve_i, correct-path address target_i) to the first dispatch slot at that
//   address; a newer redirect replaces the pending one, a commit flush drops it, an event with
//   an I-cache bus read (icache_read_i) is counted apart; report() prints count, minimum,
//   maximum and mean for a cycle range. (2) Counters of the specification's races
//   (doc/testplan.rst, "Races") and the LSU's ordering violations (ev_viol_i); race_report()
//   prints them, fails each race named by +race=NAME[,NAME...] whose counter is zero. (3) Counters
//   of the snoop cases of use case 4 (doc/testplan.rst, "Snoop cases"): ordering point with the
//   line in the write-back buffer, invalidation of an open LR's line, ordering point with a
//   committed unwritten store of the line in the SQ, refetch of a load marked on a line
//   invalidation; +snoop_case=NAME[,NAME...] fails each named case whose counter is zero.
//   (4) The source of every AXI read (stream prefetch, demand load, store drain or head
//   sequencer, walker, fetch, device) from the bus interface's ID table and each MSHR's
//   allocating pipe; +forbid_read / +forbid_pf_read name ranges that no read / no prefetch read
//   may touch. Core signals by hierarchical reference (u_dut, resolved in the testbench top).
// Latency and handshakes: passive; cycles are counted as the testbench counts them (rising
//   edges with reset released).
module elm_tb_perf #(
    parameter int unsigned Width = 4,  // dispatch slots
    parameter int unsigned NumAgus = 2,  // LSU address pipes
    parameter int unsigned NumWalkers = 2,  // page-table walkers
    parameter int unsigned NumSq = 24  // store-queue entries
) (
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low
    input logic resolve_i,  // mispredict redirect valid
    input logic [63:0] target_i,  // correct-path address
    input logic flush_i,  // commit flush
    input logic [Width-1:0] dis_valid_i,  // rename dispatch slots valid
    input logic [Width*64-1:0] dis_pc_i,  // PC of each dispatch slot
    input logic icache_read_i,  // I-cache read address valid on its bus port
    // ---- Race and violation counters (core signals by hierarchical reference) -----------------
    input logic flush_cmt_i,  // commit flush
    input logic ev_viol_i,  // LSU ordering-violation mark
    input logic ev_snoop_i,  // LSU load-load snoop mark
    input logic snp_open_i,  // a snoop is open (accepted, not answered)
    input logic snp_wait_i,  // snoop waits (SnpWait)
    input logic snp_refill_i,  // ... for a refill of its line
    input elm_mem_pkg::paddr_t snp_line_i,  // snoop line address
    input elm_mem_pkg::dc_snoop_inv_t snoop_inv_i,  // line invalidated by a snoop
    input logic [NumAgus-1:0] s2_vld_i,  // LSU DC2 stage valid
    input elm_lsu_pkg::stage_t [NumAgus-1:0] s2_i,  // LSU DC2 stage
    input elm_mem_pkg::dc_rsp_t [NumAgus-1:0] lsu_rsp_i,  // D-cache answers to the LSU
    input logic [NumAgus-1:0] ecc_replay_i,  // DC2 replay for an ECC error
    input logic [NumWalkers-1:0] wk_busy_i,  // walker not idle
    input logic [NumWalkers-1:0] wk_respond_i,  // walker refills its requester
    input logic [NumWalkers-1:0] wk_data_i,  // ... for the data side
    input logic [NumWalkers-1:0] wk_cas_i,  // walker's A/D compare-and-set
    input elm_mmu_pkg::vpn_t [NumWalkers-1:0] wk_vpn_i,  // page of each walk
    input logic ptw_lock_i,  // A/D update holds its line
    input logic sfence_i,  // SFENCE.VMA performed
    input logic [NumSq-1:0] sq_valid_i,  // SQ entry valid
    input logic [NumSq-1:0] sq_addr_i,  // ... with its address
    input logic [NumSq-1:0] sq_phase_i,  // ... queue phase
    input elm_mem_pkg::paddr_t [NumSq-1:0] sq_pa_i,  // ... physical address
    input elm_mem_pkg::be_t [NumSq-1:0] sq_be_i,  // ... byte enables
    input logic hu_ld_split_i,  // head sequencer: crossing load
    input logic dev_ld_out_i,  // device load request sent
    input logic irq_valid_i,  // enabled interrupt pending
    input logic [15:0] irq_ctx_i,  // commit and LSU state, printed when nothing retires for 500 cycles
    input logic irq_taken_i,  // an interrupt is taken (on the trace)
    input logic tlb_park_i,  // a load parks in the LQ on a data micro-TLB miss
    input logic ad_mark_i  // loads marked for refetch under the walker's A/D lock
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

  // ---------------------------------------------------------------------------------------------
  // Race counters
  // ---------------------------------------------------------------------------------------------
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_lsu_pkg::*;

  localparam int unsigned NumRaces = 8;
  localparam int unsigned PageBytes = 4096;
  typedef enum int unsigned {
    RcSnoopRefill = 0,
    RcFlushEcc    = 1,
    RcWalkSquash  = 2,
    RcSfenceAd    = 3,
    RcMisFwdFault = 4,
    RcIrqDev      = 5,
    RcTlbPark     = 6,
    RcAdMark      = 7
  } race_e;

  longint unsigned race_cnt[NumRaces];

  // Counter names, as +race= names them.
  function automatic string race_name(int unsigned i);
    unique case (i)
      RcSnoopRefill: return "snoop_refill";  // snoop on a line whose refill served a load
      RcFlushEcc: return "flush_ecc";  // mispredict redirect in the cycle of an ECC replay
      RcWalkSquash: return "walk_squash";  // data walk completing after a squash
      RcSfenceAd: return "sfence_ad";  // SFENCE.VMA during an A/D compare-and-set
      RcMisFwdFault: return "mis_fwd_fault";  // crossing load over two stores, page fault
      RcTlbPark: return "tlb_park";  // load parked in the LQ on a data micro-TLB miss
      RcAdMark: return "ad_mark";  // A/D lock of a line a younger load read: older load marked
      default: return "irq_dev";  // interrupt pending while a device load is outstanding
    endcase
  endfunction
  longint unsigned snoop_marked = 0;  // snoop_refill events that marked a load for refetch
  longint unsigned viol_cnt = 0;  // ordering-violation marks
  longint unsigned dev_flush = 0;  // commit flushes with a device load's read sent
  longint unsigned ecc_replays = 0;  // cycles with an ECC replay (any pipe)
  longint unsigned refill_waits = 0;  // cycles a snoop waited for its line's refill
  longint unsigned range_walks = 0;  // data walks of +race_walk_va pages completed
  int unsigned irq_wait = 0;  // cycles an enabled interrupt has waited
  bit irq_valid_q = 1'b0;
  bit race_trace = 1'b0;  // +race_trace: print SFENCE.VMA and A/D update cycles
  bit cas_q = 1'b0;
  longint unsigned cas_cycles = 0;  // cycles with a walker in its A/D compare-and-set
  longint unsigned sfences = 0;  // SFENCE.VMA performed
  longint unsigned split_first = 0;  // crossing loads' first passes over two older stores
  bit snp_served = 1'b0;  // a load hit the snooped line during its refill wait
  bit wk_squashed[NumWalkers];  // a redirect or flush since the walk began
  bit wk_respond_q[NumWalkers];
  bit wk_busy_q[NumWalkers];
  // Virtual doublewords of crossing loads that overlapped two older stores at their first pass.
  bit split_two[longint unsigned];
  bit irq_dev_q = 1'b0;
  longint unsigned walk_va_lo = 0;  // +race_walk_va=LO:HI: pages only squashed loads touch
  longint unsigned walk_va_hi = 0;

  initial begin
    string v;
    longint unsigned lo;
    longint unsigned hi;
    foreach (race_cnt[i]) race_cnt[i] = 0;
    race_trace = $test$plusargs("race_trace");
    foreach (wk_squashed[i]) wk_squashed[i] = 1'b0;
    foreach (wk_respond_q[i]) wk_respond_q[i] = 1'b0;
    foreach (wk_busy_q[i]) wk_busy_q[i] = 1'b0;
    if ($value$plusargs("race_walk_va=%s", v) && $sscanf(v, "%h:%h", lo, hi) == 2) begin
      walk_va_lo = lo;
      walk_va_hi = hi;
    end
  end

  // Older SQ entries holding a byte of the crossing load in s (its doubleword and the next).
  function automatic int unsigned split_overlaps(stage_t s);
    int unsigned n = 0;
    logic [2*WordBytes-1:0] be2 = size_be2(s.pa[2:0], s.size);
    paddr_t dw = {s.pa[PAddrWidth-1:BankLsb], 3'b000};
    for (int unsigned e = 0; e < NumSq; e++) begin
      qpos_t pos = {sq_phase_i[e], QIdxWidth'(e)};
      paddr_t edw = {sq_pa_i[e][PAddrWidth-1:BankLsb], 3'b000};
      bit hit_lo = (edw == dw) && ((sq_be_i[e] & be2[WordBytes-1:0]) != '0);
      bit hit_hi = (edw == dw + paddr_t'(WordBytes)) &&
          ((sq_be_i[e] & be2[2*WordBytes-1:WordBytes]) != '0);
      if (sq_valid_i[e] && sq_addr_i[e] && pos_older(pos, s.sq_pos) && (hit_lo || hit_hi)) n++;
    end
    return n;
  endfunction

  function automatic bit walk_page(elm_mmu_pkg::vpn_t vpn);
    longint unsigned va = longint'(vpn) * PageBytes;
    return walk_va_hi != 0 && va >= (walk_va_lo & ~64'(PageBytes - 1)) && va <= walk_va_hi;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      bit ecc_rpl;
      bit cas;
      bit irq_dev;
      ecc_rpl = 1'b0;
      cas = 1'b0;
      irq_dev = dev_ld_out_i && irq_valid_i;
      if (ev_viol_i) viol_cnt++;
      if (tlb_park_i) race_cnt[RcTlbPark]++;
      if (ad_mark_i) race_cnt[RcAdMark]++;
      // Snoop on a line under refill: a load served from that refill while the snoop waits,
      // then the snoop's invalidation (the ordering point) of the same line.
      if (snoop_inv_i.valid && snp_served && snoop_inv_i.line == snp_line_i) begin
        race_cnt[RcSnoopRefill]++;
        if (ev_snoop_i) snoop_marked++;
      end
      if (!snp_open_i) snp_served = 1'b0;
      for (int unsigned p = 0; p < NumAgus; p++) begin
        if (snp_wait_i && snp_refill_i && s2_vld_i[p] && s2_i[p].op == PipeLoad &&
            lsu_rsp_i[p].valid && lsu_rsp_i[p].status == DcHit &&
            s2_i[p].pa[PAddrWidth-1:SetIdxLsb] == snp_line_i[PAddrWidth-1:SetIdxLsb]) begin
          snp_served = 1'b1;
        end
        ecc_rpl |= ecc_replay_i[p];
        // First pass of a crossing load with two older stores to its bytes in the SQ. Its
        // second part is checked later (the sequencer's translation pass, possibly after a
        // refetch for a micro-TLB miss): the access is recorded by its virtual doubleword.
        if (s2_vld_i[p] && s2_i[p].op == PipeLoad && s2_i[p].split && !s2_i[p].replay &&
            !s2_i[p].exc_valid && split_overlaps(
                s2_i[p]
            ) >= 2) begin
          split_two[s2_i[p].va>>BankLsb] = 1'b1;
          split_first++;
        end
      end
      if (ecc_rpl) ecc_replays++;
      if (snp_wait_i && snp_refill_i) refill_waits++;
      if (resolve_i && ecc_rpl) race_cnt[RcFlushEcc]++;
      // Second-part translation of such a load ends in a page fault across a page.
      if (s2_vld_i[NumAgus-1] && s2_i[NumAgus-1].op == PipeHdXl && hu_ld_split_i &&
          s2_i[NumAgus-1].exc_valid && !s2_i[NumAgus-1].xl_retry &&
          s2_i[NumAgus-1].exc_cause == ExcLoadPageFault &&
          s2_i[NumAgus-1].va[PageOffsetWidth-1:BankLsb] == '1 &&
          split_two.exists(
              s2_i[NumAgus-1].va >> BankLsb
          )) begin
        race_cnt[RcMisFwdFault]++;
        split_two.delete(s2_i[NumAgus-1].va >> BankLsb);
      end
      for (int unsigned w = 0; w < NumWalkers; w++) begin
        cas |= wk_cas_i[w];
        if (race_trace && sfences < 40 && wk_busy_i[w] != wk_busy_q[w]) begin
          $display("race trace: cycle %0d: walker %0d %s (%s side, page %h)", cycle, w,
                   wk_busy_i[w] ? "starts" : "ends", wk_data_i[w] ? "data" : "fetch", wk_vpn_i[w]);
        end
        wk_busy_q[w] = wk_busy_i[w];
        if (wk_respond_i[w] && !wk_respond_q[w] && wk_data_i[w] && walk_page(wk_vpn_i[w])) begin
          range_walks++;
          if (wk_squashed[w]) race_cnt[RcWalkSquash]++;
        end
        if (!wk_busy_i[w]) wk_squashed[w] = 1'b0;
        else if (resolve_i || flush_cmt_i) wk_squashed[w] = 1'b1;
        wk_respond_q[w] = wk_respond_i[w];
      end
      if (sfence_i && (cas || ptw_lock_i)) race_cnt[RcSfenceAd]++;
      if (cas || ptw_lock_i) cas_cycles++;
      if (race_trace && sfences < 40 && (sfence_i || (cas || ptw_lock_i) != cas_q)) begin
        $display(
            "race trace: cycle %0d: %s", cycle,
            sfence_i ? "SFENCE.VMA performed" : cas_q ? "A/D update ends" : "A/D update starts");
      end
      cas_q = cas || ptw_lock_i;
      if (sfence_i) sfences++;
      if (irq_dev && !irq_dev_q) race_cnt[RcIrqDev]++;
      if (flush_cmt_i && dev_ld_out_i) dev_flush++;
      // Diagnostic: the state of commit and the LSU when an enabled interrupt has waited 500 and
      // 900 cycles (since the last interrupt taken) with no gap longer than a cycle.
      if (irq_taken_i || (!irq_valid_i && !irq_valid_q)) irq_wait = 0;
      else irq_wait++;
      if (irq_wait == 500 || irq_wait == 900) begin
        // Not a failure by itself (the co-simulation judges interrupt latency): the line does
        // not start as the runner's diagnostic lines do.
        $display("interrupt wait at cycle %0d: %0d cycles; commit/LSU state %h", cycle, irq_wait,
                 irq_ctx_i);
      end
      irq_valid_q = irq_valid_i;
      irq_dev_q   = irq_dev;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Snoop cases (use case 4). The core's signals are read by hierarchical reference: the ports
  // of elm_dcache_snoop (its line-state update is the ordering point, the write-back buffer's
  // busy and line vectors), the retire trace (LR and SC), the SQ's entry state, the LQ's snoop
  // marks and commit's head event.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumSnoopCases = 4;
  localparam int unsigned LineLsb = 6;  // 64-byte lines
  localparam int unsigned HeadEvRefetch = 4;  // elm_commit's EvRefetch head event
  typedef enum int unsigned {
    ScWbb       = 0,
    ScLrResv    = 1,
    ScSqPend    = 2,
    ScLoadOrder = 3
  } snoop_case_e;

  longint unsigned snoop_case_cnt[NumSnoopCases];
  longint unsigned snoop_acts = 0;  // snoop ordering points
  longint unsigned snoop_marks = 0;  // cycles in which the LQ marked loads on an invalidation
  bit snoop_marked_rob[int unsigned];  // ROB entries of loads marked and not yet refetched
  bit lr_open = 1'b0;  // an LR retired, no SC since
  logic [PAddrWidth-LineLsb-1:0] lr_line;  // its line

  // Counter names, as +snoop_case= names them.
  function automatic string snoop_case_name(int unsigned i);
    unique case (i)
      ScWbb: return "wbb";  // ordering point with the line in the write-back buffer
      ScLrResv: return "lr_resv";  // invalidation of the line of an LR, before its SC
      ScSqPend: return "sq_pend";  // ordering point with a committed store of the line unwritten
      default: return "load_order";  // refetch of a load marked on a line invalidation
    endcase
  endfunction

  initial foreach (snoop_case_cnt[i]) snoop_case_cnt[i] = 0;


  always @(posedge clk_i) begin : snoop_cases
    if (!rst_ni) begin
      snoop_marked_rob.delete();
      lr_open = 1'b0;
    end else begin
      automatic bit act = u_dut.u_dcache.u_snoop.upd_valid_o;
      automatic paddr_t line = {u_dut.u_dcache.u_snoop.line_o, 6'b000000};
      automatic bit in_wbb = 1'b0;
      automatic bit sq_pend = 1'b0;
      if (act) begin
        snoop_acts++;
        for (int unsigned e = 0; e < $size(u_dut.u_dcache.u_snoop.wbb_busy_i); e++) begin
          if (u_dut.u_dcache.u_snoop.wbb_busy_i[e] &&
              {u_dut.u_dcache.u_snoop.wbb_line_i[e], 6'b000000} == line) begin
            in_wbb = 1'b1;
          end
        end
        for (int unsigned e = 0; e < NumSq; e++) begin
          if (u_dut.u_lsu.u_sq.valid_q[e] && u_dut.u_lsu.u_sq.committed_q[e] &&
              !u_dut.u_lsu.u_sq.perf_q[e] && !u_dut.u_lsu.u_sq.dev_q[e] &&
              u_dut.u_lsu.u_sq.pa_q[e][PAddrWidth-1:LineLsb] == line[PAddrWidth-1:LineLsb]) begin
            sq_pend = 1'b1;
          end
        end
        if (in_wbb) snoop_case_cnt[ScWbb]++;
        if (sq_pend) snoop_case_cnt[ScSqPend]++;
      end
      if (snoop_inv_i.valid && lr_open && lr_line == snoop_inv_i.line[PAddrWidth-1:LineLsb]) begin
        snoop_case_cnt[ScLrResv]++;
      end
      // The reservation as the program sees it: an LR retired and no SC retired since (the
      // trace, without translation: the address is physical).
      for (int unsigned i = 0; i < $size(u_dut.trace_o); i++) begin
        automatic trace_t t = u_dut.trace_o[i];
        if (t.valid && !t.trap && t.insn[6:0] == 7'h2f && t.insn[14:13] == 2'b01) begin
          if (t.insn[31:27] == 5'h02) begin
            lr_open = 1'b1;
            lr_line = t.mem_addr[PAddrWidth-1:LineLsb];
          end else if (t.insn[31:27] == 5'h03) begin
            lr_open = 1'b0;
          end
        end
      end
      // A head refetch of a load that a line invalidation marked: the flush that orders it
      // after the younger load that read the line. A flush empties the ROB: the marks go.
      if (4'(u_dut.u_commit.event_sel) == 4'(HeadEvRefetch) && snoop_marked_rob.exists(
              int'(u_dut.u_commit.head_idx)
          )) begin
        snoop_case_cnt[ScLoadOrder]++;
      end
      if (flush_cmt_i) snoop_marked_rob.delete();
      if (ev_snoop_i) snoop_marks++;
      for (int unsigned e = 0; e < $size(u_dut.u_lsu.u_lq.snoop_mark); e++) begin
        // Marks under the walker's A/D lock are counted as ad_mark, not as snoop cases.
        if (u_dut.u_lsu.u_lq.snoop_mark[e] && u_dut.u_lsu.u_lq.snoop_valid_i) begin
          snoop_marked_rob[int'(u_dut.u_lsu.u_lq.rob_q[e])] = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Acquire ordering of LR and AMOs (RVWMO: no younger memory operation is performed before an
  // aq AMO or LR). An LR or AMO opens a window when it reaches AG (the LSU's issue input); it is
  // performed when the head sequencer's read pass returns cache data in DC2. A load of the
  // address pipes that returns data in DC2 while a window is open (the closing cycle included)
  // is younger (the operation is at the ROB head) and counts as performed early; a load that
  // returns data within AmoFollow cycles after the close counts as following it (the pattern
  // happened). A flush drops the window. The LSU does not see the aq bit: every LR and AMO is
  // counted (the test uses the .aq forms). +amo_order fails on an early load, on no LR/AMO
  // performed and on no following load.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AmoFollow = 16;
  longint unsigned amo_performed = 0;  // LR/AMOs performed
  longint unsigned amo_early = 0;  // younger loads performed before an older LR/AMO
  longint unsigned amo_followed = 0;  // loads performed within AmoFollow cycles after one
  bit amo_open = 1'b0;  // an LR/AMO is between AG and its performing read
  int unsigned amo_since = AmoFollow + 1;  // cycles since the last LR/AMO was performed

  always @(posedge clk_i) begin : amo_order
    if (!rst_ni) begin
      amo_open  = 1'b0;
      amo_since = AmoFollow + 1;
    end else begin
      automatic bit performed = 1'b0;
      automatic int unsigned loads = 0;
      for (int unsigned p = 0; p < NumAgus; p++) begin
        if (u_dut.u_lsu.mem_issue_i[p].valid && u_dut.u_lsu.mem_issue_i[p].uop.fu == FuAmo &&
            u_dut.u_lsu.mem_issue_i[p].uop.amo_op != AmoSc) begin
          amo_open = 1'b1;
        end
        if (s2_vld_i[p] && s2_i[p].op == PipeLoad &&
            (u_dut.u_lsu.ld_res_o[p].valid ||
             (lsu_rsp_i[p].valid && lsu_rsp_i[p].status == DcHit))) begin
          loads++;
        end
        if (s2_vld_i[p] && s2_i[p].op == PipeHdRd && lsu_rsp_i[p].valid &&
            lsu_rsp_i[p].status == DcHit &&
            (u_dut.u_lsu.hu_kind == HkLr || u_dut.u_lsu.hu_kind == HkAmo)) begin
          performed = 1'b1;
        end
      end
      if (amo_since < AmoFollow) begin
        amo_since++;
        if (loads != 0) amo_followed++;
      end
      if (amo_open) begin
        if (loads != 0 && amo_early < 10) begin
          $display("amo order: cycle %0d: %0d load(s) performed before an older LR/AMO", cycle,
                   loads);
        end
        amo_early += loads;
        if (performed) begin
          amo_performed++;
          amo_open  = 1'b0;
          amo_since = 0;
        end
      end
      if (flush_cmt_i) amo_open = 1'b0;
    end
  end

  // Print the acquire-ordering counters; with +amo_order returns the number of failed checks.
  function automatic int unsigned amo_order_report();
    int unsigned bad = 0;
    $display("amo order: %0d LR/AMO performed, %0d younger loads performed before them, %0d %s",
             amo_performed, amo_early, amo_followed,
             $sformatf("loads within %0d cycles after them", AmoFollow));
    if (!$test$plusargs("amo_order")) return 0;
    if (amo_performed == 0) begin
      $display("tb: amo order: no LR or AMO was performed");
      bad++;
    end
    if (amo_followed == 0) begin
      $display("tb: amo order: no load followed an LR or AMO (the pattern never occurred)");
      bad++;
    end
    if (amo_early != 0) begin
      $display("tb: amo order: %0d loads performed before an older LR or AMO", amo_early);
      bad++;
    end
    return bad;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sources of the AXI reads. Every read address handshake of the core's AXI port is attributed
  // to the requester that caused it: the bus interface's ID table (u_biu.u_table, written at
  // the AR grant, two cycles before the master handshake) gives the requester port and local
  // ID of the external ID. An I-cache port read is a fetch, a device port read a device load;
  // a D-cache refill read carries its MSHR as local ID, and the MSHR's source was recorded at
  // its allocation (DC2 of the D-cache): the lowest address pipe whose lookup was answered
  // DcMiss with the allocated MSHR and not killed allocated it (a higher pipe with the same
  // line in that cycle merges), and that pipe's DC2 content names the source: a walker lookup
  // (u_dcache_ptw's DC2 valid, last pipe), else the LSU's DC2 stage: a stream prefetch
  // (PipePrefetch) or a demand load (PipeLoad, the first pass or a replay), else a store drain
  // or a head-sequencer pass. A read merged later into an MSHR keeps the source that
  // allocated it. A pipe whose LSU DC2 line differs from the allocated line, a port or MSHR
  // without a recorded source, or an allocation no pipe explains is unattributed.
  // ---------------------------------------------------------------------------------------------
  typedef enum int unsigned {
    SrcPrefetch = 0,
    SrcDemand   = 1,
    SrcOther    = 2,
    SrcWalker   = 3,
    SrcFetch    = 4,
    SrcDevice   = 5,
    SrcUnknown  = 6
  } rd_src_e;
  localparam int unsigned NumSrcs = 7;

  function automatic string src_name(int unsigned s);
    unique case (s)
      SrcPrefetch: return "stream prefetch";
      SrcDemand: return "demand load";
      SrcOther: return "store drain or head sequencer";
      SrcWalker: return "walker";
      SrcFetch: return "fetch";
      SrcDevice: return "device";
      default: return "unattributed";
    endcase
  endfunction

  rd_src_e mshr_src[MaxMshrs];  // source that allocated each MSHR
  longint unsigned rd_by_src[NumSrcs];  // AXI reads per source

  initial begin
    foreach (mshr_src[m]) mshr_src[m] = SrcUnknown;
    foreach (rd_by_src[s]) rd_by_src[s] = 0;
  end

  // The source of the allocating pipe p of the line (line address, PA[55:6]).
  function automatic rd_src_e alloc_source(int p, logic [PAddrWidth-LineLsb-1:0] line);
    if (p < 0) return SrcUnknown;
    if (p == int'(NumAgus - 1) && u_dut.u_dcache_ptw.dc2_vld_q) return SrcWalker;
    if (!s2_vld_i[p] || !(s2_i[p].op inside {PipePrefetch, PipeLoad})) return SrcOther;
    if (s2_i[p].pa[PAddrWidth-1:LineLsb] != line) return SrcUnknown;
    return (s2_i[p].op == PipePrefetch) ? SrcPrefetch : SrcDemand;
  endfunction

  always @(posedge clk_i) begin : read_source_alloc
    if (rst_ni && u_dut.u_dcache.u_mshr.alloc_valid_i) begin
      automatic int unsigned m = int'(u_dut.u_dcache.u_mshr.alloc_idx_o);
      automatic
      logic [PAddrWidth-LineLsb-1:0]
      line = u_dut.u_dcache.u_mshr.alloc_pa_i[PAddrWidth-1:LineLsb];
      automatic int pipe = -1;
      for (int p = int'(NumAgus) - 1; p >= 0; p--) begin
        if (u_dut.dcp_rsp[p].valid && u_dut.dcp_rsp[p].status == DcMiss &&
            int'(u_dut.dcp_rsp[p].mshr_idx) == int'(m) && !u_dut.dcp_kill[p] &&
            u_dut.u_dcache.u_dc2.s2_q[p].req.pa[PAddrWidth-1:LineLsb] == line) begin
          pipe = p;
        end
      end
      if (m < MaxMshrs) mshr_src[m] = alloc_source(pipe, line);
    end
  end

  // The source of the read with external ID id (at its master AR handshake).
  function automatic rd_src_e read_source(int unsigned id);
    int unsigned port;
    int unsigned lid;
    if (id >= $size(u_dut.u_biu.u_table.port_q)) return SrcUnknown;
    port = int'(u_dut.u_biu.u_table.port_q[id]);
    lid  = int'(u_dut.u_biu.u_table.lid_q[id]);
    if (port == u_dut.BiuPortIcache) return SrcFetch;
    if (port == u_dut.BiuPortDevice) return SrcDevice;
    if (port == u_dut.BiuPortDcRefill && lid < MaxMshrs) return mshr_src[lid];
    return SrcUnknown;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reads the program must not cause. +forbid_read=LO:HI[,LO:HI...] (hex, inclusive) names
  // physical ranges (a PMP-denied region, the space past main memory) that no AXI read of any
  // source may touch. +forbid_pf_read=LO:HI[,...] names ranges that no stream-prefetch read may
  // touch but a demand load may (a page the program never uses architecturally, which a load
  // on a mispredicted path may still read in M mode: a legal speculative access); the reads
  // of the other sources there are counted and printed. Each read in a range is counted per
  // source. Fails: a stream-prefetch read in any range, a read of another source in a
  // +forbid_read range, an unattributed read while a range is named, an unparsed range.
  // Stream-prefetch lookups (DC2 of the last pipe) are counted; +pf_min=N fails with fewer
  // than N (the stream really ran) where the configuration has a prefetcher.
  // ---------------------------------------------------------------------------------------------
  longint unsigned forbid_lo[$];
  longint unsigned forbid_hi[$];
  bit forbid_pf_only[$];  // the range forbids stream-prefetch reads only
  longint unsigned forbid_by_src[NumSrcs];  // reads in a +forbid_read range, per source
  longint unsigned pf_only_by_src[NumSrcs];  // reads in a +forbid_pf_read range, per source
  longint unsigned pf_lookups = 0;  // stream-prefetch lookups in DC2

  // Append the ranges of plusarg name (an unparsed range is a failure, never a silent skip).
  function automatic void add_ranges(string name, bit pf_only);
    string v;
    if (!$value$plusargs({name, "=%s"}, v)) return;
    while (v.len() != 0) begin
      string r;
      longint unsigned lo;
      longint unsigned hi;
      r = elm_tb_pkg::next_name(v);
      if ($sscanf(r, "%h:%h", lo, hi) == 2) begin
        forbid_lo.push_back(lo);
        forbid_hi.push_back(hi);
      end else begin
        forbid_lo.push_back(1);
        forbid_hi.push_back(0);
      end
      forbid_pf_only.push_back(pf_only);
    end
  endfunction

  initial begin : forbid_ranges
    foreach (forbid_by_src[s]) forbid_by_src[s] = 0;
    foreach (pf_only_by_src[s]) pf_only_by_src[s] = 0;
    add_ranges("forbid_read", 1'b0);
    add_ranges("forbid_pf_read", 1'b1);
  end

  always @(posedge clk_i) begin : forbid_check
    if (rst_ni) begin
      if (u_dut.axi_req_o.ar_valid && u_dut.axi_rsp_i.ar_ready) begin
        automatic longint unsigned addr = 64'(u_dut.axi_req_o.ar.addr);
        automatic rd_src_e src = read_source(int'(u_dut.axi_req_o.ar.id));
        rd_by_src[src]++;
        foreach (forbid_lo[i]) begin
          if (addr >= forbid_lo[i] && addr <= forbid_hi[i]) begin
            if (forbid_pf_only[i]) pf_only_by_src[src]++;
            else forbid_by_src[src]++;
            $display("forbidden read: cycle %0d: AXI read of %h by %s (range %h:%h%s)", cycle,
                     addr, src_name(src), forbid_lo[i], forbid_hi[i],
                     forbid_pf_only[i] ? ", prefetch reads forbidden" : "");
          end
        end
      end
      if (s2_vld_i[NumAgus-1] && s2_i[NumAgus-1].op == PipePrefetch) pf_lookups++;
    end
  end

  // "name count, ..." of the counters c.
  function automatic string src_counts(longint unsigned c[NumSrcs]);
    string s = "";
    string sep = "";
    foreach (c[i]) begin
      s   = {s, sep, $sformatf("%s %0d", src_name(i), c[i])};
      sep = ", ";
    end
    return s;
  endfunction

  // Print the read sources and the forbidden-read and prefetch counters; returns the number of
  // failed checks.
  function automatic int unsigned forbid_report();
    int unsigned bad = 0;
    int unsigned pf_min = 0;
    longint unsigned others = 0;
    longint unsigned pf_reads = forbid_by_src[SrcPrefetch] + pf_only_by_src[SrcPrefetch];
    $display("read sources: %s", src_counts(rd_by_src));
    $display("forbidden reads (any source forbidden): %s", src_counts(forbid_by_src));
    $display("forbidden reads (prefetch forbidden): %s", src_counts(pf_only_by_src));
    $display("forbidden reads: %0d ranges; %0d stream-prefetch lookups", forbid_lo.size(),
             pf_lookups);
    foreach (forbid_lo[i]) begin
      if (forbid_lo[i] > forbid_hi[i]) begin
        $display("tb: +forbid_read/+forbid_pf_read: unparsed or empty range %0d", i);
        bad++;
      end
    end
    foreach (forbid_by_src[s]) if (s != SrcPrefetch) others += forbid_by_src[s];
    if (pf_reads != 0) begin
      $display("tb: %0d stream-prefetch AXI reads in a forbidden range", pf_reads);
      bad++;
    end
    if (others != 0) begin
      $display("tb: %0d AXI reads in a forbidden range", others);
      bad++;
    end
    if (forbid_lo.size() != 0 && rd_by_src[SrcUnknown] != 0) begin
      $display("tb: %0d AXI reads not attributed to a source", rd_by_src[SrcUnknown]);
      bad++;
    end
    // The specification's rule: configurations with fewer than four MSHRs do not prefetch.
    if ($size(u_dut.u_dcache.u_mshr.state_q) < 4) begin
      $display("forbidden reads: fewer than four MSHRs, no stream prefetcher: +pf_min not used");
    end else if ($value$plusargs("pf_min=%d", pf_min) && pf_lookups < longint'(pf_min)) begin
      $display("tb: %0d stream-prefetch lookups, fewer than +pf_min=%0d", pf_lookups, pf_min);
      bad++;
    end
    return bad;
  endfunction

  // Print the snoop-case counters; returns the number of cases named by +snoop_case= whose
  // counter stayed zero (and 1 for an unknown name).
  function automatic int unsigned snoop_case_report();
    string want;
    string line = "snoop cases:";
    string names[$];
    longint unsigned counts[$];
    bit named[$];
    foreach (snoop_case_cnt[i]) begin
      line = {line, $sformatf(" %s %0d", snoop_case_name(i), snoop_case_cnt[i])};
    end
    $display("%s (of %0d ordering points; %0d cycles with load marks)", line, snoop_acts,
             snoop_marks);
    if (!$value$plusargs("snoop_case=%s", want)) return 0;
    foreach (snoop_case_cnt[i]) begin
      names.push_back(snoop_case_name(i));
      counts.push_back(snoop_case_cnt[i]);
    end
    return elm_tb_pkg::check_named_counters(want, "snoop_case", "snoop case", names, counts, named);
  endfunction

  // Print the counters and the violation rate; returns the number of races named by +race=
  // that never occurred (and 1 for an unknown name), plus the snoop cases of +snoop_case=.
  function automatic int unsigned race_report(longint unsigned retired);
    string want;
    string line = "race counters:";
    string names[$];
    longint unsigned counts[$];
    bit named[$];
    int unsigned bad = 0;
    foreach (race_cnt[i]) line = {line, $sformatf(" %s %0d", race_name(i), race_cnt[i])};
    $display("%s", line);
    $display("%s", {
             $sformatf("race context: %0d snoop_refill events marked a load, ", snoop_marked),
             $sformatf("%0d cycles a snoop waited for a refill, ", refill_waits),
             $sformatf("%0d cycles with an ECC replay, ", ecc_replays),
             $sformatf("%0d walks of +race_walk_va pages, %0d SFENCE.VMA, ", range_walks, sfences),
             $sformatf("%0d cycles of A/D compare-and-set, ", cas_cycles),
             $sformatf("%0d crossing loads over two stores, ", split_first),
             $sformatf("%0d commit flushes with a device read sent", dev_flush)});
    $display("ordering violations: %0d in %0d instructions, %0.3f per 1000 instructions", viol_cnt,
             retired, retired == 0 ? 0.0 : 1000.0 * real'(viol_cnt) / real'(retired));
    bad = snoop_case_report();
    bad += amo_order_report();
    bad += forbid_report();
    if (!$value$plusargs("race=%s", want)) return bad;
    foreach (race_cnt[i]) begin
      names.push_back(race_name(i));
      counts.push_back(race_cnt[i]);
    end
    bad += elm_tb_pkg::check_named_counters(want, "race", "race", names, counts, named);
    if (named[RcIrqDev] && (dev_flush != 0)) begin
      $display("tb: %0d commit flushes dropped a device load whose read had been sent", dev_flush);
      bad++;
    end
    return bad;
  endfunction
endmodule : elm_tb_perf
