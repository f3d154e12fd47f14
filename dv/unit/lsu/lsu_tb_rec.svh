// lsu_tb_rec: one dispatched instance of an instruction: its ROB entry, queue positions and
// branch mask as rename gave them, its issue state, and what the LSU reported for it
// (completion, exception, refetch, result value, device accesses, head-sequencer writes).
class lsu_tb_rec;
  lsu_tb_op   op;
  int         pcidx;  // program index; -1 on a wrong path
  int         seq;  // dispatch order (program order of the live instances)
  int         rob;
  qpos_t      lq_pos;  // LQ entry (loads, LR) or LQ tail (others), with phase
  qpos_t      sq_pos;  // SQ entry (stores, SC, AMO) or SQ tail (others), with phase
  br_mask_t   mask;
  int         br_tag;  // KBranch: its checkpoint
  int         disp_cycle;
  int         ready_cycle;  // operands ready (issue model)
  int         resolve_cycle;  // KBranch, KAlu: completion
  bit         issued;
  bit         killed;
  int         kill_cycle;
  // Completion
  bit         done;
  int         done_cycle;
  bit         exc;
  exc_cause_e cause;
  u64         tval;
  bit         refetch;
  bit         dev_ld;
  int         n_plain_cpl;  // completions without refetch
  u64         cpl_wdata;
  bit         cpl_has_wdata;
  // Result and side effects
  bit         got_value;
  u64         value;  // last ld_res_o to its destination
  int         value_cycle;
  bit         granted;  // had the head permission
  int         dev_acc;  // device accesses made for it
  u64         dev_rdata;
  bit         dev_err;
  bit         dev_rsp;
  bit         sc_written;  // SC: the D-cache performed its write
  bit         sc_answered;  // SC: the D-cache answered a pass of it
  bit         amo_written;
  u64         amo_old;
  int         hd_bytes_written;  // crossing store: bytes written by the head sequencer

  function bit uses_lq();
    return kind_is(KLoad) || kind_is(KLr);
  endfunction

  function bit uses_sq();
    return kind_is(KStore) || kind_is(KSc) || kind_is(KAmo);
  endfunction

  function bit is_mem();
    return uses_lq() || uses_sq() || kind_is(KFence);
  endfunction

  function bit at_head();
    return kind_is(KAmo) || kind_is(KLr) || kind_is(KSc);
  endfunction

  function bit kind_is(kind_e k);
    return op.kind == k;
  endfunction

  function string describe();
    return $sformatf("[seq %0d pc %0d rob %0d lq %0d sq %0d] %s", seq, pcidx, rob, lq_pos, sq_pos,
                     op.describe());
  endfunction
endclass
