// mmu_tb_model: reference model of address translation, written from the privileged
// specification ("Sv39: Page-Based 39-bit Virtual-Memory System", "Virtual Address Translation
// Process", MPRV/SUM/MXR in "Machine Status Registers") and the PMP reference checker. It reads
// the page tables from the memory model as they are now. The A/D rule: with hardware update on
// (Svadu) a leaf with A = 0, or D = 0 for a store, is a successful translation (the hardware
// sets the bits); with it off (Svade) it is a page fault.
class mmu_tb_model;
  mmu_tb_mem mem;

  function new(mmu_tb_mem m);
    mem = m;
  endfunction

  static function exc_cause_e pf_cause(tlb_access_e acc);
    return acc == AccFetch ? ExcInsnPageFault :
        (acc == AccLoad ? ExcLoadPageFault : ExcStorePageFault);
  endfunction

  static function exc_cause_e af_cause(tlb_access_e acc);
    return acc == AccFetch ? ExcInsnAccessFault :
        (acc == AccLoad ? ExcLoadAccessFault : ExcStoreAccessFault);
  endfunction

  // Leaf permission: U pages only in U mode, S mode reaches them with SUM for loads and stores
  // (never for fetch); fetch needs X, load R (or X with MXR), store W.
  static function bit perm_ok(tlb_access_e acc, priv_e priv, pte_t p, bit sum, bit mxr);
    if (priv == PrivU && !p[PteU]) return 1'b0;
    if (priv != PrivU && p[PteU] && (acc == AccFetch || !sum)) return 1'b0;
    unique case (acc)
      AccFetch: return p[PteX];
      AccLoad:  return p[PteR] || (mxr && p[PteX]);
      default:  return p[PteW];
    endcase
  endfunction

  static function xlat_t none();
    xlat_t r;
    r.fault      = 1'b0;
    r.cause      = ExcInsnMisaligned;
    r.reason     = RsnOk;
    r.translated = 1'b0;
    r.walk_fault = 1'b0;
    r.pa         = 0;
    r.level      = 0;
    r.leaf_addr  = 0;
    r.leaf       = '0;
    r.g          = 1'b0;
    return r;
  endfunction

  static function xlat_t fail(xlat_t r, reason_e why, bit access_fault, tlb_access_e acc);
    r.fault  = 1'b1;
    r.reason = why;
    r.cause  = access_fault ? af_cause(acc) : pf_cause(acc);
    return r;
  endfunction

  // Page-table walk of one VPN (implicit S-mode 8-byte loads of main memory for the PTEs). With
  // hardware update the A/D write of the leaf is an implicit S-mode 8-byte store: PMP must allow
  // it (A for any access, D only for a store at the ROB head, nonspec).
  function xlat_t walk(vpn_t vpn, ppn_t root, tlb_access_e acc, priv_e priv, bit sum, bit mxr,
                       bit adue, pmp_csr_t pmp, bit nonspec = 1'b0);
    xlat_t r = none();
    u64    a = u64'(root) << 12;
    int    i = 2;
    bit    g = 1'b0;
    u64    pa;
    pte_t  p;
    u64    ppn;
    r.translated = 1'b1;
    r.walk_fault = 1'b1;
    forever begin
      pa = a + ((u64'(vpn) >> (9 * i)) & 64'h1FF) * 8;
      if (!mem.is_main(pa)) return fail(r, RsnPtePma, 1'b1, acc);
      if (!mmu_tb_pmp::allows(pmp, pa, 8, AccLoad, PrivS)) return fail(r, RsnPtePmp, 1'b1, acc);
      if (mem.is_poisoned(pa)) return fail(r, RsnPteErr, 1'b1, acc);
      p = mem.read(pa);
      if (!p[PteV]) return fail(r, RsnInvalid, 1'b0, acc);
      if (!p[PteR] && p[PteW]) return fail(r, RsnWNoR, 1'b0, acc);
      if (p[63:54] != 0) return fail(r, RsnRsvd, 1'b0, acc);
      if (p[PteR] || p[PteX]) break;
      if (p[PteD] || p[PteA] || p[PteU]) return fail(r, RsnPtrBits, 1'b0, acc);
      if (i == 0) return fail(r, RsnPtrLeaf0, 1'b0, acc);
      g |= p[PteG];
      i--;
      a = u64'(p[53:10]) << 12;
    end
    r.level     = i;
    r.leaf_addr = pa;
    r.leaf      = p;
    r.g         = g | p[PteG];
    ppn         = u64'(p[53:10]);
    if (!perm_ok(acc, priv, p, sum, mxr)) return fail(r, RsnPerm, 1'b0, acc);
    if (i > 0 && (ppn & ((u64'(1) << (9 * i)) - 1)) != 0) begin
      return fail(r, RsnMisaligned, 1'b0, acc);
    end
    if ((!p[PteA] || (acc == AccStore && !p[PteD])) && !adue) begin
      return fail(r, RsnNoAdue, 1'b0, acc);
    end
    if (adue && (!p[PteA] || (acc == AccStore && !p[PteD] && nonspec)) && !mmu_tb_pmp::allows(
            pmp, pa, 8, AccStore, PrivS
        )) begin
      return fail(r, RsnPtePmp, 1'b1, acc);
    end
    r.walk_fault = 1'b0;
    return r;
  endfunction

  static function priv_e eff_priv(mmu_ctrl_t c, tlb_access_e acc);
    return (acc != AccFetch && c.mprv) ? c.mpp : c.priv;
  endfunction

  // Outcome of one access of 2^size bytes at va (naturally aligned) under the control state.
  function xlat_t lookup(u64 va, tlb_access_e acc, int size, mmu_ctrl_t c, bit nonspec = 1'b0);
    xlat_t r;
    priv_e eff = eff_priv(c, acc);
    int    nbytes = 1 << size;
    u64    mask;
    if (!c.sv39 || eff == PrivM) begin
      r = none();
      if (va[63:56] != 0) return fail(r, RsnBareHigh, 1'b1, acc);
      r.pa = va & 64'h00FF_FFFF_FFFF_FFFF;
      if (!mmu_tb_pmp::allows(c.pmp, r.pa, nbytes, acc, eff)) return fail(r, RsnPmp, 1'b1, acc);
      return r;
    end
    if (canon(va) != va) begin
      r = none();
      r.translated = 1'b1;
      r.walk_fault = 1'b1;
      return fail(r, RsnNonCanon, 1'b0, acc);
    end
    r = walk(vpn_t'(va >> 12), c.root_ppn, acc, eff, c.sum, c.mxr, c.adue, c.pmp, nonspec);
    if (r.fault) return r;
    mask = level_bytes(r.level) - 1;
    r.pa = ((u64'(r.leaf[53:10]) << 12) & ~mask) | (va & mask);
    if (!mmu_tb_pmp::allows(c.pmp, r.pa, nbytes, acc, eff)) return fail(r, RsnPmp, 1'b1, acc);
    return r;
  endfunction
endclass
