// elm_commit_sb: commit scoreboard. Compares every retired instruction and trap of the trace
// port, in order, with the reference trace converted from Spike's --log-commits log: PC,
// instruction bits, privilege, destination register and value, store address, data and size,
// load address, trap cause and tval. Instructions inside skip regions (the HTIF poll loop and
// the report-mark code, whose values depend on timing) are dropped on both sides. The
// destination value of a CSR read of a counter (cycle, time, instret, hpmcounter*, and their
// machine-mode forms) and of mip/sip is not compared: it depends on timing. On the first
// divergence the scoreboard prints it with its neighbours and reports the failure.
class elm_commit_sb;
  elm_retire_t     ref_q      [$];
  int unsigned     ref_idx         = 0;
  elm_retire_t     dut_hist   [$];
  longint unsigned skip_lo    [$];
  longint unsigned skip_hi    [$];
  int unsigned     compared        = 0;
  int unsigned     errors          = 0;
  string           first_error     = "";

  function void add_skip(longint unsigned lo, longint unsigned hi);
    skip_lo.push_back(lo);
    skip_hi.push_back(hi);
  endfunction

  function bit skipped(longint unsigned pc);
    foreach (skip_lo[i]) if (pc >= skip_lo[i] && pc < skip_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Read the reference trace; returns the number of entries, or -1 on a malformed line.
  function int load_ref(string path);
    int fd = $fopen(path, "r");
    string line;
    int n = 0;
    if (fd == 0) begin
      $display("commit scoreboard: cannot open reference trace %s", path);
      return -1;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      elm_retire_t r;
      string kind;
      int got;
      n++;
      r = '{default: '0};
      r.cycle = n;
      if (line.len() < 2) continue;
      kind = line.substr(0, 0);
      if (kind == "R") begin
        got = $sscanf(
            line,
            "R %h %h %h %h %h %h %h %h %h %h",
            r.pc,
            r.insn,
            r.priv,
            r.rd_kind,
            r.rd,
            r.rd_val,
            r.mem_kind,
            r.mem_addr,
            r.mem_data,
            r.mem_bytes
        );
        if (got != 10) begin
          $display("commit scoreboard: %s line %0d malformed: %s", path, n, line);
          $fclose(fd);
          return -1;
        end
      end else if (kind == "T") begin
        r.trap = 1'b1;
        got = $sscanf(line, "T %h %h %h %h", r.pc, r.interrupt, r.cause, r.tval);
        if (got != 4) begin
          $display("commit scoreboard: %s line %0d malformed: %s", path, n, line);
          $fclose(fd);
          return -1;
        end
      end else begin
        $display("commit scoreboard: %s line %0d unknown: %s", path, n, line);
        $fclose(fd);
        return -1;
      end
      if (!skipped(r.pc)) ref_q.push_back(r);
    end
    $fclose(fd);
    return ref_q.size();
  endfunction

  // CSR reads whose value depends on timing.
  static function bit timing_csr_read(bit [31:0] insn);
    bit [11:0] csr = insn[31:20];
    if (insn[1:0] != 2'b11 || insn[6:0] != 7'h73 || insn[14:12] == 3'b000) return 1'b0;
    if (csr inside {[12'hc00 : 12'hc1f], [12'hb00 : 12'hb1f], 12'h344, 12'h144}) return 1'b1;
    return 1'b0;
  endfunction

  local function string diff(elm_retire_t d, elm_retire_t e);
    bit comp = (e.insn[1:0] != 2'b11);
    if (d.trap != e.trap)
      return d.trap ? "trap on the trace, none in the reference"
                                        : "no trap on the trace, trap in the reference";
    if (d.pc != e.pc) return "PC";
    if (d.trap) begin
      if (d.interrupt != e.interrupt || d.cause != e.cause) return "trap cause";
      if (d.tval != e.tval) return "trap value (tval)";
      return "";
    end
    if (comp ? (d.insn[15:0] != e.insn[15:0]) : (d.insn != e.insn)) return "instruction bits";
    if (d.priv != e.priv) return "privilege level";
    if (e.rd_kind != d.rd_kind) return "destination register written or not";
    if (e.rd_kind != 0) begin
      if (d.rd != e.rd) return "destination register number";
      if (!timing_csr_read(e.insn) && d.rd_val != e.rd_val) return "destination value";
    end
    if (e.mem_kind[1] != d.mem_kind[1]) return "store made or not";
    if (e.mem_kind[1]) begin
      bit [63:0] m = (e.mem_bytes >= 8) ? '1 : ((64'd1 << (8 * e.mem_bytes)) - 1);
      if (d.mem_addr != e.mem_addr) return "store address";
      if (d.mem_bytes != e.mem_bytes) return "store size";
      if ((d.mem_data & m) != (e.mem_data & m)) return "store data";
    end else if (e.mem_kind[0] && d.mem_kind[0] && d.mem_addr != e.mem_addr) begin
      return "load address";
    end
    return "";
  endfunction

  // Compare one trace entry; returns 1 on a divergence (reported once).
  function bit check(elm_retire_t d);
    elm_retire_t e;
    string why;
    if (skipped(d.pc)) return 1'b0;
    dut_hist.push_back(d);
    if (dut_hist.size() > 4) void'(dut_hist.pop_front());
    if (errors != 0) return 1'b1;
    if (ref_idx >= ref_q.size()) begin
      why = "the trace retires past the end of the reference";
      e   = '{default: '0};
    end else begin
      e   = ref_q[ref_idx];
      why = diff(d, e);
    end
    if (why != "") begin
      errors++;
      first_error = why;
      $display("COMMIT MISMATCH (%s) at instruction %0d, cycle %0d", why, compared, d.cycle);
      $display("  trace    : %s", elm_retire_str(d));
      if (ref_idx < ref_q.size()) begin
        $display("  reference: %s (line %0d)", elm_retire_str(e), e.cycle);
      end
      $display("  previous on the trace:");
      for (int i = 0; i + 1 < dut_hist.size(); i++) $display("    %s", elm_retire_str(dut_hist[i]));
      $display("  reference around it:");
      for (int i = int'(ref_idx) - 3; i <= int'(ref_idx) + 3; i++) begin
        if (i >= 0 && i < ref_q.size()) begin
          $display("  %s %s", i == int'(ref_idx) ? ">" : " ", elm_retire_str(ref_q[i]));
        end
      end
      return 1'b1;
    end
    ref_idx++;
    compared++;
    return 1'b0;
  endfunction
endclass
