// dc_tb_ref: memory reference model. arch is the architectural image, updated by every store in
// program order when it is generated; drained is the image the cache must hold (stores whose
// DC3 write has happened, in drain order, which is program order); dev is device space, updated
// by every device store that the device accepts. After a reset the images restart from the AXI
// memory (dirty lines of the cache are lost with the reset). It also holds the LR/SC
// reservation the cache must keep.
class dc_tb_ref;
  dc_tb_image  arch;
  dc_tb_image  drained;
  dc_tb_image  dev;
  bit          touched   [u64];  // line number -> some store or load used the line
  // Line state the snoop checks need: dirty from a drain until the B response of a write-back
  // of the line; the B responses of write-backs per line; the cycle of the last drain.
  bit          dirty     [u64];
  int unsigned wb_b      [u64];
  u64          last_drain[u64];
  u64          now;

  function new(u64 mem_salt, u64 dev_salt);
    arch    = new(mem_salt);
    drained = new(mem_salt);
    dev     = new(dev_salt);
  endfunction

  function void store(u64 addr, be_t be, u64 wdata);
    arch.write(addr, be, wdata);
    touched[addr>>6] = 1'b1;
  endfunction

  function void drain(u64 addr, be_t be, u64 wdata);
    drained.write(addr, be, wdata);
    dirty[addr>>6] = 1'b1;
    last_drain[addr>>6] = now;
  endfunction

  // B response of a write-back of the line: the memory holds the data (or dropped it on an
  // error), the line is no longer dirty anywhere in the cache.
  function void wb_done(u64 line);
    if (dirty.exists(line)) dirty.delete(line);
    if (!wb_b.exists(line)) wb_b[line] = 0;
    wb_b[line]++;
  endfunction

  function bit is_dirty(u64 line);
    return dirty.exists(line);
  endfunction

  function int unsigned b_count(u64 line);
    return wb_b.exists(line) ? wb_b[line] : 0;
  endfunction

  function void dev_store(u64 addr, be_t be, u64 wdata);
    dev.write(addr, be, wdata);
  endfunction

  // LR/SC reservation (doc/units/dcache.rst, LR/SC reservation): an LR hit reserves its
  // address; an SC succeeds only on the reserved address while the reservation holds, and every
  // SC that reaches DC2 without a port conflict clears it; evicting the reserved line clears it.
  // The test reports the evictions it causes (it fills the set with other lines).
  bit resv_valid;
  u64 resv_addr;
  // A line of the reserved set was allocated since the LR: the reserved line may have been its
  // victim (the model does not follow the replacement), so an SC may fail.
  bit resv_uncertain;

  function void lr_hit(u64 addr);
    resv_valid = 1'b1;
    resv_addr = addr;
    resv_uncertain = 1'b0;
  endfunction

  function void allocation_in_set(u64 addr);
    if (resv_valid && (addr >> 6) != (resv_addr >> 6) && addr[11:6] == resv_addr[11:6]) begin
      resv_uncertain = 1'b1;
    end
  endfunction

  function bit sc_outcome(u64 addr);
    bit ok;
    ok = resv_valid && resv_addr == addr;
    resv_valid = 1'b0;
    return ok;
  endfunction

  function void evicted(u64 addr);
    if (resv_valid && (resv_addr >> 6) == (addr >> 6)) resv_valid = 1'b0;
  endfunction

  function void resync(dc_tb_image axi_mem, dc_tb_image dev_mem);
    resv_valid = 1'b0;
    dirty.delete();
    arch.copy(axi_mem);
    drained.copy(axi_mem);
    dev.copy(dev_mem);
  endfunction
endclass
