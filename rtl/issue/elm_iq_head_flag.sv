// elm_iq_head_flag: registered at-head flags of the entries of one issue queue.
//
// Function: per entry, a flag that is set when the entry's micro-op is the ROB head and holds
//   the head permission. It is computed one cycle early from commit's next-cycle head
//   (head_valid_next_i, head_idx_next_i), for the entries in the queue and for the entries the
//   allocation slots write, so the queue's select reads a flop instead of a head compare fanned
//   out to every entry. In every cycle it equals the compare against this cycle's head for each
//   live entry (a_head_flag).
// Latency: head_ok_o is registered; an allocation in cycle c has its flag in cycle c+1.
// Handshakes: none; the queue allocates only free entries, one slot per entry.
module elm_iq_head_flag
  import elm_pkg::*;
#(
    parameter int unsigned NumEntries = 24,  // queue entries, at least 2
    parameter int unsigned NumAlloc = 4,  // allocation slots per cycle, at least 1
    parameter type entry_t = elm_issue_pkg::int_payload_t  // payload with a rob_idx field
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, active low
    // ---- Commit's head --------------------------------------------------------------------
    input logic head_valid_i,  // head permission, this cycle (checked against)
    input rob_idx_t head_idx_i,  // ROB head, this cycle (checked against)
    input logic head_valid_next_i,  // head permission, next cycle
    input rob_idx_t head_idx_next_i,  // ROB head, next cycle
    // ---- Entries and allocation -----------------------------------------------------------
    input logic [NumEntries-1:0] entry_valid_i,  // entry holds a live micro-op
    input entry_t [NumEntries-1:0] entry_uop_i,  // payload of each queue entry
    input logic [NumAlloc-1:0] alloc_valid_i,  // slot writes its entry this cycle
    input logic [NumAlloc-1:0][$clog2(NumEntries)-1:0] alloc_idx_i,  // entry written
    input entry_t [NumAlloc-1:0] alloc_uop_i,  // payload the slot writes
    // ---- Flags (registered) ---------------------------------------------------------------
    output logic [NumEntries-1:0] head_ok_o  // entry is the ROB head with the permission
);

  logic [NumEntries-1:0] head_ok_q;
  logic [NumEntries-1:0] head_ok_d;

  always_comb begin : head_flags_next
    for (int unsigned e = 0; e < NumEntries; e++) begin
      head_ok_d[e] = head_valid_next_i && (head_idx_next_i == entry_uop_i[e].rob_idx);
    end
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        head_ok_d[alloc_idx_i[a]] = head_valid_next_i && (head_idx_next_i == alloc_uop_i[a].rob_idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : head_flag_regs
    if (!rst_ni) begin
      head_ok_q <= '0;
    end else begin
      head_ok_q <= head_ok_d;
    end
  end

  assign head_ok_o = head_ok_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_iq_head_flag: NumEntries must be at least 2");
  end
  if (NumAlloc < 1) begin : gen_chk_alloc_slots
    $fatal(1, "elm_iq_head_flag: NumAlloc must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  // The registered flag of a live entry equals the head compare it replaces, so a micro-op
  // issues as the head exactly when it is the head with the permission.
  for (genvar ge = 0; ge < NumEntries; ge++) begin : gen_chk_head
    a_head_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i[ge] |-> (head_ok_q[ge] == (head_valid_i && (head_idx_i == entry_uop_i[ge].rob_idx))))
    else $error("elm_iq_head_flag: at-head flag of entry %0d differs from the head compare", ge);
  end
  // Two allocation slots never write one entry in a cycle.
  for (genvar ga = 0; ga < NumAlloc; ga++) begin : gen_chk_alloc
    for (genvar gb = ga + 1; gb < NumAlloc; gb++) begin : gen_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (alloc_valid_i[ga] && alloc_valid_i[gb]) |-> (alloc_idx_i[ga] != alloc_idx_i[gb]))
      else $error("elm_iq_head_flag: slots %0d and %0d write entry %0d", ga, gb, alloc_idx_i[ga]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_head_flag
