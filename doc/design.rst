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

Redundancy analysis, lane part
------------------------------

Each lane has an ``hb_bira_lane`` that watches its own compare record during an analysis
pass. It does the online half of the analysis: it takes the spares that the fails force
(must-repair) as soon as they are forced, and keeps the other open fail cells in a small fail
store for the shared allocator, which searches the rest after the pass. A lane never stalls,
so the unit takes one failing read per cycle, every cycle, with up to 72 failing bits.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``sched_bira_clr_p``
     - in
     - starts a pass, which empties the store and clears the new spares and flags
   * - ``bira_en``
     - in
     - turns the analysis on for this pass (with it low the record is ignored)
   * - ``tab_valid``, ``tab_target``
     - in
     - this memory's repair table entries (the old spares), stable from the clear until ``bira_busy`` falls after the pass
   * - ``lane_cmp_fail_s1``, ``lane_cmp_bits_s1``, ``lane_cmp_addr_s1``
     - in
     - the compare record
   * - ``bira_busy``
     - out
     - a fail or a re-check is still in the unit
   * - ``bira_fail``, ``bira_unrep``
     - out
     - the pass saw a fail, and the lane found that no cover exists
   * - ``bira_new_valid``, ``bira_new_target``
     - out
     - spares taken by must-repair in this pass, rows first
   * - ``bira_store_valid``, ``bira_store_row``, ``bira_store_bit``
     - out
     - the fail store, E = 2RC entries (8 in the large build, none in the small)

Word split
~~~~~~~~~~

``hb_bira_word`` looks at the failing word in the compare cycle and registers what the
update step needs, so the step never touches the 72-bit word itself:

* The row part of the address and the spare rows it may use (free, and above every old row
  on that row).
* Which old spare columns sit on a failing bit. Such a cell is served by the old column, so
  only a higher column can cover it.
* Up to 2C cells from the other failing bits, the C lowest and the C highest, and a flag
  saying that more bits fail. With more than 2C open bits the row must take a spare row
  whatever happens to the rest, because the new columns can cover at most C of them, so the
  step never needs more cells than that.

Update step
~~~~~~~~~~~

The state is plain registers: the new spare rows and columns of the pass, and E store
entries, each with its row, its bit and the spare rows that its row may use. One step per
cycle works on the registered word together with the store, at the free counts of that
cycle, in this order:

1. Rows. The word row takes a spare row when its open cells (new cells, cells already stored
   in that row, and cells on old columns) outnumber the free columns. Any stored row with more
   cells than free columns does the same.
2. Columns, counted after the rows of the same step. A stored bit with more cells left than
   free rows takes a spare column, and so does a new cell whose bit would then have more
   cells than free rows. A cell whose row has no usable spare row left, and every new cell
   on an old column, takes a column at once.
3. Every request gets the lowest free spare of its kind that it may use. The usable sets of
   one kind are all of the form "above some index", so taking the requests in a fixed order
   finds an assignment whenever one exists.
4. Stored cells that the new spares cover are dropped in the same step. We chose to drop
   them rather than leave them for the allocator, so the store only ever holds open cells
   and a full store is a real overflow. New cells that are still open and not yet stored
   take the lowest free entries.

A step that runs out of spares, or finds no entry for an open cell, sets ``bira_unrep``.
The open cells it counts are those left after its own must-repair, and no row or bit in the
store ever holds more cells than the free counts allowed when they came in. A cover then has
room for at most 2RC open cells, and for fewer once any spare has been taken, so E+1 open
cells mean that no cover exists and the overflow is exact.
After ``bira_unrep`` the unit holds its state for the rest of the pass and only
``bira_fail`` still follows the record.

Each allocation lowers a free count, which can force more spares. The step in the next cycle
re-checks the store at the new counts while it already takes the next word. Taking the rows
before the columns lets one step follow a row with the columns it forces, so with two rows
and two columns the longest chain after the last fail is three steps, and the outputs are
final four cycles after the last compare. ``bira_busy`` is high while a fail is in the
compare cycle or in the step, and for one cycle after any step that took a spare. Only
those steps may change the state. The allocator writes new spares into the table soon after
the pass, and the free counts seen by the lane then drop, so a step running on its own
would start taking spares again and move the results under the allocator's feet.

For example, take the large build with no old spares and single-bit fails at the cells
(row, bit) (1,0), (2,0), (3,1), (3,2), (6,4), (7,4) and (4,3), in that order. Every row and bit holds at most two cells, so
all seven are stored. Then (5,0) arrives. Bit 0 now has three cells for two free rows, so
it takes spare column 0 and (1,0) and (2,0) leave the store. In the next step row 3 has two
cells for one free column and takes spare row 0. That leaves one free row for the two cells
of bit 4, so the same step gives bit 4 spare column 1. In the third step (4,3) has no free
column left and takes spare row 1, and the store is empty.

Timing and size
~~~~~~~~~~~~~~~

The update step reads its own registers and the word registers only, and the row and bit
compares over the eight entries are shared by every rule. Each lane was synthesized alone at
the slow corner with the 80 MHz clock and 2 ns on its ports, and every one met it by the
synthesis tool's estimate. The 32 lanes of the large build come to 139,397 cells, from 2,827
for the 16-bit lane 9 to 5,820 for the 72-bit lane 1, and the 8 lanes of the small build to
912. Most of a large-build lane is the update step, whose size does not depend on the width.
Synthesized for speed, lane 1 reaches a period of 8.64 ns, on a path from the word registers
through the update step into the store.
