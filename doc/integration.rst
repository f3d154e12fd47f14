Integration guide
=================

This guide covers placing ``elm_core`` in an SoC. It lists every port of the core by
interface, the AXI4 profile the core uses, the clocks and resets, the configuration
constants, the file lists and an example instantiation. The protocols between the core's own
units are in ``doc/architecture.rst``; the bus interface is detailed in ``doc/units/biu.rst``.

.. contents::
   :local:

What is built
-------------

The top level ``elm_core`` has its final ports. Every unit is built and wired into
``elm_core``, the snoop channel included; the bus interface unit (``rtl/biu``) also has a unit
bench of its own (``dv/unit/biu``, both configurations). The safety unit
(``rtl/safety``, ``doc/units/safety.rst``) drives the fault outputs and the safe-state grant,
programs the bus interface's response timers (off after reset) and runs the commit watchdog on
``clk_ref_i``. ``doc/known_issues.rst`` carries the current list of what is missing.

Configurations
--------------

``elm_core`` takes one parameter struct, ``Cfg`` of type ``elm_cfg_pkg::elm_cfg_t``. Two
constants ship:

===========================  ==============  ==============
Constant                     Width           AXI IDs used
===========================  ==============  ==============
``elm_cfg_pkg::ElmCfgApp``   four-wide       16
``elm_cfg_pkg::ElmCfgMgmt``  two-wide        4
===========================  ==============  ==============

``elm_core_top`` wraps ``elm_core`` with the default bus structs and selects a constant by an
integer parameter (``CfgId`` 0 = Application, 1 = Management), for tools that can only set
integer parameters. Both configurations map cacheable memory at ``0x8000_0000`` for 2 GiB
(``mem_base``, ``mem_size``); every other address is device space. A configuration that breaks
a rule of ``elm_cfg_pkg::cfg_error`` stops elaboration with the rule's number.

Type parameters (defaults in ``elm_bus_pkg``): ``axi_req_t`` = ``elm_axi_req_t``,
``axi_rsp_t`` = ``elm_axi_rsp_t``, ``snoop_req_t`` = ``elm_snoop_req_t``, ``snoop_rsp_t`` =
``elm_snoop_rsp_t``. A replacement type must have the same fields and layout.

Clocks and resets
-----------------

==============  ===  =====  ==================================================================
Port            Dir  Width  Description
==============  ===  =====  ==================================================================
``clk_i``       in   1      core clock, 400 MHz; every port below except ``clk_ref_i`` and
                            ``rst_ref_ni`` is synchronous to it
``rst_ni``      in   1      core reset, active low; asserted asynchronously, released
                            synchronously inside (``elm_rst_sync``, two flops)
``clk_ref_i``   in   1      safety reference clock, 100 MHz, unrelated to ``clk_i`` (commit
                            watchdog)
``rst_ref_ni``  in   1      reference-clock reset, active low, same scheme as ``rst_ni``
==============  ===  =====  ==================================================================

Every control output takes its reset value while ``rst_ni`` is low. The only signals that
cross between the two clocks belong to the watchdog and go through the common synchronizer
cells inside the core; the integrator adds no crossing logic. ``rst_ni`` may be asserted alone:
it also resets the watchdog's reference-clock side (through a reset synchronizer on
``clk_ref_i``), so a core held in reset never makes the watchdog expire, and the watchdog is off
after the reset until software programs it again. Assert ``rst_ni`` alone only while no AXI
transaction is open (``axi_open_ids_o`` = 0 after the safe state), or reset or isolate the
interconnect's side of the master port with it. Assert ``rst_ref_ni`` only together with
``rst_ni`` (release may differ): the watchdog's crossing cells need both of their sides reset
together. The reference clock must run while the core is out of reset; the crossings
are specified for a core clock between a fifth and about 85 times the reference clock
(``doc/units/safety.rst``, "Commit watchdog").

Static configuration
--------------------

===============  ===  =====  ================  =============================================
Port             Dir  Width  Domain            Description
===============  ===  =====  ================  =============================================
``hart_id_i``    in   64     static            value of ``mhartid``; hold stable
``boot_addr_i``  in   64     static            reset PC; hold stable while in reset and after
===============  ===  =====  ================  =============================================

AXI4 master
-----------

=============  ===  ==============  ======  ==========================================
Port           Dir  Type            Domain  Reset value
=============  ===  ==============  ======  ==========================================
``axi_req_o``  out  ``axi_req_t``   clk_i   ``aw_valid``, ``w_valid``, ``ar_valid`` low;
                                            ``b_ready``, ``r_ready`` high
``axi_rsp_i``  in   ``axi_rsp_t``   clk_i   --
=============  ===  ==============  ======  ==========================================

``axi_req_t`` bundles AW, W and AR with their valid bits and the B and R ready bits;
``axi_rsp_t`` bundles B and R with their valid bits and the AW, W and AR ready bits. Field
layouts are in ``rtl/pkg/elm_bus_pkg.sv``. Every output of ``axi_req_o`` comes directly from a
flop (two-entry register slices in the bus interface), and every input ends in a register
slice or a short decode, so both directions tolerate large port delays.

AXI4 profile
~~~~~~~~~~~~

================================  ===========================================================
Item                              Value
================================  ===========================================================
Data width                        128 bits, ``WSTRB`` 16 bits
Address width                     56 bits (physical)
ID width                          4 bits; IDs 0..15 used in Application, 0..3 in Management
                                  (upper ID bits then zero)
Burst types                       INCR and WRAP; FIXED is never issued
Burst length                      cache-line transfers: 4 beats of 16 bytes (64-byte lines);
                                  device accesses: one beat
Beat size                         at most 16 bytes (``AxSIZE`` <= 4); narrower for device
                                  accesses
4 KiB boundary                    an INCR burst never crosses one
``AxCACHE``                       ``0b0000`` (device non-bufferable) for device space,
                                  ``0b1111`` (write-back, read and write allocate) for memory
``AxPROT``                        set in one place, the bus interface (``doc/units/biu.rst``,
                                  "AxPROT"): bit 2 instruction = 1 for I-cache refills;
                                  bit 1 non-secure = 1 always (the core has no secure
                                  state); bit 0 privileged = the access's privilege for
                                  device accesses (1 from S and M, 0 from U, ``MPRV``
                                  applied), 1 for every cache-line transfer (refills,
                                  write-backs). Values: ``3'b111`` I-cache refills,
                                  ``3'b011`` D-cache refills and write-backs, ``3'b011``
                                  or ``3'b010`` device accesses
``AxLOCK``                        always 0: no exclusive accesses
``AxQOS``                         0
Responses                         OKAY, SLVERR, DECERR; EXOKAY is never expected
================================  ===========================================================

Ordering and outstanding transactions:

* An ID carries at most one transaction at a time, read or write: at most ``Cfg.axi_ids``
  transactions are open in total (16 Application, 4 Management). The slave may return
  responses of different IDs in any order and may interleave R bursts of different IDs.
* Reads never hold every ID: at least one ID is always left to writes, so a write-back can go
  out while reads wait in the L2.
* Upper bounds per requester: I-cache 2 line reads, D-cache one line read per MSHR (8
  Application, 2 Management), D-cache write-back buffer 4 line writes, device path 1 access.
* W bursts follow AW order. The core may present W beats before the slave has accepted the
  matching AW (AXI4 allows it); a slave may hold ``WREADY`` low until it has the AW.
* ``RREADY`` and ``BREADY`` may be low when the core's response buffers are full.

Response timeouts: software programs the timeout in core cycles through the safety CSR
``msafebto`` (``doc/registers.rst``); it is 0 (timers off, the core waits for every response)
after reset. With a non-zero timeout, a read that waits longer than the timeout for its next R
beat, or a write that is not complete (AW and W accepted, B returned) within the timeout from
the cycle the core issued its AW (a write whose AW or W is never accepted times out too), is
answered inside the core with SLVERR, recorded by the safety unit as an uncorrected
error with the transaction's address (``fault_uncorrected_o``), and its ID is not reused until
the late response has arrived; the late response is accepted and discarded. An ID whose
response never comes stays unused until reset.

Snoop channel
-------------

================  ===  ====================  ======  =========================================
Port              Dir  Type                  Domain  Reset value
================  ===  ====================  ======  =========================================
``snoop_req_i``   in   ``snoop_req_t``       clk_i   --
``snoop_rsp_o``   out  ``snoop_rsp_t``       clk_i   ``req_ready`` and ``rsp_valid`` low
================  ===  ====================  ======  =========================================

The inclusive cluster L2 sends one request per ``req_valid``/``req_ready`` handshake: an
operation (invalidate, clean, clean-and-invalidate) and a physical line address (the low six
bits ignored). The core sends exactly one response per accepted request, in request order, on
``rsp_valid``/``rsp_ready``: ``resp`` (OKAY, or ERROR when the write-back of dirty data got
SLVERR/DECERR; the line is then dropped), ``hit`` and ``dirty``. Dirty data leaves the core as
an ordinary AXI4 write-back on the master; the snoop response for that line is sent only after
the write-back's B response, so the L2 owns the data before it sees the response. Invalidate
discards dirty data (the L2 holds the copy) and answers ``dirty`` = 1.

Protocol rules the L2 can rely on (the design is in ``doc/units/dcache.rst``, "Snoops"):

* One snoop is served at a time: ``req_ready`` is low from the acceptance of a request until its
  response has been taken. The L2 may hold ``req_valid`` with the next request meanwhile.
* Latency: 5 cycles from the request handshake to ``rsp_valid`` for a line that needs no
  write-back, at most 9 under any load traffic; a dirty line adds its write-back up to the B
  response; a refill of the same line in flight, an AMO's read-write window or a page-table
  A/D update (on any line) delays the snoop until it ends (a window or an A/D update
  whose accesses hit ends within 8 and 10 cycles by design, not yet measured; a refill they need
  adds its duration); a FENCE.I clean sweep delays it by at most one step of the sweep (42
  cycles in the Application configuration, 12 in Management: a design bound checked by an
  assertion), not until the sweep ends.
* A snoop that needs a write-back of dirty data waits for a write-back buffer entry for at
  most 4 cycles (``SnpWbbPrio``) while the core's evictions take entries; after that no new
  eviction takes an entry before the snoop, so when all entries are in use the snoop has one in
  the cycle after the first B response of the write-backs then in the buffer (each bounded by
  the bus interface's write-response timer). Design bound from the RTL's priority rule, not yet
  measured by a test.
* Ordering with the core's own transactions on the same line: every write-back of the line in the
  write-back buffer (an eviction, or the write-back of a FENCE.I clean sweep, also one ended early
  by an interrupt or a flush) has its B before the snoop's response, and a snoop that finds its
  line there answers ``hit`` = ``dirty`` = 1, its error in ``resp``; two write-backs of one line
  are never in flight on AXI together and leave in the order their data was read; a refill of the
  line in flight is completed first, then the snoop acts on the refilled line. A refill of a line
  is issued only while no snoop of it is open, so while the L2 snoops a line again each time it
  takes a response the core's access to that line may never complete: forward progress needs
  gaps between the snoops of a line. The L2 must serve the core's refills and write-backs while
  a snoop to the same line is open (it must not wait for the snoop response to answer them).
  Device accesses are never cached and never involve a snoop.
* A write-back that arrives for a line the L2 is invalidating is the line's newest data and
  arrives before the response.
* ``hit`` = 0 means no copy and no write-back in flight for the line; clean lines leave the
  L1 silently, so the L2 may snoop lines the core no longer holds.
* Reset: ``req_ready`` and ``rsp_valid`` are low while ``rst_ni`` is asserted; a snoop open at
  reset gets no response, and the L2 must drop it (the L1 is empty after reset).
* Safe state: snoops are served; one that needs a write-back waits while the bus interface
  grants no new transaction (safe-state quiesce) and is answered after the release.

Interrupts and time
-------------------

=================  ===  =====  ======  ===================================================
Port               Dir  Width  Domain  Description
=================  ===  =====  ======  ===================================================
``irq_m_ext_i``    in   1      clk_i   machine external interrupt, level, active high
``irq_m_timer_i``  in   1      clk_i   machine timer interrupt, level
``irq_m_soft_i``   in   1      clk_i   machine software interrupt, level
``irq_s_ext_i``    in   1      clk_i   supervisor external interrupt, level
``irq_s_timer_i``  in   1      clk_i   supervisor timer interrupt, level
``irq_s_soft_i``   in   1      clk_i   supervisor software interrupt, level
``time_i``         in   64     clk_i   platform time, read through the ``time`` CSR
=================  ===  =====  ======  ===================================================

The interrupt lines are sampled in the core clock domain without a synchronizer: drive them
from flops clocked by ``clk_i`` (the interrupt controller's output stage or a synchronizer in
the SoC). A line stays high until software clears its source. Bus errors on write-backs
(SLVERR/DECERR on a B) are signalled to software inside the core as a platform interrupt
(cause 16), not on a port.

Fault reporting and safe state
------------------------------

===========================  ===  =====  ======  =====  =====================================
Port                         Dir  Width  Domain  Reset  Description
===========================  ===  =====  ======  =====  =====================================
``fault_corrected_o``        out  1      clk_i   0      a corrected error was recorded
``fault_corrected_ack_i``    in   1      clk_i   --     acknowledges ``fault_corrected_o``
``fault_uncorrected_o``      out  1      clk_i   0      an uncorrected, contained error
``fault_uncorrected_ack_i``  in   1      clk_i   --     acknowledges ``fault_uncorrected_o``
``fault_fatal_o``            out  1      see     0      a fatal error (the watchdog); OR
                                         below          of a clk_i and a clk_ref_i flop
``fault_fatal_ack_i``        in   1      clk_i   --     acknowledges ``fault_fatal_o``
``safe_state_req_i``         in   1      clk_i   --     safety manager requests the safe
                                                        state
``safe_state_grant_o``       out  1      clk_i   0      core halted and quiesced; open on
                                                        the AXI master: only the IDs set
                                                        in ``axi_open_ids_o`` (abandoned)
``axi_open_ids_o``           out  16     clk_i   0      AXI IDs with a transaction open on
                                                        the master (bit *k*: ID *k*); bits
                                                        past the configuration's IDs are 0
===========================  ===  =====  ======  =====  =====================================

``fault_fatal_o`` is the OR of two flops: the core-domain fault flop and the watchdog's
reference-clock flop, which sets when the core domain has not recorded a watchdog expiry
113 reference cycles after it (1.13 us at 100 MHz; the core clock stopped). It can therefore
rise without any ``clk_i`` edge; the safety manager samples it through its own synchronizer.
With the core clock running (inside the ratios below) the reference-clock flop never sets.
It clears only once the core-domain flop holds the watchdog's fault (the core clock has run
again), or on reset, so the output never falls between the two: across a stop and restart of
the core clock it stays high until its acknowledge.

Protocol: each fault output is a flop that, once raised, stays high until the rising edge of
its acknowledge; the acknowledge is a level or a pulse of at least one ``clk_i`` cycle, and
each new fault needs a new rising edge. An error recorded in the cycle of the acknowledge
keeps the output high. No output falls without an acknowledge edge. The acknowledges are
sampled on ``clk_i``: an acknowledge of a fatal fault raised while the core clock was stopped
takes effect only once the core clock has run again for 16 cycles (the watchdog's record then
holds the fault in the core domain); an earlier edge leaves the output high, and the safety
manager acknowledges again. After an effective edge ``fault_fatal_o`` falls within 3 reference
cycles. Severities: corrected (a single-bit error, or a parity error recovered
by refetch), uncorrected (an error contained in the core: a bus timeout, a write-back bus
error, an uncorrectable array error that software sees as an exception or interrupt, among
them a double-bit word in a dirty D-cache line found as the line is written back: the corrupt
word reaches the L2, and software gets the precise hardware-error exception with its physical
address), fatal (the commit watchdog). The uncorrected output follows a double-bit error in
dirty data or a register parity error within 16 core cycles of its detection
(``doc/units/safety.rst``, "The 16-cycle bound per path"). Software reads the details in the
eight error records (``doc/registers.rst``).

The safety manager raises ``safe_state_req_i`` and holds it. The core then halts (no new
fetch, no retirement, no trap or interrupt) and its bus interface grants no new AR or AW;
transactions already accepted complete. The core waits for them for at most 1,024 core cycles
(``elm_biu_pkg::BiuDrainCycles``), or less when a response timeout is programmed; every
transaction still waiting for the slave then is abandoned: its requester inside the core gets
an SLVERR answer, a bus-timeout record with the transaction's address is logged
(``fault_uncorrected_o``), and its AXI ID is quarantined. ``safe_state_grant_o`` (a flop) rises
once no transaction remains that the core waits for (every ID free or abandoned) for two
cycles under the halt, at the earliest three cycles after the request and at the latest
about 1,124 cycles after it, and stays high while the request is high. When the request falls,
grant, halt and quiesce fall together and the core resumes where it stopped. A fatal fault
also requests the safe state by itself while ``msafectl.FATAL_SAFE`` is set (the reset value);
that request holds until reset. With the bus timers off, a response that never comes stops
retirement; the commit watchdog (when programmed) raises the fatal fault, which requests the
safe state, and the grant follows the drain bound.

What is open at the grant: exactly the IDs set in ``axi_open_ids_o``. Each is a transaction
that timed out or was abandoned and whose response has not come; nothing else is open. With
``axi_open_ids_o`` = 0 at the grant no AXI transaction is open at all; that is the case
whenever every response arrived within the drain bound. A listed ID's bit clears when its late
response arrives (the core accepts and discards it); no bit rises while the grant is high. A
safety manager that needs no transaction open waits for the grant and ``axi_open_ids_o`` = 0;
one that cannot wait (a response is lost for good) proceeds on the grant with the listed IDs
handled by the interconnect as below.

Abandoned transactions (after a response timeout, or at the drain bound): the core keeps
``RREADY`` and ``BREADY`` high for them and discards a late response; the ID is not reused
before its late response is complete, so a late response never reaches another transaction.
An AR, AW or W beat of an abandoned transaction that the interconnect has not yet accepted
stays valid on the master, as AXI4 requires, and goes out when accepted. The W burst of an
abandoned write is always completed to ``AWLEN`` + 1 beats: the beats the requester had not
yet handed over are replaced by fill beats with ``WSTRB = 0`` (zero data, no byte written),
sent when the interconnect takes them and before the next write's data. The
integrator's interconnect (or the L2 and die-to-die link behind it) must therefore, for the IDs
set in ``axi_open_ids_o``:

* complete every transaction it has accepted from the core, or end it with a response on the
  same ID, at any time later; the core accepts and drops it. It must never deliver a
  response of one transaction on a reused ID of another (the core never reuses an ID with a
  response outstanding, so this holds if the interconnect keeps AXI4 ID ordering);
* when the safety manager resets the core after the safe state with a bit of
  ``axi_open_ids_o`` still set, isolate the core's master port first (stop routing responses of
  the listed IDs to it, and complete or drop those transactions itself), because after reset
  the core's IDs are free again and a late response would match a new transaction; with
  ``axi_open_ids_o`` = 0 no isolation is needed;
* not wait for the core to withdraw a request: a held AR, AW or W beat of an abandoned
  transaction stays valid until accepted.

Retire trace
------------

``trace_o`` (``trace_t [Cfg.retire_width]``, output, ``clk_i``) gives one entry per retire slot
per cycle: PC, instruction, privilege, register write, memory access and trap information
(fields in ``rtl/pkg/elm_pkg.sv``). ``mem_addr`` is the virtual address, ``insn`` the raw bits
(a compressed instruction in [15:0]); a trap takes slot 0 with ``valid`` and ``trap`` set. It is
meant for verification and may be left unconnected.

File lists
----------

Compile order: a technology list, the common cells, the packages, the units, the top.

=========================================  ====================================================
List                                       Contents
=========================================  ====================================================
``rtl/common/tech/generic/tech.f``         behavioural RAM and clock-gate models (simulation)
``rtl/common/tech/asap7/tech.f``           the ASAP7 wrappers (synthesis)
``rtl/common/common.f``                    common cells (FIFOs, arbiters, synchronizers, ...)
``rtl/<unit>/<unit>.f``                    one list per unit, in dependency order, e.g.
                                           ``rtl/biu/biu.f``
``rtl/elm_core.f``                         the whole core for both configurations (packages,
                                           common cells, units, ``rtl/top``), as the
                                           Makefile names it; the configuration is chosen by
                                           ``elm_core_top``'s ``CfgId``
=========================================  ====================================================

Each unit list expects the packages in ``rtl/pkg`` and the common cells before it.

Instantiation example
---------------------

.. code-block:: systemverilog

   elm_core #(
     .Cfg         (elm_cfg_pkg::ElmCfgApp),
     .axi_req_t   (elm_bus_pkg::elm_axi_req_t),
     .axi_rsp_t   (elm_bus_pkg::elm_axi_rsp_t),
     .snoop_req_t (elm_bus_pkg::elm_snoop_req_t),
     .snoop_rsp_t (elm_bus_pkg::elm_snoop_rsp_t)
   ) u_cpu0 (
     .clk_i                   (clk_core),
     .rst_ni                  (rst_core_n),
     .clk_ref_i               (clk_safety),
     .rst_ref_ni              (rst_safety_n),
     .hart_id_i               (64'd0),
     .boot_addr_i             (64'h0000_0000_8000_0000),
     .axi_req_o               (cpu0_axi_req),
     .axi_rsp_i               (cpu0_axi_rsp),
     .snoop_req_i             (l2_snoop_req),
     .snoop_rsp_o             (l2_snoop_rsp),
     .irq_m_ext_i             (plic_meip),
     .irq_m_timer_i           (clint_mtip),
     .irq_m_soft_i            (clint_msip),
     .irq_s_ext_i             (plic_seip),
     .irq_s_timer_i           (1'b0),
     .irq_s_soft_i            (1'b0),
     .time_i                  (clint_mtime),
     .fault_corrected_o       (cpu0_fault_corr),
     .fault_corrected_ack_i   (sm_fault_corr_ack),
     .fault_uncorrected_o     (cpu0_fault_uncorr),
     .fault_uncorrected_ack_i (sm_fault_uncorr_ack),
     .fault_fatal_o           (cpu0_fault_fatal),
     .fault_fatal_ack_i       (sm_fault_fatal_ack),
     .safe_state_req_i        (sm_safe_req),
     .safe_state_grant_o      (cpu0_safe_grant),
     .axi_open_ids_o          (cpu0_axi_open_ids),
     .trace_o                 ()
   );

What was run for this guide
---------------------------

The port tables were read from ``rtl/top/elm_core.sv`` and ``rtl/pkg/elm_bus_pkg.sv``. The
AxPROT rule and ``axi_open_ids_o`` are checked by the bus interface's assertions (every AR and
AW against the rule for its port; every ID open on the master listed, only quarantined IDs
listed while idle) in its unit bench and in every top-level test; ``axi_prot_paths`` requires
the AxPROT check to have seen every path. The AXI4 profile is checked by the testbench's AXI
protocol checker on the master port in every top-level test (``doc/testplan.rst``,
"Structure") and by the bus interface's unit bench against a reordering slave model
(``unit:biu_app_1``, ``_2``, ``unit:biu_mgmt_1``, ``_2``).

Top-level tests of this guide's rules (``dv/tests/top.list``, both configurations): the
response timers with a dropped read, write response and walker read, and a late response
discarded (``fault_lost_read``, ``fault_late_read``, ``fault_lost_wb``, ``fault_lost_walk``);
with the timers off, the watchdog's fatal fault, the safe state it requests and the grant after
the drain bound with only the dropped read open (``fault_lost_wdt``); ``fault_fatal_o`` rising
while the core clock is stopped and staying high until its acknowledge, with the core clock
restarted at 400 MHz or at a fifth of the reference clock (``safety_wdt_clkstop``,
``safety_wdt_clkstop_slow``, ``safety_wdt_clkstop_lost``); the IDs open at a grant that the
safety manager requested (``safety_grant_open``); random safe-state requests during
interrupts (``irq_random_safe``); the corrected-fault output with its acknowledge, the
response timeout and the safety registers (``safety_csr``, ``safety_ic_parity``). All of them
passed in the last whole ``make test`` (``bash .ci/run`` on a fresh clone,
``doc/testplan.rst``, "Results"). Not tested at the top level: ``rst_ni`` asserted alone (the
testbench's reset under traffic asserts both resets), clock ratios other than those two restart
periods, and an interconnect that isolates the master port after a reset.

Timing: the whole-core ``make sta`` runs of ``doc/architecture.rst`` ("Measured timing": slow
corner, ideal clocks, no wires). The whole core has not been laid out, so the tolerance of
large port delays stated under "AXI4 master" rests on the structure (flops at the outputs,
register slices or a short decode at the inputs), not on a measurement.
