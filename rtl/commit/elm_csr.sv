// elm_csr: control and status registers, privilege level and counters of the hart.
//
// Function: answers csr_req_i combinationally (old value, illegal) and writes the CSR at the
//   end of the same cycle; applies trap entry (trap_i), MRET and SRET; counts cycles and retired
//   instructions (elm_csr_counters); accumulates FP flags and sets mstatus.FS dirty at
//   retirement; registers the interrupt lines and latches the bus-error interrupt. The
//   implemented CSRs, their fields and reset values are listed in doc/registers.rst.
// Latency: csr_rsp_o combinational; every update takes effect at the next edge; the state
//   outputs, frm_o and fp_enabled_o are registers.
// Handshakes: csr_req_i.valid is accepted when csr_en_i is high (the request is from the ROB
//   head and no flush is in progress). A trap, an xRET and a CSR write never coincide.
module elm_csr
  import elm_pkg::*;
  import elm_commit_pkg::*;
  import elm_mmu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock, reset and static configuration --------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // reset, active low, async
    input xlen_t hart_id_i,  // mhartid
    input xlen_t time_i,  // platform time
    // ---- Interrupt lines ------------------------------------------------------------------------
    input logic irq_m_ext_i,  // machine external (level)
    input logic irq_m_timer_i,  // machine timer (level)
    input logic irq_m_soft_i,  // machine software (level)
    input logic irq_s_ext_i,  // supervisor external (level)
    input logic irq_s_timer_i,  // supervisor timer (level)
    input logic irq_s_soft_i,  // supervisor software (level)
    input logic bus_err_irq_i,  // write-back bus error (pulse)
    // ---- CSR access from ALU 0 ------------------------------------------------------------------
    input csr_req_t csr_req_i,  // access at the ROB head
    input logic csr_en_i,  // the access may take effect
    output csr_rsp_t csr_rsp_o,  // old value and illegal
    // ---- Custom CSR window 0x7C0-0x7FF (safety unit) --------------------------------------------
    output csr_req_t safe_req_o,  // the access, valid once allowed to take effect
    input elm_safety_pkg::safety_csr_t safe_view_i,  // value of each CSR (registers)
    // ---- Retirement -----------------------------------------------------------------------------
    input logic [$clog2(Cfg.retire_width+1)-1:0] retire_cnt_i,  // instructions retired
    input fflags_t fflags_i,  // flags of retiring FP ops
    input logic fs_dirty_i,  // FP state changed
    // ---- Performance events ---------------------------------------------------------------------
    input logic [NumHpmEvents-1:0] hpm_event_i,  // event pulses (elm_commit_pkg::hpm_event_e)
    // ---- Traps and returns ----------------------------------------------------------------------
    input trap_event_t trap_i,  // trap taken this cycle
    input logic mret_i,  // MRET retires this cycle
    input logic sret_i,  // SRET retires this cycle
    // ---- State ----------------------------------------------------------------------------------
    output priv_e priv_o,  // current privilege level
    output logic mstatus_mie_o,  // mstatus.MIE
    output logic mstatus_sie_o,  // mstatus.SIE
    output logic mstatus_tw_o,  // mstatus.TW
    output logic mstatus_tsr_o,  // mstatus.TSR
    output logic mstatus_tvm_o,  // mstatus.TVM
    output logic [16:0] mip_o,  // pending (lines ORed in)
    output logic [16:0] mie_o,  // interrupt enables
    output logic [16:0] mideleg_o,  // interrupt delegation
    output logic [15:0] medeleg_o,  // exception delegation
    output xlen_t mtvec_o,  // M trap vector
    output xlen_t stvec_o,  // S trap vector
    output xlen_t mepc_o,  // MRET target
    output xlen_t sepc_o,  // SRET target
    output rm_e frm_o,  // dynamic rounding mode
    output logic fp_enabled_o,  // mstatus.FS != Off
    output mmu_ctrl_t mmu_ctrl_o  // privilege, satp, mstatus fields and PMP to the MMU
);

  // ---------------------------------------------------------------------------------------------
  // Configuration and encodings
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CntWidth = $clog2(Cfg.retire_width + 1);

  typedef enum logic [11:0] {
    CsrFflags     = 12'h001,
    CsrFrm        = 12'h002,
    CsrFcsr       = 12'h003,
    CsrSstatus    = 12'h100,
    CsrSie        = 12'h104,
    CsrStvec      = 12'h105,
    CsrScounteren = 12'h106,
    CsrSscratch   = 12'h140,
    CsrSepc       = 12'h141,
    CsrScause     = 12'h142,
    CsrStval      = 12'h143,
    CsrSip        = 12'h144,
    CsrSatp       = 12'h180,
    CsrMstatus    = 12'h300,
    CsrMisa       = 12'h301,
    CsrMedeleg    = 12'h302,
    CsrMideleg    = 12'h303,
    CsrMie        = 12'h304,
    CsrMtvec      = 12'h305,
    CsrMcounteren = 12'h306,
    CsrMscratch   = 12'h340,
    CsrMepc       = 12'h341,
    CsrMcause     = 12'h342,
    CsrMtval      = 12'h343,
    CsrMip        = 12'h344,
    CsrMvendorid  = 12'hF11,
    CsrMarchid    = 12'hF12,
    CsrMimpid     = 12'hF13,
    CsrMhartid    = 12'hF14,
    CsrMconfigptr = 12'hF15
  } csr_addr_e;

  typedef enum logic [1:0] {
    FsOff     = 2'd0,
    FsInitial = 2'd1,
    FsClean   = 2'd2,
    FsDirty   = 2'd3
  } fs_e;

  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8
  } satp_mode_e;

  localparam xlen_t MisaValue = 64'h8000_0000_0014_112D;  // RV64 A C D F I M S U
  localparam logic [15:0] MedelegMask = 16'hB3FE;  // causes 1-9, 12, 13, 15 (C on: 0 never)
  localparam logic [15:0] MidelegMask = 16'h0222;  // SSI, STI, SEI
  localparam logic [16:0] MieMask = 17'h1_0AAA;  // SSI MSI STI MTI SEI MEI, bus error (16)
  localparam logic [1:0] XlenCode64 = 2'd2;  // UXL/SXL value of a 64-bit mode

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic  sie;
    logic  mie;
    logic  spie;
    logic  mpie;
    logic  spp;
    priv_e mpp;
    fs_e   fs;
    logic  mprv;
    logic  sum;
    logic  mxr;
    logic  tvm;
    logic  tw;
    logic  tsr;
  } mstatus_t;

  priv_e             priv_q;
  priv_e             priv_d;
  mstatus_t          mstatus_q;
  mstatus_t          mstatus_d;
  logic       [15:0] medeleg_q;
  logic       [15:0] medeleg_d;
  logic       [15:0] mideleg_q;
  logic       [15:0] mideleg_d;
  logic       [16:0] mie_q;
  logic       [16:0] mie_d;
  logic              ssip_sw_q;  // software-written SSIP
  logic              ssip_sw_d;
  logic              stip_sw_q;  // software-written STIP
  logic              stip_sw_d;
  logic              seip_sw_q;  // software-written SEIP
  logic              seip_sw_d;
  logic              bus_err_q;  // latched bus-error interrupt
  logic              bus_err_d;
  logic       [ 5:0] irq_lines_q;  // {s_soft, s_timer, s_ext, m_soft, m_timer, m_ext}
  xlen_t             mtvec_q;
  xlen_t             mtvec_d;
  xlen_t             stvec_q;
  xlen_t             stvec_d;
  logic       [31:0] mcounteren_q;
  logic       [31:0] mcounteren_d;
  logic       [31:0] scounteren_q;
  logic       [31:0] scounteren_d;
  satp_mode_e        satp_mode_q;
  satp_mode_e        satp_mode_d;
  logic       [15:0] satp_asid_q;
  logic       [15:0] satp_asid_d;
  logic       [43:0] satp_ppn_q;
  logic       [43:0] satp_ppn_d;
  fflags_t           fflags_q;
  fflags_t           fflags_d;
  logic       [ 2:0] frm_q;
  logic       [ 2:0] frm_d;
  // Exception PCs: reset, so that bit 0 reads zero before the first write as after it (every
  // write clears it).
  xlen_t             mepc_q;
  xlen_t             mepc_d;
  xlen_t             sepc_q;
  xlen_t             sepc_d;
  // Data registers (no reset)
  xlen_t             mscratch_q;
  xlen_t             mscratch_d;
  xlen_t             sscratch_q;
  xlen_t             sscratch_d;
  xlen_t             mcause_q;
  xlen_t             mcause_d;
  xlen_t             scause_q;
  xlen_t             scause_d;
  xlen_t             mtval_q;
  xlen_t             mtval_d;
  xlen_t             stval_q;
  xlen_t             stval_d;

  // ---------------------------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------------------------
  xlen_t             mstatus_rd;
  xlen_t             sstatus_rd;
  xlen_t             mip_rd;  // as software reads it (lines ORed in)
  xlen_t             mip_sw;  // the bits a read-modify-write starts from
  xlen_t             mie_rd;
  xlen_t             mideleg_rd;
  logic              sd;

  assign sd = (mstatus_q.fs == FsDirty);

  always_comb begin : status_read
    mstatus_rd        = '0;
    mstatus_rd[1]     = mstatus_q.sie;
    mstatus_rd[3]     = mstatus_q.mie;
    mstatus_rd[5]     = mstatus_q.spie;
    mstatus_rd[7]     = mstatus_q.mpie;
    mstatus_rd[8]     = mstatus_q.spp;
    mstatus_rd[12:11] = mstatus_q.mpp;
    mstatus_rd[14:13] = mstatus_q.fs;
    mstatus_rd[17]    = mstatus_q.mprv;
    mstatus_rd[18]    = mstatus_q.sum;
    mstatus_rd[19]    = mstatus_q.mxr;
    mstatus_rd[20]    = mstatus_q.tvm;
    mstatus_rd[21]    = mstatus_q.tw;
    mstatus_rd[22]    = mstatus_q.tsr;
    mstatus_rd[33:32] = XlenCode64;
    mstatus_rd[35:34] = XlenCode64;
    mstatus_rd[63]    = sd;
    sstatus_rd        = '0;
    sstatus_rd[1]     = mstatus_q.sie;
    sstatus_rd[5]     = mstatus_q.spie;
    sstatus_rd[8]     = mstatus_q.spp;
    sstatus_rd[14:13] = mstatus_q.fs;
    sstatus_rd[18]    = mstatus_q.sum;
    sstatus_rd[19]    = mstatus_q.mxr;
    sstatus_rd[33:32] = XlenCode64;
    sstatus_rd[63]    = sd;
  end

  // Bit positions of the interrupt lines in irq_lines_q.
  localparam int unsigned LineMExt = 0;
  localparam int unsigned LineMTimer = 1;
  localparam int unsigned LineMSoft = 2;
  localparam int unsigned LineSExt = 3;
  localparam int unsigned LineSTimer = 4;
  localparam int unsigned LineSSoft = 5;

  always_comb begin : ip_read
    mip_rd     = '0;
    mip_rd[1]  = ssip_sw_q | irq_lines_q[LineSSoft];
    mip_rd[3]  = irq_lines_q[LineMSoft];
    mip_rd[5]  = stip_sw_q | irq_lines_q[LineSTimer];
    mip_rd[7]  = irq_lines_q[LineMTimer];
    mip_rd[9]  = seip_sw_q | irq_lines_q[LineSExt];
    mip_rd[11] = irq_lines_q[LineMExt];
    mip_rd[16] = bus_err_q;
    mip_sw     = mip_rd;
    mip_sw[1]  = ssip_sw_q;
    mip_sw[5]  = stip_sw_q;
    mip_sw[9]  = seip_sw_q;
    mie_rd     = {47'b0, mie_q};
    mideleg_rd = {48'b0, mideleg_q};
  end

  // ---------------------------------------------------------------------------------------------
  // Access check and read multiplexer
  // ---------------------------------------------------------------------------------------------
  logic     [11:0] addr;
  logic            exists;  // the address is implemented
  logic            priv_ok;  // privilege and enables allow the access
  xlen_t           rdata;  // value returned
  xlen_t           rmw_old;  // value a read-modify-write starts from
  logic            is_counter;  // unprivileged counter 0xC00-0xC1F
  logic            cnt_hit;  // a counter CSR (elm_csr_counters)
  xlen_t           cnt_rdata;  // its value
  logic            pmp_hit;  // a PMP CSR (elm_csr_pmp)
  xlen_t           pmp_rdata;  // its value
  pmp_csr_t        pmp;  // PMP registers
  logic            is_safety;  // custom machine read/write window 0x7C0-0x7FF (safety unit)
  logic            safe_illegal;  // not implemented there, or a write of a read-only one
  xlen_t           safe_rdata;  // value of the addressed CSR of the window
  logic            envcfg_hit;  // menvcfg (below, with the MMU controls)
  xlen_t           envcfg_rdata;  // its value

  assign addr = csr_req_i.addr;
  assign is_counter = (addr[11:5] == 7'b1100_000);
  assign is_safety = (addr[11:6] == 6'b011111);

  always_comb begin : read_mux
    exists = 1'b1;
    rdata  = '0;
    unique case (addr)
      CsrFflags:     rdata = {59'b0, fflags_q};
      CsrFrm:        rdata = {61'b0, frm_q};
      CsrFcsr:       rdata = {56'b0, frm_q, fflags_q};
      CsrSstatus:    rdata = sstatus_rd;
      CsrSie:        rdata = mie_rd & mideleg_rd;
      CsrStvec:      rdata = stvec_q;
      CsrScounteren: rdata = {32'b0, scounteren_q};
      CsrSscratch:   rdata = sscratch_q;
      CsrSepc:       rdata = sepc_q;
      CsrScause:     rdata = scause_q;
      CsrStval:      rdata = stval_q;
      CsrSip:        rdata = mip_rd & mideleg_rd;
      CsrSatp:       rdata = {satp_mode_q, satp_asid_q, satp_ppn_q};
      CsrMstatus:    rdata = mstatus_rd;
      CsrMisa:       rdata = MisaValue;
      CsrMedeleg:    rdata = {48'b0, medeleg_q};
      CsrMideleg:    rdata = mideleg_rd;
      CsrMie:        rdata = mie_rd;
      CsrMtvec:      rdata = mtvec_q;
      CsrMcounteren: rdata = {32'b0, mcounteren_q};
      CsrMscratch:   rdata = mscratch_q;
      CsrMepc:       rdata = mepc_q;
      CsrMcause:     rdata = mcause_q;
      CsrMtval:      rdata = mtval_q;
      CsrMip:        rdata = mip_rd;
      CsrMvendorid:  rdata = '0;
      CsrMarchid:    rdata = '0;
      CsrMimpid:     rdata = '0;
      CsrMhartid:    rdata = hart_id_i;
      CsrMconfigptr: rdata = '0;
      default: begin
        // Counters (elm_csr_counters), PMP registers (elm_csr_pmp), the safety unit's window.
        exists = cnt_hit || pmp_hit || is_safety || envcfg_hit;
        rdata  = is_safety ? safe_rdata : (pmp_hit ? pmp_rdata : cnt_rdata);
        if (envcfg_hit) rdata = envcfg_rdata;
      end
    endcase
  end

  always_comb begin : access_check
    priv_ok = (priv_q >= priv_e'(addr[9:8]));
    if (is_counter && (priv_q != PrivM)) begin
      priv_ok = priv_ok && mcounteren_q[addr[4:0]]
                && ((priv_q == PrivS) || scounteren_q[addr[4:0]]);
    end
    if ((addr == CsrFflags || addr == CsrFrm || addr == CsrFcsr) && mstatus_q.fs == FsOff) begin
      priv_ok = 1'b0;
    end
    if ((addr == CsrSatp) && (priv_q == PrivS) && mstatus_q.tvm) begin
      priv_ok = 1'b0;
    end
    if (csr_req_i.write && (addr[11:10] == 2'b11)) begin
      priv_ok = 1'b0;
    end
  end

  assign rmw_old = (addr == CsrMip || addr == CsrSip) ? (mip_sw & ((addr == CsrSip) ?
                   mideleg_rd : '1)) : rdata;

  // csr_req_i.read is not needed: no CSR read here has a side effect.
  logic unused_read;
  assign unused_read = csr_req_i.read;

  assign csr_rsp_o.rdata = rdata;
  assign csr_rsp_o.illegal = !exists || !priv_ok || (is_safety && safe_illegal);

  // The safety unit's CSRs are read here from its registered values (no CSR read passes through
  // the unit); it applies its own read-modify-write, and valid tells it that the access passed
  // the privilege and address checks and may take effect.
  assign safe_illegal = elm_safety_pkg::safe_csr_illegal(addr, csr_req_i.write);
  assign safe_rdata = safe_illegal ? '0 : safe_view_i[addr[3:0]];

  always_comb begin : safe_csr_fwd
    safe_req_o       = csr_req_i;
    safe_req_o.valid = csr_req_i.valid && csr_en_i && is_safety && priv_ok && !safe_illegal;
  end

  // ---------------------------------------------------------------------------------------------
  // Write value
  // ---------------------------------------------------------------------------------------------
  logic  csr_we;  // a legal write takes effect this cycle
  xlen_t wval;  // new value of the addressed CSR

  assign csr_we = csr_req_i.valid && csr_en_i && csr_req_i.write && exists && priv_ok;

  always_comb begin : write_value
    unique case (csr_req_i.op)
      CsrRs:   wval = rmw_old | csr_req_i.wdata;
      CsrRc:   wval = rmw_old & ~csr_req_i.wdata;
      default: wval = csr_req_i.wdata;
    endcase
  end

  // Counters
  elm_csr_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr),
      .hit_o       (cnt_hit),
      .rdata_o     (cnt_rdata),
      .we_i        (csr_we),
      .wdata_i     (wval),
      .retire_cnt_i(retire_cnt_i),
      .trap_i      (trap_i.valid),
      .hpm_event_i (hpm_event_i),
      .time_i      (time_i)
  );

  // PMP registers
  elm_csr_pmp u_pmp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .addr_i (addr),
      .hit_o  (pmp_hit),
      .rdata_o(pmp_rdata),
      .we_i   (csr_we),
      .wdata_i(wval),
      .pmp_o  (pmp)
  );

  // MPP keeps only implemented privilege levels: the reserved value 2 becomes U.
  function automatic priv_e legal_priv(logic [1:0] p);
    return (p == 2'b10) ? PrivU : priv_e'(p);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Next state: trap entry and returns, retirement, then CSR writes
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_next
    priv_d       = priv_q;
    mstatus_d    = mstatus_q;
    medeleg_d    = medeleg_q;
    mideleg_d    = mideleg_q;
    mie_d        = mie_q;
    ssip_sw_d    = ssip_sw_q;
    stip_sw_d    = stip_sw_q;
    seip_sw_d    = seip_sw_q;
    bus_err_d    = bus_err_q;
    mtvec_d      = mtvec_q;
    stvec_d      = stvec_q;
    mcounteren_d = mcounteren_q;
    scounteren_d = scounteren_q;
    satp_mode_d  = satp_mode_q;
    satp_asid_d  = satp_asid_q;
    satp_ppn_d   = satp_ppn_q;
    fflags_d     = fflags_q;
    frm_d        = frm_q;
    mscratch_d   = mscratch_q;
    sscratch_d   = sscratch_q;
    mepc_d       = mepc_q;
    sepc_d       = sepc_q;
    mcause_d     = mcause_q;
    scause_d     = scause_q;
    mtval_d      = mtval_q;
    stval_d      = stval_q;

    // Trap entry
    if (trap_i.valid) begin
      if (trap_i.to_s) begin
        sepc_d         = trap_i.epc;
        scause_d       = {trap_i.is_interrupt, 58'b0, trap_i.cause};
        stval_d        = trap_i.tval;
        mstatus_d.spie = mstatus_q.sie;
        mstatus_d.sie  = 1'b0;
        mstatus_d.spp  = (priv_q == PrivS);
        priv_d         = PrivS;
      end else begin
        mepc_d         = trap_i.epc;
        mcause_d       = {trap_i.is_interrupt, 58'b0, trap_i.cause};
        mtval_d        = trap_i.tval;
        mstatus_d.mpie = mstatus_q.mie;
        mstatus_d.mie  = 1'b0;
        mstatus_d.mpp  = priv_q;
        priv_d         = PrivM;
      end
    end

    // Returns
    if (mret_i) begin
      priv_d         = mstatus_q.mpp;
      mstatus_d.mie  = mstatus_q.mpie;
      mstatus_d.mpie = 1'b1;
      mstatus_d.mpp  = PrivU;
      if (mstatus_q.mpp != PrivM) begin
        mstatus_d.mprv = 1'b0;
      end
    end
    if (sret_i) begin
      priv_d         = mstatus_q.spp ? PrivS : PrivU;
      mstatus_d.sie  = mstatus_q.spie;
      mstatus_d.spie = 1'b1;
      mstatus_d.spp  = 1'b0;
      mstatus_d.mprv = 1'b0;
    end

    // Retirement of FP instructions
    fflags_d = fflags_q | fflags_i;
    if (fs_dirty_i) begin
      mstatus_d.fs = FsDirty;
    end

    // Interrupt pending bits set by hardware
    bus_err_d = bus_err_q | bus_err_irq_i;

    // CSR instruction writes
    if (csr_we) begin
      unique case (addr)
        CsrFflags: begin
          fflags_d     = wval[4:0];
          mstatus_d.fs = FsDirty;
        end
        CsrFrm: begin
          frm_d        = wval[2:0];
          mstatus_d.fs = FsDirty;
        end
        CsrFcsr: begin
          fflags_d     = wval[4:0];
          frm_d        = wval[7:5];
          mstatus_d.fs = FsDirty;
        end
        CsrSstatus: begin
          mstatus_d.sie  = wval[1];
          mstatus_d.spie = wval[5];
          mstatus_d.spp  = wval[8];
          mstatus_d.fs   = fs_e'(wval[14:13]);
          mstatus_d.sum  = wval[18];
          mstatus_d.mxr  = wval[19];
        end
        CsrSie: begin
          mie_d = (mie_q & ~mideleg_o) | (wval[16:0] & mideleg_o & MieMask);
        end
        CsrStvec:      stvec_d = {wval[XLen-1:2], 1'b0, wval[0]};
        CsrScounteren: scounteren_d = wval[31:0];
        CsrSscratch:   sscratch_d = wval;
        CsrSepc:       sepc_d = {wval[XLen-1:1], 1'b0};
        CsrScause:     scause_d = wval;
        CsrStval:      stval_d = wval;
        CsrSip: begin
          if (mideleg_q[1]) begin
            ssip_sw_d = wval[1];
          end
        end
        CsrSatp: begin
          if (wval[63:60] == SatpBare || wval[63:60] == SatpSv39) begin
            satp_mode_d = satp_mode_e'(wval[63:60]);
            satp_asid_d = wval[59:44];
            satp_ppn_d  = wval[43:0];
          end
        end
        CsrMstatus: begin
          mstatus_d.sie  = wval[1];
          mstatus_d.mie  = wval[3];
          mstatus_d.spie = wval[5];
          mstatus_d.mpie = wval[7];
          mstatus_d.spp  = wval[8];
          mstatus_d.mpp  = legal_priv(wval[12:11]);
          mstatus_d.fs   = fs_e'(wval[14:13]);
          mstatus_d.mprv = wval[17];
          mstatus_d.sum  = wval[18];
          mstatus_d.mxr  = wval[19];
          mstatus_d.tvm  = wval[20];
          mstatus_d.tw   = wval[21];
          mstatus_d.tsr  = wval[22];
        end
        CsrMedeleg:    medeleg_d = wval[15:0] & MedelegMask;
        CsrMideleg:    mideleg_d = wval[15:0] & MidelegMask;
        CsrMie:        mie_d = wval[16:0] & MieMask;
        CsrMtvec:      mtvec_d = {wval[XLen-1:2], 1'b0, wval[0]};
        CsrMcounteren: mcounteren_d = wval[31:0];
        CsrMscratch:   mscratch_d = wval;
        CsrMepc:       mepc_d = {wval[XLen-1:1], 1'b0};
        CsrMcause:     mcause_d = wval;
        CsrMtval:      mtval_d = wval;
        CsrMip: begin
          ssip_sw_d = wval[1];
          stip_sw_d = wval[5];
          seip_sw_d = wval[9];
          bus_err_d = wval[16] | bus_err_irq_i;
        end
        default:       ;  // counters below; read-zero registers ignore writes
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : control_regs
    if (!rst_ni) begin
      priv_q       <= PrivM;
      mstatus_q    <= '0;  // MPP = U, FS = Off, enables clear
      medeleg_q    <= '0;
      mideleg_q    <= '0;
      mie_q        <= '0;
      ssip_sw_q    <= 1'b0;
      stip_sw_q    <= 1'b0;
      seip_sw_q    <= 1'b0;
      bus_err_q    <= 1'b0;
      irq_lines_q  <= '0;
      mtvec_q      <= '0;
      stvec_q      <= '0;
      mcounteren_q <= '0;
      scounteren_q <= '0;
      satp_mode_q  <= SatpBare;
      satp_asid_q  <= '0;
      satp_ppn_q   <= '0;
      fflags_q     <= '0;
      frm_q        <= '0;
      mepc_q       <= '0;
      sepc_q       <= '0;
    end else begin
      priv_q <= priv_d;
      mstatus_q <= mstatus_d;
      medeleg_q <= medeleg_d;
      mideleg_q <= mideleg_d;
      mie_q <= mie_d;
      ssip_sw_q <= ssip_sw_d;
      stip_sw_q <= stip_sw_d;
      seip_sw_q <= seip_sw_d;
      bus_err_q <= bus_err_d;
      irq_lines_q <= {
        irq_s_soft_i, irq_s_timer_i, irq_s_ext_i, irq_m_soft_i, irq_m_timer_i, irq_m_ext_i
      };
      mtvec_q <= mtvec_d;
      stvec_q <= stvec_d;
      mcounteren_q <= mcounteren_d;
      scounteren_q <= scounteren_d;
      satp_mode_q <= satp_mode_d;
      satp_asid_q <= satp_asid_d;
      satp_ppn_q <= satp_ppn_d;
      fflags_q <= fflags_d;
      frm_q <= frm_d;
      mepc_q <= mepc_d;
      sepc_q <= sepc_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    mscratch_q <= mscratch_d;
    sscratch_q <= sscratch_d;
    mcause_q   <= mcause_d;
    scause_q   <= scause_d;
    mtval_q    <= mtval_d;
    stval_q    <= stval_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign priv_o        = priv_q;
  assign mstatus_mie_o = mstatus_q.mie;
  assign mstatus_sie_o = mstatus_q.sie;
  assign mstatus_tw_o  = mstatus_q.tw;
  assign mstatus_tsr_o = mstatus_q.tsr;
  assign mstatus_tvm_o = mstatus_q.tvm;
  assign mip_o         = mip_rd[16:0];
  assign mie_o         = mie_q;
  assign mideleg_o     = {1'b0, mideleg_q};
  assign medeleg_o     = medeleg_q;
  assign mtvec_o       = mtvec_q;
  assign stvec_o       = stvec_q;
  assign mepc_o        = mepc_q;
  assign sepc_o        = sepc_q;

  // menvcfg (M mode): FIOM and ADUE are writable, the fields of extensions not implemented
  // (Zicbom, Zicboz, Svpbmt, Sstc, Smcdeleg, pointer masking) read zero. ADUE = 1 turns on the
  // hardware A/D update (Svadu); ADUE = 0, the reset value, gives a page fault when a leaf has
  // A = 0, or D = 0 for a store (Svade).
  localparam logic [11:0] CsrMenvcfg = 12'h30A;
  localparam int unsigned EnvcfgFiom = 0;  // fence of I/O implies memory (U mode)
  localparam int unsigned EnvcfgAdue = 61;  // hardware A/D update enable

  logic envcfg_fiom_q;
  logic envcfg_adue_q;

  assign envcfg_hit = (addr == CsrMenvcfg);

  always_comb begin : envcfg_read
    envcfg_rdata             = '0;
    envcfg_rdata[EnvcfgFiom] = envcfg_fiom_q;
    envcfg_rdata[EnvcfgAdue] = envcfg_adue_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : envcfg_regs
    if (!rst_ni) begin
      envcfg_fiom_q <= 1'b0;
      envcfg_adue_q <= 1'b0;
    end else if (csr_we && envcfg_hit) begin
      envcfg_fiom_q <= wval[EnvcfgFiom];
      envcfg_adue_q <= wval[EnvcfgAdue];
    end
  end

  // Translation and protection levels.
  always_comb begin : mmu_ctrl
    mmu_ctrl_o          = '0;
    mmu_ctrl_o.priv     = priv_q;
    mmu_ctrl_o.sv39     = (satp_mode_q == SatpSv39);
    mmu_ctrl_o.asid     = satp_asid_q;
    mmu_ctrl_o.root_ppn = satp_ppn_q;
    mmu_ctrl_o.mprv     = mstatus_q.mprv;
    mmu_ctrl_o.mpp      = mstatus_q.mpp;
    mmu_ctrl_o.sum      = mstatus_q.sum;
    mmu_ctrl_o.mxr      = mstatus_q.mxr;
    mmu_ctrl_o.adue     = envcfg_adue_q;
    mmu_ctrl_o.pmp      = pmp;
  end

  assign frm_o        = rm_e'(frm_q);
  assign fp_enabled_o = (mstatus_q.fs != FsOff);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (CntWidth < 1) begin : gen_chk_cnt
    $fatal(1, "elm_csr: Cfg.retire_width must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Trap entry, xRET and CSR writes are never in the same cycle.
  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {trap_i.valid, mret_i, sret_i, csr_we}
  ))
  else $error("elm_csr: trap, xRET and CSR write in one cycle");

  // A CSR instruction executes at the head, so nothing retires in the cycle of its write.
  a_no_retire_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_we |-> (retire_cnt_i == '0))
  else $error("elm_csr: retirement in the cycle of a CSR write");

  a_priv_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) priv_q != priv_e'(2'b10))
  else $error("elm_csr: reserved privilege level");
`endif

endmodule : elm_csr
