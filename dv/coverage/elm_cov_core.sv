// elm_cov_core: functional coverage of the core's queues and miss handling, sampled every
// cycle out of reset from signals the testbench takes from the core by hierarchical reference:
// the occupancy of the fetch queue, the three issue queues, the ROB, the load queue and the
// store queue (empty, below half, half or more, full), and the state of every D-cache MSHR
// (free, address not yet accepted, refilling) with the number of MSHRs busy at once. Results
// are read from the coverage data file with verilator_coverage (build with --coverage-user).
// Every coverpoint names its bins: Verilator's automatic bins split the 32-bit range of an
// enum into 64 ranges, which would put every value into the first.
module elm_cov_core #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // core configuration
    parameter int unsigned FqCntW = 4,  // width of the fetch-queue count
    parameter int unsigned RobCntW = 8,  // width of the ROB free count
    parameter int unsigned LqCntW = 6,  // width of the LQ free count
    parameter int unsigned SqCntW = 5  // width of the SQ free count
) (
    input logic                             clk_i,          // core clock
    input logic                             rst_ni,         // reset, active low
    input logic [          FqCntW-1:0]      fq_count_i,     // fetch-queue entries held
    input logic [                 4:0]      int_iq_free_i,  // integer issue queue: free
    input logic [                 4:0]      mem_iq_free_i,  // memory issue queue: free
    input logic [                 4:0]      fp_iq_free_i,   // FP issue queue: free
    input logic [         RobCntW-1:0]      rob_free_i,     // ROB: free entries
    input logic [          LqCntW-1:0]      lq_free_i,      // load queue: free entries
    input logic [          SqCntW-1:0]      sq_free_i,      // store queue: free entries
    input logic [Cfg.mshr_entries-1:0][1:0] mshr_state_i    // MSHR state (0 free, 1 AR, 2 R)
);
  localparam int unsigned NumFq = Cfg.fetch_queue_entries * Cfg.fetch_width;  // instructions
  localparam int unsigned NumIntIq = Cfg.int_iq_entries;
  localparam int unsigned NumMemIq = Cfg.mem_iq_entries;
  localparam int unsigned NumFpIq = Cfg.fp_iq_entries;
  localparam int unsigned NumRob = Cfg.rob_entries;
  localparam int unsigned NumLq = Cfg.lq_entries;
  localparam int unsigned NumSq = Cfg.sq_entries;
  localparam int unsigned NumMshrs = Cfg.mshr_entries;

  typedef enum int {
    OccEmpty,
    OccLow,
    OccHigh,
    OccFull
  } occ_e;

  occ_e        occ_fq;
  occ_e        occ_int_iq;
  occ_e        occ_mem_iq;
  occ_e        occ_fp_iq;
  occ_e        occ_rob;
  occ_e        occ_lq;
  occ_e        occ_sq;
  int unsigned mshr_idx;
  int unsigned mshr_state;
  int unsigned mshr_busy;

  function automatic occ_e occupancy(int unsigned used, int unsigned size);
    if (used == 0) return OccEmpty;
    if (used >= size) return OccFull;
    return (2 * used < size) ? OccLow : OccHigh;
  endfunction

  covergroup cg_queues;
    cp_fq: coverpoint occ_fq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_int_iq: coverpoint occ_int_iq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_mem_iq: coverpoint occ_mem_iq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_fp_iq: coverpoint occ_fp_iq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_rob: coverpoint occ_rob {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_lq: coverpoint occ_lq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    cp_sq: coverpoint occ_sq {
      bins empty = {OccEmpty}; bins low = {OccLow}; bins high = {OccHigh}; bins full = {OccFull};
    }
    x_rob_lq: cross cp_rob, cp_lq;
    x_rob_sq: cross cp_rob, cp_sq;
  endgroup

  covergroup cg_mshr;
    cp_idx: coverpoint mshr_idx {bins idx[] = {[0 : NumMshrs - 1]};}
    cp_state: coverpoint mshr_state {bins free = {0}; bins ar = {1}; bins refill = {2};}
    x_idx_state: cross cp_idx, cp_state;
  endgroup

  covergroup cg_mshr_busy;
    cp_busy: coverpoint mshr_busy {bins busy[] = {[0 : NumMshrs]};}
  endgroup

  cg_queues    c_queues = new();
  cg_mshr      c_mshr = new();
  cg_mshr_busy c_mshr_busy = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      occ_fq     = occupancy(int'(fq_count_i), NumFq);
      occ_int_iq = occupancy(NumIntIq - int'(int_iq_free_i), NumIntIq);
      occ_mem_iq = occupancy(NumMemIq - int'(mem_iq_free_i), NumMemIq);
      occ_fp_iq  = occupancy(NumFpIq - int'(fp_iq_free_i), NumFpIq);
      occ_rob    = occupancy(NumRob - int'(rob_free_i), NumRob);
      occ_lq     = occupancy(NumLq - int'(lq_free_i), NumLq);
      occ_sq     = occupancy(NumSq - int'(sq_free_i), NumSq);
      c_queues.sample();
      mshr_busy = 0;
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        mshr_idx   = m;
        mshr_state = int'(mshr_state_i[m]);
        if (mshr_state != 0) mshr_busy++;
        c_mshr.sample();
      end
      c_mshr_busy.sample();
    end
  end
endmodule : elm_cov_core
