// elm_cov_trace: functional coverage of the retire trace: trap causes (exceptions and
// interrupts), instruction classes and their privilege level, FP operations by format and
// rounding mode (static modes, dynamic), and hazard pairs: a register read-after-write between
// two retired 32-bit instructions (producer class, consumer class, distance in retired
// instructions, integer or FP file) and a memory dependence between two accesses of the last
// 16 (store then load, load then store, store then store; the same bytes or a partial
// overlap; distance). Queue occupancy and MSHR states are in elm_cov_core. sample() is called
// by the testbench for every valid trace slot; the results are read from the coverage data
// file with verilator_coverage. Every coverpoint names its bins: Verilator's automatic bins
// split the 32-bit range of an enum into 64 ranges, which would put every value into the first.
module elm_cov_trace;
  typedef enum int {
    ClsAlu,
    ClsMul,
    ClsDiv,
    ClsBranch,
    ClsJump,
    ClsLoad,
    ClsStore,
    ClsAmo,
    ClsLrSc,
    ClsCsr,
    ClsSystem,
    ClsFence,
    ClsFp,
    ClsCompressed,
    ClsOther
  } insn_class_e;

  typedef enum int {
    FpAdd,
    FpSub,
    FpMul,
    FpDiv,
    FpSqrt,
    FpSgnj,
    FpMinMax,
    FpCvtFF,
    FpCmp,
    FpCvtFI,
    FpCvtIF,
    FpMvClass,
    FpMvIF,
    FpMadd,
    FpMsub,
    FpNmsub,
    FpNmadd,
    FpOther
  } fp_op_e;

  int unsigned exc_cause;
  int unsigned irq_cause;
  insn_class_e cls;
  int unsigned priv;
  fp_op_e      fp_op;
  int unsigned fp_fmt;
  int unsigned fp_rm;

  covergroup cg_trap;
    cp_exc: coverpoint exc_cause {
      bins insn_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_s = {9};
      bins ecall_m = {11};
      bins insn_page = {12};
      bins load_page = {13};
      bins store_page = {15};
      bins hw_error = {19};
    }
  endgroup

  // Register hazards: the most recent producer of each register, by retirement index.
  localparam int unsigned MaxDist = 8;
  localparam int unsigned MemWindow = 16;
  longint unsigned n_retired = 0;
  longint unsigned wr_idx[2][32];  // [file][register]: retire index of the last write + 1
  insn_class_e wr_cls[2][32];
  insn_class_e haz_prod;
  insn_class_e haz_cons;
  int unsigned haz_dist;
  int unsigned haz_file;
  // Memory hazards.
  typedef struct {
    longint unsigned idx;
    bit [63:0] addr;
    int unsigned bytes;
    bit store;
  } mem_op_t;
  mem_op_t mem_ops[$];
  int unsigned mem_pair;  // 0 store-load, 1 load-store, 2 store-store
  int unsigned mem_overlap;  // 0 same bytes, 1 partial
  int unsigned mem_dist;

  covergroup cg_reg_hazard;
    cp_prod: coverpoint haz_prod {
      bins alu = {ClsAlu};
      bins mul = {ClsMul};
      bins div = {ClsDiv};
      bins branch = {ClsBranch};
      bins jump = {ClsJump};
      bins load = {ClsLoad};
      bins store = {ClsStore};
      bins amo = {ClsAmo};
      bins lrsc = {ClsLrSc};
      bins csr = {ClsCsr};
      bins system = {ClsSystem};
      bins fence = {ClsFence};
      bins fp = {ClsFp};
    }
    cp_cons: coverpoint haz_cons {
      bins alu = {ClsAlu};
      bins mul = {ClsMul};
      bins div = {ClsDiv};
      bins branch = {ClsBranch};
      bins jump = {ClsJump};
      bins load = {ClsLoad};
      bins store = {ClsStore};
      bins amo = {ClsAmo};
      bins lrsc = {ClsLrSc};
      bins csr = {ClsCsr};
      bins system = {ClsSystem};
      bins fence = {ClsFence};
      bins fp = {ClsFp};
    }
    cp_dist: coverpoint haz_dist {
      bins d1 = {1}; bins d2 = {2}; bins d3 = {3}; bins d4_8 = {[4 : 8]};
    }
    cp_file: coverpoint haz_file {bins x = {0}; bins f = {1};}
    x_prod_dist: cross cp_prod, cp_dist;
    x_prod_cons: cross cp_prod, cp_cons;
  endgroup

  covergroup cg_mem_hazard;
    cp_pair: coverpoint mem_pair {bins st_ld = {0}; bins ld_st = {1}; bins st_st = {2};}
    cp_overlap: coverpoint mem_overlap {bins same = {0}; bins partial = {1};}
    cp_dist: coverpoint mem_dist {bins d1 = {1}; bins d2_4 = {[2 : 4]}; bins d5_16 = {[5 : 16]};}
    x_pair_overlap: cross cp_pair, cp_overlap;
    x_pair_dist: cross cp_pair, cp_dist;
  endgroup

  covergroup cg_irq;
    cp_irq: coverpoint irq_cause {
      bins s_soft = {1};
      bins m_soft = {3};
      bins s_timer = {5};
      bins m_timer = {7};
      bins s_ext = {9};
      bins m_ext = {11};
      bins bus_error = {16};
    }
  endgroup

  covergroup cg_insn;
    cp_cls: coverpoint cls {
      bins alu = {ClsAlu};
      bins mul = {ClsMul};
      bins div = {ClsDiv};
      bins branch = {ClsBranch};
      bins jump = {ClsJump};
      bins load = {ClsLoad};
      bins store = {ClsStore};
      bins amo = {ClsAmo};
      bins lrsc = {ClsLrSc};
      bins csr = {ClsCsr};
      bins system = {ClsSystem};
      bins fence = {ClsFence};
      bins fp = {ClsFp};
      bins compressed = {ClsCompressed};
    }
    cp_priv: coverpoint priv {bins u = {0}; bins s = {1}; bins m = {3};}
    x_cls_priv: cross cp_cls, cp_priv;
  endgroup

  // FP operations of the OP-FP and FMA opcodes: operation, format (S, D) and the rm field of
  // the forms that round (FpSgnj, FpMinMax, FpCmp, FpMvClass and FpMvIF use it as funct3).
  covergroup cg_fp;
    cp_op: coverpoint fp_op {
      bins add = {FpAdd};
      bins sub = {FpSub};
      bins mul = {FpMul};
      bins div = {FpDiv};
      bins sqrt = {FpSqrt};
      bins sgnj = {FpSgnj};
      bins minmax = {FpMinMax};
      bins cvtff = {FpCvtFF};
      bins cmp = {FpCmp};
      bins cvtfi = {FpCvtFI};
      bins cvtif = {FpCvtIF};
      bins mvclass = {FpMvClass};
      bins mvif = {FpMvIF};
      bins madd = {FpMadd};
      bins msub = {FpMsub};
      bins nmsub = {FpNmsub};
      bins nmadd = {FpNmadd};
    }
    cp_fmt: coverpoint fp_fmt {bins s = {0}; bins d = {1};}
    cp_rm: coverpoint fp_rm {
      bins rne = {0};
      bins rtz = {1};
      bins rdn = {2};
      bins rup = {3};
      bins rmm = {4};
      bins dyn = {7};
    }
    x_op_fmt: cross cp_op, cp_fmt;
    x_op_rm: cross cp_op, cp_rm;
  endgroup

  cg_trap c_trap = new();
  cg_irq c_irq = new();
  cg_insn c_insn = new();
  cg_fp c_fp = new();
  cg_reg_hazard c_reg_hazard = new();
  cg_mem_hazard c_mem_hazard = new();

  initial begin
    foreach (wr_idx[f, r]) wr_idx[f][r] = 0;
  end

  // Source registers of a 32-bit instruction: rs1, rs2, rs3 with their file (0 integer, 1 FP);
  // valid bit per operand.
  function automatic void sources(logic [31:0] i, output bit [2:0] v, output bit [2:0] fp);
    logic [6:0] op = i[6:0];
    v  = '0;
    fp = '0;
    unique case (op)
      7'h03, 7'h07, 7'h13, 7'h1b, 7'h67: v[0] = 1'b1;
      7'h23, 7'h2f, 7'h33, 7'h3b, 7'h63: v[1:0] = 2'b11;
      7'h27: begin
        v[1:0] = 2'b11;
        fp[1]  = 1'b1;
      end
      7'h73: v[0] = (i[13:12] != 2'b00) && !i[14];
      7'h43, 7'h47, 7'h4b, 7'h4f: begin
        v  = 3'b111;
        fp = 3'b111;
      end
      7'h53: begin
        v[0]  = 1'b1;
        fp[0] = !(i[31:27] inside {5'b11010, 5'b11110});  // FCVT from integer, FMV from integer
        v[1]  = !(i[31:27] inside {5'b01011, 5'b01000, 5'b11000, 5'b11010, 5'b11100, 5'b11110});
        fp[1] = 1'b1;
      end
      default: v = '0;
    endcase
  endfunction

  function automatic void sample_hazards(logic [31:0] insn, logic [1:0] rd_kind, logic [4:0] rd,
                                         logic [1:0] mem_kind, logic [63:0] mem_addr,
                                         int unsigned mem_bytes, insn_class_e c);
    bit [2:0] v;
    bit [2:0] fp;
    bit [4:0] rs [3];
    n_retired++;
    if (insn[1:0] == 2'b11) begin
      sources(insn, v, fp);
      rs[0] = insn[19:15];
      rs[1] = insn[24:20];
      rs[2] = insn[31:27];
      for (int k = 0; k < 3; k++) begin
        int unsigned f = int'(fp[k]);
        if (v[k] && !(f == 0 && rs[k] == 0) && wr_idx[f][rs[k]] != 0 &&
            n_retired - wr_idx[f][rs[k]] + 1 <= 64'(MaxDist)) begin
          haz_prod = wr_cls[f][rs[k]];
          haz_cons = c;
          haz_dist = int'(n_retired - wr_idx[f][rs[k]]) + 1;
          haz_file = f;
          c_reg_hazard.sample();
        end
      end
    end
    if (rd_kind != 0) begin
      wr_idx[rd_kind-1][rd] = n_retired + 1;
      wr_cls[rd_kind-1][rd] = c;
    end
    if (mem_kind != 0) begin
      mem_op_t m;
      bit st = mem_kind[1];
      bit done = 1'b0;
      for (int j = mem_ops.size() - 1; j >= 0 && !done; j--) begin
        mem_op_t o = mem_ops[j];
        if (mem_addr < o.addr + 64'(o.bytes) && o.addr < mem_addr + 64'(mem_bytes)) begin
          if (o.store || st) begin
            mem_pair    = (o.store && !st) ? 0 : (!o.store ? 1 : 2);
            mem_overlap = (o.addr == mem_addr && o.bytes == mem_bytes) ? 0 : 1;
            mem_dist    = int'(n_retired - o.idx);
            c_mem_hazard.sample();
          end
          done = 1'b1;
        end
      end
      m.idx   = n_retired;
      m.addr  = mem_addr;
      m.bytes = mem_bytes;
      m.store = st;
      mem_ops.push_back(m);
      if (mem_ops.size() > MemWindow) void'(mem_ops.pop_front());
    end
  endfunction

  function automatic fp_op_e fp_classify(logic [31:0] i);
    unique case (i[6:0])
      7'h43:   return FpMadd;
      7'h47:   return FpMsub;
      7'h4b:   return FpNmsub;
      7'h4f:   return FpNmadd;
      7'h53: begin
        unique case (i[31:27])
          5'b00000: return FpAdd;
          5'b00001: return FpSub;
          5'b00010: return FpMul;
          5'b00011: return FpDiv;
          5'b01011: return FpSqrt;
          5'b00100: return FpSgnj;
          5'b00101: return FpMinMax;
          5'b01000: return FpCvtFF;
          5'b10100: return FpCmp;
          5'b11000: return FpCvtFI;
          5'b11010: return FpCvtIF;
          5'b11100: return FpMvClass;
          5'b11110: return FpMvIF;
          default:  return FpOther;
        endcase
      end
      default: return FpOther;
    endcase
  endfunction

  function automatic insn_class_e classify(logic [31:0] i);
    if (i[1:0] != 2'b11) return ClsCompressed;
    unique case (i[6:0])
      7'h13, 7'h1b, 7'h37, 7'h17: return ClsAlu;
      7'h33, 7'h3b: return (i[25] == 1'b0) ? ClsAlu : (i[14] ? ClsDiv : ClsMul);
      7'h63: return ClsBranch;
      7'h6f, 7'h67: return ClsJump;
      7'h03, 7'h07: return ClsLoad;
      7'h23, 7'h27: return ClsStore;
      7'h2f: return (i[31:28] == 4'b0001) ? ClsLrSc : ClsAmo;
      7'h73: return (i[14:12] != 3'b000) ? ClsCsr : ClsSystem;
      7'h0f: return ClsFence;
      7'h43, 7'h47, 7'h4b, 7'h4f, 7'h53: return ClsFp;
      default: return ClsOther;
    endcase
  endfunction

  function automatic void sample (logic trap, logic interrupt, logic [63:0] cause,
                                  logic [31:0] insn, logic [1:0] p, logic [1:0] rd_kind,
                                  logic [4:0] rd, logic [1:0] mem_kind, logic [63:0] mem_addr,
                                  int unsigned mem_bytes);
    if (trap && interrupt) begin
      irq_cause = int'(cause);
      c_irq.sample();
    end else if (trap) begin
      exc_cause = int'(cause);
      c_trap.sample();
    end else begin
      cls  = classify(insn);
      priv = p;
      c_insn.sample();
      sample_hazards(insn, rd_kind, rd, mem_kind, mem_addr, mem_bytes, cls);
      if (cls == ClsFp) begin
        fp_op  = fp_classify(insn);
        fp_fmt = int'(insn[26:25]);
        fp_rm  = int'(insn[14:12]);
        c_fp.sample();
      end
    end
  endfunction
endmodule : elm_cov_trace
