// Paths of the ASAP7 macro instances of tb_elm_ram_asap7 (filled by tb_elm_ram_macro_probe),
// and a count of the ones inside one wrapper instance.
package tb_elm_ram_macro_pkg;

  string macro_paths[$];

  // Macros whose path starts with the wrapper's path followed by a dot.
  function automatic int unsigned count_under(string wrapper_path);
    int unsigned n;
    string prefix;
    n      = 0;
    prefix = {wrapper_path, "."};
    foreach (macro_paths[i]) begin
      if (macro_paths[i].len() > prefix.len() && macro_paths[i].substr(
              0, prefix.len() - 1
          ) == prefix) begin
        n++;
      end
    end
    return n;
  endfunction

endpackage
