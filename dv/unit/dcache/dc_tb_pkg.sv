// dc_tb_pkg: testbench package of the L1 data cache unit test (elm_dcache).
//
// Shared types, the address map of the test and helper functions, and the testbench classes,
// one per file: random numbers, a sparse memory image, one program operation, the reference
// model (architectural and drained images), the program generator, the scoreboard, the AXI4
// slave memory and the LSU model that drives the lookup, kill and device ports. Expected values
// come from the reference model, written from doc/units/dcache.rst and doc/units/lsu.rst;
// nothing is read from the design except the RAM instances that faults are injected into.
package dc_tb_pkg;

  import elm_pkg::*;
  import elm_bus_pkg::*;
  import elm_mem_pkg::*;

  typedef longint unsigned u64;

  localparam int unsigned MaxPipes = 2;  // address pipes of the largest configuration

  // ---------------------------------------------------------------------------------------------
  // Address map of the test (main memory is [0x8000_0000, 0x1_0000_0000))
  // ---------------------------------------------------------------------------------------------
  localparam u64 MemBase = 64'h0000_0000_8000_0000;
  localparam u64 MemEnd = 64'h0000_0001_0000_0000;
  localparam u64 PoolBase = 64'h0000_0000_8000_0000;  // random traffic: tag t, set s
  localparam u64 ErrBase = 64'h0000_0000_8040_0000;  // refill/write errors: even page SLVERR,
  localparam u64 ErrEnd = 64'h0000_0000_8041_0000;  // odd page DECERR
  // Refills answered SLVERR with zero data, write-backs OKAY: memory that a refill could not
  // read (as after the bus interface's time-out answer) but that takes writes.
  localparam u64 RdErrBase = 64'h0000_0000_8044_0000;
  localparam u64 RdErrEnd = 64'h0000_0000_8045_0000;
  // Refills OKAY, write-backs answered SLVERR: a line the cache holds and makes dirty, whose
  // write-back fails.
  localparam u64 WrErrBase = 64'h0000_0000_8046_0000;
  localparam u64 WrErrEnd = 64'h0000_0000_8047_0000;
  localparam u64 SweepBase = 64'h0000_0000_8100_0000;  // clean lines for eviction sweeps
  localparam u64 StreamBase = 64'h0000_0000_8200_0000;  // streaming-load region
  localparam u64 DirBase = 64'h0000_0000_8300_0000;  // directed tests
  localparam u64 DevBase = 64'h0000_0000_4000_0000;  // device registers (OKAY)
  localparam u64 DevSlvErr = 64'h0000_0000_1000_0000;  // device page answering SLVERR
  localparam u64 DevDecErr = 64'h0000_0000_2000_0000;  // device page answering DECERR
  localparam u64 DevPage = 64'h1000;

  typedef enum int {
    TbLoad,
    TbStore,
    TbDevLoad,
    TbDevStore,
    TbLr,  // load-reserved: a load that sets the reservation on a hit
    TbSc  // store-conditional: written only while the reservation holds
  } op_kind_e;

  typedef enum int {
    StReady,      // may take a pipe slot (first pass or replay)
    StInPipe,     // a pass is in AG..DC2
    StWaitMshr,   // DcMiss: waits for MSHR free or its chunk written
    StWaitAvail,  // DcNoMshr: waits for mshr_avail
    StWritten,    // store: DcHit, write in DC3 pending
    StDone        // load: data returned; device op: response received
  } op_state_e;

  // Bus response of main memory to a write (write-back port); refill_resp() gives the read's.
  function automatic axi_resp_e mem_resp(u64 addr);
    if (addr >= ErrBase && addr < ErrEnd) begin
      return addr[12] ? AxiRespDecerr : AxiRespSlverr;
    end
    if (addr >= WrErrBase && addr < WrErrEnd) return AxiRespSlverr;
    return AxiRespOkay;
  endfunction

  // Bus response of device space for an address.
  function automatic axi_resp_e dev_resp(u64 addr);
    if (addr >= DevSlvErr && addr < DevSlvErr + DevPage) return AxiRespSlverr;
    if (addr >= DevDecErr && addr < DevDecErr + DevPage) return AxiRespDecerr;
    return AxiRespOkay;
  endfunction

  // Refills and write-backs of the line fail.
  function automatic bit is_err_line(u64 addr);
    return addr >= ErrBase && addr < ErrEnd;
  endfunction

  // Write-backs of the line fail.
  function automatic bit is_wb_err_line(u64 addr);
    return mem_resp(addr) != AxiRespOkay;
  endfunction

  function automatic bit is_rd_err_line(u64 addr);
    return addr >= RdErrBase && addr < RdErrEnd;
  endfunction

  // Response of main memory to a refill read.
  function automatic axi_resp_e refill_resp(u64 addr);
    if (is_rd_err_line(addr)) return AxiRespSlverr;
    if (addr >= WrErrBase && addr < WrErrEnd) return AxiRespOkay;
    return mem_resp(addr);
  endfunction

  // Every refill of the line fails: the line is poisoned whenever it is in the cache.
  function automatic bit is_poison_line(u64 addr);
    return is_err_line(addr) || is_rd_err_line(addr);
  endfunction

  // Initial content of a doubleword (splitmix64 of its address and a salt).
  function automatic u64 init_word(u64 dw, u64 salt);
    u64 z;
    z = dw * 64'h9E37_79B9_7F4A_7C15 + salt;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Hsiao (72,64) column of code bit i as doc/units/dcache.rst and the SECDED cell define it:
  // check bits 64..71 weight one, data bits the 56 weight-3 columns in lexicographic order of
  // their rows, then 8 weight-5 columns of five cyclically consecutive rows starting at 0..7.
  function automatic logic [7:0] hsiao_column(int unsigned i);
    int unsigned idx;
    logic [7:0] c;
    if (i >= 64) return 8'(1) << (i - 64);
    idx = 0;
    for (int unsigned a = 0; a < 8; a++) begin
      for (int unsigned b = a + 1; b < 8; b++) begin
        for (int unsigned d = b + 1; d < 8; d++) begin
          if (idx == i) begin
            c = '0;
            c[a] = 1'b1;
            c[b] = 1'b1;
            c[d] = 1'b1;
            return c;
          end
          idx++;
        end
      end
    end
    c = '0;
    for (int unsigned j = 0; j < 5; j++) c[(i-56+j)%8] = 1'b1;
    return c;
  endfunction

  function automatic string hex64(u64 v);
    return $sformatf("%016h", v);
  endfunction

  // Byte lanes of an access of 2^size bytes at addr within its doubleword.
  function automatic be_t size_be(logic [2:0] offset, int size);
    be_t m;
    m = be_t'((32'(1) << (1 << size)) - 1);
    return be_t'(m << offset);
  endfunction

  // Line traced with +dbg_line=<hex address> (failure analysis).
  u64 dbg_line = '1;

  function automatic void dbg(u64 addr, u64 now, string msg);
    if ((addr >> 6) == (dbg_line >> 6)) $display("[%0d] line %h: %s", now, addr >> 6 << 6, msg);
  endfunction

  // Class members are set and read by other classes, which Verilator's unused and undriven
  // checks do not follow; constructor arguments are named after the members they set.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  // verilator lint_off VARHIDDEN
  typedef class dc_tb_sb;
  typedef class dc_tb_axi_slave;

  `include "dc_tb_rng.svh"
  `include "dc_tb_image.svh"
  `include "dc_tb_op.svh"
  `include "dc_tb_ref.svh"
  `include "dc_tb_gen.svh"
  `include "dc_tb_sb.svh"
  `include "dc_tb_axi_slave.svh"
  `include "dc_tb_lsu.svh"
  `include "dc_tb_snoop.svh"
  `include "dc_tb_ptw.svh"
  // verilator lint_on VARHIDDEN
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

endpackage : dc_tb_pkg
