// elm_tb_htif: host side of Spike's HTIF for the testbench, driven by the retire trace.
//
// Function: a retired store whose physical address is tohost is a host command, served as
//   Spike's front end serves it (device in bits 63:56, command in 55:48, payload below):
//   device 0, command 0 with payload bit 0 set ends the test with exit code payload >> 1;
//   device 0, command 0 with bit 0 clear is the syscall proxy: the payload is the physical
//   address of a 64-byte block {number, arg0, arg1, arg2, ...}; SYS_write (64) prints arg2
//   bytes at arg1 on the console and returns arg2, SYS_exit (93) ends the test with exit code
//   arg0; the host writes the return value into the block's first word and 1 into fromhost.
//   Device 1, command 1 prints the payload's low byte. After every command the host clears
//   tohost. Any other command or syscall fails the test. Stores to the report slots
//   (elm_report, 16 bytes each: mcycle then minstret) are recorded with their retire cycle.
// Host writes go to the bus memory, the architectural image (the memory scoreboard's shadow),
//   the offline reference's image and the co-simulated Spike's memory (elm_cosim_host_write:
//   the program reads the syscall's return value from RAM, and Spike must read what the core
//   reads; a no-op without the co-simulation). A word in cacheable memory may sit in the
//   core's data cache: before writing it the host asks the snoop model (snoop_q, moved there by the testbench) for a
//   CleanInvalidate of its line and waits for the answer (snoop_answered), then writes and asks
//   for an Invalidate, so that the core's next read of the line comes from the bus.
// Latency: a command acts in the retire cycle of the store; host writes to device memory
//   complete in that cycle, those to cacheable memory after the snoop answers.
module elm_tb_htif (
    input logic clk_i  // core clock (for the report time stamps and the host writes)
);
  import elm_tb_pkg::*;
  import elm_cosim_pkg::*;

  localparam int unsigned SysWrite = 64;
  localparam int unsigned SysExit = 93;
  localparam int unsigned LineBytes = 64;

  longint unsigned       tohost_addr = '1;  // physical addresses of the HTIF words
  longint unsigned       fromhost_addr = '1;
  longint unsigned       report_addr = '1;
  longint unsigned       ram_base = 64'h8000_0000;  // cacheable memory
  longint unsigned       ram_size = 64'h8000_0000;
  elm_tb_mem             bus_mem;  // the AXI model's memory
  elm_tb_mem             arch_mem;  // architectural memory of RAM (committed stores)
  elm_tb_mem             ref_mem;  // Spike's image (may be null)
  elm_tb_mem             dev_mem = new();  // committed stores outside RAM
  bit                    exited = 1'b0;
  int unsigned           exit_code = 0;
  bit                    bad_command = 1'b0;
  string                 console = "";
  int unsigned           num_commands = 0;
  longint unsigned       mark_cycle                                                  [16];
  longint unsigned       mark_mcycle                                                 [16];
  longint unsigned       mark_minstret                                               [16];
  bit                    mark_seen                                                   [16];

  // Snoop requests for the snoop model (op: 0 Invalidate, 2 CleanInvalidate), the host writes
  // it must know of, and its count of answered host requests.
  bit              [1:0] snoop_op_q                                                  [ $];
  longint unsigned       snoop_line_q                                                [ $];
  longint unsigned       wrote_addr_q                                                [ $];
  longint unsigned       wrote_data_q                                                [ $];
  int unsigned           snoop_answered = 0;

  // Host writes waiting: one group per command, doublewords.
  typedef struct {
    longint unsigned addr[$];
    longint unsigned data[$];
  } group_t;
  group_t      groups          [$];
  int unsigned wait_target = 0;
  bit          waiting = 1'b0;

  function automatic bit in_ram(longint unsigned a);
    return a >= ram_base && a - ram_base < ram_size;
  endfunction

  function automatic bit [63:0] read64(longint unsigned pa);
    if (in_ram(pa)) return (arch_mem != null) ? arch_mem.read64(pa) : 64'h0;
    return dev_mem.read64(pa);
  endfunction

  function automatic bit [7:0] read8(longint unsigned pa);
    bit [63:0] w = read64(pa & ~64'h7);
    return w[8*pa[2:0]+:8];
  endfunction

  function automatic void write_now(longint unsigned pa, longint unsigned data);
    if (bus_mem != null) bus_mem.write64(pa, data, 8'hff);
    if (in_ram(pa)) begin
      if (arch_mem != null) arch_mem.write64(pa, data, 8'hff);
      if (ref_mem != null) ref_mem.write64(pa, data, 8'hff);
      elm_cosim_host_write(longint'(pa), longint'(data), 8);
      wrote_addr_q.push_back(pa);
      wrote_data_q.push_back(data);
    end else begin
      dev_mem.write64(pa, data, 8'hff);
    end
  endfunction

  // Cacheable lines of a group, once each.
  function automatic void group_lines(group_t g, ref longint unsigned lines[$]);
    foreach (g.addr[i]) begin
      longint unsigned l = g.addr[i] & ~64'(LineBytes - 1);
      bit seen = 1'b0;
      foreach (lines[k]) if (lines[k] == l) seen = 1'b1;
      if (in_ram(g.addr[i]) && !seen) lines.push_back(l);
    end
  endfunction

  function automatic void syscall(longint unsigned block, ref group_t g);
    longint unsigned num = read64(block);
    longint unsigned a0 = read64(block + 8);
    longint unsigned a1 = read64(block + 16);
    longint unsigned a2 = read64(block + 24);
    longint unsigned ret = 0;
    if (num == SysWrite) begin
      if (a0 != 1 && a0 != 2) begin
        $display("HTIF: SYS_write to file descriptor %0d", a0);
        bad_command = 1'b1;
      end
      for (longint unsigned i = 0; i < a2 && i < 65536; i++) putchar(read8(a1 + i));
      ret = a2;
    end else if (num == SysExit) begin
      exited = 1'b1;
      exit_code = int'(a0);
    end else begin
      $display("HTIF: unsupported syscall %0d", num);
      bad_command = 1'b1;
    end
    g.addr.push_back(block);
    g.data.push_back(ret);
    if (fromhost_addr != '1) begin
      g.addr.push_back(fromhost_addr);
      g.data.push_back(64'h1);
    end else begin
      $display("HTIF: syscall proxy used without a fromhost symbol");
      bad_command = 1'b1;
    end
  endfunction

  function automatic void putchar(bit [7:0] c);
    if (c == 8'h0a) begin
      $display("console: %s", console);
      console = "";
    end else begin
      console = {console, string'(c)};
    end
  endfunction

  // A store retired at physical address pa (n bytes).
  function automatic void store(longint unsigned pa, longint unsigned data, int unsigned n,
                                longint unsigned cycle);
    if (!in_ram(pa)) dev_mem.write_bytes(pa, data, n);
    if ((pa & ~64'h7) == tohost_addr && data != 0 && !exited) begin
      group_t g;
      num_commands++;
      if (data[63:48] == 16'h0 && data[0]) begin
        exited = 1'b1;
        exit_code = int'(data[47:0] >> 1);
      end else if (data[63:48] == 16'h0) begin
        syscall(data[47:0], g);
      end else if (data[63:48] == 16'h0101) begin
        putchar(data[7:0]);
      end else begin
        bad_command = 1'b1;
        $display("HTIF: unsupported command %h", data);
      end
      g.addr.push_back(tohost_addr);
      g.data.push_back(64'h0);
      if (!exited) groups.push_back(g);
    end else if (pa >= report_addr && pa < report_addr + 256) begin
      int unsigned slot = int'((pa - report_addr) >> 4);
      if (pa[3] == 1'b0) begin
        mark_mcycle[slot] = data;
        mark_cycle[slot]  = cycle;
        mark_seen[slot]   = 1'b1;
      end else begin
        mark_minstret[slot] = data;
      end
    end
  endfunction

  // Host writes, one group at a time, behind the snoops of their cacheable lines.
  always @(posedge clk_i) begin
    if (groups.size() != 0) begin
      longint unsigned lines[$];
      group_lines(groups[0], lines);
      if (!waiting && lines.size() != 0) begin
        foreach (lines[i]) begin
          snoop_op_q.push_back(2'd2);
          snoop_line_q.push_back(lines[i]);
        end
        wait_target = snoop_answered + lines.size();
        waiting = 1'b1;
      end else if (lines.size() == 0 || snoop_answered >= wait_target) begin
        foreach (groups[0].addr[i]) write_now(groups[0].addr[i], groups[0].data[i]);
        foreach (lines[i]) begin
          snoop_op_q.push_back(2'd0);
          snoop_line_q.push_back(lines[i]);
        end
        waiting = 1'b0;
        void'(groups.pop_front());
      end
    end
  end

  initial begin
    foreach (mark_seen[i]) mark_seen[i] = 1'b0;
  end

  // Print the report marks and, for each pair 2k, 2k+1, the cycles and instructions between.
  function automatic void print_marks();
    foreach (mark_seen[i]) begin
      if (mark_seen[i]) begin
        $display("mark %0d: retire cycle %0d, mcycle %0d, minstret %0d", i, mark_cycle[i],
                 mark_mcycle[i], mark_minstret[i]);
      end
    end
    for (int i = 0; i < 16; i += 2) begin
      if (mark_seen[i] && mark_seen[i+1]) begin
        longint unsigned c = mark_cycle[i+1] - mark_cycle[i];
        longint unsigned n = mark_minstret[i+1] - mark_minstret[i];
        $display("marks %0d-%0d: %0d cycles (trace), %0d mcycle, %0d instructions, IPC %0.3f", i,
                 i + 1, c, mark_mcycle[i+1] - mark_mcycle[i], n,
                 (c == 0) ? 0.0 : real'(n) / real'(c));
      end
    end
  endfunction
endmodule : elm_tb_htif
