// mmu_tb_pmp: reference PMP check of the privileged specification ("Physical Memory
// Protection"), byte ranges per region: the lowest-numbered region that matches any byte of
// the access decides; it must match every byte; M mode passes unless the region is locked;
// with no matching region M mode passes and S/U fail. Granularity 4 bytes, 16 regions.
class mmu_tb_pmp;
  // Byte range [lo, hi) of region i; empty when lo >= hi.
  static function void region_range(pmp_csr_t p, int i, output u64 lo, output u64 hi);
    u64 a = u64'(p.addr[i]);
    lo = 0;
    hi = 0;
    unique case (p.cfg[i].mode)
      PmpTor: begin
        lo = (i == 0) ? 0 : (u64'(p.addr[i-1]) << 2);
        hi = a << 2;
      end
      PmpNa4: begin
        lo = a << 2;
        hi = lo + 4;
      end
      PmpNapot: begin
        int t = 0;
        while (t < PmpAddrWidth && a[t]) t++;
        lo = (a & ~((u64'(1) << t) - 1)) << 2;
        lo = lo & ~((u64'(1) << (t + 3)) - 1);
        hi = lo + (u64'(1) << (t + 3));
      end
      default: ;
    endcase
  endfunction

  static function bit allows(pmp_csr_t p, u64 addr, int nbytes, tlb_access_e acc, priv_e priv);
    for (int i = 0; i < MaxPmpRegions; i++) begin
      u64 lo;
      u64 hi;
      bit any;
      bit all;
      if (p.cfg[i].mode == PmpOff) continue;
      region_range(p, i, lo, hi);
      if (lo >= hi) continue;
      any = (addr < hi) && (addr + u64'(nbytes) > lo);
      if (!any) continue;
      all = (lo <= addr) && (addr + u64'(nbytes) <= hi);
      if (!all) return 1'b0;
      if (priv == PrivM && !p.cfg[i].l) return 1'b1;
      unique case (acc)
        AccFetch: return p.cfg[i].x;
        AccLoad:  return p.cfg[i].r;
        default:  return p.cfg[i].w;
      endcase
    end
    return priv == PrivM;
  endfunction
endclass
