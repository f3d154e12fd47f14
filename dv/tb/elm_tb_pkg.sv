// elm_tb_pkg: classes and DPI imports of the top-level testbench (one class per included file):
// random numbers, memory image, reference-trace reader and the commit and memory scoreboards.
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

  `include "elm_tb_rng.svh"
  `include "elm_tb_mem.svh"
  `include "elm_tb_retire.svh"
  `include "elm_commit_sb.svh"
  `include "elm_mem_sb.svh"

endpackage : elm_tb_pkg
