// elm_biu_pkg: types of the bus interface unit.
//
// biu_timeout_t is the timeout event of elm_biu (for the safety unit): valid for one cycle per
// transaction that the unit answers itself because the slave did not respond in time, or that it
// abandons when the safe-state drain bound ends.
// biu_entry_e is the state of one external-ID table entry (see doc/units/biu.rst). prot_value
// builds AxPROT by the unit's one rule.
package elm_biu_pkg;

  // Most requester ports of the unit (fixes the port field of the timeout event).
  localparam int unsigned MaxBiuPorts = 4;
  localparam int unsigned BiuPortWidth = 2;

  // Cycles the unit waits, while quiesced for the safe state, for its open transactions before it
  // abandons every one that still waits for the slave (independent of the response timers).
  localparam int unsigned BiuDrainCycles = 1024;
  localparam int unsigned BiuDrainWidth = 11;  // counter of the drain bound (0..BiuDrainCycles)

  // External IDs the master's ID field can name (open_ids_o has one bit each).
  localparam int unsigned BiuMaxIds = 2 ** elm_bus_pkg::AxiIdWidth;

  // AxPROT[1] of every transaction: the core has no secure state, so every access is
  // non-secure (doc/units/biu.rst, "AxPROT").
  localparam logic BiuProtNonSecure = 1'b1;

  typedef logic [BiuPortWidth-1:0] biu_port_t;

  // AxPROT of a transaction: instruction bit, the one security value, privilege.
  function automatic logic [2:0] prot_value(logic instr, logic privileged);
    logic [2:0] prot;
    prot[elm_bus_pkg::AxiProtInstrBit] = instr;
    prot[elm_bus_pkg::AxiProtNsecBit]  = BiuProtNonSecure;
    prot[elm_bus_pkg::AxiProtPrivBit]  = privileged;
    return prot;
  endfunction

  // Timeout event.
  typedef struct packed {
    logic                   valid;  // a transaction timed out (one-cycle event)
    logic                   write;  // 1: write (B), 0: read (R)
    biu_port_t              port;   // requester port
    elm_bus_pkg::axi_id_t   id;     // requester's local ID
    elm_bus_pkg::axi_addr_t addr;   // AxADDR of the transaction (physical address)
  } biu_timeout_t;

  // External-ID table entry state.
  typedef enum logic [1:0] {
    EntryFree       = 2'd0,  // ID free for allocation
    EntryActive     = 2'd1,  // transaction open, responses routed to the requester
    EntryAnswer     = 2'd2,  // timed out, requester still to be answered with SLVERR
    EntryQuarantine = 2'd3   // requester answered, late slave response still to be discarded
  } biu_entry_e;

endpackage : elm_biu_pkg
