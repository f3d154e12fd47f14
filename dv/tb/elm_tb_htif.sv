// elm_tb_htif: host side of Spike's HTIF for the testbench, driven by the retire trace.
//
// Function: a retired store to tohost is a host command (the AXI slave does not store it, so
//   the program's poll of tohost reads zero again): device 0, command 0 with bit 0 set ends the
//   test with exit code tohost >> 1; device 1, command 1 prints the low byte on the console. Stores to the report
//   slots (elm_report, 16 bytes each: mcycle then minstret) are recorded with their retire
//   cycle. Any other command fails the test.
// Latency: acts in the retire cycle of the store.
module elm_tb_htif (
    input logic clk_i  // core clock (for the report time stamps)
);
  longint unsigned tohost_addr = '1;
  longint unsigned report_addr = '1;
  bit              exited = 1'b0;
  int unsigned     exit_code = 0;
  bit              bad_command = 1'b0;
  string           console = "";
  longint unsigned mark_cycle         [16];
  longint unsigned mark_mcycle        [16];
  longint unsigned mark_minstret      [16];
  bit              mark_seen          [16];

  function automatic void store(longint unsigned addr, longint unsigned data,
                                longint unsigned cycle);
    if (addr == tohost_addr) begin
      if (data[63:48] == 16'h0 && data[0]) begin
        exited = 1'b1;
        exit_code = int'(data >> 1);
      end else if (data[63:48] == 16'h0101) begin
        if (data[7:0] == 8'h0a) begin
          $display("console: %s", console);
          console = "";
        end else begin
          console = {console, string'(data[7:0])};
        end
      end else begin
        bad_command = 1'b1;
        $display("HTIF: unsupported command %h", data);
      end
    end else if (addr >= report_addr && addr < report_addr + 256) begin
      int unsigned slot = int'((addr - report_addr) >> 4);
      if (addr[3] == 1'b0) begin
        mark_mcycle[slot] = data;
        mark_cycle[slot]  = cycle;
        mark_seen[slot]   = 1'b1;
      end else begin
        mark_minstret[slot] = data;
      end
    end
  endfunction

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
