// elm_tb_mem: sparse byte-addressed memory image (doublewords in an associative array), shared
// by the AXI slave model, the HTIF handler and the memory scoreboard. Unwritten bytes read 0,
// as in Spike.
class elm_tb_mem;
  bit [63:0] words[bit [63:0]];

  function bit [63:0] read64(bit [63:0] addr);
    bit [63:0] k = addr >> 3;
    return words.exists(k) ? words[k] : 64'h0;
  endfunction

  function void write64(bit [63:0] addr, bit [63:0] data, bit [7:0] be);
    bit [63:0] k = addr >> 3;
    bit [63:0] w = words.exists(k) ? words[k] : 64'h0;
    for (int i = 0; i < 8; i++) begin
      if (be[i]) w[8*i+:8] = data[8*i+:8];
    end
    words[k] = w;
  endfunction

  function bit [7:0] read8(bit [63:0] addr);
    bit [63:0] w = read64(addr);
    return w[8*addr[2:0]+:8];
  endfunction

  function void write8(bit [63:0] addr, bit [7:0] data);
    write64(addr, {8{data}}, 8'h1 << addr[2:0]);
  endfunction

  // Little-endian value of n bytes (1..8) at any alignment.
  function bit [63:0] read_bytes(bit [63:0] addr, int unsigned n);
    bit [63:0] v = '0;
    for (int unsigned i = 0; i < n; i++) v[8*i+:8] = read8(addr + 64'(i));
    return v;
  endfunction

  function void write_bytes(bit [63:0] addr, bit [63:0] data, int unsigned n);
    for (int unsigned i = 0; i < n; i++) write8(addr + 64'(i), data[8*i+:8]);
  endfunction

  // One 128-bit bus beat at a 16-byte aligned address.
  function bit [127:0] read128(bit [63:0] addr);
    bit [63:0] a = {addr[63:4], 4'h0};
    return {read64(a + 8), read64(a)};
  endfunction

  function void write128(bit [63:0] addr, bit [127:0] data, bit [15:0] strb);
    bit [63:0] a = {addr[63:4], 4'h0};
    if (strb[7:0] != 0) write64(a, data[63:0], strb[7:0]);
    if (strb[15:8] != 0) write64(a + 8, data[127:64], strb[15:8]);
  endfunction

  // Copy the loadable segments of an ELF file; returns 0 on success.
  function int load_elf(string path);
    int rc = elm_elf_load(path);
    if (rc != 0) return rc;
    for (int s = 0; s < elm_elf_num_segments(); s++) begin
      longint unsigned base = elm_elf_seg_addr(s);
      longint unsigned size = elm_elf_seg_size(s);
      for (longint unsigned i = 0; i < size; i++) begin
        write8(base + i, 8'(elm_elf_seg_byte(s, i)));
      end
    end
    return 0;
  endfunction

  // Copy of the whole image (the scoreboards keep one per reference).
  function void copy_from(elm_tb_mem other);
    words = other.words;
  endfunction
endclass
