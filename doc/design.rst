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
     - engine arbiter, aborts, watchdog and error pulses, with the run state machine ``hb_sched_run`` (run control, power-on sequence, sessions, repair sequencing, window requests) and the session packer ``hb_sched_pack``
   * - ``hb_seq``
     - 1
     - program store and parameter table, built-in ROM, element fetch and check, loops, pauses, broadcast, with the session bounds and the barrier and idle trees in ``hb_seq_lanes``
   * - ``hb_lane``
     - per memory
     - ``hb_agen``, ``hb_dgen``, ``hb_lane_port`` (the merge of in-field and march operations, the pair steering and partner data of a two-port memory, ``hb_port``, the lane part of ``hb_cmp`` and the credit returns), the lane analysis ``hb_bira_lane`` and the spare-test recorder ``hb_bira_spare``
   * - ``hb_bira_alloc``
     - 1
     - shared spare allocator, with the compare stage ``hb_bira_cells``, one ``hb_bira_order`` per ordering and the cover choice ``hb_bira_best``
   * - ``hb_fuse``
     - 1
     - repair table, fuse load, fuse append, REPAIR window and FUSE_STATUS
   * - ``hb_rchain``
     - 1
     - repair chain broadcast with readback
   * - ``hb_log``
     - 1
     - diagnosis log: record select, slot store, free by SEQ, LOG_WAIT and the credit path to the lanes
   * - ``hb_safe``
     - 1
     - in-field manager: period, memory in turn, claim, window, signature register, alarms, SAFE status; its lane part ``hb_safe_lane`` sits in every lane

Hierarchy
~~~~~~~~~

``hb_top`` holds the units that steer the block: ``hb_acc`` (``u_acc``), ``hb_sched``
(``u_sched``), ``hb_safe`` (``u_safe``) and the BIST-domain reset synchronizer. Everything
else sits in two parents, which hold no logic of their own beyond a little wiring and one
error register each:

.. list-table::
   :header-rows: 1

   * - parent
     - file
     - contents
   * - ``hb_engine`` (``u_engine``)
     - ``rtl/hb_engine.v``
     - ``hb_seq`` (``u_seq``), the lanes (``g_lane[i].u_lane``), ``hb_log`` (``u_log``), and
       the capture of the lowest memory with a port error
   * - ``hb_repair`` (``u_repair``)
     - ``rtl/repair/hb_repair.v``
     - ``hb_fuse`` (``u_fuse``), ``hb_rchain`` (``u_rchain``), ``hb_bira_alloc``
       (``u_alloc``), the chain source of each memory, the free-spare flags, the chain
       through the memories, and the memory of the last readback error

The lane of memory 3 is therefore ``u_engine.g_lane[3].u_lane``, and the allocator is
``u_repair.u_alloc``. The memory pins and functional masters of every lane are cut out of
the packed buses in ``hb_engine``, at the offsets of the memory table, so a new per-memory
pin only needs wiring there and in the port lists above it. A two-port lane also takes its
slice of ``fn_waddr`` and ``mem_waddr`` at ``waoff``. A single-port lane has no write-address
pins, so it gets a write address of zero and its write-address output goes nowhere.
``hb_top`` ORs the engine requests of the scheduler and the in-field manager and builds
``err_set`` and the ERR_INFO word from the error pulses of all units.

The register file lives inside ``hb_acc`` and is clocked by ``clk``. It owns every
configuration register and the sticky ``ERR`` bits, which the other units set with one-cycle
pulses on ``err_set``. Windows (program store, parameter table, log, repair table) belong to
the unit that uses them. The register file reaches them over a window bus: ``acc_win_rd`` or
``acc_win_wr`` high for one cycle with ``acc_win_addr``, ``acc_win_wdata`` and ``acc_win_strb``.
A unit returns read data for addresses in its own window on its ``*_win_rdata`` bus in the
cycle after ``acc_win_rd`` and drives zero otherwise, so the register file ORs the buses. The
register file refuses window writes while the engine is busy before they reach the unit. Writes to
LOG_FREE also go out on the window bus for the log to decode, and they are never refused. The
log drives LOG_WAIT on ``log_status[16]``, which the register file shows as STATUS bit 7.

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

The run flags load differently. ``seq_bc_log_en`` and ``seq_bc_bira_en`` take the
scheduler's ``sched_log_en`` and ``sched_bira_en`` at the start of a run and clear when the
run finishes, so both are low whenever the sequencer is idle. ``seq_bc_transparent``
instead follows ``sched_seq_transparent`` whenever the sequencer is idle and holds during a
run. The in-field self-check and the restore after an early release drive the lanes with the
sequencer idle, and they need the transparent flag but must not reach the log or the
analysis. The scheduler never offers either enable to an in-field run, so the two enables
are low in every cycle of an in-field test. Nothing in the lanes needs the analysis enable
after the run's last operation. A lane accepts its last failing read into the analysis at
the compare, while it still reports busy, and the filter, the queue and the update step
drain without the enable. The ``ENABLES_IN_RUN`` rule of ``hb_seq_chk`` checks that neither
enable is high while the sequencer is idle or while the transparent flag is set.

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

A lane issues at most one operation per cycle. The issue register and the data register
beside it drive ``stages`` registers toward the memory, the memory's read latency, ``stages`` return
registers and the compare stage. The expected data travels beside the operation in a shift
register of matching length, so nothing in the lane ever stalls. A complement-write is issued
L-1 slots after its read and meets the read data at the port, where the port drives the
complement of ``mem_rdata`` combinationally.

The port's mux select is the lane's test-mode flag, ``sched_por_tm`` or the window flag. The
window flag is set one cycle after ``own_gnt`` is seen with ``own_req`` high and falls with
``own_req``.

``sched_clr_p`` takes priority over a compare in the same cycle. The scheduler pulses it only
while the lanes are idle.

A lane of a two-port register file (``HB_MEM_PORTS`` 2) keeps the same pipeline, and
``hb_lane_port`` steers its addresses and words onto the two ports after the issue register.
The read port takes the partner's address and word for a pair of form 1 with its secondary
access and the current word otherwise, and the write port does the same for form 0. The
selects come from registers, so each path gains one AND-OR level before the port's stages.
A second ``hb_dgen`` computes the partner's word from ``agen_prow_s0``, ``agen_pcol_s0`` and
``SPOL`` in the issue cycle, beside the current word's. It is built with ``NPSF`` 0, which
leaves out the neighborhood-pattern logic of backgrounds 5 and 6, because a pair on those
backgrounds is a program error at fetch. There it gives the solid word, which no pair reads.
The read tag of a two-port lane also
carries a pair-read flag and the pin address that the write port took in the same cycle. The
compare record keeps the address read for the log, ``hb_bira_lane`` gets the written address,
whose row part is where the analysis places a pair-read fail, and ``hb_bira_spare`` never
sees a pair read. Complement-writes and the in-field unit's restore put one address on both
ports, so RWC and restore behave as on a single-port memory.

Resets
------

Every clock domain has one reset synchronizer (``hb_rst_sync``), and the domain's flops take
their reset from it. The BIST domain's sits in ``hb_top`` (``u_rst_sync``), and its
output ``bist_rst_n`` goes to the register file, the scheduler, the sequencer, the lanes, the
allocator, the fuse controller, the repair chain, the log and the in-field manager, so the
whole domain leaves reset on one ``clk`` edge. ``hb_acc`` takes it on ``acc_rst_n`` for the
register file and the two crossing receivers. The TAP and APB synchronizers sit in
``hb_acc`` and run on ``tck`` and ``pclk``.

``bist_rst_n`` falls with ``rst_n`` and rises on the second rising edge of ``clk`` after
``rst_n`` rises, or on the third when the first flop resolves late. The scheduler spends
its first cycle out of reset in ``ST_STRAP``, so the straps are sampled at the third edge,
and with ``por_en`` low ``ready`` rises on the fifth edge after the release. The only logic that sees the ``rst_n`` pin itself is the crossing
senders, each through a second synchronizer on its own clock, so that a front end starts
refusing accesses as soon as the pin falls (see Clock crossings).

Note that in simulation a flop with an asynchronous reset takes its reset value only at an
edge of the reset. When the simulator starts the synchronizer's output low, the fall of
``rst_n`` gives the units no edge, and they keep their start values until the first rising
edge of ``clk``, which resets them. The testbench and the bound checkers therefore sample
nothing before that edge. In silicon the reset acts as a level, so there is no such gap.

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

The echo has to describe what the sender saw after the reset, not before it. The output
of that reset synchronizer therefore also sets the echo flop asynchronously, and keeps it
high until two sender edges after ``rst_n`` rises. The sender's own reset sets it too. The receiver cannot raise its link
while the echo is high, so both samples that the sender's link synchronizer takes in that
time show the link low, and the first low echo that the receiver can see is based on
them. Without this, a BIST reset shorter than one ``pclk`` or ``tck`` period could end
with the receiver raising its link on an echo from before the reset, while the sender
still showed the link up from before it. For example, the sender could load a request on
that old view, withdraw it when the drop reached its synchronizer, and then take the
receiver's acknowledge of the withdrawn request for its next one. The echo only feeds the
receiver's synchronizer, so setting it asynchronously puts no reset edge into any sender
flop's logic. By our count the link now comes up after a BIST reset at most about one
sender cycle later than the echo alone would allow, and no later when the BIST clock is the
slower one. An access started right after the release takes that as extra wait states or
polls, as the specification allows.

The handshake is only safe if each bus has settled before its control bit is read on the
other side. The receiver latches the payload about two ``clk`` cycles after the request
reaches its synchronizer, and the sender uses the response about one of its own cycles
after the synchronized acknowledge. ``syn/hb_top.sdc`` therefore bounds every path from a
sender's payload flops to the receiver's payload flops, and from the receiver's response
flops into the TAP or APB front end, to one period of the capturing clock, with the clock
latencies left out:

.. list-table::
   :header-rows: 1

   * - bus
     - from
     - to
     - bound
   * - TAP payload (``tap_xing_payload``)
     - ``u_tap_tx.tx_payload_q`` on ``tck``
     - ``u_tap_rx.rx_payload_q`` on ``clk``
     - 12.5 ns
   * - APB payload (``apb_xing_payload``)
     - ``u_apb_tx.tx_payload_q`` on ``pclk``
     - ``u_apb_rx.rx_payload_q`` on ``clk``
     - 12.5 ns
   * - TAP response (``tap_xing_response``)
     - ``u_tap_rx.rx_response_q`` on ``clk``
     - flops of ``hb_tap`` on ``tck``
     - 50 ns
   * - APB response (``apb_xing_response``)
     - ``u_apb_rx.rx_response_q`` on ``clk``
     - flops of ``hb_apb`` on ``pclk``
     - 12.5 ns

The request, acknowledge, link and echo bits and the far reset enter their synchronizers
untimed, and no hold check is made between the domains. The SDC sets no clock groups,
because a group would also lift these bounds. Synthesis and the layout sign-off both report
the four crossings and fail when one misses its bound or has no timed path.

Sessions
--------

``hb_sched_pack`` works out the next session while the current one runs. It takes the
memories still waiting, picks the lowest group that has one, and forms running sums of the
weights in index order with a prefix adder segmented by group and cut into three register
stages. A memory joins the session while its running sum stays within the budget, and a
memory heavier than the budget alone is taken out before the sums. For example, with a
budget of 4 and weights 1, 8, 2, 3 in one group, the second memory is skipped with
``ERR.BUDGET`` and the sessions are {0, 2} and {3}.

Repair sequencing
-----------------

The scheduler drives every step of the repair path itself, and each step is a start pulse
to one unit and a done pulse back: ``sched_fuse_load_p`` and ``fuse_load_done_p`` for the
fuse load, ``sched_chain_start_p`` and ``rchain_done_p`` for a broadcast, and
``sched_alloc_start_p`` (with ``sched_alloc_mask``) and ``alloc_done_p`` for the spare
allocator. Only one of these units works at a time, and none of them while the sequencer
runs. The cycle counts below are the scheduler's own, from one unit's done pulse to the
next start pulse, and the units' own times come on top.

Power-on
~~~~~~~~

With ``por_en`` high the first cycle after reset (``ST_STRAP``) takes the straps and
pulses the fuse load. When the load is done the scheduler starts the broadcast in the next
cycle, and when the broadcast is done it goes on to the first session in the next cycle.
The packer was loaded in ``ST_STRAP`` and has its answer long before that. With
``por_repair_en`` also high, every power-on session runs with ``sched_bira_en`` and the
repair passes below, exactly as a manufacturing run with ``BIRA_EN`` and ``REPAIR_EN``.

.. list-table::
   :header-rows: 1

   * - state
     - waits for
     - cycles of its own
   * - ``ST_STRAP``
     - nothing
     - 1
   * - ``ST_LOAD``
     - ``fuse_load_done_p``
     - 1 after the done pulse
   * - ``ST_CHAIN``
     - ``rchain_done_p``
     - 1 after the done pulse
   * - ``ST_PACK``
     - the packer's answer and an idle sequencer
     - 1

A bad fuse record raises ``ERR.FUSE`` in the fuse controller and is not counted by the
scheduler, so ``ready_pass`` falls only for ``ERR.PROG``, ``ERR.WDOG``, ``ERR.REPAIR``,
``ERR.UNREP`` or a memory that failed and was not repaired.

Sessions with analysis
~~~~~~~~~~~~~~~~~~~~~~

A session of a run with ``BIRA_EN`` keeps its requests up from the window phase to its very
end. ``session_q`` holds the session's memories, ``sched_lane_act`` the memories of the
current pass, and ``pass_count_q`` in ``hb_sched_tally`` counts the passes from 1. Every
sequencer start also pulses ``sched_bira_clr_p``, so each lane starts a pass with an empty
fail store.

In pass 1 of a session with ``REPAIR_EN`` the scheduler raises ``sched_bira_defer``, and the
lanes keep the fails of pair reads out of the analysis (see Redundancy analysis, lane part).
A lane that saw such a fail raises ``lane_bira_defer`` until the next pass starts. We do this
because one fail of a pair's read cannot tell a port-interaction fault at the written row
from a cell fault of the word it read, and the spares of pass 1 cure the cell faults before
the pair reads are looked at again. The level is a decode of registers and every lane
registers it once, so it adds nothing to the 32-lane paths. It is low in every later pass,
in a session without ``REPAIR_EN`` and in spare-test passes, and the pair-read fails of those
passes enter the analysis at the written row as before.

When the sequencer reports a clean end of a pass (no abort, no program error), the
scheduler waits in ``ST_SETTLE`` for at least four cycles and until the registered OR of
every lane's ``lane_bira_busy`` is low. That covers the four cycles after a lane's last
compare in which its analysis outputs may still change. It then starts the allocator on
the memories of the pass. At ``alloc_done_p``, ``hb_sched_tally`` takes ``alloc_new``,
``alloc_unrep``, ``lane_bira_fail`` and ``lane_bira_defer`` of the pass into per-memory
registers (new entries, unrepairable, clean, retest). It reduces them to one bit each in the
next cycle, and ``hb_sched_run`` decides in the cycle after that, so no 32-lane reduction
meets a decision in one cycle. A pass in which some lane deferred a fail counts as failing,
so it always goes through the allocator, even when no lane has a fail in its analysis.

.. list-table::
   :header-rows: 1

   * - state
     - entered on
     - cycles of its own
   * - ``ST_SETTLE``
     - ``seq_done_p`` of a clean pass
     - at least 4, then ``sched_alloc_start_p`` in the next cycle
   * - ``ST_ALLOC``
     - ``sched_alloc_start_p``
     - until ``alloc_done_p``
   * - ``ST_TALLY``
     - ``alloc_done_p``
     - 2
   * - ``ST_CHAIN``
     - a pass that gave some memory a new entry
     - until ``rchain_done_p``, then 1 to the retest start or the end of the session

From a pass's ``seq_done_p`` to the allocator start there are 5 cycles, and from
``alloc_done_p`` to the broadcast start 3 cycles. A session whose pass gave no new entry
drops its requests 3 cycles after ``alloc_done_p``. When that pass was pass 1 and a memory
deferred a fail, the retest starts at that point instead. After a broadcast, a retest starts,
or the session's requests drop, 1 cycle after ``rchain_done_p``. A pass with new entries
therefore costs 9 cycles of the scheduler's own on top of the program, the allocation and
the broadcast.

The decision after each allocation works on the memories of the pass. A memory's last
allowed pass is R+C+1, or R+C+2 when it deferred a fail in pass 1 (``mem_defer_q``).

* A memory that got new entries is retested in the next pass when ``REPAIR_EN`` is set,
  unless it is unrepairable. After pass 1 a memory that deferred a fail is retested as well,
  also without a new entry.
* A memory that the allocator found unrepairable, or that failed in its last allowed pass
  of a run with ``REPAIR_EN``, sets its ``MEM_UNREP`` bit and ``ERR.UNREP`` and is not
  retested.
* A memory whose pass found no fail sets its ``MEM_REPAIRED`` bit when it got an entry in an
  earlier pass of the session (``mem_entry_q``).

The broadcast follows only a pass that gave some memory a new entry. When pass 1 gave none
but a memory deferred a fail, the retest starts straight from ``ST_TALLY``. The retest set
leaves out every memory in its last allowed pass and takes a deferral from pass 1 only, so
the count stays within R+C+2 whatever the lanes and the allocator report.

For example, with two spare rows and two spare columns, a memory whose pass 1 fails and
whose retest is clean takes two passes, one allocation with new entries, one broadcast and
a second allocation that gives nothing. A memory whose new spares keep turning out faulty
can take all five passes, and it ends unrepairable when pass 5 still fails, because that
is the last pass allowed. A memory with a wordline short that fails only pair reads takes
nothing in pass 1, is retested without a broadcast, takes a spare row in pass 2 and is
repaired after a clean pass 3. It may go on up to pass 6. A memory whose pass 1 failed only
in pair reads and whose retest is clean got no entry, so it is neither repaired nor
unrepairable, and it counts as failed.

``hb_tally_chk`` is bound into ``hb_sched_tally``. It asserts that the pass count stays within
R+C+2, that a lane defers only in pass 1 of a session with ``REPAIR_EN``, that only a memory
with a deferred pass is retested after pass R+C+1, that no unrepairable memory is retested,
and that a memory is repaired only after an entry in its session.
The formal task ``fv_sched`` proves, with free lanes and a free allocator, that the
scheduler defers only in the first analysed pass of a session, runs at most R+C+2 analysed
passes in it and repairs only a memory that got an entry in it.

An abort, an early release or the watchdog in ``ST_SETTLE``, ``ST_ALLOC``, ``ST_TALLY`` or
the session's ``ST_CHAIN`` is only recorded. The allocation and the broadcast it started
finish, no retest follows, and the run then ends aborted with the session's ``MEM_DONE``
bits clear. An abort during a pass stops the sequencer as in any run, and that pass is not
analyzed. The watchdog counts none of the cycles in which the allocator or the chain is
busy or a lane reports ``lane_bira_busy``, so in these states it counts only the few idle
cycles of ``ST_SETTLE`` and ``ST_TALLY``.

Spare test
~~~~~~~~~~

A session with analysis starts with its spare test in the cycle in which it would otherwise
start pass 1: the cycle after its last window is set, or at power-on the cycle in which the
packer hands it over. The scheduler looks at ``lane_free_row`` and ``lane_free_col``, which
``hb_repair`` derives from the table, for the memories of the session. When none of them has
a free spare, pass 1 starts at once and the session costs nothing extra. Otherwise we pulse
``sched_spare_clr_p`` to clear the session's records, latch the memories with free rows and
with free columns, and start the first image broadcast.

The scheduler tells ``hb_repair`` which image to send on ``sched_image`` (0 table, 1 spare
rows, 2 spare columns). ``hb_repair`` feeds the chain from each session memory's image
fields, which its recorder keeps ready, and from the table for every other memory.
``sched_image`` and ``sched_session`` hold still through the whole broadcast, because the
chain reads its fields live. A spare-test pass runs the normal program on the memories with
free spares of that kind, with ``sched_spare_pass`` set to the image number. While it is
set, ``sched_log_en`` and ``sched_bira_en`` are low, and the lanes keep their compares
quiet, so the pass never reaches MEM_FAIL, the fail count, the log or the analysis.

.. list-table::
   :header-rows: 1

   * - step
     - chain context
     - next step
   * - image 1 broadcast
     - ``CHAIN_IMAGE``, ``sched_image`` 1
     - spare-test pass 1 on the memories with a free row
   * - spare-test pass 1
     - none
     - image 2 when a memory has a free column, otherwise the table broadcast
   * - image 2 broadcast
     - ``CHAIN_IMAGE``, ``sched_image`` 2
     - spare-test pass 2 on the memories with a free column
   * - table broadcast
     - ``CHAIN_TABLE``
     - pass 1 on the whole session

Each step starts in the cycle after the done pulse of the one before, so the scheduler adds
one cycle per step on top of the broadcasts and passes. An abort, an early release or the
watchdog stops a spare-test pass at the next operation boundary as in any pass, and during
a broadcast it is only recorded. Either way the next step is the table broadcast, and after
it the session's requests drop and the run ends aborted. A program error in a spare-test
pass also goes to the table broadcast and then ends the session as a program error does.
The session's requests therefore never fall while an image is in the memories, and the
power-on sequence never raises ``ready`` over one.

Repair commands
~~~~~~~~~~~~~~~

``CMD.REPAIR_APPLY`` reaches the scheduler as ``acc_cmd_repair_apply_p``. In ``ST_IDLE``
it starts the broadcast when ``fuse_loaded`` is set and the fuse load otherwise, and the
load is followed by a broadcast as at power-on. The owner stays ``HB_OWN_NONE`` and
``STATUS.BUSY`` stays clear. ``CMD.FUSE_APPEND`` goes from the register file straight to
the fuse controller.

``sched_repair_busy`` is high while the scheduler is in ``ST_LOAD`` or ``ST_CHAIN``. The
top ORs it into ``FUSE_STATUS.BUSY``, so the bit has no gap between the load and the
broadcast of one command. The register file also refuses every command in the three cycles
that start with the pulse of an accepted one (START, FUSE_APPEND or REPAIR_APPLY), which
covers the cycles before the scheduler or the fuse controller shows itself busy. Two
commands in quick succession from the TAP and the APB can therefore never both be
accepted.

Address generation
------------------

``hb_agen`` counts rows and column positions up from zero in every mode, and applies the
direction only when it maps the counts to a physical address. Down order is the complement
of the count where a dimension is a power of two and "last minus count" otherwise, so both
give exactly the reverse of the up sequence, and the counters can be cleared between
elements without a load cycle. The scramble to the pin address is plain wiring from the
memory table.

The count-to-physical mapping and the stepping in row-fast or column-fast order sit in
``hb_addr_map``, and the scramble sits in ``hb_addr_scramble``. ``hb_safe_lane`` instantiates
the same two modules for its restore. The restore therefore visits addresses in the order
that the march used, and a change to the mapping reaches both. ``hb_agen`` passes the last
row count of the sweep to the map (one or two rows in the wordline modes), and the wordline
choice itself stays in ``hb_agen``.

On a two-port memory (``TWO_PORT`` 1) ``hb_agen`` also works out the partner of every
operation. Whether a pair's secondary access happens decides whether a pair of form 1 reads,
and so whether it waits for a credit, which puts the range check in front of the issue
decision. We therefore never derive it from the physical row. We compare the count with a
constant per ``PROW`` value instead. An up sweep's partner exists while the count is below
``rows - PROW``, a down sweep's once the count reaches ``PROW``, and the wordline modes
compare the target wordline, which is fixed for the element. On the 100-row memories with
``PROW`` 2, for example, rows 98 and 99 get no secondary access in either direction, which a
down sweep meets at counts 0 and 1. A sweep's result is registered for the count in use and
for the count after the next step, and a flag of the last step picks one, so the issue
decision takes the range from a flop. Only the first address of an element is checked in the
issue cycle, from the element's fields alone, because the counts are zero there. The wordline
modes need no register, because their one or two rows come from the element. The address mode
picks between the sweep and the wordline result last. The mode fields are the same in every
lane, and synthesis shares their registers among the lanes, so they arrive through a deep
buffer tree, and in the large build the worst paths of ``hb_agen`` start there.

The partner's row, position and ``SPOL`` go to the lane's second data generator in the issue
cycle (``agen_prow_s0``, ``agen_pcol_s0``, ``agen_pinv_s0``). The row adds ``PROW`` to each
input of the mode mux rather than to its output. The row and position are registered beside
``agen_row_s1`` and ``agen_col_s1``, and a second scramble gives the partner's pin address
``agen_paddr_s1``, valid with ``agen_pair_s1``. A pair without its secondary access is a
plain read or write of the current word, so a read that it loses neither spends a log credit
nor waits for one. On a single-port memory none of this is built and the partner outputs are
zero.

Data generation
---------------

``hb_dgen`` computes the word of an operation in the cycle in which ``hb_agen`` decides to
issue it, and registers it beside the issue register. ``agen_load_s0`` is that decision, and
``agen_row_s0``, ``agen_col_s0`` and ``agen_inv_s0`` are the physical row, column position and
polarity that the issue register takes at the same edge. The port therefore gets the write
and expected data straight from a flop for every background. This costs one flop per data
bit, 1,107 in the large build and 188 in the small one.

The issue cycle now carries both the address choice of ``hb_agen`` and the data of
``hb_dgen``. To keep it short, the lane compares the target wordline of the wordline modes with
its rows when it takes the element (``lane_bc_has_below_s0``, ``lane_bc_has_above_s0`` and
``lane_bc_past_rows_s0``), so no 16-bit compare sits in front of the row that both units use.
With that, synthesis of the small build at the slow corner gives a worst ``clk`` slack of
2.41 ns, in the watchdog counter, and the data registers are not among the ten worst
endpoints.

No background needs more than the low three bits of the row and of the column position. The
neighborhood backgrounds (``BG`` 5 and 6) use the code ``(pc - 3r - s) mod 8`` of
``interface.rst``. We form it in two parts. Once per lane we compute ``(c - 3r - s) mod 8`` and
the mirrored ``(-c - 3r - s) mod 8`` on three bits. Each bit then adds a constant, the low three
bits of its physical column at column position 0, and takes the mirrored code when the layout
rule counts its column down. Bit 0 of the sum marks a base cell, and bits 2:1 pick the
subgroup's value out of the Gray code of the iteration's low four bits. That is a three-bit
constant add and a 4:1 mux per bit, all ahead of the data register. For example, bit 3 of a
memory with ``cmux`` 4 and layout 1 sits at physical column ``15 - c``, so its constant is 7
and it uses the mirrored code.

With ``BG`` 5 and 6 the operation's polarity is the base value. It inverts only the bits whose
code is odd, and the neighbor bits keep their pattern value. That is what lets one element
read, set, read and clear the base cells of every word without touching the pattern around
them.

Procedure II (ALG 9) is five ROM elements: a clearing write, then for each set a loop of a
pattern write and the base element ``(r0,w1,r1,w0,r0)``, with the iteration feeding the
pattern step. The last read is there for a base cell that the pattern keeps at 1. Without it
the pattern write of the next step would clear that cell before anything read it. Both loops
take their count from ``PARAM[1]``, whose reset value is 16, because the element format has
no constant loop count. Note that software can rewrite that entry before a run and so shorten
the test. A 16-step run issues 193N operations (96N reads and 97N writes) and crosses 64
element boundaries, each costing the barrier latency.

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
``fuse_load_done_p``. A load that reads r records therefore takes 7r+1 cycles from the
request. A full array has no blank record, so it takes 897 cycles in the large build (128
records) and 113 in the small build (16 records), as the unit tests measure.

A load request while LOADED is already set gives ``fuse_load_done_p`` in the next cycle and
reads nothing, because records are read at most once after reset.

Append
~~~~~~

An append walks the table in memory and then spare order, one entry per cycle, and stops at
each soft entry. It takes record k = USED for it. No free record left ends the append with
ERR.FUSE before any pin moves. The record's words are then programmed in three phases
(word 2k, word 2k+1 below bit 30, bits 30 and 31), each followed by a read back, and the
last phase reads both words back. A bit counter walks each phase in ascending
order and spends one cycle on each 0 bit. For a 1 bit it pulses ``fuse_pgm`` and waits for
``fuse_busy`` to fall. Only after the final read-back of both words matches is the entry's
fused bit set.

For example, the entry of memory 5, spare 2 with target 17 (a spare column in the large
build) has the payload 0x008C5, so word 2k is 0x000008C5 and word 2k+1 is 0xC00FF73A. The
append pulses bits 0, 2, 6, 7 and 11 of word 2k and reads it back, pulses the 15 ones of
word 2k+1 below bit 30 and reads it back, pulses bits 30 and 31, and reads word 2k and then
word 2k+1. Every record takes exactly 22 pulses, because the payload and its complement
together hold 20 ones.

USED steps to k+1 in the check cycle of the first read-back of the record that shows a 1
bit, whether the word matches or not, so the step is an OR over the registered read-back
word. A record whose pulsed bits all stayed blank, or that a time-out stopped before its
first read-back, is therefore still free, and the next append starts on it again. Counting
it would leave a blank record among the used ones, and the next load stops at the first
blank record, so every record behind it would be lost at power-up. For example, memory 1,
spare 0 with target 0 has the payload 0x00001. When its one pulse does not blow, word 2k
reads back 0, the append stops with ERR.FUSE and USED stays at k. A payload of 0 (memory 0,
spare 0, target 0) pulses nothing in word 2k, so it is counted at the read-back of word
2k+1. A record that is counted and then stopped holds a blown bit, so the next load reads
it as bad and goes on to the records behind it.

A bit that blows only after its time-out leaves a free record that is not blank. When the
next append programs the same entry, the stray bit is one of its own and the record
completes. An append of another entry reads back wrong on it and stops. The record counts
as used from its first read-back that shows a 1 bit, as any other does, and the next load
reads it as bad.

The wait counts from the cycle in which ``fuse_pgm`` is high. The macro raises busy only in
the next cycle, so busy is not looked at in the pulse cycle itself, and a macro that never
raises busy lets the read-back decide. When busy is still high in the 256th cycle after the
pulse, the append stops with ERR.FUSE in the next cycle. It also stops at the first word
that reads back wrong. In both cases the entry stays soft and the controller goes idle
without waiting for busy to fall. Busy can therefore still be high when the next append
reaches its first bit, and because the macro ignores a pulse while busy, each pulse waits
for busy low under the same 256-cycle limit. Neither an abort nor the watchdog reaches
``hb_fuse``, so only ``rst_n`` can cut a record short, and the commit field, blown last,
makes such a record bad at the next load (or blank, when none of its bits has blown).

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

Redundancy analysis, lane part
------------------------------

Each lane has an ``hb_bira_lane`` that watches its own compare record during an analysis
pass. It does the online half of the analysis: it takes the spares that the fails force
(must-repair) as soon as they are forced, and keeps the other open fail cells in a small fail
store for the shared allocator, which searches the rest after the pass. A failing read goes
through a word split, a filter, a queue and a two-stage update step. The filter and the step's
re-check drop the words that change nothing, so the step is only ever busy for the few words
that do, and the lane holds a read only when the queue could fill up.

The unit is split into four files. ``hb_bira_lane`` holds the analysis state (the new spares
and the fail store) and drives the outputs. The word split, the filter, the queue and the
credits are in ``hb_bira_lane_queue``, and both stages of the update step are in
``hb_bira_lane_step``. The step instantiates ``hb_bira_lane_pick``, which makes the row picks
of stage 1 and the column picks of stage 2 with one pick function.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``sched_bira_clr_p``
     - in
     - starts a pass, which empties the queue and the store and clears the new spares and flags
   * - ``bira_en``
     - in
     - turns the analysis on for this pass (with it low the record is ignored and the lane never holds)
   * - ``tab_valid``, ``tab_target``
     - in
     - this memory's repair table entries (the old spares), stable from the clear until ``bira_busy`` falls after the pass
   * - ``spare_flag``, ``spare_more``
     - in
     - per spare, the spare test recorded fails in it, and it recorded more than it can hold (tied low for now)
   * - ``lane_read_p``, ``lane_credit_clean``, ``lane_credit_drop``
     - in
     - a read issues, a read compares clean, a read is dropped at the port
   * - ``lane_cmp_fail_s1``, ``lane_cmp_bits_s1``, ``lane_cmp_addr_s1``
     - in
     - the compare record, without the deferred fails
   * - ``lane_cmp_defer_s1``
     - in
     - a fail of a pair's read in a deferred pass
   * - ``bira_hold``
     - out
     - no credit is left, so the address generator holds before its next read
   * - ``bira_busy``
     - out
     - a word, a queue entry, a step or a re-check is still in the unit
   * - ``bira_fail``, ``bira_unrep``
     - out
     - the pass saw a fail, and the lane found that no cover exists
   * - ``bira_defer``
     - out
     - the pass deferred a fail of a pair's read
   * - ``bira_new_valid``, ``bira_new_target``
     - out
     - spares taken by must-repair in this pass, rows first
   * - ``bira_store_valid``, ``bira_store_row``, ``bira_store_bit``
     - out
     - the fail store, E = 2RC entries (8 in the large build, none in the small)

Deferred pair reads
~~~~~~~~~~~~~~~~~~~

``hb_lane`` registers ``sched_bira_defer`` beside ``seq_bc_bira_en``, and ``hb_lane_port``
marks a failing compare with ``cmp_defer_s1`` when the level is set and the read tag says it
is a pair read. ``hb_lane`` takes such a fail off ``lane_cmp_fail_s1`` before the analysis and
passes it on ``lane_cmp_defer_s1``, which only sets ``bira_defer``. The log and the fail count
still see it. A deferred read never reaches the queue, so it must give its credit back by
itself. It does so at the same point as a clean read, which is the return registers on a lane
with return stages and the compare otherwise. Both points see one read per cycle, so a
deferred credit and a clean one never meet in a cycle, and the analysis gets its own
``bira_credit_clean`` while the log credits keep using ``lane_credit_clean``. A deferred pass
therefore never holds the lane, whatever its pair reads do.

``hb_defer_chk`` is bound into every lane. It asserts that no pair-read fail of a deferred
pass reaches the analysis while every other fail does, that ``lane_bira_defer`` follows the
deferred fails, and that every read of an analysis pass has given its credit back exactly
once when the lane is idle.
The formal task ``fv_bira_lane`` feeds deferred fails the way ``hb_lane`` does and proves
that they set ``bira_defer`` alone, with its credit and queue properties still holding.

Word split
~~~~~~~~~~

``hb_bira_word`` looks at the failing word in the compare cycle and registers what the
rest needs, so nothing after it touches the 72-bit word itself:

* The row part of the address and the spare rows it may use (free, and above every old row
  on that row).
* Which old spare columns sit on a failing bit. Such a cell is served by the old column, so
  only a higher column can cover it.
* Up to 2C cells from the other failing bits, the C lowest and the C highest, and a flag
  saying that more bits fail. With more than 2C open bits the row must take a spare row
  whatever happens to the rest, because the new columns can cover at most C of them, so the
  step never needs more cells than that.

The bits are picked by trees rather than by priority chains across the word. Each node of a
pick tree holds the first C set bits of its half of the word and their indices, and a node
takes the ranks of its near child first and fills the rest from the far child. The lowest
cells come from a tree whose near child is the lower half, the highest from one whose near
child is the upper half. A third tree counts the open bits as a thermometer code (at least
1, 2, up to 2C+1 bits), and that count alone decides the flags: low cell i is valid with at
least i+1 open bits, high cell i with at least C+i+1, so it never repeats a low cell, and
the "more" flag is set with 2C+1 or more. On the 72-bit memories every tree has seven
levels, where the chains it replaces ran through the whole word twice.

Filter and queue
~~~~~~~~~~~~~~~~

The filter looks at the registered word and the registered state only. A cell is covered
when a new spare row sits on its row, a new spare column on its bit, or the store already
holds it, and a cell on an old column is covered only by a new column on that bit. A word
whose cells are all covered, and whose "more" flag is covered by a new row, is dropped, and
once the lane is unrepairable every word is. Coverage never goes away within a pass (spares
are never given back, and a stored cell leaves the store only under a new spare), so the
filter also clears the covered cells of the words it passes, and the queue entry holds the
row, its usable spare rows, the open old-column hits, up to 2C cells and the flag. The small
build has no columns, so its entries hold the row alone.

The queue is a shift register whose head is register 0, so the step reads a plain register.
Its depth is the lane's credit loop, 5 + 2 STAGES + L entries: the issue register, the port
stages both ways, the read latency, the compare register, the word register and the
registered filter drop. Each read takes a credit when it issues and gives it back on a clean
compare, on a drop at the port, one cycle after a filter drop, or when its word leaves the
queue. With no credit left ``bira_hold`` rises and ``hb_agen`` holds before its next read,
exactly as it does for log credits, so the held operation is the next one to issue and only
this lane waits. A run whose fails all pass the filter at one per cycle never runs out,
because every credit comes back within the loop, so only a backlog in the queue can hold the
lane.

A separate flag register says that the head holds a word. It is loaded from the next count,
because every term of stage 1 reads it and a compare of the count would sit on all of
them.

Update step
~~~~~~~~~~~

The state is plain registers: the new spare rows and columns of the pass, and E store
entries, each with its row, its bit and the spare rows that its row may use. Only the second
stage writes it, so it is still through both stages and nothing is forwarded.

1. Stage 1 takes the queue head, or runs without a word when the last step took a spare. It
   checks the word again against the current state, works out the word's relations to the
   new spares and the store, the store's relations among themselves, and the row requests.
   The word row takes a spare row when its open cells (new cells, cells already stored in
   that row, and cells on old columns) outnumber the free columns, and any stored row with
   more cells than free columns does the same. The row picks follow in the same stage, and
   so do the column requests, worked out for every set of spare rows that the picks could
   leave. A stored bit with more cells left than free rows takes a spare column, and so does
   a new cell whose bit would then have more cells than free rows. A cell whose row has no
   usable spare row left, and every new cell on an old column, takes a column at once.
2. When nothing changes (the word is covered and no stored row asks for a spare), the word
   is discarded and stage 1 takes the next one in the next cycle. Otherwise everything goes
   into the stage 2 registers.
3. Stage 2 selects the column requests by the registered rows left and makes the column
   picks.
4. Every request gets the lowest free spare of its kind that it may use, preferring one
   without recorded spare-test fails and never taking one with MORE set. The usable sets of
   one kind are all of the form "above some index", so serving the requests in a fixed order
   finds an assignment whenever one exists. The picks are built from the requests' ranks, so
   there is one round per spare, not one per request.
5. Stored cells that the new spares cover are dropped in the same step, and new cells that
   are still open take the lowest free entries. The store therefore only ever holds open
   cells and a full store is a real overflow.

Several choices keep both stages inside the clock on the large build:

* Every count in the step is only ever compared with a spare count, so it is built as a
  thermometer tree over the flags, saturating one above the larger spare count. A
  comparison with a free count is then an AND with the inverted free thermometer.
* The lowest pending request or free entry is found by an OR of the flags below each bit,
  not by an increment's carry chain.
* All entries of one stored row want a spare row or none does, so only the first entry of
  each row raises the request, without looking at what the others want.
* The word row's request is the last input to settle. Stage 1 makes the row picks both with
  and without it and selects one set at the end, and it registers the picks and the chosen
  requests. Stage 2 turns them into row targets and the shortage flag, from the same still
  state.
* The column requests depend on which spare rows the row picks leave, and the picks settle
  late. Stage 1 therefore works out the column requests for each of the 2^R sets of rows
  that could be left (four in the large build), with and without the word row, and the word
  row's request selects one of the two. For each set it also ranks the requests and finds
  the stored cells that drop and the new cells that stay open. It registers all of these
  and the rows left, and stage 2 only selects by the rows left before the column picks and
  the entry picks of the store. The row picks then end at a register.
* Stage 1 terms are gated by the head flag alone. Their results count only when stage 1
  runs, so ``step_s2_q`` and ``bira_unrep`` stay off those paths.
* The stage 2 registers load in every cycle without an enable, and only ``step_s2_q``
  says that they hold a step. An enable would put the late ``step_change`` on a few hundred
  flops per lane.

A step that runs out of spares, or finds no entry for an open cell, sets ``bira_unrep``.
We let that step write its state anyway and freeze the state from the next cycle, because
gating every state register by the late unrepairable result was the worst path of the
design, and the allocator ignores the state of an unrepairable lane. The open cells a step
counts are those left after its own must-repair, and no row or bit in the store ever holds
more cells than the free counts allowed when they came in. A cover then has room for at most
2RC open cells, and for fewer once any spare has been taken, so E+1 open cells mean that no
cover exists and the overflow is exact.

Each allocation lowers a free count, which can force more spares. Columns taken in a step
can only force stored rows, because the step already counted its columns against the rows
it took, so a step that took a spare leaves ``bira_recheck_q`` set and the next stage 1
checks the stored rows, together with the next word if one is waiting. For example, take
the large build with no old spares and single-bit fails at the cells (row, bit) (1,0),
(2,0), (3,1), (3,2), (6,4), (7,4) and (4,3), in that order. Every row and bit holds at most
two cells, so all seven are stored. Then (5,0) arrives. Bit 0 now has three cells for two
free rows, so it takes spare column 0 and (1,0) and (2,0) leave the store. In the next step
row 3 has two cells for one free column and takes spare row 0. That leaves one free row for
the two cells of bit 4, so the same step gives bit 4 spare column 1. In the third step (4,3)
has no free column left and takes spare row 1, and the store is empty.

Timing and size
~~~~~~~~~~~~~~~

A step that changes the state takes two cycles and any other word one, and the steps that
change the state in one pass are bounded as the specification states (21 in the large
build, 2 in the small). ``bira_busy`` covers the word register, the queue, stage 2 and the
re-check, and the scheduler's settle wait reads it, so the results are final when it falls.
The bound checker ``hb_bira_lane_chk`` counts the credits against the reads in flight, the
word in the filter, the filter drop and the queue, asserts that the lane only holds with a
backlog, that every accepted word is dropped with a cover for each failing bit or reaches the
step once, that a word leaves the queue only into stage 1 or once the lane is unrepairable,
and that the steps of a pass stay within the bound. The formal task ``fv_bira_lane`` proves
the same properties, apart from the step bound, on one lane with one spare row, one spare
column and a 4-bit memory, without a bound on the depth. Note that every function of the unit is declared
automatic. The proof flow treats the variables of a static function as one signal for all
its calls, which shorted the calls of the count function to each other and to the queue
registers.

With these changes the large build has 457,995 cells in synthesis, and the worst paths of
``hb_bira_lane`` have at least +0.8 ns at 80 MHz and the slow corner, also when synthesis
is run with other seeds. In stage 2 they run from the registered rows left through the
column picks to the new spare columns, and in stage 1 from the stored rows to the
registered store terms.

Spare-test recorder
-------------------

Each lane has an ``hb_bira_spare`` next to its analysis. It works out the test targets of
its memory from the table, offers both images to the chain, and records what the spare-test
passes see. Everything it computes from the table is registered, so the image fields and
the targets lag the table by one cycle, which is harmless because the table never changes
within a broadcast or a spare-test pass.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``sched_clr_p``, ``spare_clr_p``
     - in
     - clear every record (an accepted START, or the start of this memory's spare test)
   * - ``spare_pass``, ``lane_act``
     - in
     - the spare-test pass under way (1 rows, 2 columns) and whether this lane takes part
   * - ``tab_valid``, ``tab_target``
     - in
     - this memory's table entries
   * - ``lane_cmp_valid_s1``, ``lane_cmp_bits_s1``, ``lane_cmp_addr_s1``
     - in
     - the compare record, read whether or not the compare is quiet
   * - ``spare_quiet``
     - out
     - a spare-test pass is under way, which keeps the lane's compare from failing
   * - ``spare_tested``, ``spare_count``, ``spare_more``, ``spare_pos``
     - out
     - the records, position p of spare s at ``[(2s+p)*13 +: 13]``
   * - ``spare_flag``
     - out
     - ``COUNT`` is not zero, for the must-repair pick of the lane analysis
   * - ``image1_*``, ``image2_*``
     - out
     - valid bit and target of every spare in the two images

The test targets need no search over the rows. With at most SR valid spare rows in the way,
the SR lowest free row indices always lie in 0 to 2SR-1, so we only compare the valid
targets with those 2SR values. For example, with spare row 1 valid on row 0 the free spare
row 0 gets row 1, and the columns work the same way over bit indices.

A spare-row pass sends a failing read that hits a test row down a short pipeline. The first
stage masks the bits that valid spare columns hold, and three stages then take the lowest
failing bit each. A stage encodes the lowest bit from its one-hot form and passes on the bits
that have a set bit below them, so it holds one OR prefix over at most 72 bits and no
priority mux chain. Three bits are
enough for a capacity of two: when more bits fail, at least one of them is new whatever the
record already holds, so ``MORE`` is set anyway. The update stage checks each of the three
against the record as it was, since the bits of one word are distinct, appends the new ones
in ascending order while there is room and sets ``MORE`` for the rest. A spare-column pass
only needs the failing bit at the test column and the row, so it updates one stage after the
compare. Consecutive words never wait for each other, because the record is read and
written in the update stage alone. The last word of a pass reaches the records five cycles
after its compare, long before the table broadcast that follows the pass has ended.

Redundancy analysis, allocator
------------------------------

``hb_bira_alloc`` gives each failing memory its new spares after an analysis pass. On
``sched_alloc_start_p`` it takes the memories that are both in ``sched_alloc_mask`` and
failing (``lane_bira_fail``) and handles them one after another in index order, so a memory
outside the mask or without a fail costs no cycle. For each memory we copy the lane's state
(online spares, stored fail cells, unrepairable flag), the memory's table entries and the
spare-test record of each spare into the allocator, search for a cover, and then write every
new entry through ``alloc_wr_*``, one per cycle. The online spares that the lane took during
the pass are written with the search's spares, and they count as new spares when we check
coverage.

The spare-test records arrive packed per lane, like the other lane buses (spare s of lane i
at index ``S * i + s``, and position p of that spare at ``2 * (S * i + s) + p``):

.. list-table::
   :header-rows: 1

   * - input
     - bits per lane
     - meaning
   * - ``lane_spare_tested``
     - S
     - the spare test gave this spare a test target
   * - ``lane_spare_count``
     - 2 S
     - recorded positions (0 to the other kind's spare count)
   * - ``lane_spare_more``
     - S
     - a further failing position was seen with the count at its maximum
   * - ``lane_spare_pos``
     - 2 S ``HB_TARGET_W``
     - the positions, bit indices for a spare row and row indices for a spare column

We read COUNT and MORE only where TESTED is set, because the spare test clears and writes the
three together. Only the low 7 bits of a spare row's positions are carried, since they are
bit indices. In the block these inputs come from the spare-test recorder of each lane
(``hb_bira_spare``). With no record the allocator gives exactly the covers it gave before the
records existed.

Search
~~~~~~

The search works on cells. The stored fail cells come first, then two slots per spare for its
recorded positions, rows first (16 cells in the large build). A slot is live when its spare
gets a new entry, online or from the search, and its position is below the count. A live
slot of spare row k with target r is the cell (r, b) for its recorded bit b, and only a
spare column on b hides it, valid, online or new. A live slot of spare column j with target b
is the cell (r, b) for its recorded row r. It is hidden by a spare row on r that has TESTED
(valid from an earlier pass of the session, online or new) and is above every row that was
valid at the spare test on r, because row r then reads another wordline than the one spare
column j was tested on. The slots of online spares are live from the start, and a spare with
MORE is never given.

The compare stage finds the slots that rows already hide, so the search only has to deal with
new rows. A row without TESTED can only be a row that was valid at the spare test (every free
spare of a memory with records is tested), but we check TESTED on new rows as well, so a row
step aimed at a spare column's slot takes only a tested row, and a row step for a stored cell
covers the slots on its row only when its row is tested.

An ordering is a sequence of the spare kinds together with an order within each kind. The
kind sequences are the arrangements of the build's ``R`` rows and ``C`` columns, ranked as
below, and all of them run at once, one step per cycle. The order within a kind comes from
the round: round 0 takes both kinds in ascending spare order, round 1 takes the columns in
descending order, round 2 the rows and round 3 both. With at most two spares per kind that
gives every order, so the large build has 6 kind sequences in 4 rounds, 24 orderings in all.
A memory runs the later rounds only when a free spare without MORE carries a record, because
otherwise the spares of one kind are interchangeable and round 0 already finds every cover
the others would.

.. list-table::
   :header-rows: 1

   * - ordering
     - large build (2 rows, 2 columns)
     - small build (1 row)
   * - 0
     - R C R C
     - R
   * - 1
     - R C C R
     -
   * - 2
     - C R R C
     -
   * - 3
     - C R C R
     -
   * - 4
     - R R C C
     -
   * - 5
     - C C R R
     -

Each step looks at the first open cell (lowest index) of its ordering. A row step takes the
next row in the round's order that is free (not valid in the table, not taken online, not used
earlier in the ordering, no MORE) and above every valid spare row with the cell's row, and
aims it at that row. A column step does the same with the cell's bit. The new spare covers
every cell it reaches: a column every stored cell on its bit and every live or later slot of
a spare row with that bit, a row every stored cell on its row that no valid or online column
blocks and, when it has TESTED, every slot of a spare column with that row. Its own slots
become live. A step ends its ordering when it has an open cell but no spare for it, or when
it would spend a spare on nothing, which is a row for a cell whose bit has a valid or online column, a row
for a spare row's slot and a column for a spare column's slot.

Coverage only grows during an ordering, so an ordering covers when no open cell is left at
the end. Of the orderings that cover, the one with the fewest spares wins, then the lower
round and then the lower rank in the table. Both rules are there for the retest: a spare left
free can still replace a new spare that turns out faulty, and an ordering that starts with
one spare of each kind leaves the higher-numbered spare of both kinds free, which is the one
that can override a faulty spare on its target. Because round 0 wins every tie, a memory
without records gets the cover of the earlier six-ordering search.

The search is complete. Take any cover allowed by the rules and follow it through the
search. The start state already holds what the valid and online spares cover, so the first
open cell c is covered in the cover by a free spare s that the search has not given yet (a
spare given earlier has the same target in both, and c would be covered already). s has no
MORE, fits c's row or bit, and is of the kind that can cover c, since a spare row's slot needs
a column and a spare column's slot a tested row. The ordering that puts s next therefore gives
s the same target, and every slot it makes live is a cell of the cover, which the cover hides.
After at most S steps no cell is open. Every sequence of at most R rows and C columns is the
start of one of the kind sequences, and the rounds give every order within a kind, so that
ordering is one of the 24. A build with three spares of one kind would need more rounds.

For example, take a memory of the large build with no valid entry, the stored cells (7, 1),
(7, 2), (10, 3) and (20, 3), written as (row, bit), spare row 0 recorded failing at bit 6 and
spare row 1 clean. Any cover with two spares is a row on row 7 and a column on bit 3. In round 0
every ordering gives row 7 to spare row 0, which brings (7, 6), and the best needs a third
spare. Round 2 gives row 7 to spare row 1 and covers with two, so the writes are spare 1 to
row 7 and spare 2 to bit 3. Had spare row 0 failed at bit 3 instead, the column on bit 3 would
hide it and round 0 would win with spare 0 on row 7.

The retest is where valid rows matter. Say pass 1 gave spare row 0 row 5, the retest finds
bit 3 failing in rows 10 and 20, spare row 1 and spare column 0 have MORE, and spare column 1
recorded row 5. Spare row 0 has TESTED and no row valid at the spare test sits above it on row
5, so the recorded row is hidden from the start and spare column 1 on bit 3 is the cover. Had
spare row 1 been valid on row 5 since before the spare test, row 5 would still read the
wordline that spare column 1 was tested on, and the memory would be unrepairable.

A memory is unrepairable (``alloc_unrep``) when ``lane_bira_unrep`` is set, when an online
spare has MORE, or when no ordering covers its cells, and it then gets no write at all, online
spares included. An online spare that the lane reports on an entry that is already valid is
ignored.

Pipeline
~~~~~~~~

A new memory is issued every ``S + 2`` cycles (``S = R + C``), or every ``4 (S + 2)`` cycles
when it runs all four rounds. That is the time one memory spends in the search and leaves the
writer enough slots for its at most ``S`` writes. The stages, counted from the issue cycle of
a memory with one round:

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
     - 32-way AND-OR select of the memory's lane state, table entries and records (377 bits in the large build), registered
   * - 2
     - compare
     - row and bit compares between cells, and against the valid and online targets, registered, and the start state of every ordering
   * - 3 to 2 + S
     - search
     - one step of every ordering per cycle, with the ordering state in registers
   * - 3 + S
     - round end
     - covering ordering with the fewest spares, registered
   * - 4 + S
     - pick
     - its spares merged with the best of the earlier rounds, targets, ``alloc_new`` and ``alloc_unrep`` bits, writer loaded
   * - 6 + S on
     - write
     - one ``alloc_wr_p`` per cycle, in spare order

The compare logic of cycle 2 is ``hb_bira_cells``, and its results are registered in
``hb_bira_alloc``. Every ordering is an ``hb_bira_order`` in a generate loop, which holds that
ordering's state and makes its step. ``hb_bira_best`` takes the covering ordering with the
fewest spares at the round end and keeps the best cover over the rounds. The issue, the
select, the stage registers, the round control and the writer stay in ``hb_bira_alloc``.

A further round restarts in the cycle after its round end, from the start state kept in the
compare stage, and the pick moves ``S + 2`` cycles later per round. The orderings load their
start state in the cycle before their first step, so no step waits on a select. The compare
stage holds its memory until the pick, because the next memory reaches it only in the pick
cycle, so the search needs no copy of the cells. ``alloc_busy`` is high from the cycle after the
start pulse through the cycle of ``alloc_done_p``, and ``alloc_done_p`` comes at least one
cycle after the last ``alloc_wr_p``. ``alloc_new`` and ``alloc_unrep`` are cleared by the start
pulse and set at each memory's pick. A start pulse while ``alloc_busy`` is high is ignored.

With N failing memories in the mask (N of 1 or more) and no records, ``alloc_done_p`` comes
``(S + 2) * N + 5 + W`` cycles after the start pulse, where W is the number of writes of the
last memory. In the large build that is 6 cycles per memory, so 32 memories that all need four
spares take 201 cycles, and a single one takes 15. With records on every memory the same 32
take 777 cycles. With no failing memory the pulse comes 2 cycles after the start. The small
build has one spare row and no fail store, so the search is empty and a memory with an online
spare only gets it written, at 3 cycles per memory.

Synthesized alone for the large build at 80 MHz and the slow corner, with the unit
constraints of ``syn/hb_unit.sdc``, the unit has 23,372 cells, 1,455 of them registers, and
3.03 ns of setup slack, on the issue encoder from the pending set to the memory index. The
search steps have 3.58 ns. The tested rows that hide a spare column's slots added 125 cells
and the four TESTED bits of stage 2. The issue encoder itself did not change, and its slack
moves by a few tenths of a nanosecond between netlists. Without the records, on the same
flow, the unit had 15,810 cells and 3.09 ns on the same issue path. The 32-way select is the
largest part of the area, and the 96 record bits per lane account for about half of the
growth.

Diagnosis log
-------------

``hb_log`` sits in ``hb_engine`` beside the lanes and takes the compare records of all of
them. A logged run has one memory per session, so at most one record per cycle can fail. We
AND each lane's failing record with its bit of ``sched_lane_act`` (registered once, and only
while ``sched_log_en`` is set) and OR the lanes together into one register stage, which
keeps the path to a single 32-lane tree. In the next cycle the record is written into the
lowest free slot and takes ``NEXT`` as its SEQ.

Credits
~~~~~~~

The log never refuses a record, so a record must never arrive with every slot valid. The
lane of the logged session makes sure of that by holding credits in ``hb_agen``:

.. list-table::
   :header-rows: 1

   * - event
     - credit count
   * - outside a logged session (``lane_log_live_s0`` low)
     - follows ``log_credit_free``, the free slots less a record still in the log's mux stage
   * - a read issues (R, or the read of an RWC)
     - minus one
   * - a read compares clean
     - plus one
   * - a read is dropped at the port (``lane_port_err_p``)
     - plus one
   * - software frees an entry (``log_credit_ret_p``)
     - plus one

``lane_log_live_s0`` is ``seq_bc_run``, ``seq_bc_log_en`` and the lane's ``sched_lane_act``,
registered in the lane. A failing read keeps its credit until its entry is freed, so the
credits, the reads in flight and the valid entries always add up to the log depth. A read
dropped at a port outside test mode never compares, and after as many drops as the log has
entries the lane would hold forever. The lane therefore delays its read flag beside the
operation and returns the credit at the drop.

The log registers ``log_credit_free`` and ``log_credit_ret_p`` from the same edge, and the
lane registers both again, so a free that lands around the start of a session is counted
exactly once, either in the loaded value or as a pulse.

The count has to come back fast enough that a run with no fail never waits. Counting from
the cycle in which ``hb_agen`` decides to issue a read, on a memory with two stages and
L = 2, the read reaches the return registers at cycle 7 and the compare register at cycle 8.
Eight credits cover the loop only if the credit is usable at cycle 8, so for a lane with
return stages we compare ``port_ret_rdata`` against ``port_ret_expect`` directly, one cycle
ahead of the compare register. Without return stages the port output is the memory's own
data, and the compare register is early enough. With this, March C- on the small build's
2,048-word memory takes 20,499 cycles in the unit test with and without the log.

Stop and resume
~~~~~~~~~~~~~~~

``hb_agen`` holds at an operation boundary when the next operation reads and the count is
zero. Writes before that read have issued, an RWC waits with its read, and the address,
operation and hammer counters stay where they are, so the lane continues with exactly that
operation. The barrier is at issue, so a held lane just keeps its old tag and the sequencer
waits for it. An abort wins over the hold at the same boundary. ``agen_hold`` is registered
and goes to the log, which raises ``log_wait`` when a lane is held and every slot is valid.
It shows log holds only. A hold for analysis credits has no register of its own, so the lane
checker registers ``lane_bira_hold`` itself and then expects a read at the boundary to wait.
A lane can also hold for a cycle or two with slots free, while clean reads are still on their
way back, and LOG_WAIT stays low then.

After a LOG_FREE write in cycle 0, the log matches the SEQ in cycle 1, clears the slot and
sends the credit pulse at the edge after it, and LOG_WAIT is low from cycle 3. The lane
registers the pulse, its count is up in cycle 4 and the read is in the issue register in
cycle 5, which puts it at the memory by cycle 7. The specification allows 8 and 16 cycles.

For example, take the small build with an empty log and a memory whose every read of
element 1 fails. The lane starts the element with 8 credits, issues eight r0 and w1 pairs,
and holds before the ninth r0. Once those eight reads have compared, every slot is valid and
LOG_WAIT rises. Software reads the slots, finds SEQ 0 to 7 and writes 0 to LOG_FREE. Five cycles later the ninth r0 issues,
its fail takes the slot that SEQ 0 left, with SEQ 8, and the lane holds again.

Store
~~~~~

Valid bits and SEQs are flops, because a free compares its SEQ against every valid slot at
once, and picking a free slot is a priority encode over the valid bits. The rest of an entry
(memory, element, operation index, pin address, iteration and 72 failing bits, 115 bits in
all) sits in ``hb_ram_flop``, 3,680 bits in the large build. A window read takes the RAM's
registered port together with the slot's valid bit and SEQ, and a slot that is not valid
reads zero. Two valid slots can share a SEQ only after one has stayed through 256 later
fails, and a free then clears the lower slot.

The lane checker adds three properties: a read issues only with a credit in an independent
copy of the count, a hold happens only at a read boundary with that copy at zero, and an
element context in the lane's ring is rewritten only after the last read that carries it has
been compared. ``hb_log_chk`` asserts that a failing record always finds a free slot.

In-field manager
----------------

``hb_safe`` runs one test at a time. When the period counter makes a test due it raises
``safe_claim``, and ``hb_sched`` grants it with ``sched_safe_grant_p`` in a cycle in which
the engine is free and no command is on its way from the register file (``acc_cmd_pend``
covers a CMD write in stage 1 and its pulse), so a run accepted in the same cycle always
wins. The memory is picked in the grant cycle from the live SAFE_MASK, and the claim stays
up until the request has fallen. While the scheduler's owner is 3 it drives the in-field
session itself: ``sched_lane_act`` is the one memory, ``sched_seq_alg`` is 11,
``sched_seq_transparent`` is high and the log and the analysis are off. ``hb_safe`` starts
and stops the sequencer with ``safe_seq_start_p`` and ``safe_seq_abort``, which ``hb_top``
ORs into the scheduler's own pulses.

The test goes through these steps:

.. list-table::
   :header-rows: 1

   * - step
     - what happens
   * - request
     - ``own_req[m]`` is loaded with ``mem & ~own_gnt`` per bit, so it rises only over a low grant. The timeout counts from the grant of the claim while a stale grant keeps the request down, and from the rising request after that.
   * - self-check
     - ``safe_check_p`` makes the lane read physical (0, 0) twice. The lane keeps the first word and gives its comparator that word with the check bit flipped as the expected word of the second read.
   * - march
     - ``safe_seq_start_p`` runs ALG 11. Every word that the lane compares goes to the signature register.
   * - end
     - after ``seq_done_p`` and the last compare, the request and the claim fall together and ``own_intact[m]`` takes the result.

Signature path
~~~~~~~~~~~~~~

In transparent mode the lane's comparator gets an expected word of zero, so ``cmp_bits_s1``
is the word read, and for the second self-check read it is the comparator's report. The
comparator's fail output is masked by ``cmp_quiet``, so no fail flag, count, log entry or
analysis step follows. ``hb_safe_lane`` registers the word (zero when not valid), ``hb_safe``
ORs the 32 lanes into ``sig_word_q``, and only the next cycle runs the MISR update, so the
32-lane tree and the update are in different cycles. ``hb_safe`` counts the words itself:
N words per element, with the inversion of elements 2 and 4 applied there through the
memory's width mask, the inverse update from the prediction in elements 3 and 4, and a
compare in the cycle after each element's last word. For the signature self-check the
register holds d1 in ``predict_q`` while d1 XOR 2\ :sup:`b` is entered from zero, and the
comparator's result is registered before the alarm, which is also where a testbench can
force it.

Release and restore
~~~~~~~~~~~~~~~~~~~

``hb_safe`` sees the grant of the memory through one register. When it is low inside the
window, a running sequencer gets ``safe_seq_abort`` until it reports done, so the lane stops
at its next operation boundary and every issued operation completes. Words still arrive in
that time, and an element whose last word comes in is compared as usual, but the cut
element never reaches its last word. Only after the sequencer's done does ``hb_safe`` send
``safe_restore_p``, and the lane sends no word of the restore.

``hb_safe_lane`` follows the address generator: an element end (``agen_end_p``) of element
1 or 3 leaves every address complemented, one of the other elements leaves none, and an
abort stop (``agen_stop_p``) records the element and the count position at which it stopped.
On the restore command it sweeps the element's own count order, from zero up to the stop
for elements 1 and 3, and from the stop to the end for elements 2 and 4, or all of it when
the stop fell after element 1 or 3. It issues up to L reads and then their complement-writes
through the port's complement-write primitive, reports ``lane_restore_done_p`` once the
port is empty, and ``hb_safe`` then drops the request. Neither the restore nor the
self-check go through ``hb_agen``, but the restore steps its counts and maps them to pins
through the address generator's own ``hb_addr_map`` and ``hb_addr_scramble``. ``hb_lane``
merges its issue register with the address generator's, which is idle whenever they run. The record is cleared whenever the
transparent flag is low, so every test starts from an empty one. It counts addresses, not
operations, which is exact because every element of ALG 11 has one operation and no hammer
count.

For example, on the small build's 8,192-word memory (L = 2, two stages) ``safe_targets_small``
drops the grant at the boundary of elements 1 and 2. The lane stops one address into
element 2 and restores the rest, and the request falls 16,407 cycles after the grant was
sampled low, which is 2R plus 23 cycles for the abort, the drain, the sequencer's done and
the last complement-write reaching the memory. The same test measures a whole window on
that memory at 114,742 cycles, 14N plus 54. ``tb_safe_lane`` finds the restore itself, from
the command to ``lane_restore_done_p``, at most 9 cycles over 2R on every memory of the
small build.

A BIST reset clears every register of ``hb_safe``, including ``own_intact``, and a
manufacturing request of a memory clears its ``own_intact`` bit.


Layout
------

``make pnr`` hardens the small build whole and the large build reduced to eight memories
(``rtl/large8.f``, four groups, two spare rows and two spare columns per memory, 32 log
entries). Both go through the stock OpenROAD-flow-scripts from one config,
``syn/pnr/config.mk``, in which ``HB_BUILD`` names the build. The flow starts from our
own synthesis netlist, made with the same script and constraints as ``make synth`` but with
tie cells in place of constants.

The block holds no SRAM macro. The memories, the fuse macro and the bus masters sit
outside it, and the two arrays behind ``hb_ram_flop`` stay at or under 4,096 bits, so they
are built of flops:

.. list-table::
   :header-rows: 1

   * - array
     - small build
     - large8 build
   * - program store (``hb_seq``)
     - 64 x 64 = 4,096 bits
     - 64 x 64 = 4,096 bits
   * - log store (``hb_log``)
     - 8 x 115 = 920 bits
     - 32 x 115 = 3,680 bits

Floorplan
~~~~~~~~~

The core is sized from the cell area of the netlist at 50% utilization, and placement aims
at 60% density. The die is 20 um larger than the core on every side, which leaves room for
the power ring of the PDK's grid (TopMetal1 and TopMetal2, 5 um wide) around the core.
Stripes on TopMetal1 and TopMetal2 at a 75.6 um pitch and Metal1 rails on every row carry
power into the core. The pins are placed by the flow on Metal2 and Metal3 along the die
edge, because the block has no neighbor yet to fix their order. The rows are filled with
fill cells only, since the PDK's decap cells break rule M1.b of its DRC deck.

Corners and clocks
~~~~~~~~~~~~~~~~~~

Timing is signed off at two corners: slow (1.08 V, 125 C) and fast (1.32 V, -40 C), with
the parasitics extracted from the routed wires. Setup counts at both and so does hold,
which the flow repairs with a margin of 0.2 ns. The clocks and port delays are those of
``syn/hb_top.sdc``, the one constraint file of the block, and layout adds nothing to it.
``clk`` and ``pclk`` run at 80 MHz and ``tck`` at 20 MHz. Paths between the domains are
timed only by the crossing bounds (see Clock crossings).

Every port has a late delay for setup and an early one for hold. The late delay leaves
the block a quarter of the period, or half of it on ``mem_rdata``, whose data leave the
macros late. The early delays come from the PDK's SRAM and flop Liberty at the fast
corner, or are zero where we know nothing of the other side:

.. list-table::
   :header-rows: 1

   * - ports
     - late
     - early
     - reason for the early value
   * - ``mem_rdata``
     - 6.25 ns
     - 1.75 ns
     - the fastest macro (RM_IHPSG13_1P_512x8_c3_bm_bist) gives read data 1.78 ns after its clock
   * - other ``clk`` inputs (``rst_n``, straps, ``fn_*``, ``own_gnt``, ``rep_sdo``, ``fuse_*``)
     - 3.125 ns
     - 0 ns
     - the masters', chain's and fuse macro's clock-to-output is not known
   * - ``trst_n``, ``tms``, ``tdi``
     - 12.5 ns
     - 0 ns
     - the test controller's timing is not known
   * - APB inputs
     - 3.125 ns
     - 0 ns
     - the bus master's timing is not known
   * - ``mem_addr``, ``mem_waddr``
     - 3.125 ns
     - -0.65 ns
     - the largest hold time of a macro's address is 0.64 ns
   * - ``mem_ce``, ``mem_we``, ``mem_wdata``, ``mem_bmask``
     - 3.125 ns
     - -0.5 ns
     - the largest hold time of a macro's enables, data and mask is 0.49 ns
   * - other outputs of every domain
     - a quarter period
     - -0.2 ns
     - the receivers are flops, whose largest hold time is 0.16 ns

A negative early output delay is a hold time that the receiver asks for, so with the clock
uncertainty of 0.25 ns a path from ``fn_wdata`` to ``mem_wdata`` through the functional
pass-through must take at least 0.75 ns at the fast corner. The flow's hold repair adds the
delay cells for that. The split by pin group matters because those cells sit on the shared
``mem_wdata`` output, which also carries the complement write of an RWC from ``mem_rdata``
in the same cycle, so every hold cell there comes off that path's slow-corner setup slack.
The SRAM hold times are about twice as long at the slow corner (1.38 ns on the address and
1.25 ns on the rest), while one SDC serves both corners. The sign-off report therefore sets
the memory pins' early delays to those values once more and checks their hold at the slow
corner alone.

The sign-off checks fail a build on an unrouted net, on any violation in the router's
design rule report or in a second design rule check of the final design, on a port without
both an early and a late delay, on negative setup or hold slack for any clock at either
corner, in its paths from the inputs to registers and from registers to the outputs as
well, on negative hold slack of the memory pins against the slow corner's macro hold, and on
a crossing that misses its bound or has no timed path. The routed
netlist must then be proved equal to the RTL. The small build's netlist also runs
``regs_reset_small`` of the C++ testbench, and both builds' netlists come out of reset from
an unknown state with every control output known (``dv/gate/hb_gate_xreset_tb.sv``). The
control outputs are ``tdo_en``, ``pready``, ``pslverr``, ``ready``, ``ready_pass``, ``irq``,
``alarm``, ``rep_shift``, ``rep_update``, ``rep_capture``, ``fuse_rd``, ``fuse_pgm``,
``mem_ce``, ``mem_we``, ``own_req`` and ``own_intact``. The data outputs (``tdo``,
``prdata``, ``fn_rdata``, the memory address, data and mask, ``rep_sdi``, ``fuse_addr`` and
``fuse_pgm_bit``) are not checked there.
