// elm_tb_l2_agent: a second coherent agent of the cluster-L2 model (elm_tb_snoop runs it).
//
// Function: runs a script that the program under test supplies as the array elm_agent_script
//   (three doublewords per command: op, address, argument; dv/tests/cases/elm_agent.h), read
//   from the ELF image at the start. It plays another core: a write first takes the line from
//   the core with a CleanInvalidate (Invalidate for AgWriteLine, whose lines the core must
//   never write) and, in the cycle the response is taken, writes the new value into the AXI
//   model's memory (the core issues no refill of the line while the snoop is open, so nothing
//   it reads afterwards can be older); a read first cleans the line with a Clean and reads the
//   memory in the response cycle (the core's performed stores to the line are there). Reads
//   may be logged and the log written into the program's memory (AgDump). Every memory write is
//   queued in wr_q for the memory scoreboard (with the cycle); the snoop model adds the values
//   to its write-back byte check. One register k (the iteration) and a program counter.
// Handshakes: next_request() offers at most one snoop at a time; answered() is called in the
//   cycle its response is taken.
class elm_tb_l2_agent;
  // Commands (dv/tests/cases/elm_agent.h has the same numbers).
  localparam int unsigned AgEnd = 0;  // stop
  localparam int unsigned AgWrite = 1;  // mem64[addr] = k + arg
  localparam int unsigned AgRead = 2;  // log mem64[addr]
  localparam int unsigned AgDelay = 3;  // wait a random count in [arg[31:0], arg[63:32]]
  localparam int unsigned AgInc = 4;  // k++
  localparam int unsigned AgLoop = 5;  // if k < arg: go to command addr
  localparam int unsigned AgPollGe = 6;  // read mem64[addr] until it is >= k + arg (no log)
  localparam int unsigned AgDump = 7;  // mem64[addr] = log size, log from addr + 8, line by line
  localparam int unsigned AgWritePair = 8;  // mem64[addr] = mem64[arg] = k in one snoop (one line)
  localparam int unsigned AgWriteLine = 9;  // a random line of arg lines from addr: every word's
                                            // upper half = k (its lower half kept)
  localparam int unsigned AgUntil = 10;  // read mem64[addr]; while it is 0 go to command arg
  localparam int unsigned AgSet = 11;  // k = arg
  localparam int unsigned MaxCmds = 256;
  localparam int unsigned MaxLog = 4096;
  localparam int unsigned PollGapMax = 12;  // cycles between two polls, at most
  localparam longint unsigned LineMask = ~64'h3f;

  typedef struct {
    longint unsigned op;
    longint unsigned addr;
    longint unsigned arg;
  } cmd_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned data;
    longint unsigned cycle;
  } wr_t;

  cmd_t prog[$];
  elm_tb_mem mem;
  elm_tb_rng rng;
  bit active = 1'b0;
  bit ended = 1'b0;
  bit frozen = 1'b0;  // the program has ended: no further access (freeze())
  int unsigned pc = 0;
  longint unsigned k = 0;
  longint unsigned wait_until = 0;  // no command before this cycle
  bit pending = 1'b0;  // a request is out (offered or open)
  bit offered = 1'b0;  // next_request() has returned it
  int unsigned req_op;  // 0 Invalidate, 1 Clean, 2 CleanInvalidate (snoop_op_e)
  longint unsigned req_line;
  longint unsigned dump_pos = 0;  // AgDump: next log entry to write
  longint unsigned log_q[$];
  wr_t wr_q[$];
  int unsigned num_writes = 0;
  int unsigned num_reads = 0;
  int unsigned num_polls = 0;
  int unsigned num_errors = 0;
  string first_error = "";

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function void error(string msg);
    if (num_errors == 0) first_error = msg;
    num_errors++;
    $display("L2 AGENT: %s", msg);
  endfunction

  // Read the script at addr from the image (the ELF before the program ran).
  function void load(elm_tb_mem img, longint unsigned addr);
    prog.delete();
    for (int unsigned i = 0; i < MaxCmds; i++) begin
      cmd_t c;
      c.op   = img.read64(addr + 64'(24 * i));
      c.addr = img.read64(addr + 64'(24 * i + 8));
      c.arg  = img.read64(addr + 64'(24 * i + 16));
      prog.push_back(c);
      if (c.op == 64'(AgEnd)) break;
    end
    if (prog.size() == 0 || prog[$].op != 64'(AgEnd))
      error("script without an end in 256 commands");
    active = (num_errors == 0);
  endfunction

  function void write64(longint unsigned a, longint unsigned v, longint unsigned cycle);
    mem.write64(a, v, 8'hff);
    wr_q.push_back('{addr: a, data: v, cycle: cycle});
    num_writes++;
  endfunction

  // The snoop to offer now (op and line), if any; the caller sends it when the channel is free.
  function bit next_request(longint unsigned cycle, output int unsigned op,
                            output longint unsigned line);
    op   = 0;
    line = 0;
    while (active && !ended && !pending && cycle >= wait_until) begin
      cmd_t c;
      if (pc >= prog.size()) begin
        error($sformatf("command %0d outside the script", pc));
        active = 1'b0;
        break;
      end
      c = prog[pc];
      unique case (int'(c.op))
        AgEnd:  ended = 1'b1;
        AgDelay: begin
          wait_until = cycle + 64'(rng.range(int'(c.arg[31:0]), int'(c.arg[63:32])));
          pc++;
        end
        AgInc: begin
          k++;
          pc++;
        end
        AgSet: begin
          k = c.arg;
          pc++;
        end
        AgLoop: pc = (k < c.arg) ? int'(c.addr) : pc + 1;
        AgWrite, AgWritePair: begin
          if (c.op == 64'(AgWritePair) && (c.addr & LineMask) != (c.arg & LineMask)) begin
            error($sformatf("command %0d: a pair in two lines (%h, %h)", pc, c.addr, c.arg));
            active = 1'b0;
            break;
          end
          pending  = 1'b1;
          req_op   = 2;
          req_line = c.addr & LineMask;
        end
        AgWriteLine: begin
          pending  = 1'b1;
          req_op   = rng.chance(50) ? 2 : 0;
          req_line = (c.addr & LineMask) + 64'(rng.range(0, int'(c.arg) - 1)) * 64;
        end
        AgRead, AgPollGe, AgUntil: begin
          pending  = 1'b1;
          req_op   = 1;
          req_line = c.addr & LineMask;
        end
        AgDump: begin
          pending  = 1'b1;
          req_op   = 2;
          req_line = (c.addr + 8 * dump_pos) & LineMask;
        end
        default: begin
          error($sformatf("command %0d: unknown op %0d", pc, c.op));
          active = 1'b0;
        end
      endcase
    end
    if (pending && !offered) begin
      offered = 1'b1;
      op = req_op;
      line = req_line;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The response to the agent's request is taken in this cycle: the line is the agent's (a
  // write) or clean in memory (a read), so the access happens now.
  function void answered(longint unsigned cycle);
    cmd_t c = prog[pc];
    pending = 1'b0;
    offered = 1'b0;
    if (frozen) return;
    unique case (int'(c.op))
      AgWrite: begin
        write64(c.addr, k + c.arg, cycle);
        pc++;
      end
      AgWritePair: begin
        write64(c.addr, k, cycle);
        write64(c.arg, k, cycle);
        pc++;
      end
      AgWriteLine: begin
        for (int unsigned w = 0; w < 8; w++) begin
          longint unsigned a = req_line + 64'(8 * w);
          write64(a, (k << 32) | (mem.read64(a) & 64'hffff_ffff), cycle);
        end
        pc++;
      end
      AgRead: begin
        if (log_q.size() < MaxLog) log_q.push_back(mem.read64(c.addr));
        num_reads++;
        pc++;
      end
      AgPollGe: begin
        num_polls++;
        if (mem.read64(c.addr) >= k + c.arg) pc++;
        else wait_until = cycle + 64'(rng.range(1, PollGapMax));
      end
      AgUntil: begin
        num_reads++;
        pc = (mem.read64(c.addr) == 0) ? int'(c.arg) : pc + 1;
      end
      AgDump: begin
        // Every log entry (and the count at addr) in this line.
        for (longint unsigned i = dump_pos; i <= 64'(log_q.size()); i++) begin
          longint unsigned a = c.addr + 8 * i;
          if ((a & LineMask) != req_line) break;
          write64(a, (i == 0) ? 64'(log_q.size()) : log_q[i-1], cycle);
          dump_pos = i + 1;
        end
        if (dump_pos > 64'(log_q.size())) begin
          dump_pos = 0;
          pc++;
        end
      end
      default: error($sformatf("response for command %0d (op %0d)", pc, c.op));
    endcase
  endfunction

  // The program has exited: the memory is compared next, so the agent stops accessing it.
  function void freeze();
    frozen = 1'b1;
    active = 1'b0;
  endfunction

  function string status();
    return $sformatf(
        "%0d writes, %0d reads, %0d polls, %0d logged, k %0d, %s",
        num_writes,
        num_reads,
        num_polls,
        log_q.size(),
        k,
        ended ? "script ended" : $sformatf(
            "at command %0d", pc
        )
    );
  endfunction
endclass
