Safety unit (elm_safety)
========================

The safety unit collects the error events of the core's protected arrays and of the bus
interface into eight sticky error records, signals faults to the safety manager on three
levels with acknowledge, asks commit for a precise hardware-error exception where an
uncorrectable error has no instruction of its own to trap on, arms one-shot fault injections,
programs the bus response timeout, runs the commit watchdog on the safety reference clock and
sequences the safe state. Software sees it through custom machine-mode CSRs that the CSR file
forwards.

.. contents::
   :local:

Files
-----

======================================  ====================================================
File                                    Content
======================================  ====================================================
``rtl/pkg/elm_safety_pkg.sv``           source IDs, severities, event, injection and
                                        hardware-error request structs, CSR addresses
``rtl/safety/elm_safety.sv``            top: fault outputs and acknowledge, hardware-error
                                        request, safe-state sequencing, wiring
``rtl/safety/elm_safety_records.sv``    event capture, round-robin selection, the eight
                                        records
``rtl/safety/elm_safety_csr.sv``        the custom CSRs: decode, read multiplexer, writes,
                                        injection control
``rtl/safety/elm_safety_wdt.sv``        commit watchdog and its clock-domain crossings
``rtl/safety/safety.f``                 file list (after the packages, the common cells and
                                        ``rtl/biu/elm_biu_pkg.sv``)
``sw/elm_safety_regs.h``                C register header: addresses, fields, source IDs
``sw/elm_safety.h``                     small machine-mode driver (records, clear,
``sw/elm_safety.c``                     injection, timeouts): declarations, code
======================================  ====================================================

Ports
-----

``elm_safety #(Cfg, NumErrPorts = 2, csr_req_t)``. ``NumErrPorts`` is the number of
array error ports (1..11); every signal is in the ``clk_i`` domain except ``clk_ref_i`` and
``rst_ref_ni``.

===========================  ===  ==============================  ==================================
Port                         Dir  Type                            Function
===========================  ===  ==============================  ==================================
``clk_i``, ``rst_ni``        in   logic                           core clock and reset
``clk_ref_i``                in   logic                           safety reference clock
``rst_ref_ni``               in   logic                           reference reset (released
                                                                  synchronously to ``clk_ref_i``)
``csr_req_i``                in   ``csr_req_t``                   access in 0x7C0-0x7FF from the CSR
                                                                  file
``csr_view_o``               out  ``safety_csr_t``                value of each CSR (from registers)
``arr_err_i``                in   ``err_event_t [NumErrPorts]``   array error events
``err_br_mask_i``            in   ``br_mask_t [NumErrPorts]``     per port, the branch mask of
                                                                  the oldest reader of a
                                                                  register-file event (after the
                                                                  register-read cycle's
                                                                  resolution); 0 for other events
``bus_timeout_i``            in   ``biu_timeout_t``               bus interface timeout event
``wb_err_i``                 in   logic                           write-back bus error (one-cycle
                                                                  event)
``wb_err_addr_i``            in   ``logic [55:0]``                AWADDR of that write-back
``bus_timeout_o``            out  ``logic [15:0]``                response timeout for ``elm_biu``
                                                                  ``timeout_i``; 0 = timers off
``inj_o``                    out  ``inj_req_t [16]``              injection request per array ID
``inj_fire_i``               in   ``logic [16]``                  the array took the injection
``rf_inj_o``                 out  ``rf_inj_req_t [2]``            register-file injection: [0]
                                                                  integer, [1] FP file
``rf_inj_fire_i``            in   ``logic [2]``                   the file wrote the corrupted
                                                                  register
``retire_i``                 in   logic                           at least one instruction retired
``wfi_i``                    in   logic                           commit waits in WFI
``hw_err_req_o``             out  ``hw_err_req_t``                precise hardware-error request
``hw_err_ack_i``             in   logic                           commit took the request (one
                                                                  cycle)
``flush_i``                  in   logic                           commit flush (``elm_commit``
                                                                  ``flush_o``): every micro-op in
                                                                  flight is squashed
``br_update_i``              in   ``br_update_t``                 branch resolution (``elm_exec``
                                                                  ``br_update_o``)
``fault_corrected_o``        out  logic                           corrected fault (level)
``fault_corrected_ack_i``    in   logic                           its acknowledge
``fault_uncorrected_o``      out  logic                           uncorrected, contained fault
                                                                  (level)
``fault_uncorrected_ack_i``  in   logic                           its acknowledge
``fault_fatal_o``            out  logic                           fatal fault (level; OR of a core
                                                                  flop and a reference-clock flop)
``fault_fatal_ack_i``        in   logic                           its acknowledge
``safe_state_req_i``         in   logic                           safety manager requests safe state
``safe_state_grant_o``       out  logic                           core halted and quiesced, no
                                                                  transaction waited for; open: only
                                                                  the abandoned IDs (``elm_core``
                                                                  ``axi_open_ids_o``)
``core_halt_o``              out  logic                           front end and commit stop
``bus_quiesce_o``            out  logic                           bus interface grants no new AR/AW
``bus_idle_i``               in   logic                           ``elm_biu`` ``idle_o``
===========================  ===  ==============================  ==================================

Source IDs and severities
-------------------------

Every event carries a 5-bit source ID (``elm_safety_pkg::err_src_e``). IDs 0-15 name protected
arrays and are also the injection array IDs; 16-18 are the non-array sources.

=====  ===============  ====================================  =================================
ID     Name             Source                                Address field of the record
=====  ===============  ====================================  =================================
0      SrcIcTag         I-cache tag parity                    physical line address
1      SrcIcData        I-cache data parity                   physical line address
2      SrcDcTag         D-cache tag parity                    physical line address
3      SrcDcData        D-cache data SECDED                   physical address of the word
4      SrcItlb          instruction micro-TLB check code      entry index; syndrome: code
                                                              syndrome (``doc/units/mmu.rst``)
5      SrcDtlb          data micro-TLB check code             entry index; syndrome: code
                                                              syndrome
6      SrcL2tlb         L2 TLB check code                     ``set * ways + way``; syndrome:
                                                              code syndrome
7      SrcWalkCache     page-walk cache check code            entry index; syndrome: code
                                                              syndrome
8      SrcIntPrf        integer register file parity          physical register; syndrome: read
                                                              port
9      SrcFpPrf         FP register file parity               physical register; syndrome: read
                                                              port
10     SrcRob           ROB payload (not built)               entry index
11-15  --               reserved arrays                       --
16     SrcBusTimeout    ``biu_timeout_t`` event               AxADDR of the transaction (physical);
                                                              syndrome ``{0, write, port[1:0],
                                                              id[3:0]}``
17     SrcBusWrErr      SLVERR/DECERR on a write-back B       AWADDR of the write-back from
                                                              ``wb_err_addr_i`` (line address)
18     SrcWatchdog      commit watchdog expired               0
=====  ===============  ====================================  =================================

Severity (``err_sev_e``, 2 bits; 0 means no record):

==============  =====  =====================================================================
Severity        Code   Rule
==============  =====  =====================================================================
SevCorrected    1      array event with ``uncorrectable = 0`` (single-bit SECDED, a parity
                       error in clean state that the owner recovers by refetch or re-walk)
SevUncorrected  2      array event with ``uncorrectable = 1`` and ``uncontained = 0``; bus
                       timeouts (the requester was answered with SLVERR); write-back bus
                       errors (software gets the bus-error interrupt)
SevFatal        3      array event with ``uncorrectable = 1`` and ``uncontained = 1``; the
                       watchdog
==============  =====  =====================================================================

Array error event (``err_event_t``)
-----------------------------------

One per port and cycle, from the owner of the array (or built in ``elm_core`` from the
owner's ``array_err_t``):

* ``err`` (``elm_pkg::array_err_t``): ``valid``, ``uncorrectable``, ``addr``, ``syndrome``.
* ``src``: the source ID (an owner that checks two arrays on one port, as the I-cache does,
  names the array per event: ``syndrome[4]`` set means the tag for the I-cache).
* ``uncontained``: the corrupt value has left, or will leave, the core's control (for example
  a double-bit error in a dirty line being written back): severity fatal.
* ``trap``: the error is in dirty data or a register and no instruction takes an exception for
  it on its own path: the unit requests a precise hardware-error exception at the ROB head
  (below). A load that consumes a double-bit word already completes with ``ExcHardwareError``
  from the LSU; its event has ``trap = 0``, so the error is not trapped twice.

``uncontained`` and ``trap`` are only meaningful with ``uncorrectable``; an assertion checks it.
In simulation, ``a_err_port_width`` stops the run at time 0 when ``arr_err_i`` does not hold
``NumErrPorts`` events (``$bits(arr_err_i)`` against ``NumErrPorts * $bits(err_event_t)``): a
simulator that declared the port from another parameterization of the unit would drop the
events of the upper ports without any other sign.

Records
-------

Eight records, in flops. Fields: valid, severity, source ID, address (56 bits), syndrome
(8 bits, the last event's), occurrence count (16 bits, saturating at 65535).

Capture and selection. Error events are queued, never dropped. Each source (``NumErrPorts``
array ports, then the timeout, the write-back error and the watchdog: ``NumSrc = NumErrPorts +
3``) has a one-entry pending register holding an event and its occurrence count (16 bits,
saturating), the severity of the event that loaded it (its first event) and the highest
severity of the events it holds. An event loads it with count 1 when it is empty or is being
selected in the same cycle. Otherwise the event joins the waiting event of its source: the
count grows by one, the highest severity becomes the higher of the two, the address and
syndrome stay those of the waiting event, and the ``merged`` status flag is set (software then
knows that a record may also count an event of another address of that source).

Every event raises the fault output of its own severity exactly once, within the 16 cycles:

* a joining event sets its severity's fault output at the end of its own cycle *d* (high from
  *d* + 1), and a joining fatal event with ``msafectl.FATAL_SAFE`` set latches the safe-state
  request at the same edge;
* the first event sets its severity's fault output when the pending register reaches the
  update (below), and so does a fatal first event with FATAL_SAFE latch the request.

So a corrected event that is joined by an uncorrected one still raises
``fault_corrected_o``: each level the safety manager acknowledges separately sees every event
of its level, whether it was recorded alone or joined another. The record takes the highest
severity. A round-robin arbiter (``elm_rr_arb``) selects one pending event per cycle into the
update register.

Which events wait, and for how long: the records accept one event per cycle. When more sources
have an event in a cycle, the arbiter takes them in round-robin order starting after the
source it took last; a source that is passed over waits at most ``NumSrc - 1`` cycles (every
other source taken once), and every later event of that source joins it and is recorded with
it. So no event waits for more than ``NumSrc - 1`` cycles in its pending register, none is lost,
and each is counted in exactly one record (or in ``overflow``).

Update (the cycle after selection). The event is compared with every valid record on (source
ID, address):

* a match (at most one, asserted): count + the pending register's count (saturating),
  severity = the higher of the record's and the pending register's highest severity, syndrome
  = the event's;
* no match, a free record: the lowest free record takes the event with its count and its
  highest severity;
* no match, all eight valid: nothing is written and the ``overflow`` status flag is set.

In all three cases the fault output of the first event's severity is set (so an event that
finds no record is still signalled; the joined events have set theirs already), and a fatal
first event with ``msafectl.FATAL_SAFE`` set requests the safe state.

Latency: an event valid in cycle *d* is in the pending register in *d* + 1, selected in
*d* + 1 when no other source waits, in the update register in *d* + 2, written at the end of
*d* + 2; the fault output is high from *d* + 3. With every source waiting, at most
*d* + 2 + ``NumSrc``. ``NumErrPorts`` is limited to 11 (``NumSrc`` at most 14) at elaboration,
so a record and its fault output always follow within 16 cycles of detection.

Clearing: ``msafeclr`` bits are registered and applied in the next cycle: the cleared records
are excluded from that cycle's match and free search, so an event in that cycle allocates
anew instead of counting into a record being cleared.

CSRs
----

Range: 0x7C0-0x7FF. The privileged specification's CSR address allocation reserves two custom
read/write machine-level ranges, 0x7C0-0x7FF and 0xBC0-0xBFF. Both have ``addr[9:8] = 3``
(machine only) and ``addr[11:10] != 3`` (read/write), so the CSR file's generic privilege and
read-only checks already fit. 0x7C0 is chosen because the 0xB00-0xBFF block holds the machine
counters (``mcycle``, ``minstret``, ``mhpmcounter*``), and keeping non-counter state out of it
lets counter-oriented code and tools treat that block uniformly; ``doc/registers.rst`` already
reserves the 0x7C0 range for this unit. Addresses 0x7CB-0x7FF are not implemented (illegal).

=======  ===========  ======  =====  ==========================================================
Addr     Name         Access  Reset  Fields
=======  ===========  ======  =====  ==========================================================
0x7C0    msafestat    RO      0      [7:0] valid bit of each record, [8] overflow, [9]
                                     merged, [10] watchdog expired, [11] hardware-error
                                     request pending, [12] ``fault_corrected_o``, [13]
                                     ``fault_uncorrected_o``, [14] ``fault_fatal_o``, [15]
                                     safe state requested, [16] ``safe_state_grant_o``,
                                     [17] fatal safe-state request latched
0x7C1    msafeclr     WO      --     write command, reads 0: [7:0] clear record *k*, [8] clear
                                     overflow, [9] clear merged, [10] clear watchdog expired
0x7C2    msafesel     RW      0      [2:0] record shown by ``msafeinfo`` and ``msafeaddr``
0x7C3    msafeinfo    RO      0      selected record: [0] valid, [3:2] severity, [12:8]
                                     source ID, [23:16] syndrome, [47:32] count; 0 if invalid
0x7C4    msafeaddr    RO      0      selected record: [55:0] address; 0 if invalid
0x7C5    msafeinj     RW      0      [0] ARM, [1] DOUBLE, [2] FIRED (RO), [11:8] array ID,
                                     [23:16] BIT0, [31:24] BIT1
0x7C6    msafebto     RW      0      [15:0] bus response timeout in core cycles, 0 = off
0x7C7    msafewdt     RW      0      [31:0] watchdog timeout in reference cycles, 0 = off;
                                     WARL: 1-15 are stored as 16
0x7C8    msafectl     RW      1      [0] FATAL_SAFE: a fatal event requests the safe state
0x7C9    msafeinjx    RW      0      integer register file: [0] ARM, [1] DOUBLE, [2] FIRED
                                     (RO), [15:8] physical register, [23:16] BIT0, [31:24]
                                     BIT1
0x7CA    msafeinjf    RW      0      FP register file: the same fields
=======  ===========  ======  =====  ==========================================================

A write to a read-only address (0x7C0, 0x7C3, 0x7C4) is illegal; a CSRRS/CSRRC with ``x0``
there is a legal read. ``msafeclr`` reads as zero, so CSRRS with a mask clears the masked items
and CSRRC does nothing. Writes apply at the end of the access cycle, except ``msafeclr``,
which takes effect one cycle later: the next CSR instruction executes at the ROB head at
least two cycles after the write, so it sees the clear (a write of these registers does not
flush the pipeline).

CSR-file interface
~~~~~~~~~~~~~~~~~~

No CSR read passes through the unit: ``csr_view_o`` (``elm_safety_pkg::safety_csr_t``, one
64-bit word per implemented CSR, index ``addr[3:0]``, 0x7C0-0x7CA) is driven from registers
only, and the CSR file (``elm_csr``) selects the addressed word on its own read multiplexer.
A read in the window therefore has no combinational path from ``csr_req_i`` to an output of
the unit, and the unit's layout has no pass-through on its CSR ports.

* ``elm_safety_pkg::safe_csr_illegal(addr, write)`` is the window's address map, used by the
  CSR file and the unit: an access at an unimplemented address (0x7CB-0x7FF) or a write of a
  read-only CSR (``msafestat``, ``msafeinfo``, ``msafeaddr``) is illegal; the CSR file ORs it
  into its own illegal result.
* The CSR file forwards every access with ``addr[11:6] == 6'b011111`` on ``csr_req_i``:
  ``addr``, ``op``, ``wdata``, ``read``, ``write`` unchanged; ``valid``: the access may take
  effect (the CSR file's ``csr_req_i.valid``, ``csr_en_i``, the address in range, the privilege
  check passed (M mode) and not illegal). ``a_valid_legal`` checks that no illegal access
  arrives as valid.
* The safety unit computes the read-modify-write itself (CSRRW: ``wdata``; CSRRS: old | wdata;
  CSRRC: old & ~wdata, the old value from its own view) and writes when ``valid && write``.

Fault injection
---------------

``msafeinj`` arms one injection at a time. Writing ARM = 1 with an array ID, BIT0, BIT1 and
DOUBLE raises ``inj_o[array].arm``; the fields are copied into every ``inj_o[k]`` (only the
selected array's ``arm`` is high). ``inj_req_t`` fields: ``arm``, ``bit0`` (8 bits),
``double_flip``, ``bit1`` (8 bits).

Owner behaviour, identical for every protected array: while ``inj_o[id].arm`` is high, the
next word the owner writes into that array (any address, any way or bank; refill, store, tag
or register write) is written with bit ``bit0`` inverted, and also bit ``bit1`` when
``double_flip`` is set, after the check bits (parity or SECDED) are computed, so that the
stored word fails its check the next time it is read. In the cycle of that write the owner
raises ``inj_fire_i[id]`` for one cycle. The unit clears ARM at that edge, so ``arm`` is low in
the next cycle and exactly one word is corrupted; FIRED reads 1 until ARM is written again.
Bit positions count over the stored word including check bits (I-cache data word 168 bits,
tag 46; D-cache data word 72, tag 45); a position at or beyond the word width flips nothing
(the write still fires). Software disarms by writing ARM = 0. An array ID whose owner has no
injection hook never fires.

Register-file injection registers. ``msafeinjx`` (integer file) and ``msafeinjf`` (FP file)
have the ``msafeinj`` layout with the physical register in [15:8] where ``msafeinj`` has the
array ID, and behave the same way: writing ARM = 1 raises ``rf_inj_o[f].arm`` with the
register and bit fields, FIRED clears; ``rf_inj_fire_i[f]`` (the file wrote that register with
the corruption) clears ARM at that edge and sets FIRED, which reads 1 until ARM is written
again; ARM = 0 disarms. A write of the register in the cycle of its fire wins (the fire
belongs to the old setup). The two registers and ``msafeinj`` are independent: one injection
of each may be armed at a time.

Register files
--------------

Both physical register files (``rtl/issue/elm_prf.sv``: integer 128 and FP 128 registers in
the Application configuration, 48 and 40 in Management) store each register as 64 data bits
and one even-parity bit. Parity is generated per write port from the write data (one 64-bit
XOR tree per port, beside the per-register write multiplexer) and stored with the word. Every
read port checks the word it reads from the array: a 65-bit XOR tree on the array read,
in parallel with the same-cycle bypass multiplexer; a read that takes a same-cycle write
(the bypass) is not checked, and integer register 0 never flags. A register not written since
reset holds whatever its flops powered up with (the architectural registers are unspecified
at reset), so a written bit per register, reset to zero and set by any write, qualifies its
check: a read of a never-written register returns an unspecified value and does not flag.
With one parity bit a
detected error cannot be corrected: every one is uncorrectable (severity uncorrected, never
fatal: the corrupt value has not left the core). A double-bit error in one word is not
detected.

Qualification (``elm_issue``, register-read stage). A port's flag counts only for a source the
micro-op uses from that file (``rs*_type``), for a micro-op that leaves the stage valid (not
cancelled behind a load whose speculative wakeup failed, not killed by a branch or a flush: a
cancelled micro-op may read a register that has not been written yet), and not for an FP
operand that takes the FMA result bypass (the array word read is stale).

Reaction. Per file, the lowest flagged read port of the cycle gives one event, registered at
the end of the register-read cycle *d*: ``err.valid`` in *d* + 1, ``uncorrectable = 1``,
``addr`` = the physical register, ``syndrome`` = the read port, ``uncontained = 0``. Other
flagged ports of the same cycle are not recorded separately (their micro-ops still trap; a
later read of the same register flags again). The reading micro-op takes the precise
hardware-error exception (``ExcHardwareError``, 19, the cause of the D-cache's double-bit load
error):

* an integer-queue micro-op (ALU, branch, CSR, multiply, divide) is issued with
  ``uop.exc_valid`` and ``exc_cause = ExcHardwareError``; ``elm_exec`` completes it in EX with
  that exception and ``tval`` 0, makes no CSR access or SFENCE for it and does not start a
  multiply or divide; a branch still resolves. The trap is taken when it reaches the ROB head,
  with ``mepc`` its PC;
* a memory-queue micro-op (address or store data) or an FPU micro-op: the load-store unit's and
  the FPU's completions carry no hardware-error cause, so the event has ``trap = 1`` and the
  unit requests the exception at the ROB head ("Precise hardware-error request"): ``mepc`` is
  the oldest instruction not yet retired, the reader or an older one, ``mtval`` the physical
  register. The request follows its reader: it is shown to commit only once no branch older
  than the reader is unresolved, and a commit flush (the trap of an integer-queue reader of the
  same register, for example) or a mispredict that squashes the reader drops it. The event
  carries, per file, the AND of the branch masks of the memory and FPU micro-ops that flagged
  in the cycle (``elm_issue`` ``rf_err_mask_o``, after the register-read cycle's resolution):
  the masks of micro-ops in flight nest, so that is the oldest reader's. The reader cannot
  retire first: the request is valid in *d* + 2 with no branch unresolved, and the reader, at
  the earliest, completes in *d* + 3; under an unresolved branch the reader retires after the
  branch, whose resolution broadcast comes in the cycle its completion reaches the ROB (both
  registered in ``elm_exec``), so the request is shown from the cycle in which commit may
  first see the branch done. A device load at the ROB head whose address register failed may
  still make its device read before the trap (an at-head access is not interruptible).

The record and ``fault_uncorrected_o`` follow the event: written at the end of *d* + 3, the
output high from *d* + 4; with every source of ``elm_core``'s unit (``NumSrc`` = 8) waiting,
at most *d* + 11, inside the 16 cycles of the requirement. The exception is precise and is
taken when the reader (integer queue) or the ROB head (others) may trap, like every
exception.
A corrupt register traps at every read until it is written, in the trap handler too, so a
handler that saves the interrupted registers can trap again; the interrupted program is not
resumed after a register-file error.

Injection. While ``rf_inj_o[f].arm`` is high, the next write of physical register
``preg`` (any write port) stores its word with bit ``bit0`` (and ``bit1`` with ``double_flip``)
of {parity, data} inverted (0-63 data, 64 parity, 65 and up nothing), and the file raises
``rf_inj_fire_i[f]`` in that cycle. A register number beyond the file, or integer register 0,
never fires. Software cannot see which physical register an architectural register uses; a
test arms one register after the other and writes registers until a trap comes
(``safety_rf_inject``).

Timing (estimates, not measured). The register-read cycle starts from the RF-stage register
(the physical register numbers). Data: the NumRegs:1 read multiplexer of 64 bits (128:1, seven
levels), then the bypass AND-OR over the write ports (the register-number compares run in
parallel with the array read), the operand select and the issue register. The parity flag
takes the same array read, then the 65-bit XOR tree (seven XOR2 levels, or four of XOR4), an
AND with the qualification (types and valid, known early) and either the issue register's
``uop.exc_valid`` (one more AND-OR) or the lowest-port priority encoder and the event
register (about five levels): about four gate levels more than the data path's bypass and
operand multiplexers, inside 2.5 ns next to a 64-bit add (about 1.5 ns). On the write side the
parity tree of the write port follows the write data (for an ALU result, after the ALU's add
and result multiplexer) and runs beside the bypass path that the same result already takes
into the register-read stage.

Bus response timeout
--------------------

``msafebto[15:0]`` drives ``bus_timeout_o`` from a flop; ``elm_core`` connects it to the bus
interface's ``timeout_i`` (which registers it again). 0 turns the timers off.

Commit watchdog
---------------

Core domain: a retire counter (8 bits) steps by one in every cycle with ``retire_i`` and
crosses to the reference domain through ``elm_gray_sync``. ``pause = wfi_i || core_halt_o``
is registered and crosses through ``elm_sync``. The timeout value ``msafewdt`` crosses through
``elm_handshake_sync`` after every write (a write during a crossing is sent again once the
cell is ready; it is offered only while the cell is ready, so its data never changes while
pending).

Reference domain: the watchdog is enabled once a value has arrived and while it is non-zero.
The counter is cleared while disabled or paused and whenever the synchronized retire count
differs from the value seen in the previous reference cycle (progress). Otherwise it counts
reference cycles; when it reaches the timeout it raises one pulse, which crosses back through
``elm_pulse_sync``, and holds until progress, pause or disable re-arms it. So the watchdog
fires after ``timeout`` to ``timeout + 1`` reference cycles without a retirement while the core
is not in WFI, plus 1 core + 2 reference cycles of crossing in, and 1 reference + 3 core cycles
back.

Core domain: the pulse sets the ``watchdog expired`` status flag and enters the watchdog
source's pending register as a fatal event (source 18, address 0), which records it, raises
``fault_fatal_o`` and, with FATAL_SAFE, requests the safe state.

Fatal output without the core clock. The reference domain has a fatal flop of its own for an
expiry that the core domain has not recorded yet, and hands the fault over to the core-domain
fatal flop only once that flop holds it:

* Expiry count (reference domain): a 3-bit counter steps at every expiry pulse.
* Record count (core domain): a 3-bit counter steps in every cycle in which a watchdog event
  sets the core-domain fatal flop: the update of the watchdog source's pending register, or
  an expiry joining a waiting watchdog event ("Records"). Each expiry therefore gives exactly
  one step. The counter's next value feeds ``elm_gray_sync`` (core to reference), whose source
  register thus steps at the same edge at which the fault flop sets.
* An expiry is outstanding while the two counts differ (the synchronized record count against
  the expiry count). A 7-bit loss counter counts reference cycles while an expiry is
  outstanding and is cleared while none is. When it reaches ``CoreLossCycles`` = 112, the
  reference-clock fatal flop sets; it clears when no expiry is outstanding any more, or on
  reset, and at no other time.

So ``fault_fatal_o`` (the OR of the two flops) rises ``CoreLossCycles`` + 1 = 113 reference
cycles (1.13 us at 100 MHz) after an expiry that the core domain does not record, with no
core-clock edge at all, wherever the core clock stopped: before the expiry reached the core
domain, or after it, with the event waiting in its pending register. And whenever the
reference-clock flop falls, the core-domain fatal flop has been set by the watchdog's own
event at least two reference cycles earlier: the output has no gap, and stays high until the
acknowledge of the core-domain flop ("Fault outputs and acknowledge"), on every clock ratio
inside the crossing limits below and across a stop and restart of the core clock at any of
them.

Bound with the core clock running: from the expiry pulse, 1 reference cycle to the expiry
crossing's toggle, 3 core cycles to the pulse in the core domain, at most ``NumSrc`` + 2 core
cycles to the record ("Records", latency; ``NumSrc`` at most 14), and 3 reference cycles back:
4 reference + 19 core cycles, 99 reference cycles with the slowest core clock of the limits (a
fifth of the reference clock), about 9 at the shipped 400 and 100 MHz. That is below 112, so with a
running core clock the flop never sets and the output is the core-domain flop's alone. When the
core clock stops after an expiry and restarts (at any ratio inside the limits), the reference
flop holds the output; the expiry reaches the core domain within 3 core cycles of the restart
(or is already waiting), its event sets the core-domain flop within ``NumSrc`` + 2 further core
cycles, and the flop falls 2 to 3 reference cycles after that. ``msafestat[14]`` shows the
core-domain flop.

The counts cannot wrap inside a crossing window: expiries are at least ``WdtMinTimeout`` (16)
reference cycles apart and need a retirement in between, and each is recorded within the bound
above, so at most two are outstanding at once (an expiry whose record waits behind other
sources, and the next).

Resets: every reference-domain flop of the watchdog, and the reference side of its crossing
cells, is reset by ``rst_ref_ni`` or by the core reset, combined and released synchronously to
``clk_ref_i`` (``elm_rst_sync``). Resetting the core alone therefore resets the watchdog too: it
is disabled (no timeout value has arrived) until software writes ``msafewdt`` again, and it
cannot expire while the core is held in reset.

Crossing limits: the 8-bit Gray counter is read correctly while fewer than 256 core cycles
pass in 3 reference cycles (core clock below about 85 times the reference clock); the pulse
synchronizer needs its pulses 3 core + 1 reference cycles apart, which the minimum timeout of
16 reference cycles guarantees for any core clock above a fifth of the reference clock. The
shipped pair (400 MHz, 100 MHz) is inside both. ``rst_ref_ni`` is asserted only together with
``rst_ni`` (the crossing cells need both sides reset together); ``rst_ni`` alone may be
asserted, as it also resets the watchdog's reference side.

Fault outputs and acknowledge
-----------------------------

Each fault output is a flop (``fault_fatal_o`` also the watchdog's reference-clock flop above).
It is set by the update of an event of its severity (recorded, counted or lost to overflow) or
by an event joining a waiting one of its source, and cleared by the rising edge of its
acknowledge (the acknowledge input is registered once for the edge detection). The
acknowledge may be a pulse of one or more cycles, or a level that falls again after the output
has fallen. An event in the cycle of the acknowledge edge keeps the output high. A held-high
acknowledge does not clear later events: each needs a new rising edge.

Every output, once high, stays high until an acknowledge edge: no output falls without one.
The acknowledges are sampled on ``clk_i``. For ``fault_fatal_o``:

* with the reference-clock flop clear (the normal case), it falls at the acknowledge edge,
  like the other outputs;
* while the reference-clock flop is set (the core clock stopped after an expiry), an
  acknowledge edge clears only what the core-domain flop holds at that edge. An edge sampled
  before the watchdog's event has set the core-domain flop (the core-domain flop is set
  ``NumSrc`` + 5 core cycles after the core clock restarts at the latest) does not clear the
  watchdog's fault: the output stays high and needs a new acknowledge edge. An edge after that
  clears the core-domain flop, and ``fault_fatal_o`` falls when the reference-clock flop has
  handed over, at most 3 reference cycles after the core-domain flop set (so an acknowledge 16
  core cycles or more after the restart of the core clock lowers the output within 3 reference
  cycles).

A safety manager therefore acknowledges a fatal fault raised while the core clock was stopped
after the core clock has run again for 16 cycles, or acknowledges again while the output is
still high.

Precise hardware-error request
------------------------------

``hw_err_req_t``: ``valid`` and ``tval`` (64 bits: the event's address, zero-extended).
Any array event with ``uncorrectable && trap`` in cycle *d* sets a request at the end of *d*
(lowest port first, independent of the record queue), with its address. An event of a register
file (source 8 or 9) belongs to the micro-op that read the register and follows its fate; the
others (dirty data lost: a tag-parity error in a dirty line, a double-bit word written back)
belong to no instruction. A register-file event carries its oldest reader's branch mask
(``err_br_mask_i``, "Register files"); the unit applies the cycle's ``br_update_i`` to it and
holds the result with the request (``hw_err_mask_q``), clearing the bit of every branch that
resolves. ``valid`` is high while a request is held with that mask zero (a register flop
beside the request): a register read's request waits while a branch older than its oldest
reader is unresolved, and is shown at once when there is none. While a request is held a
second such event does not replace the first (it is recorded); a second register-file event
ANDs its mask into the held one (so the request waits for the older of the readers). The
request ends at the edge of ``hw_err_ack_i``; a register read's request also ends at the edge
of ``flush_i``, which squashes its reader (it reads the register again if it executes again),
and at the edge of a mispredict (``br_update_i`` with ``mispredict``) whose branch is in the
held mask, which squashes every reader. A register-file event in the cycle of ``flush_i``, or
whose mask has that cycle's mispredicted branch, sets no request: the issue unit registers its
event (read in RF, event one cycle later), so its reader read in the cycle before and is
squashed; the issue unit reads no register in a flush cycle, so no register-file event comes in
the cycle after it. Any other event in the cycle of ``hw_err_ack_i`` or of that drop sets a new
request. So a register-file event in the cycle of ``hw_err_ack_i`` is dropped by the trap's
flush in the next cycle, and only an event of no instruction is taken again at the handler. An
event of no instruction while a register read's request waits makes that request one that no
squash ends, shown at once (its ``tval`` stays the register).

Commit behaviour (``elm_commit``, inputs ``hw_err_i`` and ``hw_err_tval_i``, output
``hw_err_ack_o``): while ``hw_err_req_o.valid`` is high, commit
takes an exception with cause ``ExcHardwareError`` (19, ``mcause[63] = 0``) before the
instruction at the ROB head, at the first cycle in which the head is interruptible by the
interrupt rules of ``doc/units/commit.rst``; ``epc`` is the head's PC, ``tval`` is
``hw_err_req_o.tval``; the trap goes to M (``medeleg`` bit 19 is not writable). It ranks above
every interrupt. A WFI waiting at the head retires as for a pending interrupt and the trap is
taken before the next instruction. With an empty ROB the request waits for the next instruction
to reach the head. Commit pulses ``hw_err_ack_i`` in the cycle it decides the trap (cycle *t*
of its flush protocol); the unit drops ``valid`` at that edge.

Latency: ``valid`` in *d* + 1 (a register read's: with no branch older than its reader
unresolved, else the cycle after the last of them resolves); with the head interruptible,
commit decides the trap in the same cycle (``hw_err_i`` comes from the unit's flop and enters
commit's head-event choice directly) and flushes in *d* + 2. A head that cannot be interrupted
(an incomplete memory-queue micro-op, an at-head access under way) delays the trap until it
completes: bounded by the bus response timeout when one is set (the access is answered with
SLVERR after ``msafebto`` cycles and completes), not bounded with the timers off (a lost
response keeps the head access open; the commit watchdog then reports the hang as fatal). The
design meets the requirement's 16 cycles for the record and the uncorrected output on every
path (next section); the exception is precise and is taken by commit at the first cycle the
head may trap, as every exception; in the cases listed there it misses the 16 cycles.

The 16-cycle bound per path
---------------------------

Requirement (use case 2): a double-bit error in dirty data or a register raises a precise
hardware-error exception, a record and the uncorrected output within 16 cycles of detection.
Detection (cycle *d*) is the cycle in which the owner's check finds the error. The bound that
this unit meets for every path is the record and the fault output of the event's severity;
the hardware-error request (``hw_err_req_o``) of a ``trap`` event is raised within it too, and
the exception is taken as the previous section says.

From the event on ``arr_err_i`` (cycle *e*): record written at the end of *e* + 2 and the output
high from *e* + 3 when no other source waits; at most *e* + 2 + ``NumSrc`` when every source
waits ("Records"). In ``elm_core`` ``NumSrc`` = 11 (8 array ports, timeout, write-back error,
watchdog), so the output is high by *e* + 13.

======================================  =====  ==================  ==============================
Path (``elm_core``)                     *e*    output high by      exception
======================================  =====  ==================  ==============================
D-cache load reads a double-bit word    d + 1  d + 4, at most      the load completes with
of a dirty line (DC2)                          d + 14 (uncorr.)    ``ExcHardwareError``; taken
                                                                   when it is the ROB head
D-cache store drain or AMO write        d + 1  d + 4, at most      none at the merge: the word
merged into a double-bit word of a             d + 14 (uncorr.)    stays poisoned, its next load
dirty line (DC2)                                                   traps (row above) or its
                                                                   write-back reports it (below)
D-cache tag parity with a dirty way     d + 1  d + 4, at most      the load that missed, else the
(DC2, FENCE.I sweep or snoop)                  d + 14 (uncorr.)    head request (``trap``), d + 2
D-cache write-back of a dirty line      d + 2  d + 5, at most      head request (``trap``, set
with a double-bit word (the beat is            d + 15 (uncorr.)    by ``elm_core``, below), valid
decoded as it is sent)                                             in d + 3, ``tval`` the word's
                                                                   physical address
Register-file parity (register read)    d + 1  d + 4, at most      integer-queue reader: its own,
                                               d + 14 (uncorr.)    when it reaches the ROB head;
                                                                   memory or FPU reader: head
                                                                   request, valid in d + 2, or
                                                                   the cycle after the last
                                                                   older branch resolves
Bus response timeout (expiry)           d + 1  d + 4, at most      the requester's SLVERR answer
                                               d + 14 (uncorr.)    (access fault or bus-error
                                                                   interrupt)
Write-back bus error (B delivered)      d + 1  d + 4, at most      bus-error interrupt
                                               d + 14 (uncorr.)
Commit watchdog (expiry in the core     d      d + 3, at most      none (fatal; FATAL_SAFE
domain)                                        d + 13 (fatal)      requests the safe state)
I-cache parity, MMU check codes         d + 1  d + 4, at most      none (corrected: refetch or
                                               d + 14 (corr.)      re-walk)
Register-file parity read by a memory   d + 1  d + 4, at most      head request, valid in d + 2;
or FPU micro-op while the ROB head is          d + 14 (uncorr.)    head load waiting for its
a load whose AXI read is outstanding                               refill: trap decided in d + 3
(``safety_hwerr_head_*``)                                          with no branch older than the
                                                                   reader unresolved; device load
                                                                   already sent: when it
                                                                   completes (below; not within
                                                                   16 cycles)
======================================  =====  ==================  ==============================

Every path meets the 16 cycles for the record and the output; the longest is the D-cache
write-back path, *d* + 15 with all eleven sources waiting at once. The exception does not meet
them behind a device load at the ROB head, for a memory or FPU reader under a branch that waits
for memory, or for an integer-queue reader behind an older instruction that waits for memory
(below). The *e* column is the owner's: the D-cache registers its event once (twice for the
write-back buffer's, whose decoders sit on the outgoing beat), ``doc/units/dcache.rst``; the
register files register theirs once ("Register files"); the bus interface registers its
timeout event once (``doc/units/biu.rst``).

Hardware-error exception behind a stalled head access. The requirement's 16 cycles name the
exception too; the exception is precise, so it waits until the ROB head may trap ("Precise
hardware-error request"), and the bound the design gives for a register-file error read by a
memory or FPU micro-op while the head is a load whose read is outstanding is:

* a cacheable load waiting for its refill: the head is interruptible; the request (valid in
  *d* + 2) withdraws the head permission and commit decides the trap in *d* + 3, before the
  load (``mepc`` the load), which executes again after the handler. Within 16 cycles when no
  branch older than the reader is unresolved; under one (a branch on that load, for example),
  the trap follows the branch's resolution, so not within 16 cycles when the branch waits for
  memory;
* a device load already sent: not interruptible. The trap waits for the load to complete. With
  its data, the load retires and the trap follows at the next head: the response's latency
  after the detection plus a few cycles. With the read lost and ``msafebto`` = *T*, the load
  completes with its access fault about *T* cycles after its address (the AXI model's window,
  *T* - 4 to *T* + 32); that trap's flush squashes the reader and so ends its request, and
  the hardware-error exception comes only when the reader reads the register again after the
  access fault's handler has returned (a handler that does not return there gets no
  hardware-error exception for that detection; the record and the output have been raised).
  With the timers off, not bounded (the commit watchdog reports the hang as fatal). Not within
  16 cycles.

An integer-queue reader takes its own exception when it reaches the ROB head ("Register
files"), so behind an older instruction that waits for memory (a load miss, for example) the
exception comes that instruction's memory latency plus a few cycles after the detection: not
within 16 cycles.

Measured (``run_tests.py --top-only --filter safety_hwerr_head``, both configurations; the
figure is ``elm_tb_fault_latency``'s, from the first detection to the cycle commit decides the
hardware-error trap): a cacheable head load whose refill is answered 600 cycles late
(``safety_hwerr_head_miss_late``) 3 cycles in both configurations; a device load answered 600
cycles late (``safety_hwerr_head_dev_late``) 537 cycles (Management) and 550 (Application); a
device load whose read is lost with ``msafebto`` = 256 (``safety_hwerr_head_dev_lost``, the
access fault 266 cycles after the read's address) 429 (Management) and 433 (Application),
2 cycles after the reader's second read; the same read lost with the timers off and
``msafewdt`` = 256 (``safety_hwerr_head_dev_wdt``) not taken in the 968 (Management) and 969
(Application) cycles from the detection to the safe-state halt that the watchdog's fatal fault
requests. The record and ``fault_uncorrected_o`` came 4 cycles
after each detection. While the request is pending commit retires only the ROB head (a
completed device load there, which cannot be interrupted, retires alone), so the instruction
behind it, the reader or an older one, takes the exception and the reader never retires first
("Register files"; ``a_hw_err_head_only`` in ``elm_commit``). These figures are known failures
(``dv/tests/known_fail.list``).

Write-back of a double-bit word (dirty data that no instruction reads). The D-cache marks the
event ``uncontained`` (the word has left in the write-back burst). ``elm_core`` gives it to
this unit as an uncorrected event with ``trap`` set instead: the error is in dirty data, so the
requirement's reaction applies (a precise exception, a record, the uncorrected output), and
the exception with ``mtval`` = the physical address of the word tells software which line's
data is lost. The corrupt word itself still reaches the L2 in the burst (AXI4 has no poison
signal, and the write-back buffer decodes each beat as it sends it); ``doc/known_issues.rst``
lists this. No other source of ``elm_core`` sets ``uncontained``; the watchdog is the only fatal
source there.

Safe-state sequencing
---------------------

Request: ``safe_state_req_i`` (a level) or the fatal request latched by a fatal event while
``msafectl.FATAL_SAFE`` is set (held until reset).

=============  ==========================================================================
State          Behaviour
=============  ==========================================================================
SafeRun        outputs low. Request high: to SafeQuiesce.
SafeQuiesce    ``core_halt_o`` and ``bus_quiesce_o`` high (flops). The bus interface grants no
               new AR or AW (transactions already accepted finish, with their W beats);
               the front end issues no new fetch; commit retires nothing and takes no trap
               or interrupt. Once ``bus_idle_i`` has been high in two consecutive cycles of
               this state: to SafeGranted (the first cycle of the state is never used, so a
               bus interface that registers ``quiesce_i`` once still cannot open a
               transaction behind the check). Request low: to SafeRun.
SafeGranted    ``safe_state_grant_o`` high (flop), halt and quiesce stay high. Request low:
               to SafeRun (all three fall; the core resumes). ``bus_idle_i`` falling here is
               a design error (asserted); the unit then returns to SafeQuiesce.
=============  ==========================================================================

Grant latency: two cycles after ``bus_idle_i`` has risen in SafeQuiesce, and three cycles after
entering SafeQuiesce when the bus interface is idle already. The bus interface bounds the wait
(``doc/units/biu.rst``, "Safe-state drain and abandoned transactions"): with ``bus_quiesce_o``
high it grants nothing new, lets the open transactions finish, answers a timed-out one with
SLVERR, and ``BiuDrainCycles`` (1,024) cycles after the quiesce began abandons every
transaction still waiting for the slave, with the timers on or off; each abandoned transaction
is reported as a bus timeout (source 16, with its address). Its ID stays quarantined and a
late response is discarded, but ``idle_o`` does not wait for it. So the grant comes at the
latest about 1,024 + 100 cycles after the request, with no transaction the core still waits
for. With the timers off, a lost response first stops retirement; the watchdog then raises
the fatal fault, the fatal request (FATAL_SAFE) starts the quiesce, and the grant follows
after the drain bound.

What is open at the grant. The grant means: the core is halted, the bus interface grants no
new AR or AW, and no transaction remains that the core waits for. The transactions still open
on the AXI4 master at that point are exactly the quarantined IDs of the bus interface: each
timed out (its response timer ran out) or was abandoned at the drain bound, its requester
inside the core has been answered with SLVERR and recorded (source 16), and its late response
has not arrived. The bus interface lists them on ``open_ids_o``, which ``elm_core`` drives out
as ``axi_open_ids_o`` (one bit per external AXI ID, ``doc/units/biu.rst``, "Open IDs"): while
``safe_state_grant_o`` is high, a set bit is such a transaction, and no bit set means no AXI
transaction is open at all. A listed ID may still have its AR, AW or W beats (or the fill
beats of a sunk write) valid on the master, not yet accepted by the slave; a late response
clears its bit (the core accepts and discards it) and never sets a bit again. No bit rises
while the grant is high (nothing new is granted under the quiesce). With no response lost,
every bit is clear at the grant: with the timers off the bus interface waits for every
response up to the drain bound; a transaction that timed out earlier and whose late response
arrives before the grant is freed too. What the interconnect must do with the listed IDs is
in ``doc/integration.rst`` ("Fault reporting and safe state").

The watchdog is paused while ``core_halt_o`` is high.

Clock crossings
---------------

Only the watchdog crosses: retire count and record count (``elm_gray_sync``, core to
reference), pause (``elm_sync``, core to reference), timeout value (``elm_handshake_sync``, core
to reference) and expiry (``elm_pulse_sync``, reference to core). Nothing else in the unit uses
``clk_ref_i``; the fatal output is the OR of a core-clock and a reference-clock flop ("Commit
watchdog").

Timing inside 2.5 ns (estimates, not measured)
----------------------------------------------

* Selection: round-robin over at most 14 pending bits (two priority scans), one-hot AND-OR of
  the 71-bit event: about 10 gate levels, into the update register.
* Update: eight 61-bit equality compares (XOR and a 6-level AND tree), an 8-bit priority
  encoder for the free record, 16-bit saturating increment, record write enables: about 14
  gate levels, from flops to flops.
* CSR read: 12-bit address decode and the 8:1 record multiplexer (by ``msafesel``, a flop) in
  parallel, then a 9:1 AND-OR: about 8 gate levels, combinational into the CSR file's read
  multiplexer and ALU 0.
* Watchdog: a 32-bit equality compare and increment per reference cycle (10 ns).

What the tests must show
------------------------

* Record allocation: events from every source fill records lowest-free first with count 1,
  severity, source, address and syndrome as specified; a repeat of the same source and address
  counts (and saturates at 65535); a repeat with a higher severity raises the record's
  severity; the ninth distinct event sets ``overflow`` and changes no record; clearing a
  record frees it for the next allocation.
* Simultaneous events on every source are all recorded, each within 16 cycles; an event on a
  source whose pending register is full joins the waiting event (the record's count includes
  it, its severity reaches the record and its fault output), and sets ``merged``.
* Every CSR: reset values, read-back of RW fields, WARL of ``msafewdt``, illegal writes to
  read-only addresses, illegal unimplemented addresses, CSRRS/CSRRC semantics, ``msafeclr``.
* Fault outputs: set per severity, cleared by an acknowledge pulse and by a level; an event in
  the acknowledge cycle keeps the output high; a held acknowledge does not clear a later event.
* Injection: ARM raises only the selected ``inj_o[id].arm`` with the fields; ``inj_fire_i``
  clears it at the next edge and sets FIRED; ARM = 0 disarms.
* MMU arrays (IDs 4-7; top level, ``doc/units/mmu.rst``, "Error protection and fault
  injection"): a single- or double-bit injection leaves the trace identical to Spike and
  gives one corrected record with the source, the entry index (L2 TLB: set and way) and the
  code syndrome; ``fault_corrected_o`` rises.
* Hardware-error request: a ``trap`` event raises ``hw_err_req_o`` in the next cycle with its
  address, held until ``hw_err_ack_i``; a register-file event's request also ends at
  ``flush_i``, and one in the cycle of ``flush_i`` raises none.
* Watchdog with the two clocks at unrelated frequencies (400 and 100 MHz, and other ratios
  inside the limits): retirements keep it quiet; no retirement for the timeout fires one fatal
  record; WFI and halt pause it; timeout 0 disables it; a new timeout written while counting
  takes effect; with the core clock stopped after the timeout is programmed, ``fault_fatal_o``
  rises within the timeout plus 120 reference cycles; a core reset held longer than the timeout
  (reference clock running) gives no expiry.
* A bus timeout record carries the transaction's address and ``{write, port, id}`` in its
  syndrome; a write-back error record the AWADDR.
* Safe state: request, halt and quiesce, grant only after the bus is idle two cycles, release
  on request low; fatal with FATAL_SAFE enters safe state without the external request.
* Fatal held until its acknowledge across a stopped core clock: with the timeout programmed,
  the core clock stopped (before or after the expiry reaches the core domain) and restarted at
  each ratio of the crossing limits (a fifth of the reference clock, i.e. 20 MHz against
  100 MHz, the shipped 400 MHz, and about 85 times), ``fault_fatal_o`` rises within the timeout
  plus 120 reference cycles, never falls (sampled on both clocks and at every change) before an
  acknowledge edge sampled after the watchdog's event set the core-domain flop, and falls
  within 3 reference cycles of that edge; an acknowledge given while the core clock is stopped
  leaves it high; with the core clock running at those ratios the reference flop never sets.
  A copy of the RTL whose reference flop clears when the expiry reaches the core domain, before
  its record, shows the gap (about 70 ns at 20 MHz).
* Grant and open IDs (top level, timers on and off, a dropped read and a dropped write-back):
  at the grant ``axi_open_ids_o`` is exactly the set of IDs whose response has not come
  (compared with the AXI model's open transactions); with every response delivered it is 0; a
  late response after the grant clears its bit and the grant stays high.
* AxPROT (top level and BIU bench): every AR and AW on the master has the value of
  ``doc/units/biu.rst``, "AxPROT", for its port: I-cache refills ``3'b111``, D-cache refills and
  write-backs ``3'b011``, device accesses ``3'b01p`` with *p* = 0 from U mode (and from M mode
  with MPRV and MPP = U), 1 from S and M.
* The 16-cycle bound per path: for each row of "The 16-cycle bound per path", the record and
  the output of its severity by the figure given, with all sources waiting; at the top level a
  double-bit injection into a dirty D-cache line that is then written back gives an
  uncorrected record (source 3, the word's address), ``fault_uncorrected_o`` and the
  hardware-error exception with that ``mtval``; no fatal record.
* Reset from X: every output known after reset.

Integration in elm_core
-----------------------

``elm_core`` instantiates the unit with ``NumErrPorts = 8`` and connects:

====================================  ==============================================================
Unit port                             Connection
====================================  ==============================================================
``csr_req_i``, ``csr_view_o``         ``elm_csr`` ``safe_req_o``/``safe_view_i`` (through
                                      ``elm_commit`` ``safe_csr_req_o``/``safe_csr_view_i``): the
                                      CSR file forwards 0x7C0-0x7FF, selects the addressed word of
                                      the view on its read multiplexer and ORs the window's
                                      ``safe_csr_illegal`` into its own result
``arr_err_i[0]``                      I-cache ``err_o``; source 0 (tag) when ``syndrome[4]`` is
                                      set, else 1 (data); ``uncontained = trap = 0`` (a parity error
                                      is always recovered by refetch)
``arr_err_i[1]``                      D-cache ``err_o`` (the D-cache builds the event itself:
                                      array, ``uncontained``, ``trap``), except that an event
                                      with ``uncontained`` (a double-bit word in a write-back)
                                      is given with ``uncontained = 0`` and ``trap = 1``
                                      ("The 16-cycle bound per path")
``arr_err_i[2]``                      ``elm_mmu`` ``err_o``: L2 TLB check code (source 6)
``arr_err_i[3]``, ``arr_err_i[4]``    ``elm_issue`` ``rf_err_o[0]``/``[1]``: sources 8 and 9,
                                      ``uncontained = 0``, ``trap`` = ``rf_err_trap_o`` (a
                                      memory or FPU micro-op read the register)
``err_br_mask_i[3]``, ``[4]``         ``elm_issue`` ``rf_err_mask_o[0]``/``[1]``; the other
                                      ports 0
``br_update_i``                       ``elm_exec`` ``br_update_o``
``arr_err_i[5]``                      ``elm_mmu`` ``itlb_err_o``: instruction micro-TLB (source
                                      4)
``arr_err_i[6]``                      ``elm_mmu`` ``dtlb_err_o``: data micro-TLB (source 5)
``arr_err_i[7]``                      ``elm_mmu`` ``wc_err_o``: walk cache (source 7). Ports 2, 5,
                                      6 and 7: ``uncontained = trap = 0``; every MMU error is
                                      corrected, recovered by invalidating the entry and
                                      translating again (``doc/units/mmu.rst``, "Error
                                      protection and fault injection")
``bus_timeout_i``                     ``elm_biu`` ``timeout_o``
``wb_err_i``, ``wb_err_addr_i``       ``elm_biu`` ``b_err_o`` of the write-back port (a slave B
                                      with SLVERR/DECERR delivered to the D-cache's write-back
                                      requester, registered) and ``b_err_addr_o`` (its AWADDR)
``bus_timeout_o``                     ``elm_biu`` ``timeout_i``
``bus_quiesce_o``                     ``elm_biu`` ``quiesce_i``: no AR or AW grant while high
``bus_idle_i``                        ``elm_biu`` ``idle_o``
``inj_o``, ``inj_fire_i``             arrays 0-3: the I-cache's and the D-cache's tag and data
                                      hooks; arrays 4-7: ``elm_mmu`` ``inj_i``/``inj_fire_o``
                                      (instruction and data micro-TLB, L2 TLB, walk cache:
                                      the next entry written); every other array ID is left
                                      open and never fires
``rf_inj_o``, ``rf_inj_fire_i``       ``elm_issue`` ``rf_inj_*_i``/``rf_inj_fire_o`` (the two
                                      register files; a register field past ``PregWidth`` bits
                                      does not arm)
``retire_i``                          OR of ``elm_commit`` ``retire_o[k].valid``
``wfi_i``                             ``elm_commit`` ``wfi_o`` (a completed WFI waits at the head)
``hw_err_req_o``, ``hw_err_ack_i``    ``elm_commit`` ``hw_err_i``, ``hw_err_tval_i``,
                                      ``hw_err_ack_o``
``flush_i``                           ``elm_commit`` ``flush_o``
``core_halt_o``                       ``elm_commit`` ``halt_i`` (no head event: nothing retires, no
                                      trap or interrupt) and the fetch port: the I-cache request
                                      and ready are both held low, so the front end issues no new
                                      fetch
fault and safe-state ports            the ``elm_core`` ports of the same names
``clk_ref_i``, ``rst_ref_ni``         ``elm_core`` ``clk_ref_i`` and its reset after
                                      ``elm_rst_sync``
====================================  ==============================================================

Software: ``sw/elm_safety_regs.h`` (register addresses and fields) and ``sw/elm_safety.c`` with
``sw/elm_safety.h`` (a small machine-mode driver: records, clear, injection, timeouts).

What is built
-------------

Built and integrated in ``elm_core``: everything above, with these exceptions (not yet):

* Injection hooks exist in the I-cache and D-cache tag and data arrays (IDs 0-3), in the MMU
  arrays (IDs 4-7: micro-TLBs, L2 TLB, walk cache, each with its check code and events) and,
  through ``msafeinjx``/``msafeinjf``, in the two register files. The ROB (ID 10) has no error
  check or hook. The D-cache builds its own events (array, ``uncontained``, ``trap``;
  ``doc/units/dcache.rst``).
* Register files ("Register files"): parity, the checks at every read port, the event per file,
  the exception of integer-queue readers through ``elm_exec`` and the head trap for memory and
  FPU readers, and the injection registers are built. Run: the unit bench (the two injection
  registers: reset, read-back, ARM, fire, FIRED, random traffic against the model) and the
  top-level test ``safety_rf_inject`` (see "Checked").
* The bus timeout record's address, the write-back error address, the merge of events into a
  waiting one, the watchdog's reference-clock fatal path and its reset by the core reset are
  built. Run: the unit bench (``dv/unit/safety``, ``run_tests.py --unit-only --filter safety``):
  26 of 26 pass. Its reference model raises, for an event that joins a waiting one, that
  event's own fault output at capture and the first event's at the update ("Records"); a copy
  of the RTL whose update raises the output of the highest severity instead fails
  ``safety_app_rand_1..3``, ``safety_mgmt_rand_1..2`` and others (``fault output 0: expected
  1, got 0`` and ``msafestat`` mismatches). Earlier, on a copy with ``CoreLossCycles`` set to 8
  instead of 32, ``safety_app_rand_3`` (core clock 100 MHz, reference clock 369 MHz) failed:
  the reference-clock fatal flop set while the core clock ran. Not run: a top-level test that
  stops the core clock or resets the core alone (the top-level testbench has neither).
* Fatal hand-over, open IDs at the grant, AxPROT and the per-path bound (this revision).
  Built: the record count and its Gray crossing, the 7-bit loss counter with
  ``CoreLossCycles`` = 112, the assertions ``a_fatal_held_until_ack`` (``fault_fatal_o`` falls
  only after an acknowledge edge later than its last set, checked at each fall of the output),
  ``a_ref_release``, ``a_outstanding_bound`` (``elm_safety_wdt``) and ``a_corr_bound``,
  ``a_uncorr_bound``, ``a_fatal_bound`` (every event's output within *e* + 2 + ``NumSrc``), and
  in ``elm_core`` the write-back event's mapping with ``a_dc_wb_err_trapped``. Run: the unit
  bench, 26 of 26 pass (``run_tests.py --unit-only --filter safety``; its model was not
  changed: with a running core clock the core-domain timing is as before). The unit bench has
  no test that stops the core clock yet ("What the tests must show" lists it); a bench of the
  unit that stops the core clock for 4 us around an expiry (timeout 200 reference cycles,
  100 MHz reference clock, 400 MHz before the stop) and restarts it with a half period of
  25,000, 1,250 and 59 ps (20 MHz, 400 MHz, about 85 times the reference clock), once with the
  stop before the expiry and once in the expiry's core cycle, saw ``fault_fatal_o`` high with
  the clock stopped (reference flop set 1.13 us after the expiry), high until the acknowledge
  in all six runs, and low after it. On a copy of the RTL whose record count steps when the
  expiry reaches the core domain (before its record, as the previous revision's return did),
  the same bench at 20 MHz fails ``a_fatal_held_until_ack``: the reference flop falls 71 ns
  before the core-domain flop sets, in both stop positions; at 400 MHz the fall comes after
  the set and nothing fails, which is why the check needs the slow restart. A copy whose
  record arbiter never advances (fixed priority) fails ``safety_app_latency`` (the model:
  ``fault output 0: expected 0, got 1``, cycle 398) and, on a bench of the unit with ten
  sources sending uncorrected events every cycle and one corrected event on the eleventh,
  ``a_corr_bound`` (the correct RTL raises the corrected output in time there). The BIU copies
  are in ``doc/units/biu.rst``, "What is built". Top level, Application configuration
  (``run_tests.py --top-only --cfg application``): ``--filter fault_`` 6 passed, 0 failed
  (``fault_lost_wdt``: safe state granted 1,033 cycles after the fatal fault, as before, with
  the dropped read left open); ``--filter safe`` 6 passed, 0 failed (``safety_csr``,
  ``safety_ic_parity``, ``safety_ic_inject``, ``safety_rf_inject``, ``safety_mmu_inject``,
  ``irq_random_safe``); ``rv64i_alu`` passed. Management configuration: ``--filter fault_``
  5 passed and the listed known failure ``fault_lost_walk`` (302 cycles, as before);
  ``--filter safe`` 6 passed; ``rv64i_alu`` passed. Every AR and AW of these runs went through
  ``a_ar_prot`` and ``a_aw_prot`` and every cycle through ``a_open_listed`` and
  ``a_open_idle``. No top-level test checks ``axi_open_ids_o`` at the grant, stops the core
  clock, or injects a double-bit error into a dirty D-cache line that is then written back.
* The commit flush in the unit bench and the registered CSR view. The bench drives ``flush_i``
  (random flushes, the trap's flush after an acknowledge, register-file events in flush cycles)
  and its model follows "Precise hardware-error request"; it selects the addressed CSR from
  ``csr_view_o`` as the CSR file does. Run: ``run_tests.py --unit-only --filter safety``, 35 of
  35 pass; the top-level ``safety_`` tests pass in both configurations.
* The request following its reader (unit bench, ``+test=hwerr_br``: ``safety_app_hwerr_br``,
  ``safety_mgmt_hwerr_br``, ``safety_one_hwerr_br``; the random test drives branches too). The
  bench drives ``err_br_mask_i`` and ``br_update_i`` either like a core (unresolved branches in
  program order, readers' masks nested subsets, a mispredict removing the younger branches) or
  freely (random masks and broadcasts, masks on ports without a register-file event), and its
  model follows "Precise hardware-error request": a request held while its mask is non-zero,
  shown the cycle after the last bit resolves, dropped by a mispredict of a held bit and not of
  another, an event squashed in its own cycle, the AND of a later event's mask, an event of no
  instruction making the request unconditional, the pending bit the held request. Run:
  ``run_tests.py --unit-only --filter safety_``, 38 of 38 pass. Eleven planted bugs (deliberate
  test bugs, each in a scratch copy of ``rtl/safety/elm_safety.sv`` with its assertions removed,
  never in the product) were each caught by ``safety_app_hwerr_br`` and ``safety_app_rand_1``,
  and by the directed test's own checks alone: no drop at a mispredict; ``valid`` ignoring the
  mask; the held mask not resolved; OR for the merge; an event not squashed by its own cycle's
  mispredict; an event of no instruction keeping the mask; the new request's mask not
  resolved in its cycle; any mispredict dropping; the pending bit showing the shown request; the
  merge replacing the mask; a mispredict squashing events of no instruction. Two changes cannot
  be seen at the unit's ports and were not planted: clearing the bit of a mispredicted branch
  (the request is dropped anyway) and resolving the incoming mask in a merge cycle (the held
  mask is already resolved and the two are ANDed).

Checked:

* The unit alone in both configurations and with ``NumErrPorts`` 1, 2 and 11: Verilator
  ``--lint-only -Wall`` with ``lint/verilator.vlt``, slang; Verible format check.
* The whole core: ``make lint`` and ``make elab`` (Yosys: no latch, loop, undriven or multiply
  driven net) in both configurations, and the top-level tests
  (``dv/scripts/run_tests.py --top-only``): every test that passed before the integration
  still passes. New top-level tests, self-checking against the values of this document
  because Spike has no model of these registers: ``safety_csr`` (every register, field,
  reset value, the WARL of ``msafewdt``, the CSRRS/CSRRC forms and the illegal accesses from M
  and U mode), ``safety_ic_parity`` (register-only: single-bit injection into the I-cache data
  and tag arrays; refetch gives the right result, and a corrected record with the specified
  source, syndrome and line address appears) and ``safety_ic_inject`` (the same through the
  driver ``sw/elm_safety.c``). They pass in the Management configuration except
  ``safety_ic_inject``; ``dv/tests/known_fail.list`` gives the reasons (the Application
  configuration stops in reset for every top-level test; ``safety_ic_inject`` meets a
  load-store-unit assertion). A planted fault (the I-cache data injection made a no-op) makes
  ``safety_ic_parity`` fail.
* Not run at the top level: the watchdog expiry and the safe-state handshake (the testbench
  ends a test only through the program, which a halted core cannot reach), bus timeouts and
  write-back errors (the top-level testbench has no option that drops a response or answers
  a write-back with an error). They are left to the unit's own testbench
  (``dv/unit/safety``).
* Register files (``dv/scripts/run_tests.py``, both configurations): ``safety_rf_inject``
  passes; in the integer part the trap comes from an integer-queue reader (``mtval`` 0), in the
  FP part from the safety unit's head request (``mtval`` the register), each with its record
  and ``fault_uncorrected_o`` read in ``msafestat`` (the safety-manager model acknowledges
  after ``+safety_ack_delay`` cycles). A copy of the RTL whose ``elm_exec`` drops the
  exception of a marked micro-op fails it (``tb: program exit code 2``: no injection reached
  a trap). The unit bench covers both injection registers; a copy whose register-file fire
  does not clear ARM fails ``safety_app_inj`` (``register-file ARM cleared at the fire``).
  With the register files protected, the top-level tests whose names contain rv64, fp, sort,
  rand or safety (``run_tests.py --top-only --list``, without the scoreboard self-test) pass:
  Application 29 passed and the three listed ``irq_random*`` known failures, Management 29
  passed; ``make lint`` and ``make elab`` are clean; the unit tests of ``elm_exec``
  (``exec_ops_*``, ``muldiv_*``) pass; the issue unit bench gives 2 passed and its four listed
  known failures (memory-queue select order), as before.
  Not run: a test that injects into a register read by a memory micro-op, by the FPU's integer
  operand or by a multiply or divide, and a double-bit injection (not detected by parity).
* A register read's request that follows its reader (top level, both configurations):
  ``safety_rf_wrong_path`` (``doc/testplan.rst``) corrupts a register read by an integer-queue
  ADD (its own exception), whose handler then mispredicts into a register save whose stores
  read the corrupt register; the branch resolves long after the stores' reads (the load it
  waits for misses) or a few cycles after them (the load hits). Each variant must give exactly
  one hardware-error exception, with the record counting the wrong-path read. Revision 9f88535
  (the request ended only at a commit flush) fails it in both configurations, exit code 10: a
  second exception in the handler, ``mepc`` its load, ``mtval`` the register.
* MMU arrays (sources and injection IDs 4-7, ``doc/units/mmu.rst``, "Error protection and
  fault injection"): ``make elab``, the MMU unit testbench (8 of 8) and this unit's testbench
  (26 of 26) pass with the eight error ports, and so do the top-level tests ``safety_csr``,
  ``safety_ic_parity``, ``safety_ic_inject`` and ``safety_rf_inject`` in the Management
  configuration.
* Not run: synthesis and timing of the unit and of the register files (the figures above are
  estimates; a Yosys and ABC mapping of ``elm_prf`` alone for a measured read path did not
  finish in 30 minutes on the shared machine).
