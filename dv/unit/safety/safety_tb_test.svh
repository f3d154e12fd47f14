// safety_tb_test: base of the tests. A test drives the environment between ticks; the model
// comparison runs in every cycle underneath. The helpers build events of any source and
// compare records with values written out from the specification's field layout.
class safety_tb_test;
  safety_tb_env env;

  function new(safety_tb_env e);
    env = e;
  endfunction

  virtual task run();
    env.fail("test has no body");
  endtask

  // Sources other than the watchdog: the array ports, then the timeout and the write-back error.
  function int unsigned num_event_src();
    return env.num_ports + 2;
  endfunction

  // Puts one event of source s into the next cycle. For the timeout source addr is the
  // transaction's address and addr[6:0] gives {write, port, id}; timeout and write-back errors
  // are uncorrected.
  function void put_event(int unsigned s, logic [4:0] src, logic [PAddrWidth-1:0] addr,
                          logic [7:0] syn, err_sev_e sev, bit trap = 0);
    if (s < env.num_ports) begin
      env.in.arr[s] = env.mk_arr(src, addr, syn, sev != SevCorrected, sev == SevFatal, trap);
    end else if (s == env.num_ports) begin
      env.in.bto_ev.valid = 1'b1;
      env.in.bto_ev.write = addr[6];
      env.in.bto_ev.port  = addr[5:4];
      env.in.bto_ev.id    = addr[3:0];
      env.in.bto_ev.addr  = addr;
    end else begin
      env.in.wb_err  = 1'b1;
      env.in.wb_addr = addr;
    end
  endfunction

  // What a record of source s holds for such an event (source ID, address field).
  function logic [4:0] rec_src(int unsigned s, logic [4:0] src);
    if (s < env.num_ports) return src;
    return (s == env.num_ports) ? 5'(SrcBusTimeout) : 5'(SrcBusWrErr);
  endfunction

  // A timeout record keeps the transaction's address and {0, write, port, id} as its syndrome
  // (doc/units/safety.rst, source table); a write-back error record has syndrome 0.
  function logic [PAddrWidth-1:0] rec_addr(int unsigned s, logic [PAddrWidth-1:0] addr);
    return addr;
  endfunction

  function logic [7:0] rec_syn(int unsigned s, logic [7:0] syn, logic [PAddrWidth-1:0] addr = '0);
    if (s < env.num_ports) return syn;
    return (s == env.num_ports) ? {1'b0, addr[6:0]} : 8'h00;
  endfunction

  // msafeinfo of a valid record: [0] valid, [3:2] severity, [12:8] source, [23:16] syndrome,
  // [47:32] count.
  function logic [63:0] info_word(err_sev_e sev, logic [4:0] src, logic [7:0] syn,
                                  logic [CountWidth-1:0] count);
    logic [63:0] v = '0;
    v[0]     = 1'b1;
    v[3:2]   = sev;
    v[12:8]  = src;
    v[23:16] = syn;
    v[47:32] = count;
    return v;
  endfunction

  task expect_record(int unsigned r, logic [63:0] info, logic [PAddrWidth-1:0] addr);
    logic [63:0] gi;
    logic [63:0] ga;
    env.read_record(r, gi, ga);
    if (gi !== info) env.fail($sformatf("record %0d: msafeinfo expected %h, got %h", r, info, gi));
    if (ga !== 64'(addr)) begin
      env.fail($sformatf("record %0d: msafeaddr expected %h, got %h", r, 64'(addr), ga));
    end
  endtask

  // hw_err_req_o in the current cycle: valid v, and tval while valid.
  function void expect_req(bit v, logic [63:0] tval, string what);
    if (env.vif.hw_err_req.valid !== v || (v && env.vif.hw_err_req.tval !== tval)) begin
      env.fail($sformatf(
               "%s: hw_err_req_o valid %0d tval %h, expected %0d %h",
               what,
               env.vif.hw_err_req.valid,
               env.vif.hw_err_req.tval,
               v,
               tval
               ));
    end
  endfunction

  task expect_stat(logic [63:0] mask, logic [63:0] value, string what);
    logic [63:0] v;
    env.csr_read(CsrSafeStat, v);
    if ((v & mask) !== value) begin
      env.fail($sformatf("%s: msafestat & %h expected %h, got %h", what, mask, value, v & mask));
    end
  endtask
endclass
