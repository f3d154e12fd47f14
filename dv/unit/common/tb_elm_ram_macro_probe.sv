// Probe bound into every ASAP7 macro instance of the RAM wrappers (tb_elm_ram_asap7): records
// the instance's hierarchical path, so that the test counts the macros each wrapper built.
// Latency: the path is recorded at time zero.
module tb_elm_ram_macro_probe;

  initial begin
    tb_elm_ram_macro_pkg::macro_paths.push_back($sformatf("%m"));
  end

endmodule
