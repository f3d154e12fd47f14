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
``elm_biu.sv``           top: register slices, ID selection, AR/AW arbitration, W sequencing,
                         idle, port and master assertions
``elm_biu_table.sv``     ID table (one entry per external ID), local-ID busy bits, response
                         timers, expiry selection, timeout event
``elm_biu_resp.sv``      R and B routing, error-response generation, discard of late
                         responses
``biu.f``                file list in dependency order (after the common cells)
=======================  ==================================================================

Ports
-----

``elm_biu #(Cfg, NumPorts = 4, axi_req_t, axi_rsp_t)``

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
``b_err_o``        out     ``logic [NumPorts]``        a slave B with SLVERR/DECERR was delivered to
                                                       the port (registered, one cycle)
``b_err_addr_o``   out     ``axi_addr_t``              AWADDR of that write (valid with
                                                       ``b_err_o``)
``idle_o``         out     logic                       no transaction waited for: every external
                                                       ID free or abandoned (quarantined)
=================  ======  ==========================  =========================================

Requester ports, in elm_core: 0 D-cache refill reads, 1 D-cache write-backs, 2 device loads and
stores, 3 I-cache refill reads. Each port is an AXI4 slave port with its own local ID space
starting at 0 (up to 16 local IDs per direction; a requester may use fewer). ``timeout_i`` is
registered inside before use. ``timeout_o`` (``elm_biu_pkg::biu_timeout_t``) carries ``valid``,
``write``, ``port``, the requester's local ``id`` and ``addr``, the transaction's AxADDR (its
physical address); it is registered and valid for one cycle per timed-out or abandoned
transaction, for the safety unit. ``quiesce_i`` (from the safety unit's safe-state sequencing)
removes every port from the AR and AW arbitration; accepted writes still take their W beats and
every open transaction gets its response, times out, or is abandoned at the drain bound (below),
so ``idle_o`` rises within a bound. ``b_err_o`` carries, per port, the slave's SLVERR/DECERR
write responses (not the answers the unit generates after a timeout), and ``b_err_addr_o`` the
AWADDR of that write, held until the next delivered B; ``elm_core`` reports the write-back
port's to the safety unit.

External ID allocation
----------------------

The external IDs are ``0 .. Cfg.axi_ids-1`` (16 in Application, 4 in Management); the upper ID
bits on the master are zero. Reads and writes share the one pool: an external ID carries at
most one transaction, read or write, so every outstanding transaction has its own ID and the
slave may return responses in any order.

* A free-ID bit vector (an entry of the ID table in state ``Free``) feeds two priority encoders:
  the lowest free ID goes to the AR grant, the highest free ID to the AW grant, so a read and a
  write can be allocated in the same cycle. There is no search over the table.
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
  eligible (valid, local ID not busy, an ID available, the output slice and for AW the
  W-order FIFO ready). A grant is always accepted, so the grant is the port's ready. Ready
  depends on valid (allowed by AXI4); valid never depends on ready.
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

Write-channel sequencing
------------------------

Each AW grant pushes (port, external ID, length) into the W-order FIFO (``Cfg.axi_ids``
entries, one per possible open write). W beats are taken only from the port at the FIFO head,
a whole burst at a time; the head is popped with the beat that has ``WLAST``. So W bursts on
the master follow AW order, as AXI4 requires. A requester must not wait for ``WREADY`` before
driving ``AWVALID`` (the AXI4 dependency rule); the BIU accepts W only after the AW.

Response timers
---------------

One 16-bit counter per external ID, in flops.

* Start: a read's timer starts when the BIU accepts the AR from the requester, and restarts at
  every R beat accepted on the master. A write's timer starts when the BIU accepts the AW from
  the requester (the AW grant), so a write whose AW, or whose W data, the slave never accepts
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
  Then the requester's local ID is released. The timeout event reports the transaction at
  expiry, whether or not the answer can go out yet. A write whose W beats the slave stops
  accepting after the BIU's two-beat W slice is full leaves its requester unanswered with beats
  still to send: its timeout is reported, but the W stream cannot be cut without breaking the
  next write's data, so the entry stays in ``Answer`` (``doc/known_issues.rst``).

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

``idle_o`` is high when no entry is ``Active`` or ``Answer``: every ID is free or abandoned.
So the safe-state grant needs no late response: a response for an abandoned ID that arrives
later, also during the safe state, is accepted and discarded and frees the ID; it never
reaches a requester and never matches a reused ID, because a quarantined ID is not allocated
again before its late response is complete. An AR, AW or W beat of an abandoned transaction
still held in a master register slice stays valid there (AXI4 does not allow a valid to be
withdrawn) and goes out when the slave accepts it. ``idle_o`` does not fall when a late
response arrives. The worst-case time from ``quiesce_i`` to ``idle_o`` is ``BiuDrainCycles`` plus
one cycle per abandoned entry plus the answers: about 1,024 + 2 x 16 + 16 x 4 cycles with all
16 IDs open (Application).

Entry states: ``Free`` -> ``Active`` (allocation) -> ``Free`` (final response delivered), or
``Active`` -> ``Answer`` (expired; requester not yet answered) -> ``Quarantine`` (answered,
late response pending) -> ``Free``; ``Answer`` -> ``Free`` directly when the late response was
complete before the answer.

Back-pressure and register slices
---------------------------------

All five master channels pass through two-entry register slices (``elm_fifo`` of depth 2: full
throughput, valid and ready both from flops). Every master output is a flop, and every master
input ends in a slice or a timer reset. Port ready signals (``ARREADY``, ``AWREADY``,
``WREADY``) depend on the port's own valid and on flops; port ``RVALID``/``BVALID`` depend only
on flops. No path goes from a ready back to a valid, so there is no combinational loop.

Timing inside 2.5 ns (estimates from the planning figures, not measured)
------------------------------------------------------------------------

* AR/AW grant: local-ID busy lookup (16:1 mux) -> eligibility -> round-robin (two 4-bit scans)
  -> ready and slice write: about 10 gate levels.
* Response routing: slice head ID -> table lookup (16:1 mux of state, port, local ID) ->
  port valid; requester ready -> slice pop and entry update: about 12 gate levels.
* Expiry: 16-bit compare (under the 1.1 ns of a 32-bit add), ORed with the registered drain
  bound (an 11-bit equality compare of a flop) -> 16-bit priority encoder -> entry update and
  a 16:1 multiplexer of the 56-bit address into the registered timeout event.
* Timers: 16-bit increment, below the 32-bit add figure.

No path crosses more than one table lookup. The BIU has not been synthesized yet.

Assertions
----------

On every channel of every port and of the master: valid held and payload stable until ready.
On the ports: bursts INCR or WRAP, WRAP length 2, 4, 8 or 16 beats with an aligned address,
INCR bursts within a 4 KiB page, beat size at most the bus width, no exclusive access,
AxCACHE one of the two values the core uses, ``WLAST`` exactly on beat ``AWLEN``. Inside:
one-hot AR and AW grants, at most one port valid per response channel, allocation only into a
free entry and never onto a busy local ID, response events only for entries in the matching
state, busy bit set for every entry that owes its requester a response, and a shadow tracker
on the master showing that no external ID ever has two transactions open.

What the tests must show
------------------------

* Four requesters issue random reads and writes (INCR and WRAP, 1 to 16 beats, random local
  IDs) against a slave model that reorders responses across IDs and randomizes ready on every
  channel; every response reaches the right requester with its local ID, data and response code,
  and write data arrives in AW order, compared with a reference model of memory.
* SLVERR/DECERR from the slave reach the requester unchanged.
* A dropped R response and a dropped B, with the timer on: the requester gets SLVERR within
  ``timeout_i`` plus a few cycles, ``timeout_o`` names it with its address, the late response
  (if sent) is discarded, and a transaction that reused other IDs is not disturbed.
* A write whose AW is never accepted (``AWREADY`` held low) and one whose W beats are never
  accepted: ``timeout_o`` reports each ``timeout_i`` cycles after its AW grant.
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

What is built
-------------

Built: everything above. The write timers from the AW grant, the transaction address in the
timeout event and in ``b_err_addr_o``, the answer of a write gated on its W data, and the
safe-state drain bound with ``idle_o`` ignoring abandoned IDs are built and pass ``make lint`` and
``make elab``; they are exercised at the top level by the ``fault_*`` and ``safety_*`` tests
(``dv/tests/top.list``) and await the unit's own testbench. Earlier, before these changes, run in
both configurations: Verilator ``-Wall`` lint, slang,
and Yosys ``read_slang`` + ``proc`` + ``check -assert`` with no latch; a smoke test outside the
repository on four seeds: four random requesters (reads and writes, INCR and WRAP, 1 to 16
beats, four local IDs each, random ready), a slave model that reorders and interleaves
responses and checks W data against AW order, one read stalled after its first beat (late
remainder discarded), one late B, one read never answered (its ID stays quarantined, idle stays
low), and one requester stalling R and B for 600 cycles with a 200-cycle timeout (no
timeout). Four planted faults (local ID not restored, quarantine skipped, timers disabled, W
order broken) each made it fail. Not run: the timers-off case, synthesis and timing. Not built:
the unit's committed testbench.
