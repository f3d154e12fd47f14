// elm_pkg: ISA encodings, named widths and the structs that cross unit boundaries.
//
// Index fields are sized for the largest legal configuration (elm_cfg_pkg Max* constants); a
// smaller configuration uses the low bits. The protocols that move these structs are specified in
// doc/architecture.rst ("Unit boundaries").
package elm_pkg;

  import elm_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Architectural widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XLen = 64;  // integer register and address width
  localparam int unsigned FLen = 64;  // floating-point register width (D extension)
  localparam int unsigned ILen = 32;  // longest instruction
  localparam int unsigned PAddrWidth = 56;  // Sv39 physical address
  localparam int unsigned VAddrWidth = 39;  // Sv39 virtual address
  localparam int unsigned PageOffsetWidth = 12;  // 4 KiB pages
  localparam int unsigned NumArchRegs = 32;  // x0..x31, f0..f31

  typedef logic [XLen-1:0] xlen_t;
  typedef logic [FLen-1:0] flen_t;
  typedef logic [ILen-1:0] insn_t;
  typedef logic [4:0] areg_t;  // architectural register number

  // ---------------------------------------------------------------------------------------------
  // Shared index types (largest configuration)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PregWidth = idx_width(
      MaxIntPregs > MaxFpPregs ? MaxIntPregs : MaxFpPregs
  );
  localparam int unsigned RobIdxWidth = idx_width(MaxRobEntries);
  localparam int unsigned LqIdxWidth = idx_width(MaxLqEntries);
  localparam int unsigned SqIdxWidth = idx_width(MaxSqEntries);
  localparam int unsigned BrTagWidth = idx_width(MaxCheckpoints);

  typedef logic [PregWidth-1:0] preg_t;  // physical register number
  typedef logic [RobIdxWidth-1:0] rob_idx_t;  // reorder buffer entry
  typedef logic [LqIdxWidth-1:0] lq_idx_t;  // load queue entry
  typedef logic [SqIdxWidth-1:0] sq_idx_t;  // store queue entry
  typedef logic [BrTagWidth-1:0] br_tag_t;  // checkpoint number of a branch
  typedef logic [MaxCheckpoints-1:0] br_mask_t;  // one bit per unresolved older branch

  // ---------------------------------------------------------------------------------------------
  // Privilege levels and trap causes (RISC-V privileged specification)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PrivU = 2'b00,
    PrivS = 2'b01,
    PrivM = 2'b11
  } priv_e;

  typedef enum logic [4:0] {
    ExcInsnMisaligned   = 5'd0,
    ExcInsnAccessFault  = 5'd1,
    ExcIllegalInsn      = 5'd2,
    ExcBreakpoint       = 5'd3,
    ExcLoadMisaligned   = 5'd4,
    ExcLoadAccessFault  = 5'd5,
    ExcStoreMisaligned  = 5'd6,
    ExcStoreAccessFault = 5'd7,
    ExcEcallU           = 5'd8,
    ExcEcallS           = 5'd9,
    ExcEcallM           = 5'd11,
    ExcInsnPageFault    = 5'd12,
    ExcLoadPageFault    = 5'd13,
    ExcStorePageFault   = 5'd15,
    ExcHardwareError    = 5'd19
  } exc_cause_e;

  typedef enum logic [4:0] {
    IrqSSoft  = 5'd1,
    IrqMSoft  = 5'd3,
    IrqSTimer = 5'd5,
    IrqMTimer = 5'd7,
    IrqSExt   = 5'd9,
    IrqMExt   = 5'd11,
    IrqBusErr = 5'd16   // platform-use interrupt: bus error on a write-back (imprecise)
  } irq_cause_e;

  // ---------------------------------------------------------------------------------------------
  // Base opcodes (insn[6:2]; insn[1:0] == 2'b11 for 32-bit instructions)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    OpLoad    = 5'b00000,
    OpLoadFp  = 5'b00001,
    OpMiscMem = 5'b00011,
    OpImm     = 5'b00100,
    OpAuipc   = 5'b00101,
    OpImm32   = 5'b00110,
    OpStore   = 5'b01000,
    OpStoreFp = 5'b01001,
    OpAmo     = 5'b01011,
    OpReg     = 5'b01100,
    OpLui     = 5'b01101,
    OpReg32   = 5'b01110,
    OpMadd    = 5'b10000,
    OpMsub    = 5'b10001,
    OpNmsub   = 5'b10010,
    OpNmadd   = 5'b10011,
    OpFp      = 5'b10100,
    OpBranch  = 5'b11000,
    OpJalr    = 5'b11001,
    OpJal     = 5'b11011,
    OpSystem  = 5'b11100
  } opcode_e;

  // ---------------------------------------------------------------------------------------------
  // Micro-op classification
  // ---------------------------------------------------------------------------------------------
  // Issue queue a micro-op is dispatched to.
  typedef enum logic [1:0] {
    IqNone = 2'd0,  // completes at dispatch (ECALL, EBREAK, xRET, WFI, FENCE.I, SFENCE.VMA)
    IqInt  = 2'd1,  // integer queue: ALU, branch, multiply, divide, CSR
    IqMem  = 2'd2,  // memory queue: loads, stores, AMOs, LR/SC
    IqFp   = 2'd3   // floating-point queue
  } iq_e;

  // Functional unit class.
  typedef enum logic [3:0] {
    FuAlu    = 4'd0,
    FuBranch = 4'd1,  // conditional branch, JAL, JALR (ALU 0 only)
    FuMul    = 4'd2,
    FuDiv    = 4'd3,
    FuCsr    = 4'd4,  // CSR access, issued only at the ROB head (ALU 0)
    FuLoad   = 4'd5,
    FuStore  = 4'd6,
    FuAmo    = 4'd7,  // AMO, LR, SC: executed at the ROB head
    FuFpu    = 4'd8,
    FuNone   = 4'd9,  // no execution: completes at dispatch or is handled by commit
    FuFence  = 4'd10  // FENCE: memory queue, completes when older memory accesses are done
  } fu_e;

  typedef enum logic [3:0] {
    AluAdd  = 4'd0,
    AluSub  = 4'd1,
    AluSll  = 4'd2,
    AluSlt  = 4'd3,
    AluSltu = 4'd4,
    AluXor  = 4'd5,
    AluSrl  = 4'd6,
    AluSra  = 4'd7,
    AluOr   = 4'd8,
    AluAnd  = 4'd9,
    AluLui  = 4'd10  // result = immediate
  } alu_op_e;

  typedef enum logic [2:0] {
    BrEq   = 3'd0,
    BrNe   = 3'd1,
    BrLt   = 3'd2,
    BrGe   = 3'd3,
    BrLtu  = 3'd4,
    BrGeu  = 3'd5,
    BrJal  = 3'd6,
    BrJalr = 3'd7
  } br_op_e;

  // Branch kind as the predictor sees it.
  typedef enum logic [2:0] {
    CfNone     = 3'd0,
    CfCond     = 3'd1,
    CfJump     = 3'd2,  // JAL without link
    CfCall     = 3'd3,  // JAL/JALR writing x1 or x5
    CfReturn   = 3'd4,  // JALR x0, 0(x1 or x5)
    CfIndirect = 3'd5,  // other JALR
    CfCallRet  = 3'd6   // JALR rd = x1/x5, rs1 = the other link register: pop, then push
  } cf_kind_e;

  typedef enum logic [1:0] {
    MulLow    = 2'd0,  // MUL, MULW
    MulHigh   = 2'd1,  // MULH
    MulHighSu = 2'd2,  // MULHSU
    MulHighU  = 2'd3   // MULHU
  } mul_op_e;

  typedef enum logic [1:0] {
    DivDiv  = 2'd0,
    DivDivu = 2'd1,
    DivRem  = 2'd2,
    DivRemu = 2'd3
  } div_op_e;

  typedef enum logic [1:0] {
    CsrRw = 2'd1,
    CsrRs = 2'd2,
    CsrRc = 2'd3
  } csr_op_e;

  // Access size: log2 of bytes.
  typedef enum logic [1:0] {
    SizeByte   = 2'd0,
    SizeHalf   = 2'd1,
    SizeWord   = 2'd2,
    SizeDouble = 2'd3
  } mem_size_e;

  typedef enum logic [3:0] {
    AmoAdd  = 4'd0,
    AmoSwap = 4'd1,
    AmoXor  = 4'd2,
    AmoOr   = 4'd3,
    AmoAnd  = 4'd4,
    AmoMin  = 4'd5,
    AmoMax  = 4'd6,
    AmoMinu = 4'd7,
    AmoMaxu = 4'd8,
    AmoLr   = 4'd9,
    AmoSc   = 4'd10
  } amo_op_e;

  // Operations at the ROB head that commit carries out itself.
  typedef enum logic [2:0] {
    SysNone   = 3'd0,
    SysEcall  = 3'd1,
    SysEbreak = 3'd2,
    SysMret   = 3'd3,
    SysSret   = 3'd4,
    SysWfi    = 3'd5,
    SysFenceI = 3'd6,
    SysSfence = 3'd7   // SFENCE.VMA
  } sys_op_e;

  // Floating-point operations (rtl/fpu).
  typedef enum logic [4:0] {
    FpMadd  = 5'd0,
    FpMsub  = 5'd1,
    FpNmsub = 5'd2,
    FpNmadd = 5'd3,
    FpAdd   = 5'd4,
    FpSub   = 5'd5,
    FpMul   = 5'd6,
    FpDiv   = 5'd7,
    FpSqrt  = 5'd8,
    FpSgnj  = 5'd9,
    FpSgnjn = 5'd10,
    FpSgnjx = 5'd11,
    FpMin   = 5'd12,
    FpMax   = 5'd13,
    FpEq    = 5'd14,
    FpLt    = 5'd15,
    FpLe    = 5'd16,
    FpClass = 5'd17,
    FpCvtFF = 5'd18,  // FCVT.S.D / FCVT.D.S (fmt is the destination format)
    FpCvtFI = 5'd19,  // FCVT.{W,WU,L,LU}.{S,D}: FP to integer
    FpCvtIF = 5'd20,  // FCVT.{S,D}.{W,WU,L,LU}: integer to FP
    FpMvFX  = 5'd21,  // FMV.X.{W,D}: FP bits to integer register
    FpMvXF  = 5'd22   // FMV.{W,D}.X: integer bits to FP register
  } fp_op_e;

  typedef enum logic {
    FmtSingle = 1'b0,
    FmtDouble = 1'b1
  } fp_fmt_e;

  // Integer operand format of FCVT: {is_64bit, is_unsigned}.
  typedef enum logic [1:0] {
    IntFmtW  = 2'b00,
    IntFmtWu = 2'b01,
    IntFmtL  = 2'b10,
    IntFmtLu = 2'b11
  } fp_int_fmt_e;

  // Rounding modes (frm encoding); RmDyn is replaced by frm before the FPU.
  typedef enum logic [2:0] {
    RmRne = 3'b000,
    RmRtz = 3'b001,
    RmRdn = 3'b010,
    RmRup = 3'b011,
    RmRmm = 3'b100,
    RmDyn = 3'b111
  } rm_e;

  typedef logic [4:0] fflags_t;  // {NV, DZ, OF, UF, NX}

  // Register file a source or destination lives in.
  typedef enum logic [1:0] {
    RegNone = 2'd0,
    RegInt  = 2'd1,
    RegFp   = 2'd2
  } reg_type_e;

  // First ALU operand.
  typedef enum logic [1:0] {
    Op1Rs1  = 2'd0,
    Op1Pc   = 2'd1,
    Op1Zero = 2'd2
  } op1_sel_e;

  // Second ALU operand.
  typedef enum logic [1:0] {
    Op2Rs2  = 2'd0,
    Op2Imm  = 2'd1,
    Op2Four = 2'd2   // link value of JAL/JALR: PC + 4 (PC + 2 for compressed)
  } op2_sel_e;

  // ---------------------------------------------------------------------------------------------
  // Branch prediction state carried with a fetched instruction, to repair the predictor
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxGhistWidth = 12;  // log2 of the largest gshare
  localparam int unsigned MaxRasIdxWidth = 5;  // log2 of the largest return stack's entry array

  // The return stack is a linked stack (doc/units/frontend.rst, "Return stack"): its state is
  // two entry numbers and a flag, and a restore of them is exact.
  typedef struct packed {
    logic [MaxGhistWidth-1:0]  ghist;          // history the gshare row was read with (training)
    logic [MaxGhistWidth-1:0]  spec_ghist;     // speculative history just before this instruction
    logic [MaxRasIdxWidth-1:0] ras_tos;        // return stack top entry before this instruction
    logic                      ras_tos_valid;  // the stack was not empty
    logic [MaxRasIdxWidth-1:0] ras_alloc;      // entry the next push writes
  } bp_meta_t;

  // ---------------------------------------------------------------------------------------------
  // Front end to decode: one slot of a fetch packet
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;        // slot holds an instruction (valid slots are contiguous from 0)
    xlen_t      pc;           // address of the first parcel
    insn_t      insn;         // raw bits; a compressed instruction in [15:0], [31:16] zero
    logic       is_rvc;       // 16-bit instruction
    cf_kind_e   cf_kind;      // branch kind from predecode
    logic       pred_taken;   // predicted taken (always 1 for jumps the BTB knows)
    xlen_t      pred_target;  // predicted target when pred_taken
    bp_meta_t   bp_meta;      // predictor state for repair
    logic       fault;        // fetch fault: the instruction raises fault_cause at commit
    exc_cause_e fault_cause;  // access fault, page fault
    logic       fault_hi;     // the fault belongs to the second parcel (tval = pc + 2)
  } fetch_slot_t;

  // ---------------------------------------------------------------------------------------------
  // Decoded micro-op (decode -> rename -> dispatch); rename fills the physical fields
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    // Identification
    xlen_t       pc;           // instruction address
    insn_t       insn;         // raw instruction (trace, mtval of illegal instructions)
    logic        is_rvc;       // compressed: next PC is pc + 2
    // Routing
    iq_e         iq;           // issue queue
    fu_e         fu;           // functional unit class
    logic        at_head;      // issue only at the ROB head (CSR, AMO, device ordering ops)
    // Operation
    alu_op_e     alu_op;       // ALU operation (FuAlu; FuBranch link computation)
    br_op_e      br_op;        // branch condition or jump kind (FuBranch)
    mul_op_e     mul_op;       // FuMul
    div_op_e     div_op;       // FuDiv
    logic        is_word;      // RV64 W-form: 32-bit operation, result sign-extended
    csr_op_e     csr_op;       // FuCsr
    logic        csr_imm;      // CSR operand is the 5-bit immediate in rs1's field
    mem_size_e   mem_size;     // FuLoad/FuStore/FuAmo
    logic        mem_signed;   // sign-extend the loaded value
    amo_op_e     amo_op;       // FuAmo
    logic        aq;           // acquire (AMO, LR, SC)
    logic        rl;           // release
    fp_op_e      fp_op;        // FuFpu
    fp_fmt_e     fp_fmt;       // FuFpu destination or operation format
    fp_int_fmt_e fp_int_fmt;   // FCVT integer format
    rm_e         rm;           // rounding mode as encoded (RmDyn resolved at issue from frm)
    sys_op_e     sys_op;       // operation commit performs (ECALL, MRET, FENCE.I, ...)
    logic        is_fence;     // FENCE: the LSU drains older memory operations
    cf_kind_e    cf_kind;      // branch kind (predictor training)
    // Operands
    op1_sel_e    op1_sel;      // first ALU operand
    op2_sel_e    op2_sel;      // second ALU operand
    logic [31:0] imm;          // immediate, sign-extended to 64 bits when used
    reg_type_e   rs1_type;     // first source register file
    areg_t       rs1;
    reg_type_e   rs2_type;     // second source (store data, branch operand)
    areg_t       rs2;
    reg_type_e   rs3_type;     // third source (FMA only)
    areg_t       rs3;
    reg_type_e   rd_type;      // destination register file (RegNone for x0)
    areg_t       rd;
    // Prediction
    logic        pred_taken;   // front end predicted taken
    xlen_t       pred_target;  // predicted target
    bp_meta_t    bp_meta;      // predictor repair state
    // Exception found before execution (fetch fault, illegal instruction, ECALL, EBREAK)
    logic        exc_valid;
    exc_cause_e  exc_cause;
    logic        exc_hi;       // fetch fault on the second parcel
    // Filled by rename
    preg_t       prs1;         // physical sources
    preg_t       prs2;
    preg_t       prs3;
    preg_t       pdst;         // physical destination
    preg_t       stale_pdst;   // previous mapping of rd, freed when this micro-op retires
    rob_idx_t    rob_idx;      // reorder buffer entry
    lq_idx_t     lq_idx;       // load queue entry (loads, LR), or LQ tail for others
    sq_idx_t     sq_idx;       // store queue entry (stores, SC, AMOs), or SQ tail for others
    br_mask_t    br_mask;      // unresolved older branches this micro-op depends on
    br_tag_t     br_tag;       // own checkpoint (FuBranch)
  } uop_t;

  // ---------------------------------------------------------------------------------------------
  // Wakeup, writeback and completion
  // ---------------------------------------------------------------------------------------------
  // Tag broadcast on the wakeup bus. A broadcast in cycle c makes dependents selectable in c + 1.
  typedef struct packed {
    logic  valid;  // a result for pdst will be on the bypass network in time for its consumers
    logic  fp;     // floating-point register file
    preg_t pdst;   // physical register
  } wakeup_t;

  // Physical register file write.
  typedef struct packed {
    logic  valid;
    logic  fp;     // floating-point register file
    preg_t pdst;
    xlen_t data;
  } prf_write_t;

  // Completion of a micro-op, to the reorder buffer.
  typedef struct packed {
    logic       valid;      // the micro-op in rob_idx finished executing
    rob_idx_t   rob_idx;
    logic       exc_valid;  // the micro-op raises an exception when it reaches the head
    exc_cause_e exc_cause;
    xlen_t      tval;       // exception value (fault address)
    logic       refetch;    // flush and refetch from this instruction when it reaches the head
    logic       dev_ld;     // device load: complete only at the head (tells commit it waited)
    fflags_t    fflags;     // FP exception flags, accumulated into fflags at retirement
    xlen_t      wdata;      // destination value, for the retire trace
    xlen_t      mem_addr;   // load/store address, for the retire trace
    xlen_t      mem_wdata;  // store data, for the retire trace
  } complete_t;

  // Branch resolution broadcast (one branch per cycle, from ALU 0). Every unit that holds
  // micro-ops clears bit br_tag of their br_mask when valid && !mispredict, and kills the
  // micro-ops whose br_mask has bit br_tag set when valid && mispredict.
  typedef struct packed {
    logic     valid;       // a branch resolved this cycle
    logic     mispredict;  // wrong direction or target: younger micro-ops are killed
    br_tag_t  br_tag;      // checkpoint of the branch
    rob_idx_t rob_idx;     // the branch: the ROB tail moves to rob_idx + 1
    lq_idx_t  lq_idx;      // LQ tail to restore
    sq_idx_t  sq_idx;      // SQ tail to restore
  } br_update_t;

  // Redirect of the front end.
  typedef struct packed {
    logic     valid;
    xlen_t    target;       // next fetch address
    logic     from_branch;  // mispredict: restore the predictor from bp_meta
    bp_meta_t bp_meta;      // predictor state at the branch
    logic     taken;        // resolved direction of the branch (appended to the history)
    cf_kind_e cf_kind;      // branch kind (return stack repair: push or pop again)
    xlen_t    link;         // return address the branch pushes (calls)
  } redirect_t;

  // Predictor training from branch resolution (held by the front end until br_mask is clear).
  typedef struct packed {
    logic                     valid;
    xlen_t                    pc;          // branch address
    cf_kind_e                 cf_kind;
    logic                     taken;
    xlen_t                    target;      // resolved target
    logic [MaxGhistWidth-1:0] ghist;       // history used for the prediction
    logic                     mispredict;
    logic                     rvc;         // 16-bit instruction (BTB entry size)
    br_mask_t                 br_mask;     // older branches unresolved at the end of the cycle
  } bp_update_t;

  // Commit to rename: a retiring micro-op's mapping becomes architectural.
  typedef struct packed {
    logic      valid;
    reg_type_e rd_type;
    areg_t     rd;
    preg_t     pdst;
    preg_t     stale_pdst;  // returned to the free list
  } retire_map_t;

  // CSR access from ALU 0 (at the ROB head) to the CSR file; answered in the same cycle.
  typedef struct packed {
    logic        valid;
    csr_op_e     op;
    logic [11:0] addr;
    xlen_t       wdata;  // rs1 value or zero-extended immediate
    logic        read;   // rd != x0 (CSRRW with rd = x0 does not read)
    logic        write;  // rs1/imm != 0 or CSRRW (CSRRS/CSRRC with x0 do not write)
  } csr_req_t;

  typedef struct packed {
    xlen_t rdata;    // old value
    logic  illegal;  // no such CSR, no privilege, or write to a read-only CSR
  } csr_rsp_t;

  // SFENCE.VMA operands from ALU 0 (at the ROB head) to commit, in the cycle it executes.
  typedef struct packed {
    logic        valid;
    xlen_t       vaddr;  // rs1 value: virtual address
    logic [15:0] asid;   // rs2 value, bits 15:0: ASID
  } sfence_ops_t;

  // ---------------------------------------------------------------------------------------------
  // Front end to L1 instruction cache
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FetchBlockBytes = 16;  // bytes of one half of a fetch window
  localparam int unsigned FetchParcels = FetchBlockBytes / 2;  // 16-bit parcels per half
  localparam int unsigned MaxFetchHalves = 2;  // halves of the widest fetch window
  localparam int unsigned MaxWinParcels = MaxFetchHalves * FetchParcels;  // parcels per window

  // Fetch request, cycle F0. The cache answers two cycles later (F2) unless killed.
  typedef struct packed {
    logic  valid;
    xlen_t vaddr;  // fetch address (the first parcel needed); the cache returns the window that
                   // holds it
  } icache_req_t;

  // Fetch response, cycle F2.
  typedef struct packed {
    logic valid;  // answer to the request of two cycles earlier
    logic hit;  // data valid; on a miss the front end retries
    xlen_t vaddr;  // address of the request
    logic [MaxFetchHalves-1:0][8*FetchBlockBytes-1:0] data;  // half 0: the 16-byte block
    logic [MaxWinParcels-1:0] pd_is32;  // predecode per parcel: bits [1:0] == 2'b11
    cf_kind_e [MaxWinParcels-1:0] pd_cf;  // predecode per parcel: branch kind if it starts one
    logic hi_valid;  // half 1 (the next block of the same line) holds data
    logic fault;  // access or page fault for this window
    exc_cause_e fault_cause;
  } icache_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Issue to execution units (registered at the end of register read)
  // ---------------------------------------------------------------------------------------------
  // Operands are final: the register-read stage bypasses every value written in the same cycle.
  typedef struct packed {
    logic       valid;
    uop_t       uop;
    xlen_t      rs1_data;  // integer or FP value per uop.rs1_type
    xlen_t      rs2_data;
    xlen_t      rs3_data;  // FMA third operand (FP issue only)
    rm_e        rm;        // resolved rounding mode (FP issue only; RmDyn replaced by frm)
    logic [2:0] fp_byp;    // FP issue only: operand k (rs1, rs2, rs3) is the FPU's port-0 result
                           // of this cycle (FMA to dependent), not rs*_data
  } issue_t;

  // Result of the floating-point unit. Written to the FP file (fp = 1) or the integer file
  // (compares, classify, FMV.X, FCVT to integer).
  typedef struct packed {
    logic     valid;
    logic     fp;        // destination register file is floating point
    logic     rd_valid;  // a destination register is written
    preg_t    pdst;
    xlen_t    data;      // NaN-boxed for single-precision results
    fflags_t  fflags;
    logic     illegal;   // reserved dynamic rounding mode: illegal-instruction exception
    rob_idx_t rob_idx;
  } fpu_result_t;

  // Ready of the FPU pipes for the FP issue port.
  typedef struct packed {
    logic fma;      // fused multiply-add pipe (FMADD..FNMADD, FADD, FSUB, FMUL)
    logic misc;     // add/convert/compare pipe
    logic divsqrt;  // divide and square root
  } fpu_ready_t;

  // Load result of an address pipe, cycle DC2: written to the register files like any result.
  typedef struct packed {
    logic  valid;
    logic  fp;     // FLW/FLD: FP register file (single-precision values NaN-boxed)
    preg_t pdst;
    xlen_t data;
  } load_result_t;

  // ---------------------------------------------------------------------------------------------
  // Commit to the load-store unit
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0] ld_count;         // loads (incl. LR) retiring this cycle, oldest LQ entries first
    logic       st_valid;         // the oldest uncommitted store (or SC/AMO) retires this cycle
    logic       head_valid;       // head permission (registered): at-head operations may execute
    rob_idx_t   head_idx;         // ROB head (registered)
    logic       head_valid_next;  // head_valid of the next cycle (registered at-head flags)
    rob_idx_t   head_idx_next;    // head_idx of the next cycle
  } commit_lsu_t;

  // ---------------------------------------------------------------------------------------------
  // Array error event (parity or SECDED check of a protected array), to the safety unit
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;          // an error was detected this cycle
    logic                  uncorrectable;  // double-bit (SECDED) or parity error in dirty state
    logic [PAddrWidth-1:0] addr;           // physical address or array index of the failing word
    logic [7:0]            syndrome;       // SECDED syndrome or parity bit vector
  } array_err_t;

  // ---------------------------------------------------------------------------------------------
  // Retire trace (one per retire slot); a trap is reported in a slot of its own with trap set
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;      // an instruction retired, or a trap was taken (trap = 1)
    xlen_t      pc;
    insn_t      insn;       // raw bits (compressed in [15:0])
    priv_e      priv;       // privilege level the instruction executed in
    logic       rd_valid;   // a register was written
    logic       rd_fp;      // ... in the floating-point file
    areg_t      rd;
    xlen_t      rd_wdata;
    logic       mem_valid;  // a memory access was made
    logic       mem_we;     // ... a store (or the store half of an AMO)
    xlen_t      mem_addr;   // virtual address
    xlen_t      mem_wdata;  // store data
    mem_size_e  mem_size;
    logic       trap;       // the instruction at pc trapped (or an interrupt was taken before it)
    logic       intr;       // the trap is an interrupt
    logic [5:0] cause;      // exception or interrupt code
    xlen_t      tval;
  } trace_t;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  // Sign-extend the 32-bit immediate of a micro-op.
  function automatic xlen_t sext_imm(logic [31:0] imm);
    return {{32{imm[31]}}, imm};
  endfunction

  // Load queue users: loads and LR. Store queue users: stores, SC and the other AMOs. Rename,
  // the ROB and the LSU all allocate and retire entries by these two rules.
  function automatic logic uses_lq(fu_e fu, amo_op_e amo_op);
    return (fu == FuLoad) || (fu == FuAmo && amo_op == AmoLr);
  endfunction

  function automatic logic uses_sq(fu_e fu, amo_op_e amo_op);
    return (fu == FuStore) || (fu == FuAmo && amo_op != AmoLr);
  endfunction

  // A micro-op is killed by a mispredict broadcast.
  function automatic logic br_killed(br_mask_t mask, br_update_t upd);
    return upd.valid && upd.mispredict && mask[upd.br_tag];
  endfunction

  // A micro-op's mask after a resolution broadcast.
  function automatic br_mask_t br_mask_update(br_mask_t mask, br_update_t upd);
    br_mask_t m = mask;
    if (upd.valid && !upd.mispredict) m[upd.br_tag] = 1'b0;
    return m;
  endfunction

endpackage : elm_pkg
