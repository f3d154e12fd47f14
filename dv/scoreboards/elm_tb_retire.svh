// elm_tb_retire: one retired instruction or trap, as the trace port reports it and as the
// reference trace (converted from Spike's commit log) gives it.
typedef struct {
  bit          trap;       // trap taken at pc (the instruction did not retire)
  bit          interrupt;  // the trap is an interrupt
  bit [63:0]   pc;
  bit [31:0]   insn;       // raw bits (compressed in [15:0])
  bit [1:0]    priv;       // privilege level
  bit [1:0]    rd_kind;    // 0: no register write, 1: integer, 2: floating point
  bit [4:0]    rd;
  bit [63:0]   rd_val;
  bit [1:0]    mem_kind;   // 0: none, 1: load, 2: store, 3: load and store (AMO)
  bit [63:0]   mem_addr;
  bit [63:0]   mem_data;   // store data
  int unsigned mem_bytes;  // store size in bytes
  bit [63:0]   cause;
  bit [63:0]   tval;
  longint      cycle;      // retire cycle (trace port) or line number (reference)
} elm_retire_t;

function automatic string elm_retire_str(elm_retire_t r);
  string s;
  if (r.trap) begin
    return $sformatf("pc %h TRAP %s cause %0d tval %h", r.pc, r.interrupt ? "irq" : "exc", r.cause,
                     r.tval);
  end
  s = $sformatf("pc %h insn %h priv %0d", r.pc, r.insn, r.priv);
  if (r.rd_kind != 0) s = {s, $sformatf(" %s%0d=%h", r.rd_kind == 2 ? "f" : "x", r.rd, r.rd_val)};
  if (r.mem_kind[0]) s = {s, $sformatf(" load[%h]", r.mem_addr)};
  if (r.mem_kind[1]) s = {s, $sformatf(" store[%h]=%h/%0d", r.mem_addr, r.mem_data, r.mem_bytes)};
  return s;
endfunction
