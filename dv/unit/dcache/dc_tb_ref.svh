// dc_tb_ref: memory reference model. arch is the architectural image, updated by every store in
// program order when it is generated; drained is the image the cache must hold (stores whose
// DC3 write has happened, in drain order, which is program order); dev is device space, updated
// by every device store that the device accepts. After a reset the images restart from the AXI
// memory (dirty lines of the cache are lost with the reset).
class dc_tb_ref;
  dc_tb_image arch;
  dc_tb_image drained;
  dc_tb_image dev;
  bit         touched [u64];  // line number -> some store or load used the line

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
  endfunction

  function void dev_store(u64 addr, be_t be, u64 wdata);
    dev.write(addr, be, wdata);
  endfunction

  function void resync(dc_tb_image axi_mem, dc_tb_image dev_mem);
    arch.copy(axi_mem);
    drained.copy(axi_mem);
    dev.copy(dev_mem);
  endfunction
endclass
