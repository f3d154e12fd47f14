// Unit test of what the MMU's translation structures hold, in the Management configuration:
// tb_elm_mmu_tlbs with Cfg = ElmCfgMgmt (4- and 8-entry micro-TLBs, one data port, 64-entry
// 4-way L2 TLB, one walker). Same plusargs.
module tb_elm_mmu_tlbs_mgmt;
  tb_elm_mmu_tlbs #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
