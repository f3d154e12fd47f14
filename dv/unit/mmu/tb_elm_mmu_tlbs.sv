// Unit test of what the MMU's translation structures hold: elm_mmu (both micro-TLBs, L2 TLB,
// walk cache, walkers) driven by directed lookup sequences, one access at a time, and checked
// against the structure model mmu_tb_tlbs (written from doc/units/mmu.rst) and the Sv39/PMP
// reference model. The configuration is the parameter Cfg (Application by default;
// tb_elm_mmu_tlbs_mgmt sets Management).
//
// Every lookup is checked: a micro-TLB hit where the model says the translation is held, a miss
// where it cannot be, and for a miss the number of walker-port reads (0: the L2 TLB answers; else
// one per level below the deepest walk-cache pointer); where replacement is left to the
// implementation, any outcome the model allows, with the capacities as bounds. Hits are checked
// for the physical address. Sequences: repeat lookups of 4 KiB, 2 MiB and 1 GiB pages;
// walk-cache reuse (same 2 MiB region, same 1 GiB region, global pointers); the L2 TLB shared
// by the two sides; each SFENCE.VMA form with two ASIDs, global leaves and global pointers;
// faults, which no TLB keeps; micro-TLB and L2 TLB set capacity.
//
// Plusargs: +seed=N (walker-port latency and ready), +lat=N (largest walker-port latency),
// +ready=PCT (walker-port ready), +trace (every lookup outcome and every fill whose victim the
// model cannot know). Pass: the last line is PASS; a mismatch stops with $fatal.
module tb_elm_mmu_tlbs #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import mmu_tb_pkg::*;

  localparam int unsigned NumDPorts = Cfg.num_agus;  // data lookup ports
  localparam int unsigned NumAsids = 2;  // address spaces of the page tables
  localparam int unsigned L2Sets = Cfg.l2tlb_entries / Cfg.l2tlb_ways;
  localparam int unsigned PagesPerTable = 512;
  // Virtual layout (root index << 30): private 4 KiB pages and 2 MiB leaves; pages with global
  // leaves below a non-global pointer shared by both roots; pages below a global pointer; a
  // private and a global 1 GiB leaf.
  localparam u64 VaPriv = 64'h0_4000_0000;  // root index 1
  localparam u64 VaShared = 64'h0_8000_0000;  // root index 2
  localparam u64 VaGlobalPtr = 64'h0_C000_0000;  // root index 3
  localparam u64 VaGiga = 64'h1_0000_0000;  // root index 4
  localparam u64 VaGigaGlobal = 64'h1_4000_0000;  // root index 5
  localparam int unsigned PrivTables = 8;  // level-0 tables below the private pointer
  localparam int unsigned MegaIdx = 8;  // first level-1 index of a 2 MiB leaf
  localparam int unsigned BadIdx = 9;  // invalid leaf in the first private level-0 table

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  mmu_ctrl_t                       ctrl;
  sfence_req_t                     sfence;
  logic                            flush;
  tlb_lookup_req_t                 i_req;
  tlb_lookup_rsp_t                 i_rsp;
  tlb_status_t                     i_status;
  tlb_lookup_req_t [NumDPorts-1:0] d_req;
  tlb_lookup_rsp_t [NumDPorts-1:0] d_rsp;
  tlb_status_t                     d_status;
  ptw_req_t                        ptw_req;
  logic                            ptw_ready;
  ptw_rsp_t                        ptw_rsp;
  array_err_t                      mmu_err;
  logic                            mmu_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_mmu #(
      .Cfg(Cfg)
  ) u_mmu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ctrl_i     (ctrl),
      .flush_i    (flush),
      .sfence_i   (sfence),
      .if_req_i   (i_req),
      .if_kill_i  (1'b0),
      .if_rsp_o   (i_rsp),
      .if_status_o(i_status),
      .ls_req_i   (d_req),
      .ls_kill_i  ('0),
      .ls_rsp_o   (d_rsp),
      .ls_status_o(d_status),
      .ls_wait_i  ('1),
      .ptw_req_o  (ptw_req),
      .ptw_ready_i(ptw_ready),
      .ptw_rsp_i  (ptw_rsp),
      .err_o      (mmu_err),
      .busy_o     (mmu_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Models and page tables
  // ---------------------------------------------------------------------------------------------
  mmu_tb_rng rng;
  mmu_tb_mem mem;
  mmu_tb_model sv39;
  mmu_tb_tlbs tlbs;
  ppn_t roots[NumAsids];
  asid_t asids[NumAsids];
  int cur;  // address space of ctrl
  u64 next_table;
  longint cycle;
  int unsigned n_lookups;
  int unsigned n_sfence[4];  // all, ASID, vaddr, both
  string seq_name = "";
  int unsigned seq_exact;  // model counts at the start of the sequence
  int unsigned seq_bound;

  function automatic u64 new_table();
    u64 a = next_table;
    next_table += PageBytes;
    return a;
  endfunction

  function automatic pte_t ptr_pte(u64 tbl, bit g);
    pte_t p = '0;
    p[PteV]  = 1'b1;
    p[PteG]  = g;
    p[53:10] = tbl[55:12];
    return p;
  endfunction

  // A leaf that every access of the test may use (RWX, A and D set, S mode).
  function automatic pte_t leaf_pte(u64 pa, bit g);
    pte_t p = ptr_pte(pa, g);
    p[PteR] = 1'b1;
    p[PteW] = 1'b1;
    p[PteX] = 1'b1;
    p[PteA] = 1'b1;
    p[PteD] = 1'b1;
    return p;
  endfunction

  function automatic void root_entry(int k, u64 va, pte_t p);
    mem.write((u64'(roots[k]) << 12) + ((va >> 30) & 64'h1FF) * 8, p);
  endfunction

  // A level-0 table of 512 4 KiB leaves at consecutive physical pages from pa.
  function automatic u64 leaf_table(u64 pa, bit g);
    u64 t = new_table();
    for (int i = 0; i < PagesPerTable; i++)
    mem.write(t + u64'(i) * 8, leaf_pte(pa + u64'(i) * PageBytes, g));
    return t;
  endfunction

  function automatic void build_tables();
    u64 shared_l1;
    u64 gptr_l1;
    next_table = PtPoolBase;
    shared_l1  = new_table();
    gptr_l1    = new_table();
    for (int k = 0; k < NumAsids; k++) begin
      u64 l1;
      asids[k] = asid_t'(16'h0011 * (k + 1) + 16'h0100 * k);
      roots[k] = ppn_t'(new_table() >> 12);
      l1 = new_table();
      root_entry(k, VaPriv, ptr_pte(l1, 1'b0));
      for (int r = 0; r < PrivTables; r++) begin
        u64 t = leaf_table(64'h9000_0000 + (u64'(k) << 24) + (u64'(r) << 21), 1'b0);
        mem.write(l1 + u64'(r) * 8, ptr_pte(t, 1'b0));
        if (r == 0) mem.write(t + u64'(BadIdx) * 8, '0);
      end
      for (int m = 0; m < 2; m++) begin
        mem.write(l1 + u64'(MegaIdx + m) * 8, leaf_pte(64'hA000_0000 + (u64'(2 * k + m) << 21), 1'b0
                  ));
      end
      root_entry(k, VaShared, ptr_pte(shared_l1, 1'b0));
      root_entry(k, VaGlobalPtr, ptr_pte(gptr_l1, 1'b1));
      root_entry(k, VaGiga, leaf_pte(64'h4_0000_0000 + (u64'(k) << 30), 1'b0));
      root_entry(k, VaGigaGlobal, leaf_pte(64'h8_0000_0000, 1'b1));
    end
    for (int r = 0; r < 2; r++) begin
      mem.write(shared_l1 + u64'(r) * 8, ptr_pte(
                leaf_table(64'hB000_0000 + (u64'(r) << 21), 1'b1), 1'b0));
      mem.write(gptr_l1 + u64'(r) * 8, ptr_pte(
                leaf_table(64'hB100_0000 + (u64'(r) << 21), 1'b0), 1'b0));
    end
  endfunction

  // Virtual addresses: page i of 2 MiB region r of the private, shared and global-pointer areas.
  function automatic u64 va_priv(int r, int i);
    return VaPriv + (u64'(r) << 21) + (u64'(i) << 12);
  endfunction

  function automatic u64 va_shared(int r, int i);
    return VaShared + (u64'(r) << 21) + (u64'(i) << 12);
  endfunction

  function automatic u64 va_gptr(int r, int i);
    return VaGlobalPtr + (u64'(r) << 21) + (u64'(i) << 12);
  endfunction

  function automatic u64 va_mega(int m);
    return VaPriv + (u64'(MegaIdx + m) << 21);
  endfunction

  // The n-th private 4 KiB page (n < PrivTables * 512).
  function automatic u64 va_page(int n);
    return va_priv(n / PagesPerTable, n % PagesPerTable);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Walker port: the D-cache side, random ready and latency, reads of the memory model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    ptw_id_t id;
    u64      pa;
    longint  due;
  } pend_t;

  pend_t       pend                                                   [         $];
  bit          outstanding                                            [MaxWalkers];
  int unsigned ready_pct;
  int unsigned max_lat;
  longint      n_reads;  // walker reads accepted so far
  int unsigned n_miss_req;  // micro-TLB miss requests accepted so far

  initial begin : walker_port
    ptw_ready = 1'b0;
    ptw_rsp   = '0;
    cycle     = 0;
    foreach (outstanding[i]) outstanding[i] = 1'b0;
    forever begin
      @(negedge clk);
      cycle++;
      ptw_rsp = '0;
      foreach (pend[k]) begin
        if (pend[k].due <= cycle) begin
          ptw_rsp.valid = 1'b1;
          ptw_rsp.id = pend[k].id;
          ptw_rsp.rdata = mem.read(pend[k].pa);
          outstanding[pend[k].id] = 1'b0;
          pend.delete(k);
          break;
        end
      end
      ptw_ready = rng != null && rng.chance(ready_pct, 100);
      #2;
      if (mmu_err.valid) tb_fail($sformatf("cyc %0d err_o without a parity error", cycle));
      if (u_mmu.itlb_miss.valid && u_mmu.itlb_ready) n_miss_req++;
      if (u_mmu.dtlb_miss.valid && u_mmu.dtlb_ready) n_miss_req++;
      if (ptw_req.valid && ptw_ready) begin
        if (ptw_req.op != PtwRead) begin
          tb_fail($sformatf(
                  "cyc %0d compare-and-set at %h: every leaf has A and D set", cycle, ptw_req.pa));
        end
        if (outstanding[ptw_req.id]) begin
          tb_fail($sformatf("cyc %0d walker %0d: second request outstanding", cycle, ptw_req.id));
        end
        if (!mem.is_main(u64'(ptw_req.pa)) || ptw_req.pa[2:0] != 0) begin
          tb_fail($sformatf("cyc %0d walker read at %h", cycle, ptw_req.pa));
        end
        outstanding[ptw_req.id] = 1'b1;
        pend.push_back('{ptw_req.id, u64'(ptw_req.pa), cycle + 1 + longint'(rng.below(max_lat))});
        n_reads++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequencing tasks
  // ---------------------------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic string side_name(bit insn);
    return insn ? "fetch" : "load";
  endfunction

  // One lookup: request in cycle t, response read in t + 1.
  task automatic lookup_once(bit insn, u64 va, output tlb_lookup_rsp_t rsp, output tlb_status_t st);
    @(negedge clk);
    if (insn) begin
      i_req.valid   = 1'b1;
      i_req.vaddr   = va & ~64'hF;
      i_req.access  = AccFetch;
      i_req.size    = 3'd4;
      i_req.nonspec = 1'b0;
    end else begin
      d_req[0].valid   = 1'b1;
      d_req[0].vaddr   = va & ~64'h7;
      d_req[0].access  = AccLoad;
      d_req[0].size    = 3'd3;
      d_req[0].nonspec = 1'b1;
    end
    @(negedge clk);
    i_req = '0;
    d_req = '0;
    #1;
    rsp = insn ? i_rsp : d_rsp[0];
    st  = insn ? i_status : d_status;
    n_lookups++;
  endtask

  // One access to the end: a lookup; on TlbMiss, waits for the walk and looks up again (that
  // lookup must hit, or fault for a page that faults). Each lookup is checked against the
  // structure model (hit or miss, walker reads of the miss) and the Sv39 model (address, cause).
  task automatic do_access(bit insn, u64 va);
    tlb_lookup_rsp_t rsp;
    tlb_status_t st;
    tlb_access_e acc = insn ? AccFetch : AccLoad;
    xlat_t e = sv39.lookup(insn ? (va & ~64'hF) : (va & ~64'h7), acc, insn ? 4 : 3, ctrl, 1'b1);
    string what = $sformatf("%s: %s va %h asid %h", seq_name, side_name(insn), va, ctrl.asid);
    longint r0 = n_reads;
    int unsigned m0 = n_miss_req;
    int waited = 0;
    lookup_once(insn, va, rsp, st);
    if (!rsp.valid) tb_fail($sformatf("%s: no response", what));
    if (rsp.status == TlbHit) begin
      if (e.fault || u64'(rsp.pa) != e.pa) begin
        tb_fail($sformatf(
                "%s: TlbHit pa %h, expected %s %h", what, rsp.pa, e.fault ? "fault" : "pa", e.pa));
      end
      idle(2);
      if (n_miss_req != m0) tb_fail($sformatf("%s: TlbHit with a miss request", what));
      tlbs.observe(insn, va, ctrl.asid, ctrl.root_ppn, 1'b1, int'(n_reads - r0), what);
      return;
    end
    if (rsp.status != TlbMiss) begin
      tb_fail(
          $sformatf(
          "%s: first lookup answered %s (every access here walks or hits)", what, rsp.status.name()
          ));
    end
    // The slot is allocated at the end of the response cycle: its busy level shows from the next.
    @(negedge clk);
    #1;
    st = insn ? i_status : d_status;
    while (st.slot_busy[rsp.slot]) begin
      @(negedge clk);
      #1;
      st = insn ? i_status : d_status;
      if (++waited > 2000) tb_fail($sformatf("%s: walk not done after 2000 cycles", what));
    end
    idle(1);
    if (pend.size() != 0) tb_fail($sformatf("%s: walker read still open after the refill", what));
    tlbs.observe(insn, va, ctrl.asid, ctrl.root_ppn, 1'b0, int'(n_reads - r0), what);
    r0 = n_reads;
    lookup_once(insn, va, rsp, st);
    if (e.fault) begin
      if (rsp.status != TlbFault || rsp.cause != e.cause) begin
        tb_fail($sformatf(
                "%s: after the walk %s %s, expected TlbFault %s",
                what,
                rsp.status.name(),
                rsp.cause.name(),
                e.cause.name()
                ));
      end
    end else begin
      if (rsp.status != TlbHit || u64'(rsp.pa) != e.pa) begin
        tb_fail($sformatf(
                "%s: after the walk %s pa %h, expected TlbHit pa %h",
                what,
                rsp.status.name(),
                rsp.pa,
                e.pa
                ));
      end
      tlbs.observe(insn, va, ctrl.asid, ctrl.root_ppn, 1'b1, int'(n_reads - r0), {
                   what, " (after its walk)"});
    end
    idle(2);
    if (n_reads != r0) tb_fail($sformatf("%s: walker read after the refill", what));
    if (n_miss_req != m0 + 1) begin
      tb_fail($sformatf("%s: %0d miss requests for one miss", what, n_miss_req - m0));
    end
  endtask

  task automatic load(u64 va);
    do_access(1'b0, va);
  endtask

  task automatic fetch(u64 va);
    do_access(1'b1, va);
  endtask

  // SFENCE.VMA (kind bit 1: rs1 given, bit 0: rs2 given) with commit's flush, in a cycle of its
  // own; the model applies it in the same cycle.
  task automatic fence(logic [1:0] kind, u64 va, asid_t asid);
    @(negedge clk);
    sfence.valid  = 1'b1;
    sfence.rs1_nz = kind[1];
    sfence.rs2_nz = kind[0];
    sfence.vaddr  = kind[1] ? va : 64'hDEAD_B000;
    sfence.asid   = kind[0] ? asid : 16'hBEEF;
    flush         = 1'b1;
    tlbs.sfence(kind[1], kind[0], va, asid);
    n_sfence[{kind[1], kind[0]}]++;
    @(negedge clk);
    sfence = '0;
    flush  = 1'b0;
    idle(6);
  endtask

  // satp switch to address space k, with the flush that follows every CSR write.
  task automatic set_space(int k);
    @(negedge clk);
    cur           = k;
    ctrl.asid     = asids[k];
    ctrl.root_ppn = roots[k];
    flush         = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  task automatic end_seq();
    if (seq_name != "") begin
      $display("  %s: %0d lookups exact, %0d bounded", seq_name, tlbs.n_exact - seq_exact,
               tlbs.n_bound - seq_bound);
    end
  endtask

  task automatic begin_seq(string name);
    end_seq();
    seq_name  = name;
    seq_exact = tlbs.n_exact;
    seq_bound = tlbs.n_bound;
    set_space(0);
    fence(2'b00, 0, 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------------
  task automatic seq_repeat();
    begin_seq("repeat lookups of 4 KiB, 2 MiB and 1 GiB pages");
    repeat (3) load(va_priv(0, 3) + 64'h10);
    load(va_priv(0, 3) + 64'hFF8);
    repeat (2) load(va_mega(0) + 64'h1_2340);
    load(va_mega(0) + 64'h1F_FFF8);
    repeat (2) load(VaGiga + 64'h0123_4560);
    load(VaGiga + 64'h3FFF_FFF8);
    load(VaGigaGlobal + 64'h10);
    repeat (2) fetch(va_priv(0, 3));
    fetch(va_mega(0) + 64'h40);
    fetch(VaGiga + 64'h0123_4560);
    repeat (2) load(va_priv(0, 3) + 64'h20);
  endtask

  task automatic seq_walk_cache();
    begin_seq("walk-cache reuse");
    load(va_priv(0, 0));  // from the root: 3 reads
    load(va_priv(0, 1));  // same 2 MiB region: 1 read
    load(va_priv(0, 511));
    load(va_priv(1, 7));  // same 1 GiB region: 2 reads
    load(va_priv(1, 8));
    load(va_mega(1));  // a 2 MiB leaf below the level-2 pointer: 1 read
    fetch(va_priv(2, 4));  // fetch side shares the walk cache
    load(va_gptr(0, 0));  // below a global pointer
    load(va_gptr(0, 5));
    load(va_priv(0, BadIdx));  // a fault: the pointers stay, nothing is filled
    load(va_priv(0, BadIdx));
    set_space(1);
    load(va_priv(0, 2));  // other ASID: the walk cache has nothing private of it
    load(va_gptr(0, 9));  // global pointers match every ASID
    load(va_gptr(1, 0));
    load(va_shared(0, 4));
  endtask

  // Each form in a phase of its own, from empty structures, with at most 8 data and 4
  // instruction pages in use (the smallest micro-TLBs), so that every outcome is fixed.
  task automatic seq_sfence();
    begin_seq("SFENCE.VMA rs1 only: the page in every address space, global or not");
    load(va_priv(0, 0));
    load(va_priv(0, 1));
    load(va_shared(0, 3));
    set_space(1);
    load(va_priv(0, 0));  // the same virtual page maps elsewhere in address space 1
    load(va_shared(0, 3));  // a global leaf
    fence(2'b10, va_priv(0, 0) + 64'h123, 16'h0);
    load(va_priv(0, 0));
    load(va_shared(0, 3));
    set_space(0);
    load(va_priv(0, 0));
    load(va_priv(0, 1));
    fence(2'b10, va_shared(0, 3), 16'h0);
    load(va_shared(0, 3));
    load(va_mega(0));
    fence(2'b10, va_mega(0) + 64'h5_4321, 16'h0);  // inside a 2 MiB page
    load(va_mega(0));
    fetch(va_priv(0, 0));
    begin_seq("SFENCE.VMA rs2 only: other address spaces and global translations stay");
    load(va_priv(0, 0));
    load(va_priv(0, 1));
    load(va_shared(0, 3));
    load(va_gptr(0, 4));
    load(VaGigaGlobal);
    load(VaGiga);
    set_space(1);
    load(va_priv(0, 0));
    load(va_priv(3, 2));
    set_space(0);
    fence(2'b01, 0, asids[0]);
    load(va_shared(0, 3));
    load(va_gptr(0, 4));
    load(VaGigaGlobal);
    load(va_priv(0, 1));
    load(va_gptr(0, 6));  // the global pointer stays in the walk cache
    fetch(va_shared(0, 3));  // not in the instruction micro-TLB: from the L2 TLB
    set_space(1);
    load(va_priv(0, 0));
    fetch(va_priv(3, 2));  // the L2 TLB lost it, the walk cache kept address space 1
    begin_seq("SFENCE.VMA rs1 and rs2: one page of one address space");
    set_space(1);
    load(va_priv(3, 5));
    set_space(0);
    load(va_priv(3, 5));
    load(va_shared(0, 3));
    fence(2'b11, va_priv(3, 5), asids[1]);
    fence(2'b11, va_shared(0, 3), asids[0]);  // a global page at the address stays
    load(va_priv(3, 5));
    load(va_shared(0, 3));
    set_space(1);
    load(va_priv(3, 5));
    load(va_shared(0, 3));
    begin_seq("SFENCE.VMA x0, x0: everything");
    load(va_shared(0, 3));
    load(VaGigaGlobal);
    load(va_priv(0, 0));
    fetch(va_shared(0, 3));
    fence(2'b00, 0, 0);
    load(va_shared(0, 3));
    load(VaGigaGlobal);
    load(va_priv(0, 0));
    fetch(va_priv(0, 0));
    fetch(va_shared(0, 3));
  endtask

  // Micro-TLB capacity: as many pages as entries are all held (the first invalid entry takes a
  // fill); one more makes the victim implementation-defined, and a run of hits can then cover at
  // most as many pages as entries. The L2 TLB answers every micro-TLB miss meanwhile.
  task automatic seq_utlb_capacity(bit insn, int unsigned entries);
    string side = insn ? "instruction" : "data";
    int    base = PagesPerTable;  // the second private 2 MiB region (the first has a fault)
    begin_seq($sformatf("%s micro-TLB capacity (%0d entries)", side, entries));
    for (int n = 0; n < int'(entries); n++) do_access(insn, va_page(base + n));
    for (int n = 0; n < int'(entries); n++) do_access(insn, va_page(base + n));
    do_access(insn, va_page(base + int'(entries)));
    for (int pass = 0; pass < 2; pass++) begin
      for (int n = int'(entries); n >= 0; n--) do_access(insn, va_page(base + n));
    end
  endtask

  // L2 TLB set capacity: pages of one set filled by the data side and looked up by the fetch
  // side (whose micro-TLB does not hold them), so that each fetch shows whether the L2 TLB
  // holds the page: four pages are all held, a fifth makes the victim implementation-defined.
  task automatic seq_l2_capacity();
    int unsigned ways = Cfg.l2tlb_ways;
    begin_seq($sformatf("L2 TLB set capacity (%0d ways, %0d sets)", ways, L2Sets));
    for (int n = 0; n < int'(ways); n++) load(va_page(n * int'(L2Sets)));
    for (int n = 0; n < int'(ways); n++) fetch(va_page(n * int'(L2Sets)));
    fence(2'b00, 0, 0);
    for (int n = 0; n <= int'(ways); n++) load(va_page(n * int'(L2Sets)));
    for (int n = 0; n <= int'(ways); n++) fetch(va_page(n * int'(L2Sets)));
    // 2 MiB pages (in the set of VPN[9 +: S]) filled by the data side, found by the fetch side.
    fence(2'b00, 0, 0);
    load(va_mega(0));
    load(va_mega(1));
    fetch(va_mega(1));
    fetch(va_mega(0));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin : main
    int unsigned seed;
    string       cfg_name = NumDPorts == 2 ? "Application" : "Management";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lat=%d", max_lat)) max_lat = 8;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (max_lat == 0) max_lat = 1;
    trace_ptw = $test$plusargs("trace");
    rng = new(64'(seed));
    mem = new(u64'(Cfg.mem_base), u64'(Cfg.mem_size));
    sv39 = new(mem);
    tlbs = new(
        mem,
        Cfg.itlb_entries,
        Cfg.dtlb_entries,
        Cfg.l2tlb_entries,
        Cfg.l2tlb_ways,
        Cfg.walk_cache_entries
    );
    build_tables();
    $display("tb_elm_mmu_tlbs: %s, I-TLB %0d, D-TLB %0d, L2 TLB %0d (%0d-way), walk cache %0d",
             cfg_name, Cfg.itlb_entries, Cfg.dtlb_entries, Cfg.l2tlb_entries, Cfg.l2tlb_ways,
             Cfg.walk_cache_entries);
    $display("  walker port latency 1..%0d, ready %0d%%, seed %0d", max_lat, ready_pct, seed);
    ctrl             = '0;
    ctrl.priv        = PrivS;
    ctrl.sv39        = 1'b1;
    ctrl.mpp         = PrivS;
    ctrl.adue        = 1'b1;
    ctrl.pmp.cfg[0]  = '{l: 1'b0, zero: 2'b00, mode: PmpNapot, x: 1'b1, w: 1'b1, r: 1'b1};
    ctrl.pmp.addr[0] = '1;
    sfence           = '0;
    flush            = 1'b0;
    i_req            = '0;
    d_req            = '0;
    rst_n            = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(3);
    seq_repeat();
    seq_walk_cache();
    seq_sfence();
    seq_utlb_capacity(1'b0, Cfg.dtlb_entries);
    seq_utlb_capacity(1'b1, Cfg.itlb_entries);
    seq_l2_capacity();
    end_seq();
    $display("  lookups %0d: %0d exact, %0d bounded; micro-TLB hits %0d, misses %0d", n_lookups,
             tlbs.n_exact, tlbs.n_bound, tlbs.n_utlb_hit, tlbs.n_utlb_miss);
    $display("  L2 TLB hits %0d, misses %0d; walks from level 0/1/2: %0d/%0d/%0d; faults %0d",
             tlbs.n_l2_hit, tlbs.n_l2_miss, tlbs.n_wc_start[0], tlbs.n_wc_start[1],
             tlbs.n_wc_start[2], tlbs.n_faults);
    $display("  walker reads %0d (model %0d); SFENCE.VMA all %0d, ASID %0d, vaddr %0d, both %0d",
             n_reads, tlbs.n_reads, n_sfence[0], n_sfence[1], n_sfence[2], n_sfence[3]);
    $display("  ambiguous fills: D-TLB %0d, I-TLB %0d, L2 TLB %0d, walk cache %0d; resolved %0d",
             tlbs.dtlb.n_ambiguous, tlbs.itlb.n_ambiguous, tlbs.l2.n_ambiguous, tlbs.wc.n_ambiguous,
             tlbs.dtlb.n_resolved + tlbs.itlb.n_resolved + tlbs.l2.n_resolved + tlbs.wc.n_resolved);
    // A sequence that checked nothing fails: every kind of outcome must have been seen.
    if (n_reads != longint'(tlbs.n_reads)) tb_fail("walker reads outside the observed misses");
    if (tlbs.n_utlb_hit == 0 || tlbs.n_l2_hit == 0 || tlbs.n_wc_start[0] == 0 ||
        tlbs.n_wc_start[1] == 0 || tlbs.n_wc_start[2] == 0 || tlbs.n_faults == 0)
      tb_fail("an outcome (micro-TLB hit, L2 TLB hit, walk from each level, fault) never seen");
    if (tlbs.dtlb.n_ambiguous == 0 || tlbs.itlb.n_ambiguous == 0 || tlbs.l2.n_ambiguous == 0)
      tb_fail("no capacity-bound case");
    $display("PASS");
    $finish;
  end

endmodule
