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
   * - ``hb_fuse``
     - 1
     - repair table, fuse load, fuse append, REPAIR window and FUSE_STATUS; built but not yet instantiated in ``hb_top``
   * - ``hb_rchain``
     - 1
     - repair chain broadcast with readback; built but not yet instantiated in ``hb_top``
   * - ``hb_bira``, ``hb_safe``, log part of ``hb_cmp``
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

Fuse controller
---------------

``hb_fuse`` owns the repair table and the fuse macro pins. The table is plain flops, one
entry per memory and spare at index ``m*S + s``, each with a valid bit, a fused bit and a
13-bit target (1,920 flops in the large build, 120 in the small one). Every lane, the
allocator and the chain read the whole table at once on ``fuse_tab_valid``,
``fuse_tab_target`` and ``fuse_tab_fused``. An entry is written in only three ways:

* the fuse load makes an invalid entry valid and fused;
* ``alloc_wr_p`` makes an invalid entry valid and soft in the next cycle;
* a completed append sets the fused bit of a valid entry.

A write that names a valid entry is dropped, so nothing but ``rst_n`` removes or changes an
entry. The allocator must not issue one, and the bound checker flags it.

.. list-table::
   :header-rows: 1

   * - signal
     - with
     - use
   * - ``sched_fuse_load_p``, ``fuse_load_done_p``, ``fuse_loaded``
     - ``hb_sched``
     - start of the load, its end, FUSE_STATUS.LOADED
   * - ``acc_cmd_fuse_append_p``
     - ``hb_acc``
     - CMD.FUSE_APPEND, already accepted by the register file
   * - ``fuse_ctl_busy``
     - ``hb_sched``, ``hb_acc``
     - a load or an append is running
   * - ``fuse_err_p``
     - ``hb_acc``
     - ERR.FUSE, one pulse per bad record or failed append
   * - ``alloc_wr_p``, ``alloc_wr_mem``, ``alloc_wr_spare``, ``alloc_wr_target``
     - ``hb_bira_alloc``
     - one new soft entry per cycle at most
   * - ``acc_win_rd``, ``acc_win_addr``, ``fuse_win_rdata``
     - ``hb_acc``
     - REPAIR window reads
   * - ``rchain_busy``, ``fuse_status``
     - ``hb_rchain``, ``hb_acc``
     - FUSE_STATUS, with BUSY the OR of both units' busy

Load
~~~~

The load walks the records from 0. Each record takes seven cycles: the reads of words 2k
and 2k+1 are issued back to back, the two words are captured, and the check runs over three
cycles so that no path is long. The first check cycle compares the form of the record and
decodes its memory and spare index into a one-hot entry select. The same select looks up
whether the entry is already valid, and a memory or spare index outside the build selects
no entry, so the record is bad. The target limit of the named memory (``2^raw`` or
``width``) comes from the constant table. The second cycle compares the target with the
limit, and the third writes the entry or counts the record as bad with an ERR.FUSE pulse.
A blank record or the last record of the array ends the load with LOADED set and
``fuse_load_done_p``. A load of n records before a blank one therefore takes 7(n+1)+1
cycles from the request, and a full array of the large build (128 records) takes 897.

A load request while LOADED is already set gives ``fuse_load_done_p`` in the next cycle and
reads nothing, because records are read at most once after reset.

Append
~~~~~~

An append walks the table in memory and then spare order, one entry per cycle, and stops at
each soft entry. It takes record k = USED for it and counts the record as used at once, so
a record cut short by a time-out or a read-back mismatch stays counted. No free record left
ends the append with ERR.FUSE before any pin moves. The record's words are then programmed
in three phases (word 2k, word 2k+1 below bit 30, bits 30 and 31), each followed by a read
back, and the last phase reads both words back. A bit counter walks each phase in ascending
order and spends one cycle on each 0 bit. For a 1 bit it pulses ``fuse_pgm`` and waits for
``fuse_busy`` to fall. Only after the final read-back of both words matches is the entry's
fused bit set.

For example, the entry of memory 5, spare 2 with target 17 (a spare column in the large
build) has the payload 0x008C5, so word 2k is 0x000008C5 and word 2k+1 is 0xC00FF73A. The
append pulses bits 0, 2, 6, 7 and 11 of word 2k and reads it back, pulses the 15 ones of
word 2k+1 below bit 30 and reads it back, pulses bits 30 and 31, and reads word 2k and then
word 2k+1. Every record takes exactly 22 pulses, because the payload and its complement
together hold 20 ones.

The wait counts from the cycle in which ``fuse_pgm`` is high. The macro raises busy only in
the next cycle, so busy is not looked at in the pulse cycle itself, and a macro that never
raises busy lets the read-back decide. When busy is still high in the 256th cycle after the
pulse, the append stops with ERR.FUSE in the next cycle. It also stops at the first word
that reads back wrong. In both cases the entry stays soft and the controller goes idle
without waiting for busy to fall. Busy can therefore still be high when the next append
reaches its first bit, and because the macro ignores a pulse while busy, each pulse waits
for busy low under the same 256-cycle limit. Neither an abort nor the watchdog reaches ``hb_fuse``, so
only ``rst_n`` can cut a record short, and the commit field, blown last, makes such a
record bad at the next load.

Window and timing
~~~~~~~~~~~~~~~~~

A REPAIR window read decodes ``acc_win_addr[8:2]`` into the same kind of one-hot select and
registers the selected entry in the cycle after ``acc_win_rd``, which is the timing of
``seq_win_rdata``. ``fuse_win_rdata`` is zero in every other cycle, so the register file
can OR it with the other windows.

Every macro pin comes from a flop, and ``fuse_rdata`` is captured before it is compared.
The longest paths are the three OR trees over all entries (the duplicate lookup, the walked
entry and the window read), each of which ends in a register. ``fuse_busy`` goes straight
into the next-state logic of the wait.

Both units were synthesized alone from the large build at 80 MHz at the slow corner, with
``syn/hb_unit.sdc``, which leaves a quarter of the period on every port. These are the
synthesis tool's estimates.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - worst setup slack
     - worst path
   * - ``hb_fuse``
     - 13,498
     - +5.21 ns
     - window address through the entry decode and the OR tree into the window read register
   * - ``hb_rchain``
     - 1,874
     - +6.27 ns
     - memory counter through the field length lookup back into itself

Repair chain
------------

``hb_rchain`` produces the chain stream from counters rather than from a ``sum(LEN)``-bit
shift register. A memory counter runs from NM-1 down to 0, a spare counter from 0 to S-1
and a position counter over the spare's field, whose last position (the valid bit) is the
memory's ``raw`` or ``bw`` from the constant table. Two register stages follow. The entry
stage selects the walked entry's valid bit and target through a one-hot OR tree, and the
pin stage picks the target bit or the valid bit and drives ``rep_sdi_first``. The three
controls are decoded from one state into the same pin stage, so exactly one of
``rep_shift``, ``rep_update`` and ``rep_capture`` is high in a cycle, or none.

A broadcast runs the walk once with ``rep_shift``, then one ``rep_update`` cycle and one
``rep_capture`` cycle, and then the same walk a second time. The chain holds exactly
``sum(LEN)`` bits, so the bit that leaves ``rep_sdo_last`` in shift i of the second walk is
the one shifted in by shift i of the first walk, which is the bit being shifted in at that
moment. We therefore compare ``rep_sdo_last`` with ``rep_sdi_first`` in every shift cycle
of the second walk, with both sampled at the same edge. The memory counter travels with
each bit, so the first mismatch names the memory whose repair register held that bit. The
bits of memory NM-1 leave first, so with faults in memories 6 and 19 the error names 19.

``rchain_err_p`` pulses once, at the first mismatch, and ``rchain_err_mem`` holds its memory
until the next error. ``rchain_busy`` is high from the cycle after ``sched_chain_start_p``
to the cycle before ``rchain_done_p``, and the error pulse comes at the latest together with
``rchain_done_p``. The walk reads the table live, so the table must not change during a
broadcast, which the bound checker asserts.

.. list-table::
   :header-rows: 1

   * - build
     - ``sum(LEN)``
     - cycles from the start pulse to ``rchain_done_p``
     - limit ``2 * sum(LEN) + 16``
   * - large
     - 904
     - 1,814
     - 1,824
   * - small
     - 64
     - 134
     - 144

The count is ``2 * sum(LEN) + 6``: two cycles into the pin stage, one update and one capture
cycle, and two cycles for the last compare and the done pulse.
