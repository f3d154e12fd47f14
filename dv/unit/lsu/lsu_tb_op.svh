// lsu_tb_op: one instruction of the test program (or of a wrong path): its kind, the operand
// values the issue model hands to the LSU (base, immediate, store data or AMO operand), the
// access, the delay until its operands are ready, and for a branch its outcome.
class lsu_tb_op;
  kind_e     kind;
  u64        base;  // rs1 value
  int        imm;  // immediate: va = base + imm
  u64        va;  // virtual address of the access
  mem_size_e size;
  bit        sgn;  // load: sign-extend
  bit        fp;  // FLW/FLD/FSW/FSD
  bit        has_rd;  // writes a destination register
  amo_op_e   amo;  // KAmo: the operation
  u64        data;  // store data or AMO/SC operand (rs2)
  int        delay;  // cycles from dispatch until its operands are ready
  bit        mispredict;  // KBranch: resolves as mispredicted
  int        br_delay;  // KBranch: cycles from dispatch to resolution
  u64        pc;  // instruction address (the store-set index)

  function void set_va(u64 va, int imm);
    this.va   = va;
    this.imm  = imm;
    this.base = va - u64'(signed'(imm));
  endfunction

  function string describe();
    case (kind)
      KLoad:   return $sformatf("load va %h size %0d sgn %0d fp %0d", va, 1 << size, sgn, fp);
      KStore:  return $sformatf("store va %h size %0d data %h", va, 1 << size, data);
      KFence:  return "fence";
      KAmo:    return $sformatf("amo %s va %h size %0d rs2 %h", amo.name(), va, 1 << size, data);
      KLr:     return $sformatf("lr va %h size %0d", va, 1 << size);
      KSc:     return $sformatf("sc va %h size %0d data %h", va, 1 << size, data);
      KBranch: return $sformatf("branch mispredict %0d", mispredict);
      KFenceI: return "fence.i";
      default: return "alu";
    endcase
  endfunction
endclass
