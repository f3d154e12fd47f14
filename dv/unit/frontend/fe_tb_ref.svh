// fe_tb_ref: reference model of the correct instruction stream. An architectural walker over
// the program image: it knows each control transfer's real outcome from the seeded outcome
// table (conditional directions, indirect targets) and the link registers x1 and x5 (returns).
class fe_tb_ref;
  fe_tb_image  img;
  addr_t       pc;
  addr_t       x1;
  addr_t       x5;
  int unsigned count[addr_t];  // dynamic instances per PC

  function new(fe_tb_image img_i);
    img = img_i;
  endfunction

  function void reset(addr_t boot, addr_t link_init);
    pc = boot;
    x1 = link_init;
    x5 = link_init;
    count.delete();
  endfunction

  function bit cond_outcome(insn_info_t i, int unsigned n);
    logic [63:0] h = mix64(img.seed ^ (i.pc << 20) ^ 64'(n));
    unique case (i.bias)
      BiasNever:  return 1'b0;
      BiasAlways: return 1'b1;
      BiasProb:   return h[2:0] < i.prob;
      BiasLoop:   return (n % (i.loop_n + 1)) != i.loop_n;
      default:    return 1'b0;
    endcase
  endfunction

  function addr_t ind_target(insn_info_t i, int unsigned n);
    logic [63:0] h = mix64(img.seed ^ (i.pc << 24) ^ 64'(n) ^ 64'h5A5A);
    if (i.num_tgt <= 1 || h[1:0] != 0) return i.tgt[0];
    return i.tgt[1+(h[5:2]%(i.num_tgt-1))];
  endfunction

  // Execute the instruction at pc. A faulting fetch does not advance (the trap redirects).
  function step_t step();
    step_t       r;
    insn_info_t  i;
    int unsigned n;
    r.s       = img.expect_at(pc);
    r.kind    = KPlain;
    r.taken   = 1'b0;
    r.next_pc = pc;
    r.tgt     = 0;
    if (r.s.fault) return r;
    if (!img.info.exists(pc)) $fatal(1, "reference: walked off the program at %h", pc);
    i = img.info[pc];
    if (i.bits != r.s.insn) $fatal(1, "reference: image bits at %h changed", pc);
    n = count.exists(pc) ? count[pc] : 0;
    count[pc] = n + 1;
    r.kind = i.kind;
    r.tgt = i.target;
    unique case (i.kind)
      KPlain: ;
      KCond: r.taken = cond_outcome(i, n);
      KJump, KCall: r.taken = 1'b1;
      KCallInd, KInd: begin
        r.taken = 1'b1;
        r.tgt   = ind_target(i, n);
      end
      KRet: begin
        r.taken = 1'b1;
        r.tgt   = (i.rs1 == 5) ? x5 : x1;
      end
      default: ;
    endcase
    r.next_pc = r.taken ? r.tgt : pc + i.size;
    if (i.kind == KCall || i.kind == KCallInd) begin
      if (i.size == 2 || i.rd == 1) x1 = pc + i.size;
      else x5 = pc + i.size;
    end
    pc = r.next_pc;
    return r;
  endfunction
endclass
