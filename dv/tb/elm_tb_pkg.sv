// elm_tb_pkg: classes and DPI imports of the top-level testbench (one class per included file):
// random numbers, memory image, reference-trace reader, the commit and memory scoreboards and
// the second coherent agent of the L2 model; the AXI4 burst address rule that the AXI slave and
// snoop models share, and the name-list parser of the checkers' plusargs.
package elm_tb_pkg;

  // ELF loader (dv/agents/elm_tb_elf.c).
  import "DPI-C" function int elm_elf_load(input string path);
  import "DPI-C" function int elm_elf_num_segments();
  import "DPI-C" function longint elm_elf_seg_addr(input int i);
  import "DPI-C" function longint elm_elf_seg_size(input int i);
  import "DPI-C" function int elm_elf_seg_byte(
    input int i,
    input longint off
  );
  import "DPI-C" function longint elm_elf_entry();
  import "DPI-C" function longint elm_elf_symbol(input string name);

  // Address of beat n of a burst (AXI4 burst address rules), for the AXI slave and snoop models.
  function automatic longint unsigned beat_addr(elm_bus_pkg::axi_ax_t ax, int unsigned n);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned start = 64'(ax.addr);
    longint unsigned aligned = start & ~(bytes - 1);
    longint unsigned total = bytes * (64'(ax.len) + 1);
    longint unsigned wrap_lo = start & ~(total - 1);
    longint unsigned a;
    unique case (ax.burst)
      elm_bus_pkg::AxiBurstFixed: a = start;
      elm_bus_pkg::AxiBurstWrap: begin
        a = aligned + bytes * n;
        if (a >= wrap_lo + total) a -= total;
      end
      default: a = (n == 0) ? start : aligned + bytes * n;
    endcase
    return a;
  endfunction

  // The first name of a comma-separated plusarg list (+race=, +snoop_case=, +lsu_case=),
  // removed from the list with its comma.
  function automatic string next_name(inout string list);
    int    k = 0;
    string name;
    while (k < list.len() && list[k] != ",") k++;
    name = list.substr(0, k - 1);
    list = (k + 1 < list.len()) ? list.substr(k + 1, list.len() - 1) : "";
    return name;
  endfunction

  // Checks a +<plusarg>=NAME[,NAME...] list (want, the plusarg's value) against named counters:
  // a name whose counter stayed zero, or that names no counter, is a failure, reported as
  // "tb: <kind> NAME never occurred (counter 0)" or "tb: +<plusarg>=NAME: unknown <kind>".
  // named[i] is set for every counter the list names. Returns the number of failures.
  function automatic int unsigned check_named_counters(string want, string plusarg, string kind,
                                                       string names[$], longint unsigned counts[$],
                                                       output bit named[$]);
    int unsigned bad = 0;
    named = {};
    foreach (names[i]) named.push_back(1'b0);
    while (want.len() != 0) begin
      string name = next_name(want);
      bit found = 1'b0;
      foreach (names[i]) begin
        if (names[i] == name) begin
          found    = 1'b1;
          named[i] = 1'b1;
          if (counts[i] == 0) begin
            $display("tb: %s %s never occurred (counter 0)", kind, name);
            bad++;
          end
        end
      end
      if (!found) begin
        $display("tb: +%s=%s: unknown %s", plusarg, name, kind);
        bad++;
      end
    end
    return bad;
  endfunction

  `include "elm_tb_rng.svh"
  `include "elm_tb_mem.svh"
  `include "elm_tb_retire.svh"
  `include "elm_commit_sb.svh"
  `include "elm_mem_sb.svh"
  `include "elm_tb_l2_agent.svh"

endpackage : elm_tb_pkg
