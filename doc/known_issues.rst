Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. Tests listed in ``dv/tests/known_fail.list`` are reported by ``make test`` as known
failures and are not counted as failed.

Features not built yet
----------------------

- Snoop channel: not built; the D-cache never raises ``snoop_rsp_o.req_ready`` (use case 4),
  and the LR reservation is not cleared by snoops.
- Memory pipeline: stores are not split into a store-address and a store-data part (a store
  issues when its base and data are both ready): the data part needs a register-file read
  port of its own in ``elm_issue``, which the LSU does not own.
- Memory pipeline: the AG/DC1 retiming of the D-cache request side (micro-TLB match
  registered, physical page, tag compare and PMP in DC1) is not built, because the D-cache
  request side is changed at the same time; the plan is in ``doc/units/lsu.rst``. Refill data
  for merged loads still replays them through the pipe, a micro-TLB miss still refetches from
  the ROB head, and committed stores still drain through the last address pipe.
- The D-cache does not drive the LSU's ``snoop_inv_i`` yet (tied to zero in ``elm_core``), so
  the load-load ordering marks on invalidations are built but never exercised.
- ``ev_viol_o`` and ``ev_snoop_o`` of the LSU (ordering violations, load-load refetches) are not
  counted by the testbench yet, so the test report gives no violations per thousand
  instructions.
- D-cache double-bit errors are reported but not recovered (no refetch or precise
  hardware-error policy); D-cache events reach the safety unit without the array, the dirty
  state or the write-back address, so they are recorded as uncorrected data errors, never
  fatal, and never request the precise hardware-error exception.
- Fault injection: hooks only in the I-cache tag and data arrays; the D-cache, TLBs, walk
  cache, register files and ROB have none. The precise hardware-error exception is built but
  no array requests it, and no top-level test takes it.
- Write-back bus-error records carry address 0 (the bus interface keeps no write addresses).
- The L2 TLB parity event is not connected to the safety unit.
- MMU: hardware A/D update is off (no ``menvcfg.ADUE``): a leaf with A = 0, or D = 0 for a
  store, page-faults, as Spike's default model does. SFENCE.VMA always flushes every
  translation (its operands do not reach commit). Fetch PMP is checked per 16-byte block.
- Misaligned accesses that cross a doubleword are performed one at a time at the ROB head;
  a store to a line being refilled waits for the whole refill.
- Coverage, formal, mutants and pnr targets do not exist yet; CI runs ``make lint``,
  ``make test`` and ``make elab``. The covergroups of ``dv/coverage`` are not collected.

Tests that fail
---------------

- ``sv39_misaligned`` (both): the runner runs Spike with ``--isa=rv64gc``, where misaligned
  accesses trap, and cannot pass a per-test ISA string; the test needs
  ``--isa=rv64gc_zicclsm`` (Spike then performs misaligned accesses, as the core does).
- The memory scoreboard skips accesses that cross a page (it does not split them), so a
  program that reads with an aligned load the bytes a page-crossing store wrote fails it;
  ``sv39_misaligned`` rewrites those bytes with aligned stores first.

- ``fault_lost_read``, ``fault_late_read`` (both), ``fault_lost_walk`` (Application): the
  dropped read becomes a precise load access fault 8 to 25 cycles after the programmed
  256-cycle bus response timeout expires, but the program reads the trap cycle in its C trap
  hook, after a cold I-cache fetch of the handler (150 to 240 cycles under random AXI
  timing), and its window of timeout + 128 cycles is exceeded. The test's measurement is at
  fault, not the core; it stays listed until the program measures the trap itself.
- ``fault_lost_walk`` (Management): a speculative walk of a younger load reads the page-table
  line first (critical word first at another address of the line), and the testbench drops
  only a read of the exact address, so no read is dropped and no fault is raised.

Targets not met or not measured
-------------------------------

All figures are measured by ``make test`` in the Application configuration.

- DAXPY, double precision, unrolled four times: 2.320 cycles per element (target at most 2.0).
- Streaming loads against a 30-cycle memory: 6.901 bytes per cycle (target at least 12).
- Timing at 400 MHz: not measured. ``make synth`` of the Application configuration was run on
  an earlier revision (before LR/SC, the MMU and the safety unit were merged): Yosys finished
  (261,827 square micrometres of cells in its ``synth_stat`` report) and the flow then stopped
  on an SDC command that OpenSTA lacks, since fixed in ``syn/elm_core.sdc``. ``make synth``
  stops at the synthesized netlist, and an unplaced netlist without buffering or sizing gives
  no usable slack (its reset net drives 8,910 pins from one inverter), so no timing figure
  exists. By estimate, the data micro-TLB lookup in the address-generation stage (address add,
  compare, select and PMP, about 3.4 ns) does not fit the 2.5 ns cycle; the physical page has
  to move to the next stage.
- CI run time: ``.ci/run`` took 26 minutes on this machine while other builds ran (the aim is
  ten); most of it is Verilator builds of the two core testbenches and the unit benches.

Design choices that depart from a rule
--------------------------------------

- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` (about 1,170 lines, most of them declarations, port maps and
  assertions; its logic is DC1, prefetch, fences, device port and completion ports) is still
  past 600 lines; the AG and DC2 stages are split out (``elm_lsu_ag``, ``elm_lsu_dc2``), the
  fence and device control not yet.
  ``rtl/dcache/elm_dcache.sv`` is past 600 lines of logic and not yet split into submodules.
