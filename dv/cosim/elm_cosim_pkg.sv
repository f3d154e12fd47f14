// elm_cosim_pkg: DPI-C imports of the lock-step co-simulation with Spike (elm_cosim.cc, linked
// against Spike's libriscv.so). elm_cosim_init() starts Spike on an ELF; elm_cosim_step() takes
// one trace slot and returns nonzero on a divergence, described by elm_cosim_message();
// elm_cosim_core_csr() and elm_cosim_check_state() compare the CSR state after a cycle;
// elm_cosim_tick() checks once per cycle that no interrupt stays pending and enabled without
// being taken; elm_cosim_mem64() and the page list give Spike's memory for the final image;
// elm_cosim_host_write() puts the HTIF host's writes into Spike's memory;
// elm_cosim_irq_report() describes the interrupts taken and the line cycles they matched.
package elm_cosim_pkg;

  import "DPI-C" function int elm_cosim_init(
    input string  elf,
    input string  isa,
    input longint boot_pc,
    input longint ram_base,
    input longint ram_size,
    input longint dev_base,
    input longint dev_size
  );
  import "DPI-C" function void elm_cosim_sync_csr(
    input int     addr,
    input longint value
  );
  import "DPI-C" function void elm_cosim_set_irq_limit(input longint cycles);
  import "DPI-C" function string elm_cosim_message();
  import "DPI-C" function void elm_cosim_host_write(
    input longint pa,
    input longint data,
    input int     bytes
  );
  import "DPI-C" function int elm_cosim_step(
    input longint pc,
    input int     insn,
    input int     priv,
    input int     trap,
    input int     intr,
    input int     cause,
    input longint tval,
    input int     rd_valid,
    input int     rd_fp,
    input int     rd,
    input longint rd_wdata,
    input int     mem_valid,
    input int     mem_we,
    input longint mem_addr,
    input longint mem_wdata,
    input int     mem_size
  );
  import "DPI-C" function void elm_cosim_core_csr(
    input int     addr,
    input longint value
  );
  import "DPI-C" function void elm_cosim_sync_core_csrs();
  import "DPI-C" function int elm_cosim_check_state(input longint cycle);
  import "DPI-C" function int elm_cosim_tick(
    input int     lines,
    input int     hold,
    input longint cycle
  );
  import "DPI-C" function longint elm_cosim_mem64(input longint pa);
  import "DPI-C" function int elm_cosim_num_pages();
  import "DPI-C" function longint elm_cosim_page_base(input int i);
  import "DPI-C" function longint elm_cosim_stat(input int which);
  import "DPI-C" function string elm_cosim_irq_report();

  // Coverage data file of the run (dv/cosim/elm_cov_file.cc).
  import "DPI-C" function void elm_cov_file(input string name);

endpackage : elm_cosim_pkg
