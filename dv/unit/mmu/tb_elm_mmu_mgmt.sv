// Unit test of the MMU in the Management configuration: tb_elm_mmu with Cfg = ElmCfgMgmt
// (4- and 8-entry micro-TLBs, one data port and miss slot, 64-entry L2 TLB, one walker). Same
// plusargs.
module tb_elm_mmu_mgmt;
  tb_elm_mmu #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
