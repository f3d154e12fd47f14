// cm_tb_csr: reference model of the CSR file and the privilege level, written from
// doc/registers.rst, doc/units/commit.rst ("CSR execution", "Traps", "Interrupts") and the RISC-V
// privileged specification (trap entry, MRET/SRET, delegation, counter enables).
//
// Access checks and read values (csr_rsp in the request cycle), the write rules of every field
// (WARL), trap entry and xRET, the interrupt choice from a one-cycle snapshot, and the counters
// (mcycle, minstret, mhpmcounter3..10 with their events and mcountinhibit). Registers without a
// reset value are unknown until written; a read of an unknown bit is not compared.
class cm_tb_csr;
  // Writable bits of doc/registers.rst.
  localparam xlen_t MedelegMask = 64'hB3FE;  // bits 1-9, 12, 13, 15
  localparam logic [16:0] MidelegMask = 17'h00222;  // bits 1, 5, 9
  localparam logic [16:0] MieMask = 17'h10AAA;  // bits 1, 3, 5, 7, 9, 11, 16
  localparam logic [16:0] MipSwMask = 17'h00222;  // SSIP, STIP, SEIP software bits
  localparam xlen_t SstatusMask = 64'h8000_0003_000C_6122;
  localparam xlen_t MstatusResetUnknown = 64'h7C_01A0;  // SPIE MPIE SPP SUM MXR TVM TW TSR
  localparam xlen_t MisaValue = 64'h8000_0000_0014_112D;
  localparam logic [10:0] InhibitMask = 11'h7FD;  // CY, IR, HPM3..10
  localparam int unsigned NumHpm = 8;

  priv_e priv;
  // mstatus fields
  logic sie, mie_b, spie, mpie, spp, mprv, sum, mxr, tvm, tw, tsr;
  logic [1:0] mpp, fs;
  xlen_t mstatus_known;
  logic [16:0] mie, mideleg, mip_sw;  // mip_sw: software bits 1, 5, 9 and bus error bit 16
  logic [15:0] medeleg;
  xlen_t menvcfg;  // FIOM (bit 0) and ADUE (bit 61), doc/units/mmu.rst
  xlen_t mtvec, stvec, mepc, sepc, mcause, scause, mtval, stval, mscratch, sscratch, satp;
  bit known[int];  // data-only registers (no reset value), by address: present once written
  logic [31:0] mcounteren, scounteren;
  logic [10:0] mcountinhibit;
  xlen_t mcycle;
  bit mcycle_known;
  xlen_t minstret;
  xlen_t hpmc[NumHpm];
  bit hpmc_known[NumHpm];
  logic [3:0] hpme[NumHpm];
  logic [4:0] fflags;
  logic [2:0] frm;
  logic [7:0] pmpcfg[16];
  logic [53:0] pmpaddr[16];
  xlen_t hart_id;
  logic [NumLines-1:0] lines_q;  // interrupt lines as registered at the input
  xlen_t time_v;  // time_i of the current cycle
  // statistics
  int unsigned n_reads, n_writes, n_illegal, n_unknown_reads;

  function new(xlen_t hart);
    hart_id = hart;
    {n_reads, n_writes, n_illegal, n_unknown_reads} = '0;
    {mtvec, stvec, mepc, sepc, mcause, scause, mtval, stval, mscratch, sscratch} = '0;
    time_v = '0;
    reset();
  endfunction

  // Reset values of doc/registers.rst; data-only registers become unknown.
  function void reset();
    priv = PrivM;
    {sie, mie_b, mprv} = '0;
    mpp = 2'b00;
    fs = 2'b00;
    {spie, mpie, spp, sum, mxr, tvm, tw, tsr} = '0;
    mstatus_known = ~MstatusResetUnknown;
    mie = '0;
    mideleg = '0;
    mip_sw = '0;
    medeleg = '0;
    mtvec = '0;
    stvec = '0;
    satp = '0;
    menvcfg = '0;
    known.delete();
    mcounteren = '0;
    scounteren = '0;
    mcountinhibit = '0;
    mcycle = '0;
    mcycle_known = 1'b0;
    minstret = '0;
    for (int k = 0; k < NumHpm; k++) begin
      hpmc[k] = '0;
      hpmc_known[k] = 1'b1;
      hpme[k] = '0;
    end
    fflags = '0;
    frm = '0;
    for (int k = 0; k < 16; k++) begin
      pmpcfg[k]  = '0;
      pmpaddr[k] = '0;
    end
    lines_q = '0;
  endfunction

  // ---- field views ------------------------------------------------------------------------------
  function xlen_t mstatus_val();
    xlen_t v = '0;
    v[1] = sie;
    v[3] = mie_b;
    v[5] = spie;
    v[7] = mpie;
    v[8] = spp;
    v[12:11] = mpp;
    v[14:13] = fs;
    v[17] = mprv;
    v[18] = sum;
    v[19] = mxr;
    v[20] = tvm;
    v[21] = tw;
    v[22] = tsr;
    v[33:32] = 2'd2;
    v[35:34] = 2'd2;
    v[63] = (fs == 2'b11);
    return v;
  endfunction

  // mip as a read returns it: lines registered once, OR the software bits.
  function logic [16:0] mip_val();
    logic [16:0] v = '0;
    v[1]  = mip_sw[1] | lines_q[LnSSoft];
    v[3]  = lines_q[LnMSoft];
    v[5]  = mip_sw[5] | lines_q[LnSTimer];
    v[7]  = lines_q[LnMTimer];
    v[9]  = mip_sw[9] | lines_q[LnSExt];
    v[11] = lines_q[LnMExt];
    v[16] = mip_sw[16];
    return v;
  endfunction

  function bit is_known(int addr);
    return known.exists(addr);
  endfunction

  // ---- lookup: exists, value, known bits --------------------------------------------------------
  function bit lookup(logic [11:0] a, output xlen_t v, output xlen_t kn);
    v  = '0;
    kn = '1;
    if (a >= 12'hC03 && a <= 12'hC1F) begin
      v = (a <= 12'hC0A) ? hpmc[int'(a)-'hC03] : '0;
      if (a <= 12'hC0A && !hpmc_known[int'(a)-'hC03]) kn = '0;
      return 1;
    end
    if (a >= 12'hB03 && a <= 12'hB1F) begin
      v = (a <= 12'hB0A) ? hpmc[int'(a)-'hB03] : '0;
      if (a <= 12'hB0A && !hpmc_known[int'(a)-'hB03]) kn = '0;
      return 1;
    end
    if (a >= 12'h323 && a <= 12'h33F) begin
      v = (a <= 12'h32A) ? xlen_t'(hpme[int'(a)-'h323]) : '0;
      return 1;
    end
    if (a >= 12'h3B0 && a <= 12'h3BF) begin
      v = xlen_t'(pmpaddr[int'(a)-'h3B0]);
      return 1;
    end
    unique case (a)
      12'h001: v = xlen_t'(fflags);
      12'h002: v = xlen_t'(frm);
      12'h003: v = xlen_t'({frm, fflags});
      12'hC00, 12'hB00: begin
        v = mcycle;
        if (!mcycle_known) kn = '0;
      end
      12'hC01: v = time_v;
      12'hC02, 12'hB02: v = minstret;
      12'h100: begin
        v  = mstatus_val() & SstatusMask;
        kn = mstatus_known | ~SstatusMask;
      end
      12'h104: v = xlen_t'({mie & mideleg});
      12'h105: v = stvec;
      12'h106: v = xlen_t'(scounteren);
      12'h140, 12'h141, 12'h142, 12'h143, 12'h340, 12'h341, 12'h342, 12'h343: begin
        unique case (a)
          12'h140: v = sscratch;
          12'h141: v = sepc;
          12'h142: v = scause;
          12'h143: v = stval;
          12'h340: v = mscratch;
          12'h341: v = mepc;
          12'h342: v = mcause;
          default: v = mtval;
        endcase
        if (!is_known(int'(a))) kn = '0;
      end
      12'h144: v = xlen_t'({mip_val() & mideleg});
      12'h180: v = satp;
      12'h300: begin
        v  = mstatus_val();
        kn = mstatus_known;
      end
      12'h301: v = MisaValue;
      12'h302: v = xlen_t'(medeleg);
      12'h303: v = xlen_t'(mideleg);
      12'h304: v = xlen_t'(mie);
      12'h305: v = mtvec;
      12'h30A: v = menvcfg;
      12'h306: v = xlen_t'(mcounteren);
      12'h320: v = xlen_t'(mcountinhibit);
      12'h344: v = xlen_t'(mip_val());
      12'h3A0: for (int k = 0; k < 8; k++) v[8*k+:8] = pmpcfg[k];
      12'h3A2: for (int k = 0; k < 8; k++) v[8*k+:8] = pmpcfg[8+k];
      12'hF11, 12'hF12, 12'hF13, 12'hF15: v = '0;
      12'hF14: v = hart_id;
      default: return 0;
    endcase
    return 1;
  endfunction

  // ---- access check -----------------------------------------------------------------------------
  // Why an access is illegal ("" when legal), doc/units/commit.rst "CSR execution".
  function string illegal_reason(csr_req_t r);
    xlen_t v, kn;
    logic [11:0] a = r.addr;
    if (!lookup(a, v, kn)) return "no such CSR";
    if (2'(priv) < a[9:8]) return "privilege below addr[9:8]";
    if (r.write && a[11:10] == 2'b11) return "write to a read-only CSR";
    if (a <= 12'h003 && fs == 2'b00) return "FP CSR with FS = Off";
    if (a >= 12'hC00 && a <= 12'hC1F) begin
      if (priv == PrivS && !mcounteren[a[4:0]]) return "counter not enabled in mcounteren";
      if (priv == PrivU && !(mcounteren[a[4:0]] && scounteren[a[4:0]]))
        return "counter not enabled in mcounteren/scounteren";
    end
    if (a == 12'h180 && priv == PrivS && tvm) return "satp in S with TVM";
    return "";
  endfunction

  // The CSRs whose write flushes (doc/units/commit.rst, "CSR execution", the flush table).
  static function bit write_flushes(logic [11:0] a);
    if (a >= 12'h3A0 && a <= 12'h3EF) return 1;
    unique case (a)
      12'h002, 12'h003, 12'h100, 12'h104, 12'h144, 12'h180: return 1;
      12'h300, 12'h303, 12'h304, 12'h30A, 12'h344: return 1;
      default: return 0;
    endcase
  endfunction

  // ---- write ------------------------------------------------------------------------------------
  // A legal write, at the end of its cycle. Returns 1 when it wrote minstret.
  // The value a read-modify-write starts from, taken in the access cycle (before the counters
  // advance at its end): only the software bits of mip take part.
  function xlen_t rmw_old(csr_req_t r);
    xlen_t old, kn;
    void'(lookup(r.addr, old, kn));
    if (r.addr == 12'h344) old = xlen_t'(mip_sw);
    if (r.addr == 12'h144) old = xlen_t'({mip_sw & mideleg});
    return old;
  endfunction

  function bit write(csr_req_t r, xlen_t old);
    xlen_t nv;
    logic [11:0] a = r.addr;
    unique case (r.op)
      CsrRs:   nv = old | r.wdata;
      CsrRc:   nv = old & ~r.wdata;
      default: nv = r.wdata;
    endcase
    n_writes++;
    if (a >= 12'hB03 && a <= 12'hB0A) begin
      hpmc[int'(a)-'hB03] = nv;
      hpmc_known[int'(a)-'hB03] = 1'b1;
      return 0;
    end
    if (a >= 12'h323 && a <= 12'h32A) begin
      hpme[int'(a)-'h323] = (nv > 64'd11) ? 4'd0 : nv[3:0];
      return 0;
    end
    if (a >= 12'h3B0 && a <= 12'h3BF) begin
      int i = int'(a) - int'(12'h3B0);
      bit locked = pmpcfg[i][7];
      if (i < 15 && pmpcfg[i+1][7] && pmpcfg[i+1][4:3] == 2'd1) locked = 1'b1;
      if (!locked) pmpaddr[i] = nv[53:0];
      return 0;
    end
    if (a == 12'h3A0 || a == 12'h3A2) begin
      int base = (a == 12'h3A0) ? 0 : 8;
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b = nv[8*k+:8];
        if (!pmpcfg[base+k][7]) begin
          b[6:5] = 2'b00;
          if (b[1] && !b[0]) b[1] = 1'b0;
          pmpcfg[base+k] = b;
        end
      end
      return 0;
    end
    unique case (a)
      12'h001: begin
        fflags = nv[4:0];
        fs = 2'b11;
      end
      12'h002: begin
        frm = nv[2:0];
        fs  = 2'b11;
      end
      12'h003: begin
        frm = nv[7:5];
        fflags = nv[4:0];
        fs = 2'b11;
      end
      12'h100: begin
        sie  = nv[1];
        spie = nv[5];
        spp  = nv[8];
        fs   = nv[14:13];
        sum  = nv[18];
        mxr  = nv[19];
      end
      12'h104: mie = (mie & ~mideleg) | (nv[16:0] & mideleg & MieMask);
      12'h105: stvec = {nv[63:2], 1'b0, nv[0]};
      12'h106: scounteren = nv[31:0];
      12'h140: begin
        sscratch = nv;
        known[int'(a)] = 1;
      end
      12'h141: begin
        sepc = {nv[63:1], 1'b0};
        known[int'(a)] = 1;
      end
      12'h142: begin
        scause = nv;
        known[int'(a)] = 1;
      end
      12'h143: begin
        stval = nv;
        known[int'(a)] = 1;
      end
      12'h144: if (mideleg[1]) mip_sw[1] = nv[1];
      12'h180: if (nv[63:60] == 4'd0 || nv[63:60] == 4'd8) satp = nv;
      12'h300: begin
        sie = nv[1];
        mie_b = nv[3];
        spie = nv[5];
        mpie = nv[7];
        spp = nv[8];
        mpp = (nv[12:11] == 2'b10) ? 2'b00 : nv[12:11];
        fs = nv[14:13];
        mprv = nv[17];
        sum = nv[18];
        mxr = nv[19];
        tvm = nv[20];
        tw = nv[21];
        tsr = nv[22];
        mstatus_known = '1;
      end
      12'h302: medeleg = 16'(nv & MedelegMask);
      12'h303: mideleg = nv[16:0] & MidelegMask;
      12'h304: mie = nv[16:0] & MieMask;
      12'h305: mtvec = {nv[63:2], 1'b0, nv[0]};
      12'h30A: menvcfg = nv & 64'h2000_0000_0000_0001;
      12'h306: mcounteren = nv[31:0];
      12'h320: mcountinhibit = nv[10:0] & InhibitMask;
      12'h340: begin
        mscratch = nv;
        known[int'(a)] = 1;
      end
      12'h341: begin
        mepc = {nv[63:1], 1'b0};
        known[int'(a)] = 1;
      end
      12'h342: begin
        mcause = nv;
        known[int'(a)] = 1;
      end
      12'h343: begin
        mtval = nv;
        known[int'(a)] = 1;
      end
      12'h344: begin
        mip_sw[1]  = nv[1];
        mip_sw[5]  = nv[5];
        mip_sw[9]  = nv[9];
        mip_sw[16] = mip_sw[16] & nv[16];  // cleared by writing 0
      end
      12'hB00: begin
        mcycle = nv;
        mcycle_known = 1'b1;
      end
      12'hB02: begin
        minstret = nv;
        return 1;
      end
      default: ;  // misa, counters and events 11..31: writes ignored
    endcase
    return 0;
  endfunction

  // ---- counters, once per cycle before that cycle's CSR write -----------------------------------
  // n_ret: instructions counted by minstret this cycle; ev_q: the event vector of the previous
  // cycle (event k is bit k - 1), registered once before the select.
  function void tick(int unsigned n_ret, logic [NumHpmEvents-1:0] ev_q);
    if (!mcountinhibit[0]) mcycle++;
    if (!mcountinhibit[2]) minstret += 64'(n_ret);
    for (int k = 0; k < NumHpm; k++) begin
      if (!mcountinhibit[3+k] && hpme[k] != 0 && ev_q[hpme[k]-1]) hpmc[k]++;
    end
  endfunction

  // ---- traps and xRET ---------------------------------------------------------------------------
  // Trap entry; returns the target. to_s tells where it went.
  function xlen_t trap(bit intr, int unsigned cause, xlen_t epc, xlen_t tval, output bit to_s);
    xlen_t base;
    if (intr) to_s = (priv != PrivM) && mideleg[cause];
    else to_s = (priv != PrivM) && (cause < 16) && medeleg[cause];
    if (to_s) begin
      sepc = {epc[63:1], 1'b0};
      scause = {intr, 58'd0, 5'(cause)};
      stval = tval;
      known[int'(12'h141)] = 1;
      known[int'(12'h142)] = 1;
      known[int'(12'h143)] = 1;
      spie = sie;
      sie = 1'b0;
      spp = priv[0];
      priv = PrivS;
      base = stvec;
    end else begin
      mepc = {epc[63:1], 1'b0};
      mcause = {intr, 58'd0, 5'(cause)};
      mtval = tval;
      known[int'(12'h341)] = 1;
      known[int'(12'h342)] = 1;
      known[int'(12'h343)] = 1;
      mpie = mie_b;
      mie_b = 1'b0;
      mpp = 2'(priv);
      priv = PrivM;
      base = mtvec;
    end
    return {base[63:2], 2'b00} + ((intr && base[0]) ? 64'(4 * cause) : 64'd0);
  endfunction

  function xlen_t mret();
    priv  = priv_e'(mpp);
    mie_b = mpie;
    mpie  = 1'b1;
    if (mpp != 2'b11) mprv = 1'b0;
    mpp = 2'b00;
    return mepc;
  endfunction

  function xlen_t sret();
    priv = spp ? PrivS : PrivU;
    sie  = spie;
    spie = 1'b1;
    spp  = 1'b0;
    mprv = 1'b0;
    return sepc;
  endfunction

  // ---- interrupts -------------------------------------------------------------------------------
  function irq_snap_t snap();
    irq_snap_t s;
    s.priv = priv;
    s.mstatus_mie = mie_b;
    s.mstatus_sie = sie;
    s.mip = mip_val();
    s.mie = mie;
    s.mideleg = mideleg;
    return s;
  endfunction

  // Enabled interrupt of the highest priority: M level (not delegated) before S level; within
  // a level MEI, MSI, MTI, SEI, SSI, STI, then 16.
  static function irq_choice_t choose(irq_snap_t s);
    int unsigned order[7] = '{11, 3, 7, 9, 1, 5, 16};
    logic [16:0] p = s.mip & s.mie;
    bit m_en = (s.priv != PrivM) || s.mstatus_mie;
    bit s_en = (s.priv == PrivU) || (s.priv == PrivS && s.mstatus_sie);
    irq_choice_t c = '{valid: 0, cause: 0, to_s: 0};
    foreach (order[k]) begin
      if (p[order[k]] && !s.mideleg[order[k]] && m_en) begin
        c = '{valid: 1, cause: order[k], to_s: 0};
        return c;
      end
    end
    foreach (order[k]) begin
      if (p[order[k]] && s.mideleg[order[k]] && s_en) begin
        c = '{valid: 1, cause: order[k], to_s: 1};
        return c;
      end
    end
    return c;
  endfunction

  function bit fp_on();
    return fs != 2'b00;
  endfunction
endclass
