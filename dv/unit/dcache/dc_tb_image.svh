// dc_tb_image: sparse byte-addressed memory image kept per doubleword; an address never written
// holds init_word(address, salt), so that images with one salt start equal.
class dc_tb_image;
  u64 salt;
  u64 mem  [u64];  // doubleword number (address >> 3) -> value

  function new(u64 salt);
    this.salt = salt;
  endfunction

  function u64 get(u64 addr);
    u64 key;
    key = addr >> 3;
    if (mem.exists(key)) return mem[key];
    return init_word(key, salt);
  endfunction

  function void put(u64 addr, u64 value);
    mem[addr>>3] = value;
  endfunction

  // Write the bytes selected by be of a doubleword-aligned value.
  function void write(u64 addr, be_t be, u64 data);
    u64 v;
    v = get(addr);
    for (int b = 0; b < 8; b++) begin
      if (be[b]) v[8*b+:8] = data[8*b+:8];
    end
    put(addr, v);
  endfunction

  function void copy(dc_tb_image other);
    mem  = other.mem;
    salt = other.salt;
  endfunction
endclass
