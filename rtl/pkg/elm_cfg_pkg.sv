// elm_cfg_pkg: the one configuration struct of the core, its two shipped constants and the
// functions that derive sizes from it.
//
// Every module takes `parameter elm_cfg_t Cfg` and unpacks the fields it uses into localparams.
// Struct types that cross unit boundaries (elm_pkg) are sized for the largest legal configuration
// (the Max* constants below); a configuration uses the low part of each index field. The checks in
// cfg_error() are run at elaboration by elm_core.
package elm_cfg_pkg;

  // ---------------------------------------------------------------------------------------------
  // Upper bounds of every configurable size: they fix the widths of the shared structs.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxWidth = 4;  // fetch, decode, rename, dispatch and retire width
  localparam int unsigned MaxRobEntries = 128;  // reorder buffer entries
  localparam int unsigned MaxIntPregs = 128;  // integer physical registers
  localparam int unsigned MaxFpPregs = 128;  // floating-point physical registers
  localparam int unsigned MaxCheckpoints = 8;  // map-table checkpoints (unresolved branches)
  localparam int unsigned MaxLqEntries = 32;  // load queue entries
  localparam int unsigned MaxSqEntries = 32;  // store queue entries
  localparam int unsigned MaxAlus = 2;  // integer ALUs
  localparam int unsigned MaxAgus = 2;  // address pipes
  localparam int unsigned MaxAxiIds = 16;  // AXI IDs

  // ---------------------------------------------------------------------------------------------
  // The configuration struct. One comment per field; sizes in entries unless stated.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    // Pipeline widths
    int unsigned fetch_width;          // instructions per cycle from the fetch queue to decode
    int unsigned fetch_bytes;          // bytes per fetch access: 16 or 32 (two 16-byte halves)
    int unsigned decode_width;         // instructions decoded, renamed and dispatched per cycle
    int unsigned retire_width;         // instructions retired per cycle (at most one store)
    // Window
    int unsigned rob_entries;          // reorder buffer
    int unsigned int_pregs;            // integer physical registers
    int unsigned fp_pregs;             // floating-point physical registers
    int unsigned checkpoints;          // map-table checkpoints, one per unresolved branch
    int unsigned int_iq_entries;       // integer issue queue
    int unsigned mem_iq_entries;       // memory issue queue (strictly age-ordered)
    int unsigned fp_iq_entries;        // floating-point issue queue
    int unsigned num_alus;             // integer ALUs; ALU 0 resolves branches
    int unsigned num_agus;             // load/store address pipes
    int unsigned lq_entries;           // load queue
    int unsigned sq_entries;           // store queue
    // Front end
    int unsigned gshare_entries;       // two-bit counters of the gshare predictor
    int unsigned btb_entries;          // branch target buffer
    int unsigned ras_entries;          // return stack: latest pushes a state reaches (2 to 16)
    int unsigned fetch_queue_entries;  // fetch queue, in units of fetch_width instructions
    int unsigned resume_packets;       // fall-through packets kept by the resume buffer
    // L1 instruction cache
    int unsigned icache_bytes;         // capacity
    int unsigned icache_ways;          // associativity
    int unsigned icache_misses;        // outstanding line misses
    // L1 data cache
    int unsigned dcache_bytes;         // capacity
    int unsigned dcache_ways;          // associativity; each way must equal the 4 KiB page
    int unsigned mshr_entries;         // miss status holding registers
    int unsigned wbb_entries;          // write-back buffer
    int unsigned line_bytes;           // cache line of both L1 caches
    // MMU
    int unsigned itlb_entries;         // instruction micro-TLB
    int unsigned dtlb_entries;         // data micro-TLB
    int unsigned l2tlb_entries;        // shared L2 TLB
    int unsigned l2tlb_ways;           // L2 TLB associativity
    int unsigned walk_cache_entries;   // page-walk cache of non-leaf entries
    int unsigned num_walkers;          // concurrent page-table walkers
    int unsigned pmp_regions;          // physical memory protection regions
    // Bus
    int unsigned axi_ids;              // AXI IDs used (at most MaxAxiIds)
    // Memory map: one cacheable main-memory region; every other address is device space
    logic [63:0] mem_base;             // first byte of cacheable memory
    logic [63:0] mem_size;             // bytes of cacheable memory (power of two, base aligned)
  } elm_cfg_t;

  // Application configuration: the four-wide core.
  localparam elm_cfg_t ElmCfgApp = '{
      fetch_width: 4,
      fetch_bytes: 32,
      decode_width: 4,
      retire_width: 4,
      rob_entries: 96,
      int_pregs: 128,
      fp_pregs: 128,
      checkpoints: 8,
      int_iq_entries: 24,
      mem_iq_entries: 24,
      fp_iq_entries: 16,
      num_alus: 2,
      num_agus: 2,
      lq_entries: 32,
      sq_entries: 24,
      gshare_entries: 4096,
      btb_entries: 512,
      ras_entries: 16,
      fetch_queue_entries: 8,
      resume_packets: 4,
      icache_bytes: 32768,
      icache_ways: 4,
      icache_misses: 2,
      dcache_bytes: 32768,
      dcache_ways: 8,
      mshr_entries: 8,
      wbb_entries: 4,
      line_bytes: 64,
      itlb_entries: 16,
      dtlb_entries: 32,
      l2tlb_entries: 1024,
      l2tlb_ways: 4,
      walk_cache_entries: 16,
      num_walkers: 2,
      pmp_regions: 16,
      axi_ids: 16,
      mem_base: 64'h0000_0000_8000_0000,
      mem_size: 64'h0000_0000_8000_0000
  };

  // Management configuration: the two-wide core for housekeeping tasks.
  localparam elm_cfg_t ElmCfgMgmt = '{
      fetch_width: 2,
      fetch_bytes: 16,
      decode_width: 2,
      retire_width: 2,
      rob_entries: 32,
      int_pregs: 48,
      fp_pregs: 40,
      checkpoints: 4,
      int_iq_entries: 8,
      mem_iq_entries: 8,
      fp_iq_entries: 8,
      num_alus: 1,
      num_agus: 1,
      lq_entries: 8,
      sq_entries: 8,
      gshare_entries: 4096,
      btb_entries: 512,
      ras_entries: 16,
      fetch_queue_entries: 8,
      resume_packets: 4,
      icache_bytes: 8192,
      icache_ways: 2,
      icache_misses: 2,
      dcache_bytes: 8192,
      dcache_ways: 2,
      mshr_entries: 2,
      wbb_entries: 4,
      line_bytes: 64,
      itlb_entries: 4,
      dtlb_entries: 8,
      l2tlb_entries: 64,
      l2tlb_ways: 4,
      walk_cache_entries: 16,
      num_walkers: 1,
      pmp_regions: 16,
      axi_ids: 4,
      mem_base: 64'h0000_0000_8000_0000,
      mem_size: 64'h0000_0000_8000_0000
  };

  // ---------------------------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------------------------
  // Index width of an array of n entries (at least one bit).
  function automatic int unsigned idx_width(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic bit is_pow2(int unsigned n);
    return (n != 0) && ((n & (n - 1)) == 0);
  endfunction

  // The address lies in cacheable main memory (mem_base, mem_size: a power of two, base aligned,
  // checked by cfg_error); every other address is device space or unmapped.
  function automatic logic in_mem(elm_cfg_t cfg, logic [63:0] addr);
    return ((addr ^ cfg.mem_base) & ~(cfg.mem_size - 64'd1)) == 64'd0;
  endfunction

  // Sets of a cache or TLB.
  function automatic int unsigned icache_sets(elm_cfg_t cfg);
    return cfg.icache_bytes >> $clog2(cfg.icache_ways * cfg.line_bytes);
  endfunction

  function automatic int unsigned dcache_sets(elm_cfg_t cfg);
    return cfg.dcache_bytes >> $clog2(cfg.dcache_ways * cfg.line_bytes);
  endfunction

  function automatic int unsigned l2tlb_sets(elm_cfg_t cfg);
    return cfg.l2tlb_entries >> $clog2(cfg.l2tlb_ways);
  endfunction

  // 16-byte halves of one fetch window.
  function automatic int unsigned fetch_halves(elm_cfg_t cfg);
    return cfg.fetch_bytes / 16;
  endfunction

  // Global history bits of the gshare predictor.
  function automatic int unsigned ghist_width(elm_cfg_t cfg);
    return $clog2(cfg.gshare_entries);
  endfunction

  // Returns 0 when the configuration is legal, otherwise the number of the first broken rule
  // below; elm_core stops elaboration with that number.
  function automatic int unsigned cfg_error(elm_cfg_t cfg);
    if (cfg.fetch_width < 1 || cfg.fetch_width > MaxWidth) return 1;
    if (cfg.decode_width < 1 || cfg.decode_width > MaxWidth) return 2;
    if (cfg.retire_width < 1 || cfg.retire_width > MaxWidth) return 3;
    if (cfg.rob_entries < 2 * cfg.decode_width || cfg.rob_entries > MaxRobEntries) return 4;
    if (cfg.rob_entries % cfg.decode_width != 0) return 5;
    if (cfg.int_pregs < 32 + cfg.decode_width || cfg.int_pregs > MaxIntPregs) return 6;
    if (cfg.fp_pregs < 32 + cfg.decode_width || cfg.fp_pregs > MaxFpPregs) return 7;
    if (cfg.checkpoints < 1 || cfg.checkpoints > MaxCheckpoints) return 8;
    if (cfg.num_alus < 1 || cfg.num_alus > MaxAlus) return 9;
    if (cfg.num_agus < 1 || cfg.num_agus > MaxAgus) return 10;
    if (cfg.lq_entries < 2 || cfg.lq_entries > MaxLqEntries) return 11;
    if (cfg.sq_entries < 2 || cfg.sq_entries > MaxSqEntries) return 12;
    if (!is_pow2(cfg.gshare_entries) || !is_pow2(cfg.btb_entries)) return 13;
    if (!is_pow2(cfg.ras_entries) || cfg.ras_entries < 2 || cfg.ras_entries > 16) return 14;
    if (cfg.line_bytes != 64) return 15;
    if (!is_pow2(cfg.icache_bytes) || !is_pow2(cfg.icache_ways)) return 16;
    if (!is_pow2(cfg.dcache_bytes) || !is_pow2(cfg.dcache_ways)) return 17;
    // Rule against synonyms: a virtually indexed, physically tagged way is exactly one page, so
    // the index comes from the page offset alone.
    if (cfg.dcache_bytes / cfg.dcache_ways != 4096) return 18;
    if (cfg.axi_ids < 2 || cfg.axi_ids > MaxAxiIds || !is_pow2(cfg.axi_ids)) return 20;
    if (!is_pow2(cfg.l2tlb_entries) || !is_pow2(cfg.l2tlb_ways)) return 22;
    if (cfg.num_walkers < 1 || cfg.num_walkers > 2) return 23;
    if (cfg.pmp_regions > 16) return 24;
    if (cfg.mem_size == 0 || (cfg.mem_size & (cfg.mem_size - 1)) != 0) return 25;
    if ((cfg.mem_base & (cfg.mem_size - 1)) != 0) return 26;
    if (cfg.fetch_queue_entries < 2 || cfg.resume_packets < 1) return 27;
    if (cfg.fetch_bytes != 16 && cfg.fetch_bytes != 32) return 28;
    return 0;
  endfunction

endpackage : elm_cfg_pkg
