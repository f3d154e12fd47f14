Common cells
============

The common cells in ``rtl/common`` are the building blocks every unit uses: queues, arbiters,
age tracking, encoders, error-correcting codes, synchronizers and the technology wrappers for
RAMs and clock gates. All cells use ``clk_i`` and the active-low asynchronous reset ``rst_ni``
(crossing cells have one clock and reset per domain). Parameters are ``int unsigned`` unless
they are types. Each cell checks its parameters at elaboration and carries its run-time
assertions at the end of the file, under ```ifndef SYNTHESIS``.

.. contents::
   :local:

File lists
----------

``rtl/common/common.f`` lists the cells in dependency order. A technology list comes first on
the command line:

* ``rtl/common/tech/generic/tech.f``: behavioral RAMs and clock gate, for simulation;
* ``rtl/common/tech/asap7/tech.f``: the ASAP7 implementations on the platform macros and ICG
  cell. Simulation and lint also need the macro models, ``dv/models/asap7/models.f``;
  synthesis takes the macros and the ICG cell from the platform Liberty as black boxes.

Queues, credits and arbiters
----------------------------

``elm_fifo #(type T, Depth = 4)``
  Ready/valid FIFO in flops, any ``Depth`` from 1 (powers of two or not). Ports ``flush_i``,
  ``push_valid_i``/``push_ready_o``/``push_data_i``, ``pop_valid_o``/``pop_ready_i``/
  ``pop_data_o``, ``count_o`` (``$clog2(Depth+1)`` bits). A pushed entry is visible at the pop
  side the next cycle. ``push_ready_o`` and ``pop_valid_o`` come from the occupancy register
  only, so there is no combinational path through the FIFO; a full FIFO does not take a push in
  the cycle it is popped. ``flush_i`` empties the FIFO at the next edge and discards a push of
  the same cycle. Assertions: no push when full, no pop when empty, push payload held while
  waiting, pop payload stable until taken, occupancy and pointers in range.

``elm_credit_counter #(NumCredits = 4)``
  Free-credit counter, ``NumCredits`` after reset; ``take_i`` spends, ``give_i`` returns, both
  together leave it unchanged. ``available_o`` (count non-zero) and ``credits_o`` are register
  outputs. Assertions: no take with no credit, no give beyond ``NumCredits``.

``elm_rr_arb #(N = 4)``
  Round-robin arbiter. ``req_i`` to ``gnt_o`` (one-hot), ``gnt_idx_o`` and ``valid_o`` is
  combinational: the lowest request above the last accepted grant wins, else the lowest
  request. ``advance_i`` (grant accepted) moves the priority past the granted requester at the
  next edge, so a requester that keeps requesting waits for at most N-1 accepted grants.
  ``gnt_idx_o`` is ``$clog2(N)`` bits (1 bit for N = 1; N = 1 has no state). Assertions: grant
  one-hot, subset of the requests, index matches.

``elm_fixed_arb #(N = 4)``
  Fixed priority, lowest index wins; combinational.

``elm_age_matrix #(NumEntries = 24, NumAlloc = 4, NumReq = 2)``
  Age order of an issue queue in a NumEntries x NumEntries matrix of reset flops.
  ``alloc_valid_i``/``alloc_idx_i`` allocate up to NumAlloc entries per cycle, slot 0 oldest;
  every entry allocated in a cycle is younger than all entries allocated before. For each of
  the NumReq request vectors ``req_i``, ``oldest_o`` is one-hot at the oldest requesting entry
  (zero without request); this path is combinational. An allocation rewrites the entry's row
  and sets its column in every other row, so any two live entries are ordered by the later of
  their allocations. Freeing an entry needs no input: its stale row is harmless because an
  entry is only compared while it requests, and a free entry must not request. An entry
  allocated in a cycle may request from the next cycle. Assertions: allocation indices distinct
  and in range, result one-hot, a subset of the requests, and present when any entry requests.

Combinational cells and codes
-----------------------------

``elm_prio_enc #(N = 8)``
  ``idx_o`` is the lowest set bit of ``in_i``, ``valid_o`` any bit set.

``elm_onehot_to_bin #(N = 8)``
  Index of the set bit of a one-hot-or-zero input (asserted).

``elm_popcount #(N = 8)``
  Number of set bits (``$clog2(N+1)`` bits), a balanced adder tree of depth log2(N).

``elm_parity_gen #(Width = 32)``
  Even parity: the XOR of all bits, one XOR tree.

``elm_secded72_enc`` / ``elm_secded72_dec``
  Hsiao (72,64) single-error-correcting, double-error-detecting code. The code word is
  ``{check[7:0], data[63:0]}``. The parity-check matrix (``elm_secded72_pkg``) has only
  odd-weight columns: weight 1 for the check bits, all 56 weight-3 columns and 8 weight-5
  columns for the data bits, so each check bit covers 26 data bits. The decoder gives the
  syndrome, the corrected data, ``single_err_o`` (syndrome equals one column; a data bit is
  corrected) and ``double_err_o`` (any other non-zero syndrome, data passed through).
  Both are combinational.

``elm_lfsr #(Width = 16, Seed = '1)``
  Fibonacci LFSR of 8 to 64 bits with taps from a constant table of primitive polynomials, so
  the state runs through all 2**Width-1 non-zero values; one step per cycle with ``en_i``.
  ``Seed`` must be non-zero. The primitivity of every table entry was checked once, outside
  the repository, by testing the polynomial order against the prime factors of 2**Width-1;
  the unit test measures the full period for widths 8, 11, 12 and 17.

Clock and reset crossings
-------------------------

``elm_sync #(Width = 1, Stages = 2, ResetValue = '0)``
  Flop synchronizer, Stages flops per bit in the destination domain, latency Stages cycles.
  Each bit crosses on its own: a multi-bit input is only allowed for independent bits or
  for a value that changes one bit at a time (Gray code). Bits that change together cross
  through ``elm_handshake_sync``.

``elm_rst_sync #(Stages = 2)``
  ``rst_no`` follows ``rst_ni`` low at once and goes high Stages edges after ``rst_ni``
  releases, in step with ``clk_i``.

``elm_pulse_sync``
  One source-cycle pulse becomes one destination-cycle pulse: a source toggle flop, a two-flop
  synchronizer and an edge detector. Latency 1 source plus 3 destination cycles. Two source
  pulses must be at least 3 destination cycles plus 1 source cycle apart; otherwise the second
  toggle may cancel the first and both are lost. Back-to-back source pulses are asserted
  against. Both domains are reset together.

``elm_handshake_sync #(type T)``
  A multi-bit value crosses with a four-phase request/acknowledge handshake. Source side
  ``src_valid_i``/``src_ready_o``/``src_data_i``; the value is stored in a source register and
  held there until the handshake completes. The destination copies it on the rising edge of
  the synchronized request and pulses ``dst_valid_o`` for one cycle; ``dst_data_o`` holds the
  value until the next transfer. No back-pressure on the destination. Latency 1 source plus 3
  destination cycles; a new value is accepted about 2 x (2 source + 2 destination) cycles
  after the previous one.

``elm_gray_sync #(Width = 8)``
  A counter value crosses in Gray code: registered Gray code in the source, Width-bit
  ``elm_sync`` in the destination, conversion back to binary (combinational after the
  synchronizer). ``bin_i`` must stay or step by +1 per source cycle (asserted). Latency 1
  source plus 2 destination cycles; the destination may skip values but never sees one the
  counter did not hold. ``elm_gray_pkg`` has the ``bin2gray`` and ``gray2bin`` functions.

Technology wrappers
-------------------

``elm_ram_1p #(NumWords = 256, DataWidth = 64, ForceMacro = 0)``
  Synchronous one-port RAM: ``req_i`` (chip enable), ``we_i``, ``addr_i``, ``wdata_i``,
  ``rdata_o``. Read latency 1: ``rdata_o`` is valid the cycle after a read and holds until the
  next read; a write does not change it. No byte enables (the macros have no write mask);
  callers read-modify-write. No reset; the content after reset is unknown.

``elm_ram_2p #(NumWords = 64, DataWidth = 64, ForceMacro = 0)``
  One read port (``rd_en_i``, ``rd_addr_i``, ``rd_data_o``) and one write port (``wr_en_i``,
  ``wr_addr_i``, ``wr_data_i``) on one clock, read latency 1, read data held until the next
  read. A read and a write of the same address in the same cycle return the OLD data.

``ForceMacro`` (both RAMs) is the caller's implementation choice: 1 marks the array as a RAM,
  built from the technology's macros whatever its size; 0 (the default) lets the technology
  decide by size. The generic models accept it and ignore it.

``elm_clk_gate``
  ``clk_o`` is ``clk_i`` gated by ``en_i | test_en_i``, latched while ``clk_i`` is low.

Generic implementation (``tech/generic``): behavioral arrays without reset; Verilator's random
initialization (``+verilator+rand+reset+2``) gives random content at start. For fault
injection both RAM models have a simulation-only task ``flip_bit(word, bitpos)`` that tests
call hierarchically (for example ``u_ram.flip_bit(5, 17)``) to invert one stored bit. The
clock gate model is the design's one latch.

ASAP7 implementation (``tech/asap7``): arrays of at most 4,096 bits are flops unless marked
``ForceMacro``. Larger arrays, and marked arrays of any size, tile platform macros. Words beyond one macro's depth go to further rows, selected by the upper
address bits (only the addressed row is enabled, the row of a read is registered to select the
read data); bits beyond its width go to further columns. The wrapper holds the last read data
in a register, because the macro read data is not specified while its chip enable is low (the
macro models drive X then). The clock gate is the platform's ``ICGx1_ASAP7_75t_R`` cell; the
flow lists ``ICG*`` as do-not-use for its own mapping, which does not remove an instantiated
cell. Fault injection (``flip_bit``) exists only in the generic models.

The one-port wrapper picks the macro whose tiling takes the least area: the LEF footprint grown
by the flow's 2 um placement halo on each side, times the number of macros; ties go to fewer
macros. Candidates are the 15 one-port fakeram shapes (``elm_asap7_ram_pkg``).
``fakeregfile_64x64`` and ``fakeregfile_128x64`` are not used: their LEF and Liberty views have
two-port pins while their black-box Verilog has one-port pins. The two-port wrapper tiles
``fakeregfile_32x46`` (read and write clocks both ``clk_i``, write mask all ones). A shape that
needs more than 64 macros stops elaboration with ``$fatal`` naming the shape.

RAM mapping table. Each row was elaborated with Yosys (``read_slang``, ``proc``,
``check -assert``, macros and ICG read from the platform Liberty as black boxes) and the macro
count read from ``stat``; there is no make target for it yet. The shapes are examples of the
arrays the units need, not a list of what they instantiate.

===========  ==============  =================================  ======================
Wrapper      Words x bits    Implementation                     Tiling (rows x cols)
===========  ==============  =================================  ======================
elm_ram_1p   64 x 46         flops (2,944 bits)                 none
elm_ram_1p   48 x 72         flops (3,456 bits)                 none
elm_ram_1p   128 x 48        1 x fakeram7_128x64                1 x 1
elm_ram_1p   256 x 32        1 x fakeram7_256x32                1 x 1
elm_ram_1p   256 x 64        1 x fakeram_256x64                 1 x 1
elm_ram_1p   256 x 100       3 x fakeram7_256x34                1 x 3
elm_ram_1p   512 x 64        2 x fakeram_256x64                 2 x 1
elm_ram_1p   512 x 72        9 x fakeram_512x8                  1 x 9
elm_ram_1p   512 x 128       2 x fakeram_256x128                2 x 1
elm_ram_1p   128 x 512       8 x fakeram7_128x64                1 x 8
elm_ram_1p   1000 x 40       10 x fakeram_512x8                 2 x 5
elm_ram_1p   1024 x 64       4 x fakeram_256x64                 4 x 1
elm_ram_1p   4096 x 2        8 x fakeram_512x8                  8 x 1
elm_ram_1p   64 x 100        4 x fakeram7_64x25                 1 x 4
elm_ram_1p   2048 x 512      16 x fakeram7_256x256              8 x 2
elm_ram_2p   64 x 64         flops (4,096 bits)                 none
elm_ram_2p   80 x 60         6 x fakeregfile_32x46              3 x 2
elm_ram_2p   128 x 92        8 x fakeregfile_32x46              4 x 2
elm_ram_2p   256 x 32        8 x fakeregfile_32x46              8 x 1
elm_ram_2p   64 x 128        6 x fakeregfile_32x46              2 x 3
elm_ram_2p   4096 x 2        unsupported: 128 macros, $fatal    none
===========  ==============  =================================  ======================

Marked arrays (``ForceMacro = 1``), the shapes of the front end and I-cache and a few others;
these counts are checked by the ASAP7 wrapper unit test (``tb_elm_ram_asap7``), which counts
the macro instances in each wrapper:

===========  ==============  =================================  ======================
Wrapper      Words x bits    Implementation                     Tiling (rows x cols)
===========  ==============  =================================  ======================
elm_ram_1p   64 x 63         3 x fakeram7_64x21                 1 x 3
elm_ram_1p   128 x 24        2 x fakeram7_64x25                 2 x 1
elm_ram_1p   128 x 32        1 x fakeram7_128x64                1 x 1
elm_ram_1p   256 x 16        4 x fakeram_64x20                  4 x 1
elm_ram_1p   64 x 46         2 x fakeram_32x46                  2 x 1
elm_ram_1p   16 x 8          1 x fakeram_64x20                  1 x 1
elm_ram_2p   16 x 20         1 x fakeregfile_32x46              1 x 1
elm_ram_2p   64 x 30         2 x fakeregfile_32x46              2 x 1
===========  ==============  =================================  ======================

Narrow, deep tables tile badly: a two-port 4096 x 2 table does not fit, while the same bits
packed as 256 words of 32 bits take 8 macros. Callers pack such tables into wider words.

Verification
------------

``dv/unit/common/tests.list`` lists one self-checking unit test per cell group, each against a
reference model written in the testbench, on a fixed seed: FIFO (depths 1, 3, 4), credit
counter, round-robin and fixed-priority arbiters, age matrix (8 and 24 entries), the
combinational cells, SECDED (all single-bit positions, random double errors, code properties),
LFSR periods, synchronizer and reset synchronizer latencies, pulse, handshake and Gray
crossings (two unrelated clocks, both directions), the generic clock gate, the generic RAMs with
``flip_bit``, and the ASAP7 RAM wrappers on the macro models. The sequential tests use random
back-pressure and a reset in the middle of traffic, and each has a watchdog. Each test was
also run once with a deliberately wrong expected value and failed. Run with the project's test
runner:
``verilator --binary --timing --assert -Wall -Wno-fatal --top-module <top> -f <file-list>
-Irtl/common`` then ``./V<top> +verilator+seed+1 +verilator+rand+reset+2``.

Not done: formal proofs of the arbiters, FIFO and credit counter; coverage measurement; a
gate-level simulation of the ASAP7 wrappers.
