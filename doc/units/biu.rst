Bus interface unit (elm_biu)
============================

The bus interface unit joins the core's four AXI4 requesters into the one AXI4 master of the
core. It allocates the external transaction IDs, arbitrates the address channels, sequences the
write data, routes responses back by ID, and answers a requester itself when the slave does not
respond within the programmed time.

.. contents::
   :local:

Files
-----

=======================  ==================================================================
File                     Contents
=======================  ==================================================================
``elm_biu_pkg.sv``       timeout event type, ID-table entry states
``elm_biu.sv``           top: register slices, ID selection, AR/AW arbitration with
                         registered grants, drain bound, idle, port and master assertions
``elm_biu_table.sv``     ID table (one entry per external ID), local-ID busy bits, response
                         timers, expiry selection, timeout event
``elm_biu_resp.sv``      R and B routing, error-response generation, discard of late
                         responses
``elm_biu_wseq.sv``      W-order FIFO, W slice, sinking of timed-out writes and their fill
                         beats
``biu.f``                file list in dependency order (after the common cells)
=======================  ==================================================================

Ports
-----

``elm_biu #(Cfg, NumPorts = 4, InstrPorts, PrivPorts, axi_req_t, axi_rsp_t)``. ``InstrPorts``
and ``PrivPorts`` are port masks (``NumPorts`` bits) for AxPROT (below): the ports that carry
instruction fetches, and the ports whose transactions each carry one access and take its
privilege from ``priv_i``. ``elm_core`` sets ``InstrPorts`` to the I-cache port and
``PrivPorts`` to the device port.

=================  ======  ==========================  =========================================
Port               Dir     Type                        Function
=================  ======  ==========================  =========================================
``clk_i``          in      logic                       core clock
``rst_ni``         in      logic                       asynchronous reset, active low
``port_req_i``     in      ``axi_req_t [NumPorts]``    one AXI4 slave port per requester
``port_rsp_o``     out     ``axi_rsp_t [NumPorts]``    responses to the requesters
``axi_req_o``      out     ``axi_req_t``               the AXI4 master (AW, W, AR, B/R ready)
``axi_rsp_i``      in      ``axi_rsp_t``               the AXI4 master (B, R, AW/W/AR ready)
``timeout_i``      in      ``logic [15:0]``            response timeout in cycles, 0 = timers off
``timeout_o``      out     ``biu_timeout_t``           one-cycle event: a transaction timed out
``quiesce_i``      in      logic                       safe state: grant no new AR or AW
``priv_i``         in      logic                       privilege of the device access at the
                                                       ROB head: 1 S or M, 0 U (AxPROT[0])
``b_err_o``        out     ``logic [NumPorts]``        a slave B with SLVERR/DECERR was delivered to
                                                       the port (registered, one cycle)
``b_err_addr_o``   out     ``axi_addr_t``              AWADDR of that write (valid with
                                                       ``b_err_o``)
``idle_o``         out     logic                       no transaction waited for: every external
                                                       ID free or abandoned (quarantined)
``open_ids_o``     out     ``logic [16]``              external IDs with a transaction open on
                                                       the master (entry not ``Free``); bits
                                                       past ``Cfg.axi_ids`` are 0
=================  ======  ==========================  =========================================

Requester ports, in elm_core: 0 D-cache refill reads, 1 D-cache write-backs, 2 device loads and
stores, 3 I-cache refill reads. Each port is an AXI4 slave port with its own local ID space
starting at 0 (up to 16 local IDs per direction; a requester may use fewer). ``timeout_i`` is
used as it comes, without a copy in a flop: it must come from a register (in ``elm_core`` the
safety unit's ``msafebto`` flop); a copy would be a flop fed straight from the port, the one
hold-critical input path of the layout. ``timeout_o`` (``elm_biu_pkg::biu_timeout_t``) carries
``valid``, ``write``, ``port``, the requester's local ``id`` and ``addr``, the transaction's
AxADDR (its physical address); it is registered and valid for one cycle per timed-out or abandoned
transaction, for the safety unit. ``quiesce_i`` (from the safety unit's safe-state sequencing)
removes every port from the AR and AW arbitration; accepted writes still take their W beats and
every open transaction gets its response, times out, or is abandoned at the drain bound (below),
so ``idle_o`` rises within a bound (an abandoned write's remaining W beats are sunk).
``b_err_o`` carries, per port, the slave's SLVERR/DECERR write responses (not the answers the
unit generates after a timeout), and ``b_err_addr_o`` the AWADDR of that write, held until the
next delivered B; ``elm_core`` reports the write-back port's to the safety unit.

AxPROT
------

The unit sets AxPROT of every AR and AW it grants, in the accept cycle, as it writes the request
into the master's register slice; the requesters' own AxPROT fields are not used. One rule for
every path:

=========  ===================  ==========================================================
Bit        Meaning (AXI4)       Value
=========  ===================  ==========================================================
[2]        instruction          1 for the ports in ``InstrPorts`` (I-cache refills), else 0
[1]        non-secure           ``BiuProtNonSecure`` = 1 for every transaction: the core has
                                no secure state, so every access is non-secure
[0]        privileged           ports in ``PrivPorts`` (device loads and stores): ``priv_i``
                                in the accept cycle; every other port: 1
=========  ===================  ==========================================================

Why. A device access is one access of one instruction, performed only at the ROB head, and
takes that access's privilege: ``elm_core`` drives ``priv_i`` from the effective data privilege
(``mstatus.MPRV`` and ``MPP`` applied; 1 for S and M, 0 for U), which cannot change while the
instruction waits at the head, so the value in the accept cycle is the access's. The other ports
move whole cache lines (I-cache and D-cache refills, write-backs, FENCE.I and snoop
write-backs, page-table walker reads that miss in the D-cache): a cached line serves later
accesses of every privilege, each of which is checked inside the core (PMP, page permissions)
before it uses the line, so a line transfer carries no single access's privilege and is marked
privileged. Resulting values: I-cache refills ``3'b111``, D-cache refills and write-backs
``3'b011``, device accesses ``3'b011`` (S, M) or ``3'b010`` (U).

Timing: ``priv_i`` comes from CSR flops through one multiplexer (``MPRV``) into a 2:1 choice
per port in front of the AR and AW slice writes, beside the ID insertion.

External ID allocation
----------------------

The external IDs are ``0 .. Cfg.axi_ids-1`` (16 in Application, 4 in Management); the upper ID
bits on the master are zero. Reads and writes share the one pool: an external ID carries at
most one transaction, read or write, so every outstanding transaction has its own ID and the
slave may return responses in any order.

* A free-ID bit vector (an entry of the ID table in state ``Free`` and not being allocated in
  this cycle's accept, below) feeds two priority encoders: the lowest free ID goes to the AR
  grant, the highest free ID to the AW grant, so a read and a write can be allocated in the same
  cycle. There is no search over the table.
* The table holds, per external ID: state, read/write, port, local ID, AxADDR (56 bits, for the
  timeout event and the write-error address), beats still owed to the requester, burst
  started, write data complete, final response arrived, late response seen, and the 16-bit
  timer.
* Busy bits, one per (port, direction, local ID), 128 flops: a request whose local ID already
  has a transaction open in its direction waits. Transactions with one local ID are therefore
  serialized, which keeps the AXI4 per-ID response order for the requester without a reorder
  buffer.
* Write reservation: a read may take the last free ID only while a write holds an ID and no
  write is asking for it. Reads therefore never hold every ID, and a write-back that the L2
  needs before it can answer reads (snoop of a dirty line) always gets an ID once a write
  finishes. With one free ID and both channels asking, the write gets it.

Arbitration and routing
-----------------------

* AR and AW each have a round-robin arbiter (``elm_rr_arb``) over the ports whose request is
  eligible (valid, not being accepted in this cycle, local ID not busy, an ID available, room
  in the output slice and for AW in the W-order FIFO). The grant is registered (below): the
  port's ``ARREADY``/``AWREADY`` is the grant flop, so no port ready depends on the same
  cycle's request, and valid never depends on ready.
* The granted request goes out with the external ID in place of the local ID; all other
  fields pass unchanged.
* R and B: the head of the input slice is looked up by its ID. A beat for an ``Active`` entry of
  the right direction is presented to that entry's port with the local ID restored; the
  slave's ``RRESP``/``BRESP`` (OKAY, SLVERR, DECERR) pass unchanged. The entry is freed when
  the final beat (``RLAST``) or the B is accepted by the requester.
* Response order: responses of different IDs are accepted in any order. Beats of one ID keep
  the slave's order (AXI4 guarantees per-ID order; the BIU has one FIFO path). The BIU adds no
  interleaving of its own: a generated error burst starts only while no other burst is open to
  that port and goes out whole. If the slave interleaves R bursts of different IDs, the
  requester sees that interleaving, as AXI4 allows.

Registered grants
-----------------

An AR or AW is handled in two cycles. In the *grant cycle* the unit checks the port's request
(valid, local ID against the busy bits), chooses the external ID and arbitrates; the result is
stored in flops: per channel the one-hot accepted port, its index and the chosen external ID.
In the *accept cycle*, the next one, ``ARREADY``/``AWREADY`` of that port is high (the AXI4
handshake), and the request, taken from the port in that cycle, is written into the master's
register slice with its external ID and AxPROT and allocated in the ID table (timer started,
busy bit set, for a write the W-order FIFO pushed). The decision of the grant cycle still holds
in the accept cycle:

* The request is the same: AXI4 keeps a valid request and its payload until ready, and ready
  was low in the grant cycle, because a port being accepted is not eligible in that cycle (its
  next request is not on the port yet).
* The external ID is still free: an entry leaves ``Free`` only by allocation, and the IDs of
  the accept in progress are masked out of the next grant cycle's free vector; the write
  reservation counts a write being accepted as holding its ID.
* The local ID is still not busy: busy bits of a (port, direction) change by allocation only
  through that port's own accept, during which the port is not granted; bits that clear in the
  grant cycle are seen one cycle later (a request waits one cycle more).
* There is room: the AR and AW slices have three entries, and a grant needs the slice's count
  plus the accept in progress to be below three, whatever the master takes in between, so the
  master channel still takes one request per cycle. The W-order FIFO is checked the same way.

Added latency: one cycle on AR and AW. A port's ``ARREADY``/``AWREADY`` comes at the earliest
one cycle after its valid (before: in the same cycle), and the request reaches the master's
valid two cycles after the port's valid (before: one). Each port can hand over one AR and one
AW every other cycle (a port is not granted in its accept cycle); the master AR and AW
channels still carry one request per cycle from different ports. The requesters' requests
carry a 64-byte line (four beats) each, or one device access performed at the ROB head, so a
port's data channel, not its request rate, bounds its throughput. W, R and B have no added
latency; W beats are accepted from the cycle after the AW's accept, as before from the cycle
after the AW handshake. ``quiesce_i`` stops grants; a request granted in the cycle before
``quiesce_i`` rises is still accepted and drains like any other open transaction, and
``idle_o`` is low during an accept.

Write-channel sequencing
------------------------

Each AW accept pushes (port, external ID, length) into the W-order FIFO (``Cfg.axi_ids``
entries, one per possible open write). W beats are taken only from the port at the FIFO head,
a whole burst at a time; the head is popped with the beat that has ``WLAST``. So W bursts on
the master follow AW order, as AXI4 requires. A requester must not wait for ``WREADY`` before
driving ``AWVALID`` (the AXI4 dependency rule); the BIU accepts W only after the AW.

Timed-out writes (sunk bursts). When the head write's entry is in ``Answer`` (it timed out, or
was abandoned at the drain bound) while beats are still to come from its requester, the head
is *sunk*: the port's ``WREADY`` is high whatever the master does, and the requester's
remaining beats are accepted and discarded. With its ``WLAST`` taken the head is popped and
the requester is answered (below), even if the slave never takes another W beat. The burst on
the master is then completed with *fill beats*: zero data, ``WSTRB = 0`` (no byte is written),
``WLAST`` on beat ``AWLEN``. The count the burst still owes (``AWLEN`` + 1 minus the beats
already forwarded, at least one) is pushed into the fill FIFO (``Cfg.axi_ids`` entries of 8
bits) at the pop; fill beats go into the W slice before any later burst's beats, so the slave
always receives ``AWLEN`` + 1 beats per AW and the next write's data is never taken for the
sunk one's. A sunk write keeps its ID (``Answer``, then ``Quarantine``) until the slave's B,
which cannot come before its last fill beat, so the fill FIFO never holds more than
``Cfg.axi_ids`` entries. The fill beats go out when the slave takes them, also after the
requester has been answered and after ``idle_o`` has risen. A beat of the head write forwarded
in the cycle its entry expires counts as forwarded (the state is a flop).

Response timers
---------------

One 16-bit counter per external ID, in flops.

* Start: a read's timer starts when the BIU accepts the AR from the requester, and restarts at
  every R beat accepted on the master. A write's timer starts when the BIU accepts the AW from
  the requester (the AW accept), so a write whose AW, or whose W data, the slave never accepts
  times out like one whose B never comes. The requesters present their W beats right after
  the AW (the D-cache write-back buffer and the device path do), so the timer does not wait
  for the requester.
* Stop: when the final R beat or the B has been accepted on the master.
* Pause: read timers hold while the BIU back-pressures R (``RREADY`` low), write timers while
  it back-pressures B, so a requester that stalls its responses never causes a timeout.
* Expiry: with ``timeout_i != 0``, an ``Active`` entry whose counter reaches ``timeout_i``
  (it has waited more than ``timeout_i`` cycles) expires. One entry expires per cycle (lowest
  ID first); an entry whose beat is at the head of the response slice does not expire (its
  response is there). The expiring entry's event goes out on ``timeout_o`` one cycle later.
* Answer: the BIU answers the requester itself with SLVERR: for a read, the beats still owed
  (zero data, ``RLAST`` on the final one), for a write, the B, once the requester's last W beat
  has been accepted by the BIU (a B never precedes the write data on the requester's port).
  A write whose W beats are still to come (the slave stopped taking W beats once the two-beat
  W slice was full, or never took the AW) is sunk when it reaches the W-order head (Write-channel
  sequencing above), so its last beat is taken without the slave and the answer is bounded by
  the requester's own W beats. Then the requester's local ID is released. The timeout event
  reports the transaction at expiry, whether or not the answer can go out yet.
* Why the write timer starts at the AW accept, not at the master's AW handshake: a slave that
  never accepts the AW (or the W beats) must time out as well, and from the requester's side
  the transaction is open from its AW handshake on. The measured timeout therefore includes the
  time in the AW slice.

Quarantine of timed-out IDs
---------------------------

A timed-out external ID is not returned to the free vector. Every later R beat or B with that
ID is accepted from the slave and discarded; the entry is freed once the late response is
complete (the R beat with ``RLAST``, or the B) and the requester has been answered, in either
order. A late response therefore never reaches a transaction that reused the ID, and no two
transactions are ever open on one external ID. An ID whose late response never comes stays
quarantined until reset; once every ID is lost, the BIU accepts no further request, and the
core's commit watchdog reports the hang.

Safe-state drain and abandoned transactions
-------------------------------------------

While ``quiesce_i`` is high the drain counter (``BiuDrainWidth`` bits) counts core cycles from
0; it is cleared while ``quiesce_i`` is low. When it reaches ``BiuDrainCycles`` (1,024 cycles,
2.56 us at 400 MHz) every ``Active`` entry still waiting for the slave (AW, W, R or B) expires
as if its timer had run out, one per cycle, lowest ID first, also with the timers off: it
reports a timeout event, is answered with SLVERR and is quarantined. These are the abandoned
transactions. With a timer set below the bound, the entries time out earlier on their own.

``idle_o`` is high when no entry is ``Active`` or ``Answer`` and no AR or AW is in its accept
cycle: every ID is free or abandoned.
So the safe-state grant needs no late response: a response for an abandoned ID that arrives
later, also during the safe state, is accepted and discarded and frees the ID; it never
reaches a requester and never matches a reused ID, because a quarantined ID is not allocated
again before its late response is complete. An AR, AW or W beat of an abandoned transaction
still held in a master register slice stays valid there (AXI4 does not allow a valid to be
withdrawn) and goes out when the slave accepts it, followed by the fill beats of a sunk W
burst. ``idle_o`` does not fall when a late response arrives. The worst-case time from
``quiesce_i`` to ``idle_o`` is ``BiuDrainCycles`` plus one cycle per abandoned entry plus the
answers: about 1,024 + 2 x 16 + 16 x 4 cycles with all 16 IDs open (Application), plus the
requesters' own W beats of a sunk write.

Open IDs. ``open_ids_o[k]`` is high while external ID *k*'s entry is not ``Free``: a
transaction on ID *k* has been granted and its response is not complete on the master (it is
``Active``, ``Answer`` or ``Quarantine``). It is decoded from the table's state flops (one gate
per bit). While ``idle_o`` is high it is exactly the set of quarantined IDs: the transactions
the core no longer waits for but the slave has not finished (a timed-out or abandoned
transaction whose late response has not come, including one whose AR, AW or W beats, or
fill beats, are still held on the master). Under ``quiesce_i`` no bit rises, and a late
response clears its bit. The safety unit's grant waits for ``idle_o``; ``elm_core`` drives
``open_ids_o`` out as ``axi_open_ids_o``, so the integrator sees at the grant which
transactions are still open (none when every bit is 0).

Entry states: ``Free`` -> ``Active`` (allocation) -> ``Free`` (final response delivered), or
``Active`` -> ``Answer`` (expired; requester not yet answered) -> ``Quarantine`` (answered,
late response pending) -> ``Free``; ``Answer`` -> ``Free`` directly when the late response was
complete before the answer.

Back-pressure and register slices
---------------------------------

All five master channels pass through register slices (``elm_fifo``, valid and ready both
from flops): two entries on W, R and B (full throughput), three on AR and AW (full throughput
with the room check one cycle before the accept, "Registered grants"). Every master output is
a flop, and every master input ends in a slice or a timer reset. Every port output comes from
flops only: ``ARREADY``/``AWREADY`` are the registered grants, ``WREADY`` comes from the W-order
head, the entry state and the slice and fill-FIFO counts, ``RVALID``/``BVALID`` and their
payloads from the response slices and the table. No input reaches an output without a flop
(no pass-through path), and no path goes from a ready back to a valid, so there is no
combinational loop.

Timing inside 2.5 ns
--------------------

Estimates from the planning figures:

* AR/AW grant: port valid and local ID -> busy lookup (16:1 mux) -> eligibility (for AR also
  through the AW eligibility of the write reservation) -> round-robin (two 4-bit scans) ->
  grant flops: about 12 gate levels from an input, inside the input's half of the period.
  Accept: grant index flops -> 4:1 request mux -> slice write, table allocation.
* Response routing: slice head ID -> table lookup (16:1 mux of state, port, local ID) ->
  port valid; requester ready -> slice pop and entry update: about 12 gate levels.
* Expiry: ``timeout_i`` (an input, in the input's half of the period) and the timer flops ->
  16-bit compare (under the 1.1 ns of a 32-bit add), ORed with the registered drain bound (an
  11-bit equality compare of a flop) -> 16-bit priority encoder -> entry update and a 16:1
  multiplexer of the 56-bit address into the registered timeout event.
* Timers: 16-bit increment, below the 32-bit add figure.
* W sequencing: W-order head's external ID -> 16:1 mux of the 2-bit entry state (flops) and
  the fill FIFO's valid -> port ``WREADY``, W slice write and the 8-bit beat counters: about 8
  gate levels.

No path crosses more than one table lookup. Measured in the Management layout (``make
pnr-elm_biu``, revision 9fa8f76, ``doc/testplan.rst``, "Sign-off runs"): the worst setup path
at the slow corner is a W-order pointer flop to ``port_rsp_o`` (975 ps of the output's 1,200 ps,
+225.4 ps); the Application configuration (16 IDs) has not been timed.

Assertions
----------

On every channel of every port and of the master: valid held and payload stable until ready.
On the ports: bursts INCR or WRAP, WRAP length 2, 4, 8 or 16 beats with an aligned address,
INCR bursts within a 4 KiB page, beat size at most the bus width, no exclusive access,
AxCACHE one of the two values the core uses, ``WLAST`` exactly on beat ``AWLEN``. On the
master: AxPROT of every AR and AW is the rule's value for the port of its entry (bits [2] and
[1] always, bit [0] for the ports outside ``PrivPorts``); every ID open on the master (shadow
tracker) is set in ``open_ids_o``, and while ``idle_o`` is high ``open_ids_o`` holds only
quarantined IDs. Inside:
one-hot AR and AW grants; registered grants: the accepted request still valid on its port, one
port per accept, no grant to a port in its accept cycle, room in the slice and the W-order
FIFO at the accept, distinct IDs for a read and a write granted together; at most one port
valid per response channel, allocation only into a
free entry and never onto a busy local ID, response events only for entries in the matching
state, busy bit set for every entry that owes its requester a response, and a shadow tracker
on the master showing that no external ID ever has two transactions open. W sequencing: the
W-order head is an open write (``Active`` or ``Answer``), a sunk burst finds room in the fill
FIFO, a fill beat has no strobe, and no requester beat is forwarded while fill beats are owed
or while its write is sunk.

What the tests must show
------------------------

* Four requesters issue random reads and writes (INCR and WRAP, 1 to 16 beats, random local
  IDs) against a slave model that reorders responses across IDs and randomizes ready on every
  channel; every response reaches the right requester with its local ID, data and response code,
  and write data arrives in AW order, compared with a reference model of memory.
* SLVERR/DECERR from the slave reach the requester unchanged.
* A dropped R response and a dropped B, with the timer on: the requester gets SLVERR no
  earlier than ``timeout_i`` cycles after its AR or AW handshake on the port and at most the
  paused cycles plus a few more later, ``timeout_o`` names it with its address, the late
  response (if sent) is discarded, and a transaction that reused other IDs is not disturbed.
* A write to a slave that takes neither its AW nor its W beats, and one whose W beats the
  slave stops taking part way: each is answered in the same window from its AW accept and
  reported once on ``timeout_o``; the beats that reach memory are a prefix of the burst with
  its data, the others are fill beats (``WSTRB = 0``), and writes issued after it land whole.
* Quiesce with a lost response, timers on and off: ``idle_o`` rises at the latest
  ``BiuDrainCycles`` plus the answer cycles after ``quiesce_i``, with the abandoned ID reported
  on ``timeout_o``; a late response afterwards is discarded and ``idle_o`` stays high.
* ``b_err_addr_o`` carries the AWADDR of a write answered with SLVERR or DECERR.
* A read timing out after some of its beats: the remaining beats come as SLVERR with ``RLAST``
  on the final one.
* With timers off, a dropped response leaves the BIU not idle forever (no answer).
* Requester back-pressure on R and B for longer than the timeout causes no timeout.
* ``idle_o`` falls on the first accepted request and rises once no ID is ``Active`` or
  ``Answer`` (late responses of abandoned IDs are not waited for).
* The Management configuration (4 IDs): write reservation and stall on ID exhaustion.
* AxPROT: every AR and AW on the master has the value of "AxPROT" for the port it came from,
  whatever the requester drives, with ``priv_i`` toggled randomly (sampled at the accept).
* ``open_ids_o``: equal at every cycle to the set of IDs the slave model holds a transaction
  for or has not yet received (AR or AW still in a slice); while ``idle_o`` is high, exactly
  the quarantined IDs; a late response clears its bit.

What is built
-------------

Built: everything above. The unit bench ``dv/unit/biu`` (``tb_elm_biu``, Application, and
``tb_elm_biu_mgmt``, Management; ``dv/unit/biu/tests.list``) runs four requesters with their
reference queues against the testbench's AXI slave model (latency 1 to 60 cycles, reordering
and interleaving, 70 % ready and valid), 24 dropped responses answered late, a requester
stalling R and B for three timeouts, a write to a slave that takes no write (AWREADY and
WREADY low until the answer), a write whose W beats the slave stops taking after one beat,
and a read dropped for good; the answer window is measured from the port handshake, where the
timer starts, and widened by the cycles the BIU back-pressured the response channel.

AxPROT and ``open_ids_o``: built as above, with the assertions ``a_ar_prot``,
``a_aw_prot``, ``a_open_listed`` and ``a_open_idle``. The unit bench ties ``priv_i`` high and
does not check AxPROT or ``open_ids_o`` itself yet ("What the tests must show"); it runs the
assertions. Planted in copies of the RTL and run against ``biu_app_1``: AxPROT passed through
from the requester instead of set by the rule fails ``a_ar_prot`` (13,750 ps, the first AR);
``open_ids_o`` without the quarantined IDs fails ``a_open_listed`` (1,893,750 ps, at the first
timed-out transaction).

Registered grants: built as above, with the assertions ``a_ar_acc_onehot``,
``a_aw_acc_onehot``, ``a_ar_no_regrant``, ``a_aw_no_regrant``, ``a_acc_room`` and
``a_acc_distinct``. The unit bench's requesters fail an ``ARREADY`` or ``AWREADY`` in the first
cycle of its valid, and the bench has a phase with the timers off in which the slave takes AR,
AW and W in 10 % of the cycles while every requester presents each request at once; the phase
must accept ARs and AWs on the ports while the master holds one (71 to 77 ARs and 75 to 76 AWs
in the Application runs, 18 to 35 of each in Management). The runs and the planted bugs are in ``doc/testplan.rst`` ("Bus
interface: registered grants").

Run with ``python3 dv/scripts/run_tests.py --unit-only --filter biu`` on revision 9fa8f76 with
the back-pressure phase and its count: ``biu_app_1``, ``biu_app_2``, ``biu_mgmt_1``, ``biu_mgmt_2`` pass
(answers 203 to 225 cycles after the handshake with a 200-cycle timeout, up to 28 paused
cycles; the stalled writes end with 2 of 8 and 3 of 8 beats written and 6 and 5 fill beats).
Planted in a copy of the RTL before the registered grants, each caught by ``biu_app_1``: fill
beats with strobes set (the stalled write's beats 2 to 7 hold zeros), no fill-FIFO entry for a
sunk burst (the AXI checker: ``WLAST`` on beat 6 of a burst of 8), expiry eight cycles early
(answers 195 and 196 cycles after the handshake, outside [200, 232]), ``idle_o`` ignoring
entries in ``Answer`` (idle while a requester waits for an accepted transaction).

At the top level the unit runs in every test of ``dv/tests/top.list``, each with random AXI
latency, reordering and back-pressure (``+axi_random``). On revision 9fa8f76 in the Management
configuration (``--top-only --cfg management``) ``fault_lost_read``, ``fault_late_read``,
``fault_lost_wb``, ``fault_lost_wb_irq``, ``fault_lost_walk`` (trap 288 cycles after the
dropped read, the last cycle of its window, as before), ``fault_lost_wdt``,
``safety_wdt_clkstop``, ``safety_wdt_clkstop_slow``, ``safety_wdt_clkstop_lost``,
``axi_prot_paths``, ``reset_traffic`` and the Management benchmarks pass. ``make lint`` and
``make elab`` pass. ``make pnr-elm_biu`` passes (``doc/testplan.rst``, "Sign-off runs"). Not
run: the quiesce and timers-off cases in the unit bench (they run at the top level only), and
a measurement of the master AR and AW rate of one request per cycle.
