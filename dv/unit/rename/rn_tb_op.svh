// rn_tb_op: one renamed micro-op in flight, from R until it retires or is killed. Shared by the
// reference model (which fills the expected rename fields and keeps br_mask current) and the
// back-end model (which dispatches, issues, resolves and retires it).
class rn_tb_op;
  uop_t            u;  // expected micro-op; u.br_mask is kept current
  longint unsigned seq;  // sequence number (also in u.pc)
  longint unsigned grp;  // decode group number
  int unsigned     slot;  // slot in the group
  bit              int_dst;  // integer destination
  bit              fp_dst;  // FP destination
  bit              is_br;  // FuBranch: owns checkpoint tag
  int unsigned     tag;  // checkpoint of a branch
  bit              lq_user;  // takes an LQ entry
  bit              sq_user;  // takes an SQ entry
  // back-end state
  bit              dispatched;  // left the dispatch register
  longint unsigned dis_time;  // back-end cycle of dispatch
  bit              issued;  // left its issue queue (IqNone: at dispatch)
  bit              resolved;  // branch resolved (correctly or not)
  bit              killed;  // removed by a mispredict or a flush
endclass
