Hillsboro-MBIST design
======================

This is the inside view of the block, written for the people who work on its RTL. What is
seen at the ports and registers is in ``interface.rst``; this document covers how the units
talk to each other.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``hb_acc``
     - 1
     - TAP, APB slave, clock crossings, TAP and APB arbiter, register file
   * - ``hb_sched``
     - 1
     - engine arbiter, run control, sessions under the power budget, power-on sequence, window requests, watchdog
   * - ``hb_seq``
     - 1
     - program store and parameter table, built-in ROM, element fetch and check, loops, pauses, broadcast, barrier
   * - ``hb_lane``
     - per memory
     - ``hb_agen``, ``hb_dgen``, ``hb_port`` and the lane part of ``hb_cmp``
   * - ``hb_fuse``, ``hb_rchain``, ``hb_bira``, ``hb_safe``, log part of ``hb_cmp``
     - 1
     - not yet built; ``hb_top`` drives their outputs to the reset values of ``interface.rst``

The register file lives inside ``hb_acc`` and is clocked by ``clk``. It owns every
configuration register and the sticky ``ERR`` bits, which the other units set with one-cycle
pulses on ``err_set``. Windows (program store, parameter table, log, repair table) belong to
the unit that uses them. The register file reaches them over a window bus: ``acc_win_rd`` or
``acc_win_wr`` high for one cycle with ``acc_win_addr``, ``acc_win_wdata`` and ``acc_win_strb``.
A unit returns read data for addresses in its own window on its ``*_win_rdata`` bus in the
cycle after ``acc_win_rd`` and drives zero otherwise, so the register file ORs the buses. The
register file refuses window writes while the engine is busy before they reach the unit. Writes to
LOG_FREE also go out on the window bus for the log to decode, and they are never refused. The
log will drive LOG_WAIT on ``log_status[16]``, which the register file shows as STATUS bit 7.

Engine control
--------------

``hb_sched`` starts the sequencer with a one-cycle ``sched_seq_start_p``. With it come the
program select (``sched_seq_alg``, ``sched_seq_ustart``), the run flags and the session's lane
mask ``sched_lane_act``. These hold until the sequencer has finished. ``sched_seq_abort`` is a
level that asks the sequencer to stop. The sequencer reports ``seq_done_p`` when every
operation of the run has been compared (or, after an abort, when every issued operation has
finished), with ``seq_aborted`` and ``seq_err_prog_p`` alongside. ``seq_progress`` is high in
every cycle in which some lane has an operation in flight or a pause is counting; the watchdog
in ``hb_sched`` counts the other busy cycles.

Broadcast and barrier
---------------------

The sequencer drives one registered broadcast bundle (``seq_bc_*``) to every lane, and each
lane registers it again on entry, so the fan-out is two register stages deep.
``seq_bc_start`` is high for one cycle at the start of each element, with every element field
valid in that cycle, and ``seq_bc_tag`` toggles with each start. ``seq_bc_iter`` carries the
iteration value that ``ISEL`` selects, which is 0 when the element is not inside that loop.
``seq_bc_skip`` has one bit per lane and tells that lane to issue nothing for the element.
``seq_bc_hammer`` is the hammer count with 0 already turned into 1. ``seq_bc_run`` is high
from the first element to the end of the run, and ``seq_bc_abort`` is high from an abort
request to the end of the run.

We compare the loop counters against the memory bounds in the sequencer rather than in the
lanes. Each loop level (outer and inner) keeps its current iteration and the kind of
per-memory bound it runs to (rows, word-oriented backgrounds or none). The kind is set when
the loop jumps back and cleared when it falls through. At issue, a lane's skip bit is set
when either level has a bound kind and its iteration is at or above that memory's own bound
(``HB_MEM_ROWS`` or ``HB_MEM_WBG``), whatever ``ISEL`` says. The compares take registered
counters and constant bounds only, and the mask is registered with the rest of the bundle.
For example, with a rows loop at level 0 around an element whose ``ISEL`` is 1, the element
is broadcast with ``seq_bc_iter`` 0 on every iteration, and in iteration 64 the skip bit of a
64-row memory is set while that of a 512-row memory is clear. The lane itself still drops a
wordline or neighbor element whose target row it does not have.

Each lane answers with two levels:

* ``lane_tag`` is the tag of the last element that the lane has issued completely. A lane that
  is not in the session, or whose skip bit is set, copies the tag as soon as it registers
  the start.
* ``lane_idle`` is high when the lane is not inside an element and has no operation issued
  and not yet compared.

The lane updates both from the same register stage, so a tag and an idle bit seen together
always describe one moment of that lane. The sequencer's barrier waits until every lane's tag
equals the current tag, through a registered AND tree of two stages. No hold-off is needed,
because a stale tag can never match. Run completion and pauses wait for the barrier and for
every lane idle.

Lane pipeline
-------------

A lane issues at most one operation per cycle. The issue register drives the data generator,
then ``stages`` registers toward the memory, the memory's read latency, ``stages`` return
registers and the compare stage. The expected data travels beside the operation in a shift
register of matching length, so nothing in the lane ever stalls. A complement-write is issued
L-1 slots after its read and meets the read data at the port, where the port drives the
complement of ``mem_rdata`` combinationally.

The port's mux select is the lane's test-mode flag, ``sched_por_tm`` or the window flag. The
window flag is set one cycle after ``own_gnt`` is seen with ``own_req`` high and falls with
``own_req``.

``sched_clr_p`` takes priority over a compare in the same cycle. The scheduler pulses it only
while the lanes are idle.

Clock crossings
---------------

Each front end talks to the register file through one four-phase crossing. The sender
loads its payload only while request and acknowledge are both low and holds it until the
acknowledge falls, and the receiver latches it in the cycle it first sees the synchronized
request, so the payload is stable whenever it is sampled. On top of the handshake sits a
link level owned by the BIST side. A BIST reset drops it, and the receiver raises it again
only after the sender's echo shows that it has seen the link low and has no request up.
That way a front end notices every BIST reset, even one shorter than its own clock period,
and a request from before the reset is never answered with another access's data. Each
sender also keeps a copy of the raw BIST reset, taken through ``hb_rst_sync`` so that a
short pulse is never missed. While that copy says the BIST domain is up but the link is
not back yet, the front end holds the access (APB wait states, TAP BUSY) instead of
refusing it.

Sessions
--------

``hb_sched_pack`` works out the next session while the current one runs. It takes the
memories still waiting, picks the lowest group that has one, and forms running sums of the
weights in index order with a prefix adder segmented by group and cut into three register
stages. A memory joins the session while its running sum stays within the budget, and a
memory heavier than the budget alone is taken out before the sums. For example, with a
budget of 4 and weights 1, 8, 2, 3 in one group, the second memory is skipped with
``ERR.BUDGET`` and the sessions are {0, 2} and {3}.

Address generation
------------------

``hb_agen`` counts rows and column positions up from zero in every mode, and applies the
direction only when it maps the counts to a physical address. Down order is the complement
of the count where a dimension is a power of two and "last minus count" otherwise, so both
give exactly the reverse of the up sequence, and the counters can be cleared between
elements without a load cycle. The scramble to the pin address is plain wiring from the
memory table.

Redundancy analysis, allocator
------------------------------

``hb_bira_alloc`` gives each failing memory its new spares after an analysis pass. On
``sched_alloc_start_p`` it takes the memories that are both in ``sched_alloc_mask`` and
failing (``lane_bira_fail``) and handles them one after another in index order, so a memory
outside the mask or without a fail costs no cycle. For each memory we copy the lane's state
(online spares, stored fail cells, unrepairable flag) and the memory's table entries into
the allocator, search for a cover, and then write every new entry through ``alloc_wr_*``,
one per cycle. The online spares that the lane took during the pass are written with the
search's spares, and they count as new spares when we check coverage.

Search
~~~~~~

The search is complete because it tries every ordering of the spare kinds, and in each
ordering it gives the next spare to the first stored cell (lowest store index) that is still
open. A row spare takes the cell's row and a column spare its bit. The orderings are the
arrangements of the build's ``R`` rows and ``C`` columns, tried in this order, and the first
one that covers every cell wins:

.. list-table::
   :header-rows: 1

   * - ordering
     - large build (2 rows, 2 columns)
     - small build (1 row)
   * - 0
     - R R C C
     - R
   * - 1
     - R C R C
     -
   * - 2
     - R C C R
     -
   * - 3
     - C R R C
     -
   * - 4
     - C R C R
     -
   * - 5
     - C C R R
     -

We always run the six orderings, also when some spares are already valid. An ordering
fails at a step that has an open cell but no spare to give it, and since every sequence of
at most two rows and two columns is the start of one of the six, nothing is lost. The spare
given to a target is the lowest-numbered spare of that kind that is free (not valid in the
table, not taken online, not used earlier in the ordering) and above every valid spare of
that kind with the same target. The coverage rules of the specification then reduce to
three facts per stored cell, which we compute once per memory:

* which spares fit the cell's row or bit (no valid spare of the same kind at or above them
  holds that target),
* whether a valid or online column holds the cell's bit, which keeps every row spare from
  covering the cell,
* whether an online spare already covers the cell.

A new column is always above the valid columns on its bit, so it covers every cell on that
bit, and a new row covers every cell on its row that no column blocks. Coverage only grows
during an ordering, and each step is a priority encode over the open cells and a few OR
gates. A memory is unrepairable (``alloc_unrep``) when ``lane_bira_unrep`` is set or no
ordering covers its cells, and it then gets no write at all, online spares included. An
online spare that the lane reports on an entry that is already valid is ignored.

For example, take a memory of the large build with no valid entry and the stored cells
(5, 3), (12, 3), (20, 3), (5, 9), (40, 1), (41, 1), (42, 1) and (50, 6), written as (row,
bit). Ordering 0 spends both rows on rows 5 and 12 before bit 3 gets a column, and ordering
1 spends a row on row 40, so both end with (50, 6) open. Ordering 2 takes row 5, a column
on bit 3, a column on bit 1 and finally row 50, which covers everything. The writes are
spare 0 to row 5, spare 1 to row 50, spare 2 to bit 3 and spare 3 to bit 1.

Pipeline
~~~~~~~~

A new memory is issued every ``S + 1`` cycles (``S = R + C``), which is exactly the time one
memory spends in the search and leaves the writer enough slots for its at most ``S``
writes. The stages, counted from the issue cycle of a memory:

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - 0
     - issue
     - lowest pending memory from the pending set (a 32-bit priority encode), registered as a one-hot select
   * - 1
     - select
     - 32-way AND-OR select of the memory's lane state and table entries (281 bits in the large build), registered
   * - 2
     - compare
     - row and bit compares between stored cells, and against the valid and online targets, registered
   * - 3 to 2 + S
     - search
     - one step of every ordering per cycle, with the ordering state in registers
   * - 3 + S
     - pick
     - first covering ordering, targets, ``alloc_new`` and ``alloc_unrep`` bits, writer loaded
   * - 5 + S on
     - write
     - one ``alloc_wr_p`` per cycle, in spare order

The compare stage holds its memory until the pick, because the next memory reaches it only
``S + 1`` cycles later, so the search needs no copy of the cells. ``alloc_busy`` is high
from the cycle after the start pulse through the cycle of ``alloc_done_p``, and
``alloc_done_p`` comes at least one cycle after the last ``alloc_wr_p``. ``alloc_new`` and
``alloc_unrep`` are cleared by the start pulse and set at each memory's pick. A start pulse
while ``alloc_busy`` is high is ignored.

With N failing memories in the mask, ``alloc_done_p`` comes ``(S + 1) * N + 5 + W`` cycles
after the start pulse, where W is the number of writes of the last memory. In the large
build that is 5 cycles per memory, so 32 memories that all need four spares take 169
cycles, and a single one takes 14. With no failing memory the pulse comes 2 cycles after
the start. The small build has one spare row and no fail store, so the search is empty and a
memory with an online spare only gets it written, at 2 cycles per memory.

Synthesized alone for the large build at 80 MHz and the slow corner, the unit has about
15,500 cells, 1,057 of them registers, and 2.8 ns of setup slack. The worst path is a search
step, from the stage valid bit that selects the first step's input to the ordering state.
The 32-way select is the largest part of the area.
