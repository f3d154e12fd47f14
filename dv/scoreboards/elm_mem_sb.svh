// elm_mem_sb: memory scoreboard. Keeps a shadow image of cacheable memory built from the ELF
// and the stores the trace port reports at commit; checks the value of every load the trace
// reports (the destination value against the shadow, with the load's width and extension);
// builds a second image from the reference trace's stores; at the end of the test compares
// the two images, and the AXI memory against the shadow where the caches have been written
// back. Device space is not checked (HTIF and report words change outside the program).
// Both images are kept by physical address: every retired access is translated by an Sv39
// walk over the image it reads or writes (satp, MPRV, MPP, SUM and MXR of the retiring
// instruction, given by set_context); an access whose walk faults is skipped and counted.
// Second agent (agent_write, elm_tb_l2_agent): its writes enter the shadow in the cycle they
// reach the AXI memory, and each byte it writes keeps its history of values with their cycles
// (the core's stores to it included, at retirement). A load that reads such a byte was
// performed at some time between its dispatch and its retirement; the testbench bounds the
// dispatch from below by window_lo (the retirement of the instruction a ROB size older, which
// had to leave the ROB first). The load must return the bytes as they all were at one time s in
// [window_lo, retirement], each byte no older than the core's last store to it before the load
// (program order); a value the bytes never held together in that window is an error (stale
// data included: a value overwritten before window_lo). The core's and the agent's writes to
// one byte are ordered only where the order is known: an agent write to a byte whose last core
// store may still sit in the store queue (retired after the queue was last seen empty), or an
// AMO or SC changing a byte the agent wrote in the instruction's window, is reported as a
// test-construction error; an AMO that writes back the value it read changes nothing and is
// not applied.
class elm_mem_sb;
  elm_tb_mem              shadow;
  elm_tb_mem              ref_img;
  longint unsigned        ram_base      = 64'h8000_0000;
  longint unsigned        ram_size      = 64'h8000_0000;
  int unsigned            loads_checked = 0;
  int unsigned            errors        = 0;
  // Translation context of the instructions retiring now (set_context).
  bit                     ctx_sv39      = 1'b0;
  bit              [43:0] ctx_root_ppn  = '0;
  bit                     ctx_mprv      = 1'b0;
  bit              [ 1:0] ctx_mpp       = 2'd3;
  bit                     ctx_sum       = 1'b0;
  bit                     ctx_mxr       = 1'b0;
  // Accesses by kind of address: physical (bare or M-mode), translated, skipped.
  int unsigned            n_phys        = 0;
  int unsigned            n_virt        = 0;
  int unsigned            n_skip        = 0;
  int unsigned            ref_applied   = 0;
  int unsigned            ref_skip      = 0;
  // Second agent: byte histories, last core store per byte, the load window.
  typedef struct {
    longint unsigned t;
    bit [7:0]        v;
    bit              core;
  } hist_t;
  hist_t hist[longint unsigned][$];
  longint unsigned core_st_t[longint unsigned];
  bit agent_on = 1'b0;
  longint unsigned window_lo = 0;  // earliest dispatch of the loads retiring now
  longint unsigned now = 0;  // cycle of the entries checked now
  longint unsigned sq_empty_cycle = 0;  // last cycle the store queue was seen empty
  int unsigned agent_loads = 0;  // loads of agent-written bytes checked
  int unsigned agent_old = 0;  // of those, values older than the newest

  localparam bit [1:0] PrivU = 2'd0;
  localparam bit [1:0] PrivS = 2'd1;
  localparam bit [1:0] PrivM = 2'd3;
  localparam int unsigned PageBits = 12;
  localparam int unsigned VpnBits = 9;
  localparam int unsigned Levels = 3;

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

  function void set_context(bit sv39, bit [43:0] root_ppn, bit mprv, bit [1:0] mpp, bit sum,
                            bit mxr);
    ctx_sv39     = sv39;
    ctx_root_ppn = root_ppn;
    ctx_mprv     = mprv;
    ctx_mpp      = mpp;
    ctx_sum      = sum;
    ctx_mxr      = mxr;
  endfunction

  // Physical address of a data access of n bytes at va by an instruction at privilege priv, by
  // the Sv39 walk of the privileged specification over img (no hardware A/D update: a leaf
  // with A = 0, or D = 0 for a store, faults). Returns 0 when the walk faults, when a page
  // table entry lies outside RAM, or when the access crosses a page (then it is not checked).
  function bit translate(elm_tb_mem img, bit [63:0] va, bit [1:0] priv, bit store, int unsigned n,
                         output bit [63:0] pa, output bit virt);
    bit [1:0] eff = (ctx_mprv && priv == PrivM) ? ctx_mpp : priv;
    bit [63:0] a = 64'(ctx_root_ppn) << PageBits;
    // The walk reads V R W X U A D and the PPN; G, RSW and the upper reserved bits do not
    // change the address.
    // verilator lint_off UNUSEDSIGNAL
    bit [63:0] pte = '0;
    // verilator lint_on UNUSEDSIGNAL
    int level;
    pa   = va;
    virt = 1'b0;
    if (!ctx_sv39 || eff == PrivM) return 1'b1;
    virt = 1'b1;
    if (va[63:39] != {25{va[38]}}) return 1'b0;
    if (n != 0 && 64'(va[PageBits-1:0]) + 64'(n) > (64'd1 << PageBits)) return 1'b0;
    for (level = Levels - 1; level >= 0; level--) begin
      bit [63:0] pte_addr = a + 64'(va[PageBits+VpnBits*level+:VpnBits]) * 8;
      if (!in_ram(pte_addr)) return 1'b0;
      pte = img.read64(pte_addr);
      if (!pte[0] || (!pte[1] && pte[2])) return 1'b0;  // V = 0, or W without R
      if (pte[1] || pte[3]) break;  // leaf: R or X
      a = 64'(pte[53:10]) << PageBits;
    end
    if (level < 0) return 1'b0;
    // Permissions: U pages from U mode, from S mode only with SUM; R (or X with MXR); W.
    if (eff == PrivU && !pte[4]) return 1'b0;
    if (eff == PrivS && pte[4] && !ctx_sum) return 1'b0;
    if (store ? !pte[2] : !(pte[1] || (ctx_mxr && pte[3]))) return 1'b0;
    if (!pte[6] || (store && !pte[7])) return 1'b0;  // A, D
    // A superpage's low PPN fields must be zero; they are replaced by the virtual address.
    if (level > 0 && (64'(pte[10+:VpnBits*2]) & ((64'd1 << (VpnBits * level)) - 1)) != 0)
      return 1'b0;
    pa = 64'(pte[53:10]) << PageBits;
    pa = (pa & ~((64'd1 << (PageBits + VpnBits * level)) - 1)) |
        (va & ((64'd1 << (PageBits + VpnBits * level)) - 1));
    return 1'b1;
  endfunction

  // Only the opcode and funct5 fields tell an AMO or SC from LR.
  // verilator lint_off UNUSEDSIGNAL
  static function bit is_amo_or_sc(bit [31:0] i);
    return i[1:0] == 2'b11 && i[6:0] == 7'h2f && i[31:27] != 5'b00010;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A write of the second agent reached the AXI memory in cycle t.
  function void agent_write(bit [63:0] addr, bit [63:0] data, longint unsigned t);
    for (int unsigned i = 0; i < 8; i++) begin
      bit [63:0] b = addr + 64'(i);
      if (!in_ram(b)) continue;
      if (core_st_t.exists(b) && core_st_t[b] >= sq_empty_cycle) begin
        $display("MEMORY SCOREBOARD: second agent writes %h while the core's store to it (%0d) %s",
                 b, core_st_t[b], "may still be in the store queue: their order is not modeled");
        errors++;
      end
      if (!hist.exists(b)) hist[b].push_back('{t: 0, v: shadow.read8(b), core: 1'b0});
      hist[b].push_back('{t: t, v: data[8*i+:8], core: 1'b0});
      shadow.write8(b, data[8*i+:8]);
    end
  endfunction

  function bit [7:0] byte_at(bit [63:0] b, longint unsigned s);
    for (int i = hist[b].size() - 1; i > 0; i--) if (hist[b][i].t <= s) return hist[b][i].v;
    return hist[b][0].v;
  endfunction

  function longint unsigned last_core(bit [63:0] b);
    for (int i = hist[b].size() - 1; i > 0; i--) if (hist[b][i].core) return hist[b][i].t;
    return 0;
  endfunction

  // A value the bytes [a, a + n) held together at one time of the load's window (see above).
  function bit window_value(bit [63:0] a, int unsigned n, bit sext, bit nanbox, bit [63:0] val,
                            output bit older);
    longint unsigned ts[$];
    ts.push_back(window_lo);
    older = 1'b0;
    for (int unsigned i = 0; i < n; i++) begin
      bit [63:0] b = a + 64'(i);
      if (!hist.exists(b)) continue;
      foreach (hist[b][j]) begin
        if (!hist[b][j].core && hist[b][j].t > window_lo && hist[b][j].t <= now) begin
          ts.push_back(hist[b][j].t);
        end
      end
    end
    // Newest first: a match with the newest time is not counted as an older value.
    ts.sort();
    for (int j = ts.size() - 1; j >= 0; j--) begin
      bit [63:0] v = '0;
      for (int unsigned i = 0; i < n; i++) begin
        bit [63:0] b = a + 64'(i);
        if (!hist.exists(b)) v[8*i+:8] = shadow.read8(b);
        else begin
          longint unsigned s = ts[j];
          if (last_core(b) > s) s = last_core(b);
          v[8*i+:8] = byte_at(b, s);
        end
      end
      if (n < 8) begin
        if (nanbox) v = v | (~64'h0 << (8 * n));
        else if (sext && v[8*n-1]) v = v | (~64'h0 << (8 * n));
      end
      if (v == val) begin
        older = (j != ts.size() - 1);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit agent_bytes(bit [63:0] a, int unsigned n);
    for (int unsigned i = 0; i < n; i++) if (hist.exists(a + 64'(i))) return 1'b1;
    return 1'b0;
  endfunction

  // A store of the core (retired now) to bytes of the agent: returns 1 when it is not applied
  // (an AMO that writes back what it read); reports the orders the model cannot tell.
  function bit core_store(elm_retire_t d);
    bit silent = 1'b1;
    bit rmw = is_amo_or_sc(d.insn);
    for (int unsigned i = 0; i < d.mem_bytes; i++) begin
      if (d.mem_data[8*i+:8] != d.rd_val[8*i+:8]) silent = 1'b0;
    end
    if (!rmw || (d.insn[31:27] == 5'b00011)) silent = 1'b0;  // stores and SCs change memory
    if (silent) return 1'b1;
    for (int unsigned i = 0; i < d.mem_bytes; i++) begin
      bit [63:0] b = d.mem_addr + 64'(i);
      if (!hist.exists(b)) continue;
      if (rmw) begin
        foreach (hist[b][j]) begin
          if (!hist[b][j].core && hist[b][j].t > window_lo) begin
            $display("MEMORY SCOREBOARD: AMO or SC at pc %h changes %h, which the second %s", d.pc,
                     b, "agent wrote within its window: their order is not modeled");
            errors++;
            break;
          end
        end
      end
      hist[b].push_back('{t: now, v: d.mem_data[8*i+:8], core: 1'b1});
    end
    return 1'b0;
  endfunction

  // Check one trace entry; returns 1 on an error.
  function bit check(elm_retire_t d);
    int unsigned bytes;
    bit sext;
    bit nanbox;
    bit err = 1'b0;
    bit [63:0] pa;
    bit virt;
    if (d.trap) return 1'b0;
    load_kind(d.insn, bytes, sext, nanbox);
    if (d.mem_kind != 0) begin
      int unsigned n = d.mem_kind[1] ? d.mem_bytes : bytes;
      if (!translate(
              shadow, d.mem_addr, d.priv, d.mem_kind[1] || is_amo_or_sc(d.insn), n, pa, virt
          )) begin
        n_skip++;
        return 1'b0;
      end
      if (virt) n_virt++;
      else n_phys++;
      d.mem_addr = pa;
    end
    if (bytes != 0 && d.rd_kind != 0 && !(d.rd_kind == 1 && d.rd == 0)) begin
      if (!d.mem_kind[0] && !d.mem_kind[1]) begin
        $display("MEMORY SCOREBOARD: load at pc %h without an address on the trace", d.pc);
        errors++;
        err = 1'b1;
      end else if (in_ram(
              d.mem_addr
          ) && in_ram(
              d.mem_addr + bytes - 1
          ) && agent_on && agent_bytes(
              d.mem_addr, bytes
          )) begin
        bit older;
        loads_checked++;
        agent_loads++;
        if (!window_value(d.mem_addr, bytes, sext, nanbox, d.rd_val, older)) begin
          $display("MEMORY SCOREBOARD: load at pc %h from %h returned %h, %s %0d-%0d (now %h)",
                   d.pc, d.mem_addr, d.rd_val, "a value the bytes did not hold in cycles",
                   window_lo, now, shadow.read_bytes(d.mem_addr, bytes));
          errors++;
          err = 1'b1;
        end else if (older) agent_old++;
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
      bit skip = 1'b0;
      if (agent_on) begin
        if (agent_bytes(d.mem_addr, d.mem_bytes)) skip = core_store(d);
        // Plain stores are performed after they retire (AMOs and SCs before).
        if (!is_amo_or_sc(d.insn)) begin
          for (int unsigned i = 0; i < d.mem_bytes; i++) core_st_t[d.mem_addr+64'(i)] = now;
        end
      end
      if (!skip) shadow.write_bytes(d.mem_addr, d.mem_data, d.mem_bytes);
    end
    return err;
  endfunction

  // Apply the stores of the reference entries q[ref_applied .. upto-1], in order, each
  // translated over the reference image with its own privilege and the current context.
  function void apply_ref(const ref elm_retire_t q[$], input int unsigned upto);
    bit [63:0] pa;
    // The reference stores are not counted by kind of address.
    // verilator lint_off UNUSEDSIGNAL
    bit virt;
    // verilator lint_on UNUSEDSIGNAL
    for (; ref_applied < upto && ref_applied < q.size(); ref_applied++) begin
      elm_retire_t e = q[ref_applied];
      if (!e.trap && e.mem_kind[1]) begin
        if (!translate(ref_img, e.mem_addr, e.priv, 1'b1, e.mem_bytes, pa, virt)) ref_skip++;
        else if (in_ram(pa)) ref_img.write_bytes(pa, e.mem_data, e.mem_bytes);
      end
    end
  endfunction

  function void report();
    $display("memory scoreboard: %0d physical and %0d translated accesses, %0d skipped %s", n_phys,
             n_virt, n_skip, "(walk faults or page crossings)");
    $display("memory scoreboard: %0d reference stores skipped (walk faults or page crossings)",
             ref_skip);
    if (agent_on) begin
      $display("memory scoreboard: %0d loads of bytes the second agent wrote, %0d %s", agent_loads,
               agent_old, "of them returned a value older than the newest (within the window)");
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
