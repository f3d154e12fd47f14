// lsu_tb_mem: sparse byte-addressed memory image; a byte never written holds init_byte(address,
// salt), so that images with one salt start equal (the D-cache model's image and the reference
// memory of the core model).
class lsu_tb_mem;
  u64           salt;
  byte unsigned mem  [u64];

  function new(u64 salt);
    this.salt = salt;
  endfunction

  function byte unsigned init_byte(u64 addr);
    u64 h;
    h = (addr ^ salt) * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    return h[7:0];
  endfunction

  function byte unsigned rd(u64 addr);
    if (mem.exists(addr)) return mem[addr];
    return init_byte(addr);
  endfunction

  function void wr(u64 addr, byte unsigned v);
    mem[addr] = v;
  endfunction

  // The doubleword holding addr.
  function u64 rd_dword(u64 addr);
    u64 v;
    for (int b = 0; b < 8; b++) v[8*b+:8] = rd((addr & ~u64'(7)) + u64'(b));
    return v;
  endfunction

  // Bytes selected by be of a value aligned in the doubleword holding addr.
  function void wr_dword(u64 addr, be_t be, u64 data);
    for (int b = 0; b < 8; b++) if (be[b]) wr((addr & ~u64'(7)) + u64'(b), data[8*b+:8]);
  endfunction

  function void copy(lsu_tb_mem other);
    mem  = other.mem;
    salt = other.salt;
  endfunction
endclass
