// fe_tb_image: the program image in memory. Holds the 16-bit parcels written by the generator
// (other addresses of the memory region read as hashed filler), the instruction records of the
// program, the lines that answer SLVERR/DECERR, and the memory region. Gives the static
// expectation of a slot at any fetch address (bits, size, kind, access fault, fault_hi).
class fe_tb_image;
  logic       [15:0] parcel   [addr_t];  // keyed by address >> 1
  insn_info_t        info     [addr_t];  // instruction records, keyed by PC
  axi_resp_e         bad_line [addr_t];  // keyed by address >> 6: response of every beat
  addr_t             mem_base;
  addr_t             mem_size;
  logic       [63:0] seed;

  function new(addr_t base, addr_t size, logic [63:0] seed_i);
    mem_base = base;
    mem_size = size;
    seed     = seed_i;
  endfunction

  function bit in_region(addr_t a);
    return a >= mem_base && (a - mem_base) < mem_size;
  endfunction

  // An instruction fetch from address a is refused: outside the memory region, or its line
  // answers with an error response.
  function bit fetch_fault(addr_t a);
    return !in_region(a) || bad_line.exists(a >> 6);
  endfunction

  function logic [15:0] read_parcel(addr_t a);
    logic [63:0] h;
    if (parcel.exists(a >> 1)) return parcel[a>>1];
    h = mix64(seed ^ (a >> 1));
    return h[15:0];
  endfunction

  // One 16-byte beat as the memory returns it (parcel 0 in bits [15:0]).
  function logic [127:0] read_beat(addr_t a);
    logic [127:0] d;
    for (int p = 0; p < 8; p++) d[16*p+:16] = read_parcel((a & ~addr_t'(15)) + addr_t'(2 * p));
    return d;
  endfunction

  function axi_resp_e beat_resp(addr_t a);
    if (bad_line.exists(a >> 6)) return bad_line[a>>6];
    return AxiRespOkay;
  endfunction

  // What a fetch slot at address a must hold (doc/units/frontend.rst, "Packets and realignment").
  function slot_exp_t expect_at(addr_t a);
    slot_exp_t e;
    logic [15:0] lo;
    logic [15:0] hi;
    e.pc       = a;
    e.fault    = 1'b0;
    e.fault_hi = 1'b0;
    e.insn     = '0;
    e.is_rvc   = 1'b0;
    e.cf       = CfNone;
    if (fetch_fault(a)) begin
      e.fault = 1'b1;
      return e;
    end
    lo = read_parcel(a);
    if (lo[1:0] != 2'b11) begin
      e.is_rvc = 1'b1;
      e.insn   = {16'h0, lo};
    end else begin
      if (fetch_fault(a + 2)) begin
        e.fault    = 1'b1;
        e.fault_hi = 1'b1;
        return e;
      end
      hi     = read_parcel(a + 2);
      e.insn = {hi, lo};
    end
    e.cf = classify(e.insn);
    return e;
  endfunction

  // --------------------------------------------------------------------------------------------
  // Encoding
  // --------------------------------------------------------------------------------------------
  function logic [31:0] enc_b(int unsigned f3, int unsigned rs1, int unsigned rs2, addr_t off);
    logic [12:0] i = off[12:0];
    return {i[12], i[10:5], 5'(rs2), 5'(rs1), 3'(f3), i[4:1], i[11], 7'b1100011};
  endfunction

  function logic [31:0] enc_jal(int unsigned rd, addr_t off);
    logic [20:0] i = off[20:0];
    return {i[20], i[10:1], i[11], i[19:12], 5'(rd), 7'b1101111};
  endfunction

  function logic [31:0] enc_jalr(int unsigned rd, int unsigned rs1, logic [11:0] imm);
    return {imm, 5'(rs1), 3'b000, 5'(rd), 7'b1100111};
  endfunction

  function logic [15:0] enc_cj(addr_t off);
    logic [11:0] i = off[11:0];
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  function logic [15:0] enc_cb(int unsigned f3, int unsigned rs1c, addr_t off);
    logic [8:0] i = off[8:0];
    return {3'(f3), i[8], i[4:3], 3'(rs1c), i[7:6], i[2:1], i[5], 2'b01};
  endfunction

  function logic [15:0] enc_cr(bit link, int unsigned rs1);
    return {3'b100, link, 5'(rs1), 5'b00000, 2'b10};
  endfunction

  // A random 32-bit instruction that is not a control transfer (opcode[6:2] != 11x1x/11000).
  function logic [31:0] rand_plain32(fe_tb_rng rng);
    logic [6:0] ops[15] = '{
        7'b0000011,
        7'b0010011,
        7'b0010111,
        7'b0011011,
        7'b0100011,
        7'b0110011,
        7'b0110111,
        7'b0111011,
        7'b0001111,
        7'b1110011,
        7'b0000111,
        7'b0100111,
        7'b1010011,
        7'b1000011,
        7'b0101111
    };
    logic [63:0] r = rng.next();
    return {r[31:7], ops[rng.below(15)]};
  endfunction

  // A random 16-bit instruction whose predecode kind is CfNone.
  function logic [15:0] rand_plain16(fe_tb_rng rng);
    logic [15:0] v;
    do begin
      v = rng.next() >> 5;
      if (v[1:0] == 2'b11) v[1:0] = 2'(rng.below(3));
    end while (v == 16'h0 || classify(
        {16'h0, v}
    ) != CfNone);
    return v;
  endfunction

  function logic [31:0] encode(insn_info_t i, fe_tb_rng rng);
    addr_t off = i.target - i.pc;
    if (i.size == 2) begin
      unique case (i.kind)
        KPlain:   return {16'h0, rand_plain16(rng)};
        KCond:    return {16'h0, enc_cb(i.f3, i.rs1 & 7, off)};
        KJump:    return {16'h0, enc_cj(off)};
        KCallInd: return {16'h0, enc_cr(1'b1, i.rs1)};
        KRet:     return {16'h0, enc_cr(1'b0, i.rs1)};
        KInd:     return {16'h0, enc_cr(1'b0, i.rs1)};
        default:  $fatal(1, "image: no compressed encoding of kind %s", i.kind.name());
      endcase
    end
    unique case (i.kind)
      KPlain:   return rand_plain32(rng);
      KCond:    return enc_b(i.f3, i.rs1, i.rs2, off);
      KJump:    return enc_jal(i.rd, off);
      KCall:    return enc_jal(i.rd, off);
      KCallInd: return enc_jalr(i.rd, i.rs1, 12'(rng.next()));
      KRet:     return enc_jalr(0, i.rs1, 12'h0);
      KInd:     return enc_jalr(i.rd, i.rs1, 12'(rng.next()));
      default:  $fatal(1, "image: no encoding of kind %s", i.kind.name());
    endcase
    return '0;
  endfunction

  // Store an instruction: encode it and write its parcels.
  function void put(insn_info_t i, fe_tb_rng rng);
    i.bits = encode(i, rng);
    if ((i.size == 2) != (i.bits[1:0] != 2'b11)) $fatal(1, "image: size/encoding at %h", i.pc);
    info[i.pc]      = i;
    parcel[i.pc>>1] = i.bits[15:0];
    if (i.size == 4) parcel[(i.pc+2)>>1] = i.bits[31:16];
  endfunction

  // Self-modifying code before FENCE.I: re-encode n random plain instructions of the program
  // (same size, still not a control transfer), so that a stale cached copy is detected.
  function void modify_plain(fe_tb_rng rng, ref addr_t starts[$], input int unsigned n);
    for (int k = 0; k < n; k++) begin
      addr_t pc = starts[rng.below(starts.size())];
      if (info[pc].kind == KPlain) put(info[pc], rng);
    end
  endfunction
endclass
