// dc_tb_op: one program operation as the LSU holds it (ROB, LQ or SQ entry) with its state and
// the values the scoreboard needs to check it.
class dc_tb_op;
  int unsigned seq;  // program order
  op_kind_e    kind;
  u64          addr;  // byte address
  int          size;  // log2 bytes
  be_t         be;  // bytes of the access within the doubleword
  u64          wdata;  // store: data aligned in the doubleword
  op_state_e   state;
  int          mshr;  // DcMiss: MSHR waited for
  int          chunk;  // 16-byte chunk of the address
  bit          committed;  // store: retired, may drain
  bit          started;  // device op: request sent
  u64          exp_data;  // load: bytes of the architectural image when it was generated
  u64          dsnap;  // load: drained image in the AG cycle of the current pass
  u64          fwd_data;  // load: bytes forwarded from older stores in DC1
  be_t         fwd_mask;
  u64          ag_cycle;  // AG cycle of the current pass
  u64          done_cycle;
  int          passes;
  bit          sc_fail;  // store-conditional: sc_fail of its DcHit response
  string       hist;  // outcome of each pass, for failure reports

  function new(int unsigned seq, op_kind_e kind, u64 addr, int size, u64 data);
    this.seq = seq;
    this.kind = kind;
    this.addr = addr;
    this.size = size;
    this.be = size_be(addr[2:0], size);
    this.wdata = data << (8 * addr[2:0]);
    this.state = StReady;
    this.chunk = int'(addr[5:4]);
    this.hist = "";
  endfunction

  function string describe();
    return $sformatf(
        "op #%0d %s addr %h size %0d be %b wdata %h passes %0d [%s]",
        seq,
        kind.name(),
        addr,
        1 << size,
        be,
        wdata,
        passes,
        hist
    );
  endfunction
endclass
