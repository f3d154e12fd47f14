// elm_mem_sb: memory scoreboard. Keeps a shadow image of cacheable memory built from the ELF
// and the stores the trace port reports at commit; checks the value of every load the trace
// reports (the destination value against the shadow, with the load's width and extension);
// builds a second image from the reference trace's stores; at the end of the test compares
// the two images, and the AXI memory against the shadow where the caches have been written
// back. Device space is not checked (HTIF and report words change outside the program).
class elm_mem_sb;
  elm_tb_mem       shadow;
  elm_tb_mem       ref_img;
  longint unsigned ram_base      = 64'h8000_0000;
  longint unsigned ram_size      = 64'h8000_0000;
  int unsigned     loads_checked = 0;
  int unsigned     errors        = 0;

  function new(elm_tb_mem elf_image);
    shadow  = new();
    ref_img = new();
    shadow.copy_from(elf_image);
    ref_img.copy_from(elf_image);
  endfunction

  function bit in_ram(longint unsigned a);
    return a >= ram_base && a - ram_base < ram_size;
  endfunction

  // Width in bytes, sign extension and NaN boxing of the value a load instruction writes;
  // bytes = 0 when the instruction is not a load with a memory value in rd.
  static function void load_kind(bit [31:0] i, output int unsigned bytes, output bit sext,
                                 output bit nanbox);
    bytes  = 0;
    sext   = 1'b0;
    nanbox = 1'b0;
    if (i[1:0] == 2'b11) begin
      unique case (i[6:0])
        7'h03: begin
          bytes = 1 << i[13:12];
          sext  = !i[14];
        end
        7'h07: begin
          bytes  = (i[14:12] == 3'd2) ? 4 : (i[14:12] == 3'd3) ? 8 : 0;
          nanbox = (i[14:12] == 3'd2);
        end
        7'h2f: begin
          // LR and AMOs return the old value; SC (funct5 00011) does not.
          if (i[31:27] != 5'b00011) begin
            bytes = (i[14:12] == 3'd2) ? 4 : 8;
            sext  = 1'b1;
          end
        end
        default: bytes = 0;
      endcase
    end else begin
      unique case ({
        i[15:13], i[1:0]
      })
        5'b001_00, 5'b001_10, 5'b011_00, 5'b011_10: bytes = 8;  // C.FLD(SP), C.LD(SP)
        5'b010_00, 5'b010_10: begin  // C.LW, C.LWSP
          bytes = 4;
          sext  = 1'b1;
        end
        default: bytes = 0;
      endcase
    end
  endfunction

  // Check one trace entry; returns 1 on an error.
  function bit check(elm_retire_t d);
    int unsigned bytes;
    bit sext;
    bit nanbox;
    bit err = 1'b0;
    if (d.trap) return 1'b0;
    load_kind(d.insn, bytes, sext, nanbox);
    if (bytes != 0 && d.rd_kind != 0 && !(d.rd_kind == 1 && d.rd == 0)) begin
      if (!d.mem_kind[0] && !d.mem_kind[1]) begin
        $display("MEMORY SCOREBOARD: load at pc %h without an address on the trace", d.pc);
        errors++;
        err = 1'b1;
      end else if (in_ram(d.mem_addr) && in_ram(d.mem_addr + bytes - 1)) begin
        bit [63:0] v = shadow.read_bytes(d.mem_addr, bytes);
        if (bytes < 8) begin
          if (nanbox) v = v | (~64'h0 << (8 * bytes));
          else if (sext && v[8*bytes-1]) v = v | (~64'h0 << (8 * bytes));
        end
        loads_checked++;
        if (v != d.rd_val) begin
          $display("MEMORY SCOREBOARD: load at pc %h from %h returned %h, memory holds %h", d.pc,
                   d.mem_addr, d.rd_val, v);
          errors++;
          err = 1'b1;
        end
      end
    end
    if (d.mem_kind[1] && in_ram(d.mem_addr)) begin
      shadow.write_bytes(d.mem_addr, d.mem_data, d.mem_bytes);
    end
    return err;
  endfunction

  function void apply_ref(elm_retire_t e);
    if (!e.trap && e.mem_kind[1] && in_ram(e.mem_addr)) begin
      ref_img.write_bytes(e.mem_addr, e.mem_data, e.mem_bytes);
    end
  endfunction

  // Compare two images over every doubleword either holds in RAM; returns the mismatches.
  function int unsigned compare(elm_tb_mem a, elm_tb_mem b, string what, int unsigned limit);
    int unsigned bad = 0;
    bit [63:0] keys[$];
    foreach (a.words[k]) keys.push_back(k);
    foreach (b.words[k]) if (!a.words.exists(k)) keys.push_back(k);
    foreach (keys[i]) begin
      bit [63:0] addr = keys[i] << 3;
      if (in_ram(addr) && a.read64(addr) != b.read64(addr)) begin
        if (bad < limit) begin
          $display("MEMORY SCOREBOARD: %s differs at %h: %h vs %h", what, addr, a.read64(addr),
                   b.read64(addr));
        end
        bad++;
      end
    end
    errors += bad;
    return bad;
  endfunction
endclass
