// elm_safety_pkg: types between the safety unit and the units it talks to.
//
// Source IDs of error events (0..15 are protected arrays and double as injection array IDs),
// severities, the array error event, the injection request per array, the precise
// hardware-error request to commit and the addresses of the custom CSRs. Behaviour is specified
// in doc/units/safety.rst.
package elm_safety_pkg;

  // ---------------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumRecords = 8;  // sticky error records
  localparam int unsigned RecIdxWidth = 3;  // record index
  localparam int unsigned NumInjArrays = 16;  // protected-array IDs (injection targets)
  localparam int unsigned InjIdWidth = 4;  // injection array ID
  localparam int unsigned InjBitWidth = 8;  // bit position within a stored word
  localparam int unsigned CountWidth = 16;  // occurrence count (saturating)
  localparam int unsigned BusTimeoutWidth = 16;  // bus response timeout (core cycles)
  localparam int unsigned WdtWidth = 32;  // watchdog timeout (reference cycles)
  localparam int unsigned WdtMinTimeout = 16;  // smallest non-zero watchdog timeout
  localparam int unsigned MaxErrPorts = 11;  // array error ports (16-cycle recording bound)
  localparam int unsigned NumRfInj = 2;  // register-file injections: 0 integer, 1 FP
  localparam int unsigned RfInjRegWidth = 8;  // physical register field of msafeinjx/f

  // ---------------------------------------------------------------------------------------------
  // Error sources
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    SrcIcTag      = 5'd0,   // I-cache tag parity
    SrcIcData     = 5'd1,   // I-cache data parity
    SrcDcTag      = 5'd2,   // D-cache tag parity
    SrcDcData     = 5'd3,   // D-cache data SECDED
    SrcItlb       = 5'd4,   // instruction micro-TLB
    SrcDtlb       = 5'd5,   // data micro-TLB
    SrcL2tlb      = 5'd6,   // L2 TLB
    SrcWalkCache  = 5'd7,   // page-walk cache
    SrcIntPrf     = 5'd8,   // integer physical register file
    SrcFpPrf      = 5'd9,   // floating-point physical register file
    SrcRob        = 5'd10,  // reorder buffer payload
    SrcBusTimeout = 5'd16,  // bus response timeout (biu_timeout_t)
    SrcBusWrErr   = 5'd17,  // SLVERR/DECERR on a write-back
    SrcWatchdog   = 5'd18   // commit watchdog expired
  } err_src_e;

  // Severity of an event or record; SevNone marks an invalid record.
  typedef enum logic [1:0] {
    SevNone        = 2'd0,
    SevCorrected   = 2'd1,  // corrected (single-bit, or recovered from a clean copy)
    SevUncorrected = 2'd2,  // uncorrected and contained
    SevFatal       = 2'd3   // uncontained, or the watchdog
  } err_sev_e;

  // ---------------------------------------------------------------------------------------------
  // Array error event (one per error port and cycle)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    elm_pkg::array_err_t err;  // check result: valid, uncorrectable, addr, syndrome
    err_src_e src;  // which array
    logic uncontained;  // uncorrectable and the value leaves the core's control: fatal
    logic trap;  // uncorrectable in dirty data or a register, no instruction traps on it
  } err_event_t;

  // ---------------------------------------------------------------------------------------------
  // Fault injection request, one per protected array
  // ---------------------------------------------------------------------------------------------
  // While arm is high the owner inverts bit0 (and bit1 when double_flip) of the next word it
  // writes into the array, after its check bits are computed, and pulses its fire input.
  typedef struct packed {
    logic                   arm;          // inject into the next word written
    logic [InjBitWidth-1:0] bit0;         // first bit position in the stored word
    logic                   double_flip;  // also invert bit1 (double-bit error)
    logic [InjBitWidth-1:0] bit1;         // second bit position
  } inj_req_t;

  // Register-file injection (msafeinjx, msafeinjf): while arm is high, the next write of
  // physical register preg stores its word with bit0 (and bit1 when double_flip) inverted,
  // counting over {parity, data}; the file pulses its fire input in that cycle.
  typedef struct packed {
    logic                     arm;          // inject into the next write of preg
    logic [RfInjRegWidth-1:0] preg;         // physical register
    logic [InjBitWidth-1:0]   bit0;         // first bit position in {parity, data}
    logic                     double_flip;  // also invert bit1
    logic [InjBitWidth-1:0]   bit1;         // second bit position
  } rf_inj_req_t;

  // ---------------------------------------------------------------------------------------------
  // Precise hardware-error request to commit
  // ---------------------------------------------------------------------------------------------
  // Commit takes ExcHardwareError before the instruction at the ROB head and acknowledges.
  typedef struct packed {
    logic           valid;  // an exception is requested
    elm_pkg::xlen_t tval;   // value for mtval: the failing word's address
  } hw_err_req_t;

  // ---------------------------------------------------------------------------------------------
  // Custom machine-mode CSRs (custom read/write range 0x7C0-0x7FF)
  // ---------------------------------------------------------------------------------------------
  localparam logic [5:0] CsrSafeRange = 6'b011111;  // addr[11:6] of the range

  typedef enum logic [11:0] {
    CsrSafeStat = 12'h7C0,  // status (RO)
    CsrSafeClr  = 12'h7C1,  // clear command (WO, reads 0)
    CsrSafeSel  = 12'h7C2,  // record select
    CsrSafeInfo = 12'h7C3,  // selected record: valid, severity, source, syndrome, count (RO)
    CsrSafeAddr = 12'h7C4,  // selected record: address (RO)
    CsrSafeInj  = 12'h7C5,  // fault-injection control
    CsrSafeBto  = 12'h7C6,  // bus response timeout
    CsrSafeWdt  = 12'h7C7,  // watchdog timeout
    CsrSafeCtl  = 12'h7C8,  // control
    CsrSafeInjX = 12'h7C9,  // integer register-file injection
    CsrSafeInjF = 12'h7CA   // FP register-file injection
  } safe_csr_e;

  // The unit's registered CSR values, one word per implemented address (index addr[3:0]); the
  // CSR file selects the addressed word itself, so no CSR read passes through the safety unit.
  localparam int unsigned NumSafeCsrs = 11;  // 0x7C0-0x7CA
  localparam logic [15:0] SafeCsrReadOnly = 16'h0019;  // bit k: 0x7C0 + k is read-only
  typedef elm_pkg::xlen_t [NumSafeCsrs-1:0] safety_csr_t;

  // An access in the range is illegal at an unimplemented address and as a write of a read-only
  // CSR (msafestat, msafeinfo, msafeaddr).
  function automatic logic safe_csr_illegal(logic [11:0] addr, logic write);
    logic exists;
    exists = (addr[11:6] == CsrSafeRange) && (addr[5:4] == 2'b00) && (addr[3:0] < 4'(NumSafeCsrs));
    return !exists || (write && SafeCsrReadOnly[addr[3:0]]);
  endfunction

  // Clear command bits (msafeclr)
  localparam int unsigned ClrOverflowBit = 8;
  localparam int unsigned ClrMergedBit = 9;
  localparam int unsigned ClrWdtBit = 10;

  // Status flags the CSR block reads (msafestat bits 8 and up, see doc/units/safety.rst).
  typedef struct packed {
    logic fatal_latched;   // [17] fatal safe-state request latched
    logic grant;           // [16] safe_state_grant_o
    logic safe_req;        // [15] safe state requested
    logic fault_fatal;     // [14]
    logic fault_uncorr;    // [13]
    logic fault_corr;      // [12]
    logic hw_err_pending;  // [11]
    logic wdt_expired;     // [10]
    logic merged;          // [9] an event was merged into another's record
    logic overflow;        // [8]
  } safe_status_t;

  // One record as stored.
  typedef struct packed {
    logic                           valid;     // holds an error
    err_sev_e                       sev;       // highest severity seen
    err_src_e                       src;       // source ID
    logic [elm_pkg::PAddrWidth-1:0] addr;      // address (see the source table)
    logic [7:0]                     syndrome;  // syndrome of the last event
    logic [CountWidth-1:0]          count;     // occurrences, saturating
  } err_record_t;

  // Normalized event inside the unit (its valid bit travels separately).
  typedef struct packed {
    err_sev_e                       sev;       // severity
    err_src_e                       src;       // source ID
    logic [elm_pkg::PAddrWidth-1:0] addr;      // address field
    logic [7:0]                     syndrome;  // syndrome field
  } safe_event_t;

endpackage : elm_safety_pkg
