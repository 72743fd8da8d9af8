============
7.4 Unpacker
============

7.4.1 Design
============

The unpacker (``snz_unpacker``) splits every accepted data flit by stream and
keeps one slot buffer per stream (``snz_unpacker_stream``). Each buffer takes
one run of up to 14 slots per clock and shows the first CXS_SLOTS slots to its
egress port, which pops 0 to CXS_SLOTS of them per clock. The buffer is a
first-in first-out queue of slots built from three parts:

* a flop tail of 64 slots, where incoming slots are assembled into rows,
* two one-port SRAM banks, written only in whole rows with their tag bits,
  row ``r`` in bank ``r mod 2``,
* a flop head of two rows feeding the egress port.

The geometry of both builds is given in the table below.

=========================  ===============  ===============
Item                       Large            Small
=========================  ===============  ===============
Streams                    4                2
Pool per stream            1024 slots       512 slots
Row                        16 slots         8 slots
CXS_SLOTS                  4                2
Tail                       4 rows           8 rows
Bank (per stream, two)     32 x 2176 bits   32 x 1088 bits
Head                       2 rows           2 rows
=========================  ===============  ===============

A slot is stored as its 128 data bits and its 8-bit tag (``slot_t``). Every
slot of a stream has a global index, counted from the last flush, and sits at
position ``index mod row`` of its row in the tail, the SRAM and the head alike,
so rows move between the parts without any shifting.

7.4.2 Ports
===========

The ports are listed in the table below. ``NUM_PORTS`` is the number of
streams of the build.

========================  =========  ==========================================
Port                      Direction  Meaning
========================  =========  ==========================================
``i_link_up``             in         Low flushes every buffer and ``o_fatal``.
``i_acc_valid``           in         Accepted data flit on ``i_acc``.
``i_acc``                 in         Slot count, slot map and 14 payload slots.
``o_str_slots[p]``        out        First CXS_SLOTS slots of stream ``p``, index 0 oldest.
``o_str_count[p]``        out        Number of valid slots in ``o_str_slots[p]``.
``o_str_group_ready[p]``  out        A slot with group_end set is in the buffer.
``i_str_pop[p]``          in         Slots taken from the head at the clock edge.
``o_freed[s]``            out        Popped slots of stream ``s`` modulo 2048, 0 for absent streams.
``o_fatal``               out        Fatal link error, held until ``i_link_up`` falls.
========================  =========  ==========================================

``i_str_pop[p]`` must not exceed ``o_str_count[p]``. ``o_str_slots``,
``o_str_count`` and ``o_str_group_ready`` are driven from registers. The pop
acts at the same clock edge, and in that clock the output window is loaded from
the next head state at the popped position. The pop is therefore the one
combinational input of the egress side, and it has its own budget in the
synthesis constraints (section 11.3.2).

7.4.3 Operation
===============

7.4.3.1 Admission
-----------------

In the clock of ``i_acc_valid`` the slot map is decoded per stream into the
first slot, the slot count and the number of group ends of its run. The flit is
rotated so that the run starts at the fill position of the stream within its
row, and the result is registered as a window of up to three rows. The window
is written in the next clock, so a slot reaches the head outputs two clocks
after ``i_acc_valid`` when the head has room, which is the unpacker's share of
the idle-link latency.

7.4.3.2 Head allocation
-----------------------

The head holds at most two rows. Whenever it holds one row or less, the next
row is allocated to it in the same clock. If that row has been written to its
bank, it is read (a head refill), and the read data is written into the head
one clock later. Otherwise the row is taken over from the tail: its slots move
to the head at once and its later slots are written straight into the head. On
an empty buffer both head rows are therefore allocated in advance, and slots go
from the window into the head without touching the SRAM.

7.4.3.3 Bank writes
-------------------

Each bank keeps its own pointer to the oldest row of its parity that is neither
written nor taken by the head. In every clock each bank writes that row from the
tail if the row is complete and the head allocation does not use the bank in
this clock. A head refill read therefore always has priority, and a row write
and a refill read, or two row writes, can share one clock. Writes of the two
banks may be one row out of order. The head allocation checks the pointer of the
row's own bank to find where the row is.

7.4.3.4 Egress side and credits
-------------------------------

The output window holds CXS_SLOTS slots. In every clock it is loaded with the
slots of the next head state that start at the read pointer after the pop, and
``o_str_count`` with the number of consecutive valid slots among them. The
window therefore shows the same slots as a select from the head flops would,
with no added clock. ``o_freed[s]`` is the low 11 bits of the read pointer and
advances by every pop. ``o_str_group_ready`` is registered from the next value
of a counter of buffered group-end slots, and is set while that value is not
zero. The counter includes a slot once the slot has been written into the tail
or the head.

The tail is written through a decode of its row number per tail row. An
indexed write of the whole tail inside the window loop maps to one shifter of
the full tail width per slot, which stalls synthesis.

7.4.3.5 Throughput
------------------

A head half is refilled in the clock after the read pointer leaves it, and its
data is visible two clocks later. The other half still holds at least
``row - CXS_SLOTS + 1`` slots at that time, which lasts for three clocks or more
at CXS_SLOTS pops per clock. The head therefore delivers CXS_SLOTS slots in
every clock while that many slots are buffered, which continuous-data mode
relies on.

7.4.4 Tail bound
================

The tail must never hold more rows than it has. It spans from the oldest row
that still waits for its bank to the row that is being filled. Each bank is
analysed as a queue of complete rows of its own parity, with the backlog
counted after a clock edge:

* Arrivals. A run has at most 14 slots and rows of one parity complete every
  ``2 x row`` slots, so at most ``floor(14k / (2 x row)) + 1`` rows of one
  parity complete in ``k`` consecutive clock edges.
* Service. A bank writes one waiting row in every clock in which the head
  allocation does not use it, and a row completed at an edge can be written
  from the next clock on. Allocations from one bank are rows ``r`` and
  ``r + 2``. Once two rows are allocated the head is refilled in the clock
  after the read pointer enters a new row, so between the first and the
  ``j``-th allocation from one bank at least ``2j x row - (CXS_SLOTS - 1)``
  slots are popped. At CXS_SLOTS pops per clock a bank is therefore used by
  at most ``floor((CXS_SLOTS x k + CXS_SLOTS - 1) / (2 x row)) + 1``
  allocations in ``k`` clocks. A take-over from the tail removes the waiting
  row itself and costs no write.

The largest excess of arrivals over service, over every interval length, is
1 row per bank in the large build (row of 16 slots) and 3 rows per bank in the
small build (row of 8 slots). With ``B`` waiting rows in the bank of the oldest
row, no later row of that parity is complete, so the tail spans at most
``2B + 1`` rows: 3 rows in the large build and 7 in the small build, against 4
and 8 rows of capacity. The bound holds for a run of 14 slots on every clock
for any length of time, so it needs no limit on the length of a burst. The
pool still bounds a burst: the far sender has at most 1024 (512) slots of
credit, so a replay after a lost flit and a lost NAK is at most 73 (36) full
flits back to back. The figures 1 and 3 come from evaluating both counts for
every interval length up to 5000 clocks.

Two assertions check the bound in simulation: ``snz_tail_capacity`` (tail
within its rows) and ``snz_tail_bound`` (tail within 3 or 7 rows).

7.4.5 Errors and flush
======================

Every error raises ``o_fatal`` in the clock after the flit and keeps it high
until ``i_link_up`` falls. The table below gives the causes.

==========================================  ======================================
Cause                                       Action
==========================================  ======================================
Slots of one stream not contiguous          Whole flit dropped.
Slot of a stream that the build lacks       Whole flit dropped.
Slot count above 14                         Whole flit dropped.
Run that would take a stream past its pool  That run dropped, other runs kept.
==========================================  ======================================

While ``i_link_up`` is low every pointer, valid bit and counter returns to its
reset value in the next clock edge, and the accepted flit of that clock is
ignored. Data flops and SRAM contents are not cleared.

7.4.6 Assertions
================

The concurrent assertions at the end of the stream buffer are listed in the
table below.

===========================  ===================================================
Assertion                    Property
===========================  ===================================================
``snz_tail_capacity``        Tail rows within the tail size.
``snz_tail_bound``           Tail rows within the bound of section 7.4.4.
``snz_window_is_head``       The first window slot equals the head slot at the
                             read pointer whenever the count is not zero.
``snz_pop_le_count``         A pop never exceeds the shown count.
``snz_pool_bound``           Buffered slots never exceed the pool.
``snz_head_rows``            The head never holds more than two rows.
``snz_head_no_overwrite``    No head write lands on a valid, unpopped slot.
``snz_group_count``          Group ends popped never exceed those buffered.
``snz_freed_step``           ``o_freed`` advances by exactly the last pop.
``snz_bank_parity``          Each bank pointer keeps the parity of its bank.
===========================  ===================================================

The unpacker top adds ``snz_runs_cover_flit`` (the stream runs of a good flit
add up to its slot count) and ``snz_fatal_cause`` (``o_fatal`` rises only after
an error). The RAM wrapper checks ``snz_ram_addr_range``.

7.4.7 RAM wrapper
=================

``snz_ram_1p`` is the one-port RAM of the project: one read or one write per
clock, read data in the clock after the read, and no write mask. In simulation
it is a behavioral array. Under ``SYNTHESIS`` an array of more than 4096 bits
is tiled from ASAP7 fakeram7 macros, chosen by depth and width as the table
below gives. Smaller arrays remain flops.

=======================  ====================  =================================
Array                    Macro                 Tiling
=======================  ====================  =================================
Width 64 bits or less    ``fakeram7_128x64``   Columns, depth tiles of 128 rows
Up to 64 rows            ``fakeram7_64x256``   Columns of 256 bits
More than 64 rows        ``fakeram7_256x256``  Columns, depth tiles of 256 rows
=======================  ====================  =================================

The last column is padded with zeros. Depth tiles share the address low bits,
the tile is enabled by the upper bits, and a register of the last read tile
selects the output. The stream banks use 9 (large) or 5 (small) macros of
64x256 each, and the retry buffer uses 8 macros of 256x256 (128 x 1950) or of
64x256 (32 x 1950). Simulation models of the macros are kept in ``syn/models`` for
elaboration. The ``SYNTHESIS`` branch has been linted and elaborated but not
simulated.

7.4.8 Verification
==================

The unit testbench (``dv/unit/unpacker``, top ``tb_unpacker``, parameter
``SMALL``) drives flits from its own sender, which keeps the far pool credits
from ``o_freed`` through a set round trip, and checks the head outputs against
its own reference queues in every clock. The checks are:

* every slot is delivered once, in order per stream, with data and tag exact,
* ``o_str_count`` equals the number of slots sent two or more clocks earlier,
  up to CXS_SLOTS, so the head delivers CXS_SLOTS slots in every clock while
  they are buffered,
* ``o_str_group_ready`` matches the group ends sent two or more clocks earlier
  and not yet popped,
* ``o_freed`` equals the popped count modulo 2048 and is 0 for absent streams,
* ``o_fatal`` is raised by each error of section 7.4.5 and only then.

The scenarios are bursts of 14 slots per clock into one stream with full and
with random drain, the replay burst (stream 0, 28-slot groups, held flits sent
back to back), mixed traffic on all streams with random drain, a link down in
mid-traffic, and the errors of section 7.4.5. The seeds are fixed.
