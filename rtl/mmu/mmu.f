// MMU: micro-TLBs, L2 TLB, walk cache, walkers and PMP checkers. Needs rtl/pkg/elm_mmu_pkg.sv
// (after elm_pkg.sv) and the common cells (elm_rr_arb, elm_ram_1p).
// Level 0: check code package, combinational checker, LSU-side VA table
rtl/mmu/elm_mmu_prot_pkg.sv
rtl/mmu/elm_pmp.sv
rtl/mmu/elm_mmu_lq_va.sv
// Level 1: structures
rtl/mmu/elm_utlb_entries.sv
rtl/mmu/elm_utlb.sv
rtl/mmu/elm_mmu_l2tlb.sv
rtl/mmu/elm_mmu_walk_cache.sv
rtl/mmu/elm_mmu_walker.sv
// Level 2: shared second level
rtl/mmu/elm_mmu_l2.sv
// Level 3: the unit: micro-TLBs and the second level
rtl/mmu/elm_mmu.sv
