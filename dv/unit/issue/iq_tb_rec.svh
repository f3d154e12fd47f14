// iq_tb_rec: one dispatched micro-op of the issue-unit test and everything the reference knows
// about it: the payload as dispatched, the value of each source (computed from the program,
// not read from the design), its own result value, and its progress (kill, issue, wakeup,
// write, completion) in cycles of the test.
class iq_tb_rec;
  int id;
  elm_pkg::uop_t uop;  // as dispatched (br_mask as rename drove it)
  q_e q;  // issue queue
  int disp_cyc;  // cycle of the dispatch slot
  bit src_used[3];  // source k is read (rs1, rs2, rs3)
  bit src_fp[3];  // source k is in the FP file
  int src_prod[3];  // producer of the source's value (-1: initial value)
  bit [63:0] src_val[3];  // the value the source must read
  bit has_dst;  // writes a register
  bit dst_fp;  // ... in the FP file
  bit [63:0] value;  // result value (chosen by the generator)
  elm_pkg::br_mask_t mask;  // expected br_mask now (cleared bits removed)
  int mask_clr_cyc = -1;  // last cycle a resolution cleared a bit of mask
  elm_pkg::br_mask_t mask_pre;  // mask before that cycle's resolution
  bit is_branch;
  bit mispredict;  // the branch resolves as mispredicted
  bit killed;
  int kill_cyc = -1;
  bit issued;
  int issue_cyc = -1;  // cycle on the issue output (select cycle + 2)
  int port = -1;
  int final_wake = -1;  // cycle of the wakeup its consumers finally use
  int early_wake = -1;  // FMA pipe: cycle of the early FMA wakeup (FP-queue consumers)
  int fp_res_cyc = -1;  // FP queue: cycle and FPU port of its result
  int fp_res_port = -1;
  bit written;  // result written to the register file
  bit completed;
  int ag_cyc = -1;  // loads: AG cycle of the attempt that returned data

  function bit single_cycle();
    return uop.fu == elm_pkg::FuAlu || uop.fu == elm_pkg::FuBranch || uop.fu == elm_pkg::FuCsr;
  endfunction

  function string describe();
    string s;
    s = $sformatf(
        "uop %0d (%s %s at_head %0b rob %0d pdst %0d%s dispatched %0d mask %b",
        id,
        q.name(),
        uop.fu.name(),
        uop.at_head,
        uop.rob_idx,
        uop.pdst,
        has_dst ? (dst_fp ? " fp" : " int") : " none",
        disp_cyc,
        mask
    );
    for (int k = 0; k < 3; k++) begin
      if (src_used[k])
        s = {
          s,
          $sformatf(
              " src%0d %s p%0d from %0d",
              k + 1,
              src_fp[k] ? "fp" : "int",
              k == 0 ? uop.prs1 : (k == 1 ? uop.prs2 : uop.prs3),
              src_prod[k]
          )
        };
    end
    if (killed) s = {s, $sformatf(" killed %0d", kill_cyc)};
    if (issued) s = {s, $sformatf(" issued %0d port %0d", issue_cyc, port)};
    return {s, ")"};
  endfunction
endclass
