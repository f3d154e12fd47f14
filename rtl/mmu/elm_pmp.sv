// elm_pmp: physical memory protection checker for one access port.
//
// Function: Cfg.pmp_regions regions (OFF, TOR, NA4, NAPOT; 4-byte granularity). The access is
//   naturally aligned and covers one to four 4-byte granules of one 16-byte block. Each
//   pmpaddr is compared once with address bits [55:4] (greater, equal); the result is refined
//   per granule by its two low bits. The lowest region that matches any byte decides: it must
//   match every byte, and then M mode passes unless L is set, otherwise R, W or X must allow
//   the access. No match: M mode passes, S and U fail.
// Latency: combinational (about 1.4 ns: 52-bit compare, granule match, lowest-region select).
// Handshakes: none.
module elm_pmp
  import elm_pkg::*;
  import elm_mmu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- PMP registers -------------------------------------------------------------------------
    input  pmp_csr_t          pmp_i,     // pmpcfg and pmpaddr from the CSR file
    // ---- Access --------------------------------------------------------------------------------
    input  pa_t               addr_i,    // physical address
    input  logic        [2:0] size_i,    // log2 of the bytes, 0..4, naturally aligned
    input  tlb_access_e       access_i,  // fetch, load or store
    input  priv_e             priv_i,    // effective privilege
    output logic              allowed_o  // the access passes the PMP check
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumRegions = Cfg.pmp_regions;
  localparam int unsigned BlockWidth = PAddrWidth - 4;  // address bits above the 16-byte block
  localparam int unsigned NumGranules = 4;  // 4-byte granules of a block

  typedef logic [NumGranules-1:0] granules_t;

  if (NumRegions == 0) begin : gen_no_regions
    // No PMP is implemented: every access passes.
    logic unused_inputs;
    assign unused_inputs = ^{pmp_i, addr_i, size_i, access_i, priv_i};
    assign allowed_o     = 1'b1;
  end else begin : gen_regions
    logic      [BlockWidth-1:0]                   blk;  // 16-byte block of the access
    granules_t                                    touched;  // granules the access touches
    logic      [NumRegions-1:0]                   bnd_gt;  // block above pmpaddr[i][53:2]
    logic      [NumRegions-1:0]                   bnd_eq;  // block equal to pmpaddr[i][53:2]
    granules_t [NumRegions-1:0]                   bnd_ge;  // granule k >= pmpaddr[i]
    granules_t [NumRegions-1:0]                   in_region;  // granule k inside region i
    logic      [NumRegions-1:0]                   any_match;  // region i matches some byte
    logic      [NumRegions-1:0]                   all_match;  // region i matches every byte
    logic      [NumRegions-1:0][PmpAddrWidth-1:0] napot_mask;  // address bits NAPOT ignores

    assign blk = addr_i[PAddrWidth-1:4];

    // Granules covered by an aligned access of 2^size bytes.
    always_comb begin : touched_mask
      unique case (size_i)
        3'd0, 3'd1, 3'd2: touched = granules_t'(1) << addr_i[3:2];
        3'd3: touched = addr_i[3] ? 4'b1100 : 4'b0011;
        default: touched = 4'b1111;
      endcase
    end

    // One magnitude compare per pmpaddr, refined per granule.
    for (genvar gi = 0; gi < NumRegions; gi++) begin : gen_bound
      logic [BlockWidth-1:0] bnd_blk;
      logic [1:0] bnd_low;
      assign bnd_blk    = pmp_i.addr[gi][PmpAddrWidth-1:2];
      assign bnd_low    = pmp_i.addr[gi][1:0];
      assign bnd_gt[gi] = blk > bnd_blk;
      assign bnd_eq[gi] = blk == bnd_blk;
      // Granule k of the block is at or above the boundary: k >= pmpaddr[1:0] when equal.
      assign bnd_ge[gi][0] = bnd_gt[gi] || (bnd_eq[gi] && (bnd_low == 2'd0));
      assign bnd_ge[gi][1] = bnd_gt[gi] || (bnd_eq[gi] && (bnd_low <= 2'd1));
      assign bnd_ge[gi][2] = bnd_gt[gi] || (bnd_eq[gi] && (bnd_low <= 2'd2));
      assign bnd_ge[gi][3] = bnd_gt[gi] || bnd_eq[gi];
      // NAPOT: bit j is ignored when bits j-1..0 of pmpaddr are all ones (bit 0 always).
      always_comb begin : napot_bits
        napot_mask[gi][0] = 1'b1;
        for (int unsigned j = 1; j < PmpAddrWidth; j++) begin
          napot_mask[gi][j] = napot_mask[gi][j-1] && pmp_i.addr[gi][j-1];
        end
      end
    end

    // Region match per granule.
    for (genvar gi = 0; gi < NumRegions; gi++) begin : gen_match
      logic blk_napot_eq;  // block bits equal outside the NAPOT mask
      assign blk_napot_eq = ((blk ^ pmp_i.addr[gi][PmpAddrWidth-1:2]) &
                             ~napot_mask[gi][PmpAddrWidth-1:2]) == '0;
      for (genvar gk = 0; gk < NumGranules; gk++) begin : gen_granule
        logic lower_ok;
        if (gi == 0) begin : gen_base_zero
          assign lower_ok = 1'b1;  // TOR region 0 starts at address 0
        end else begin : gen_base_prev
          assign lower_ok = bnd_ge[gi-1][gk];
        end
        always_comb begin : region_granule
          unique case (pmp_i.cfg[gi].mode)
            PmpTor:  in_region[gi][gk] = lower_ok && !bnd_ge[gi][gk];
            PmpNa4:  in_region[gi][gk] = bnd_eq[gi] && (2'(gk) == pmp_i.addr[gi][1:0]);
            PmpNapot: begin
              in_region[gi][gk] = blk_napot_eq &&
                  (((2'(gk) ^ pmp_i.addr[gi][1:0]) & ~napot_mask[gi][1:0]) == 2'b00);
            end
            default: in_region[gi][gk] = 1'b0;
          endcase
        end
      end
      assign any_match[gi] = |(in_region[gi] & touched);
      assign all_match[gi] = &(in_region[gi] | ~touched);
    end

    // The lowest matching region decides.
    always_comb begin : decide
      logic found;
      logic full;
      logic sel_l;
      logic perm;
      found = 1'b0;
      full  = 1'b0;
      sel_l = 1'b0;
      perm  = 1'b0;
      for (int unsigned i = 0; i < NumRegions; i++) begin
        if (any_match[i] && !found) begin
          found = 1'b1;
          full  = all_match[i];
          sel_l = pmp_i.cfg[i].l;
          unique case (access_i)
            AccFetch: perm = pmp_i.cfg[i].x;
            AccLoad:  perm = pmp_i.cfg[i].r;
            default:  perm = pmp_i.cfg[i].w;
          endcase
        end
      end
      if (!found) begin
        allowed_o = (priv_i == PrivM);
      end else if (!full) begin
        allowed_o = 1'b0;
      end else if ((priv_i == PrivM) && !sel_l) begin
        allowed_o = 1'b1;
      end else begin
        allowed_o = perm;
      end
    end

    // Address bits [1:0] lie inside a granule; pmpcfg bits [6:5] are reserved.
    logic unused_bits;
    always_comb begin : unused_fields
      unused_bits = ^addr_i[1:0];
      for (int unsigned i = 0; i < NumRegions; i++) begin
        unused_bits = unused_bits ^ (^pmp_i.cfg[i].zero);
      end
    end

    if (NumRegions < MaxPmpRegions) begin : gen_unused_regions
      logic unused_regions;
      assign unused_regions = ^{pmp_i.cfg[MaxPmpRegions-1:NumRegions],
                                pmp_i.addr[MaxPmpRegions-1:NumRegions]};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumRegions > MaxPmpRegions) begin : gen_chk_regions
    $fatal(1, "elm_pmp: Cfg.pmp_regions must be at most 16");
  end

endmodule : elm_pmp
