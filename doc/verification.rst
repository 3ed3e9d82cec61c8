Verification
============

The block is verified at the top level by a C++ testbench around ``hb_top`` and by one
transaction-level reference model. Both are written from ``interface.rst`` alone. The
testbench drives the TAP, the APB slave, the straps and the functional masters, puts a
faulty SRAM model behind every memory port, and compares what the block reports with what
the model predicts. A few units also have SystemVerilog testbenches of their own, and the
bound checkers in ``dv/sva/`` run in every simulation.

Testbench
---------

The testbench in ``dv/tb/`` is a C++ harness around the Verilated ``hb_top`` of one build,
built by the simulator's Verilator-compatible front end for ``make test`` and by Verilator
itself with ``run_tests.py --verilator``. A time-based scheduler drives ``clk`` at 12.5 ns,
``pclk`` at 15.013 ns and ``tck`` at 50.01 ns with a phase taken from the seed, so the three
clocks drift against each other during a test, and each domain's reset is driven on its
own. Every test starts from a random initial state and runs with every bound checker of
``dv/sva/`` and a cycle watchdog.

The resets fall just after time zero. The BIST domain's synchronized reset can start low,
and then its flops keep their random start values until the first rising edge of ``clk``,
which resets them. The testbench therefore samples nothing at that first edge, and the
rules of ``hb_port_chk`` that hold in reset start only after the reset has reached the
port, at a fall of its reset or at its first ``clk`` edge. Every bound checker takes the
reset of the unit it is bound into, so it sees the synchronized reset as the logic does.
``hb_rst_chk``, bound into ``hb_top``, checks the reset itself: it falls in the same time
step as ``rst_n``, rises only in that of a rising ``clk`` edge and exactly on the second
edge after ``rst_n`` rises, and every unit's reset port carries it.

The large build binds 32 copies of each lane checker, so we keep their cost low. Most
checkers hold their rules in one vector under one assertion, whose message names the rules
that broke. Work that a rule needs only in some cycles is done only in those cycles.
``hb_bira_spare_chk`` steps its reference of the spare-test records in its clocked block
while a pass records, ``hb_bira_lane_chk`` searches its spares and stored cells for shared
targets and covered cells only in a cycle whose results differ from the last cycle's and
builds the cover of a word only for a filter drop, and ``hb_bira_alloc_chk`` searches the
records only in the cycle of ``alloc_done_p``. A rewrite must keep every rule's name,
condition and cycle, which we check by planting faults in a copy of ``rtl/`` and running the
unit test with the checker before and after the change. For these three checkers, 11 faults
(4 in ``hb_bira_spare``, 2 in the lane analysis and 5 in the allocator, among them m109 to
m113 of the mutation table) made ``tb_bira_spare``, ``tb_bira_lane`` and ``tb_bira_alloc``
print the same checker messages at the same times with both versions. They broke the records
rule, a_drop_covered, a_store_open, a_distinct_targets, WR_FREE_ENTRY, WR_ONCE, DONE_BUSY
and RECORDS_HIDDEN among others. A twelfth fault took the bits left after the third pick out
of ``MORE`` and was caught by neither version. It changes no record, because at a capacity
of two the three lowest failing bits of a word already set ``MORE`` whenever a fourth bit
fails. On the eight-core machine, loaded and idle, ``marchc_group_large`` took 125 to 145
CPU seconds with the checkers before the change, 47 to 52 after it and 13 with no checker
bound, and ``log_fill_large8`` took 176 and 41 to 42.

Behind every memory port sits a pin model with the memory's polarities, read latency,
holding read data, address range check and serial repair port, built on the faulty memory
model below. A fuse macro model stands behind the fuse pins. A test can give it weak cells:
a blank cell takes its pulse and drops ``fuse_busy`` in time but stays 0, and a late cell
holds ``fuse_busy`` for 300 cycles, past the append's time-out, and blows when it drops. It
can also make one pulse blow another bit or hold ``fuse_busy`` until the test ends it.
Each memory has a functional
master that sends random traffic while the memory is its own, follows the request and grant
protocol, checks its own data against a shadow copy, and flags any access that reaches the
memory outside a window. A master can also keep its grant up for a chosen number of cycles
after the request falls, as a slow owner may, while it already drives its own accesses. The
APB master inserts random wait and idle cycles, and the TAP driver performs IR and DR scans
and register accesses that poll DONE with a chosen Run-Test/Idle count. A remote_bitbang server on the loopback address lets OpenOCD drive the
TAP pins.

A two-port register file has a pin model with a read port (``mem_ce``, ``mem_addr`` and
``mem_rdata``) and a write port (``mem_we``, ``mem_waddr``, ``mem_wdata`` and ``mem_bmask``),
each enable in its own polarity. Every cycle of every memory goes through the memory model's
two-port cycle, so the read of a cycle with both ports active returns the word as it was
before the write, and the port-interaction faults act there. The pin model counts test
reads, test writes and the cycles that use both ports, and it flags a cycle with both ports
on one word as an error, as it does a write address that is not a copy of ``fn_waddr`` in
functional mode. The master of a register file drives a read, a write or both in one cycle,
always on two different words.

Expected values come from the reference model. A run's prediction starts from a copy of
each memory taken in the cycle its window opens (at the release of ``rst_n`` for the
power-on test), because a faulty cell's content before the first write decides some fail
counts.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``regs_reset``
     - reset value and access type of every register, through APB and through the TAP, then the first CMD.REPAIR_APPLY over two good records and a repeated one: FUSE_STATUS, ERR.FUSE, the repair table and the memories' repair registers, and a second apply that reads no fuse
   * - ``regs_random``
     - thousands of random APB accesses with random idle cycles and strobes against a register model (LOG_FREE writes set ERR.LOG on the empty log, and CMD writes carry refused command mixes), and TAP and APB accesses to one register in flight together (either order accepted)
   * - ``pslverr``
     - every PSLVERR case of the specification at the top level, including START, FUSE_APPEND and REPAIR_APPLY before the fuses are loaded and while the load and broadcast run, two commands in one write, and the ABORT of a refused write, which is dropped
   * - ``dr6_resets``
     - a reset of each domain alone at many offsets of an APB write, an APB read and a TAP access, the outcome rules of the specification, register state and the next access
   * - ``dr11_idle``
     - register accesses with no and with the minimum Run-Test/Idle count, DONE and BUSY
   * - ``marchc_group``
     - built-in March C- on each group with injected faults, pass, fail and counts through APB and the TAP against the model, and the number of reads and writes per memory
   * - ``builtins``
     - every built-in algorithm on mixed groups with stuck-at, transition, decoder, coupling and disturb faults, every memory's result against the model
   * - ``user_programs``
     - random user programs with every legal field (orders, directions, address modes, backgrounds 0 to 4, W, R and RWC, hammer, pauses, loops at both levels with parameter and per-memory counts), and illegal programs with their ERR.PROG, STATUS.ELEM and untouched memories (a reserved AMODE, BG or PROW, bit 62 set, a pair on BG 5 or 6, a loop start above the element, element 63 without END and a parity error). With ``+pairs`` the random elements also hold pairs with random PROW, PCOL, PPOL and SPOL
   * - ``fault_campaign``
     - every stuck-at, transition and decoder fault of the model's campaign on every memory, counts against the model, in rounds whose faults touch no common word. ``+shards`` and ``+shard`` split the rounds across lines, and ``+groups`` takes the memories of some groups only, which keeps each memory's faults and rounds
   * - ``alg_campaign``
     - one algorithm or user program against every fault class, each claimed class on every campaign memory, with the FAIL bit and count of every injection against the model (see Fault campaigns)
   * - ``tp_wordline_short``
     - TP-1: wordline shorts at the first and last rows of the column-mux-1 two-port memory whose rows are not a power of two, each under the two-port March, detected and logged as the model predicts (see Pairs and port-interaction faults)
   * - ``tp_bitline_short``
     - TP-2: bitline shorts and concurrent-read disturb at the bit-group boundaries of a column-mux-4 two-port memory, each under the two-port March, detected and logged as the model predicts
   * - ``pair_programs``
     - user programs with pairs of both forms in every direction, order, partner offset, polarity, background 0 to 4, hammer count and address mode on the two-port memories and a single-port one, with faults, every log entry against the model, and pair programs that end in ERR.PROG
   * - ``dr4_disturb``
     - DR-4: the disturb test in one session on the memories with the fewest and the most rows, with disturb faults on their last rows, counts and accesses against the model
   * - ``last_read_fail``
     - a fault seen only by the last read of the last element
   * - ``abort_restart``
     - an abort through the TAP inside an element, then a run whose results equal a clean run's
   * - ``mixed_latency``
     - memories of read latency 1 and 2 in one session
   * - ``domain_reset_run``
     - a reset of each clock domain alone during a run
   * - ``domain_reset_phase``
     - ``rst_n`` released from the random start state and then asserted and released 1 ps, 50 ps and just under half a cycle before and after a rising ``clk`` edge: the outputs in reset at once with no clock edge, ``ready`` within 16 cycles and on the same edge after every release, every register at its reset value (APB, and the TAP after the first release), no fuse read or test access with ``por_en`` low, and ``por_en`` falling just before and just after its sampling edge
   * - ``functional_traffic``
     - functional traffic on memories outside the session and after the run, with no test access in functional mode. While the block is idle, after each run and over the whole test, the reads, writes and two-port cycles that each master drove must equal those that reached its memory, and every register file must see cycles with both ports
   * - ``por_off``, ``por_on``, ``por_fault``
     - the power-on sequence with the strap clear and set, and with a fault
   * - ``por_repair``
     - power-on repair with blank fuses, the append of what it found, and a second power-on that loads those records with bad records after them, a hidden fault in a fused row, a fault in a fused spare row and a bad record whose repair the self-test finds again
   * - ``por_unrep``
     - power-on with a memory that has no cover (and, on the small build, one whose only spare row is defective), ``ready_pass`` low and ``MEM_UNREP``
   * - ``por_fused_only``
     - a power-on without analysis whose only fault a fuse record covers, with ``ready_pass`` high
   * - ``dr10_spare``
     - a stuck bit placed in the first spare row or column that a run gives a memory, the retest and the second allocation, then a plain March C- on the repaired memories
   * - ``bira_many_fails``
     - fails on one row or one bit far past the fail store while spares remain, and a run without ``REPAIR_EN``
   * - ``fuse_append``
     - appended words and pulse order, the busy time-out, a read-back mismatch and an append into a full array, with USED after the time-out and the mismatch from the model's append
   * - ``fuse_blank_record``
     - a record whose only pulsed bit stays blank (small memory 1 with spare row 0 on row 0, payload 0x00001, and large8 memory 0 on row 1, payload 0x80): the append stops with ERR.FUSE, USED 0 and the entry soft, and the next append programs both entries from record 0. After ``rst_n``, a release with ``por_en`` low and CMD.REPAIR_APPLY, FUSE_STATUS, every REPAIR entry and every repair register equal the model's load, with every fused entry valid. A third append then writes behind the used records only. On a new die a zero payload (memory 0, spare row 0 on row 0) whose word 2k+1 bits all stay blank leaves record 0 free, and the next append and a reload fuse it. Last, the highest word-0 bit of a record blows only after the append's time-out, and the next append puts an entry of a lower memory there, which reads back wrong and leaves the record used, so the reload counts it in BAD and still finds every fused entry. Every append is checked pulse by pulse, word by word and in FUSE_STATUS and ERR.FUSE against the model's append over its own copy of the array
   * - ``chain_readback``
     - the broadcast bit stream and its steps, a repeated ``CMD.REPAIR_APPLY``, a repair port that spoils a bit (``ERR.REPAIR`` and ``ERR_INFO``), and the same at power-on with both repair commands refused while it runs
   * - ``dr7_append_cut``
     - ``rst_n`` at a bit of a two-record append (every bit), the next load, and the next append after the cut record
   * - ``repair_ownership``
     - memory 0 alone in a session of a repair run keeps its window through analysis, broadcast and retest, and later broadcasts and the functional traffic around the run leave it and the other memories alone
   * - ``repair_cmds``
     - ``FUSE_APPEND``, ``REPAIR_APPLY`` and ``START`` refused before the load, during a run and during an append, CMD writes with two commands, and the commands through the TAP
   * - ``repair_abort``
     - a repair run under a watchdog limit shorter than one broadcast, and an abort or an early release during the broadcast of the first analysis pass (after the spare test), which lets it finish and ends the run without a retest. An abort in an image is covered by ``spare_abort``
   * - ``repair_smoke``
     - one stuck cell after power-on, a March C- run with ``BIRA_EN`` and ``REPAIR_EN``, PASS, MEM_REPAIRED, a soft REPAIR entry and an updated repair register
   * - ``repair_smoke_por``
     - the same stuck cell repaired by the power-on sequence with ``por_repair_en``, ``ready_pass`` high and MEM_REPAIRED
   * - ``repair_smoke_fuse``
     - the repaired entry appended with ``CMD.FUSE_APPEND`` (USED, FUSED, no ERR.FUSE), then loaded by the next power-on, whose self-test passes with the entry fused
   * - ``cycle_target``
     - March C- cycles at L = 2 with two stages on the smallest, a non-power-of-two and the largest such depth of up to ``+max_depth`` words, against 10N+64
   * - ``mem_ports``
     - MEM_PORTS through APB and the TAP against the memory table and the specification's list of register files, refused writes, and the value during a run
   * - ``twoport_targets``
     - the two-port March (ALG 12) and March C- on each register file alone, with no fault and no traffic on it: cycles from the first access cycle of the START write to ``irq`` against 16N+64 and 10N+64, printed as TARGET lines, the results, the reads, writes and two-port cycles against the model's stream, and 16N and 10N operations
   * - ``twoport_mixed``
     - ALG 12 in sessions of every group that holds a register file, with the group's single-port memories of up to ``+max_depth`` words, first clean and then with stuck-at, transition and decoder faults in about half of them and in at least one memory of each kind: results through APB and the TAP and the accesses of every memory against the model, and no two-port cycle on a single-port memory
   * - ``openocd``
     - OpenOCD over remote_bitbang reads IDCODE, writes and reads registers polling DONE, runs March C- and reads the results
   * - ``log_fill``
     - DR-5: March C- on the smallest memory with L = 2 and two stages, with two stuck cells in every word so that every read fails, into the full log. Software frees late (after the watchdog limit of 256 cycles), early, one at a time and in bursts, through APB and through the TAP. Every entry equals the model's fail of the same SEQ with none lost or repeated, the run stops exactly when the reads issued minus the entries freed reach the depth, STATUS.LOG_WAIT and ``irq`` with IRQ_EN.LOG mark every stop and fall within 8 cycles of the free, the stopped read reaches the memory within 16 cycles plus the pipeline, and the memory's accesses equal the model's operation stream
   * - ``log_random``
     - built-in algorithms on one to three memories with random stuck-at, transition and decoder faults and random free timing and order, entry by entry against the model, with the accesses of every memory and the results
   * - ``log_resets``
     - ``presetn`` and ``trst_n`` alone while the log waits, and either one during or just after a log read: every entry stays and the run goes on. ``rst_n`` alone in a stop resets the log, STATUS and the run registers, and the next logged run starts from an empty log
   * - ``log_abort``
     - CMD.ABORT through the TAP while the log waits: the run ends at once with no further read, the entries stay, and a restart empties the log before its window opens and gives the entries and results of a run without the abort
   * - ``log_last_read``
     - the last depth+1 reads of March C- fail, so the last read of the last element meets a full log: one stop before that read, and every entry after one free
   * - ``log_watchdog``
     - stops of 3 to 7 times a WDOG of 100 cycles, with no ERR.WDOG and every entry equal to the model's
   * - ``ar1_clean_cycles``
     - AR-1: March C- with ``BIRA_EN``, and with ``REPAIR_EN`` as well, and no fail on the deepest memory and on the smallest one with L = 2 and two stages. The analysis pass is held to 10N+64 from its first access to ``irq`` and must take the same cycles from its first access to ``irq`` and from its first to its last access as the run without ``BIRA_EN`` (see Cycle cost of analysis)
   * - ``ar5_fail_cycles``
     - AR-5: a hammered stuck cell, a stuck bitline, two dead rows and a fail on every read on one memory, each with ``BIRA_EN`` and again with ``REPAIR_EN``: every pass within the specification's bound of the run without ``BIRA_EN``, and the results, the table and every repair register against a replay on the model (see Cycle cost of analysis)
   * - ``spare_traffic``
     - AR-2: a run with ``BIRA_EN`` and ``REPAIR_EN`` after ``ready`` on one memory with a stuck cell while every other master keeps its traffic: their data and modes, and at every ``rep_update`` each memory outside its window gets exactly its table entries
   * - ``spare_maps``
     - AR-3: a dead wordline whose spare column cells fail too, a stuck bitline that reaches into the spare rows, and a spare row that fails only under the bit of a column that the cover needs, each against the complete search under the spare rules, with a clean March C- on the chosen repair
   * - ``spare_resets``
     - AR-4: ``rst_n`` alone during each image with ``por_en`` high and fused records, then the REPAIR window and every repair register equal to the fused table after ``ready``
   * - ``spare_faulty``
     - spare row 0 and spare column 0 failing at more positions than they record, on a memory whose row and bitline faults then need the other spares, and spare row 1 tested on row 1 next to a fused spare row 0 on row 0
   * - ``spare_abort``
     - CMD.ABORT through the TAP during each image: ABORTED, ``MEM_DONE`` clear, the table in the memory when its request falls and in every memory afterwards
   * - ``spare_por``
     - power-on with ``por_repair_en``, on a clean set and with a faulty spare row, every memory replayed through its spare test and passes, and the time to ``ready`` printed as a ``SPARE_POR`` line
   * - ``log_empty``
     - a logged run with GROUP_EN 0 and one with MEM_EN 0, right after a run of several memories without LOG_EN: each ends at once with DONE and PASS, no request and an empty log
   * - ``log_repair``
     - a logged run with BIRA_EN and REPAIR_EN on the every-read-fails memory whose spare column cells become stuck at 1 once the spare test has ended: the two spare columns take bits 0 and 1, the retest fails on every r0, and both passes are logged with SEQ running on (large8). The spare-test passes are not logged, and the LOG_WAIT check counts reads from pass 1 on. The small build has no spare column, and its smallest memory ends unrepairable after the first pass. Results, the repair table and the accesses of both passes are checked
   * - ``log_cycles``
     - the ``cycle_target`` memories with LOG_EN and no fail, against 10N+64, and the same cycle count from ``own_req`` to ``irq`` as without LOG_EN
   * - ``stale_grant``
     - March C- on one or two memories of a group, then a second START as soon as DONE rises while the owner keeps its old grant up for 1 to 40 cycles: the second request rises only after that grant has fallen, no test access reaches the memory before two cycles after a fresh grant, and the second run's results equal the model's
   * - ``log_pairs``
     - a logged user program of pairs on a column-mux-4 two-port memory (memory 3 of large8, memory 13 of the large build with ``+mem=13``, memory 4 of the small build), whose partners wrap at the last position of every row and fall off the array on its last one or two rows. A bitline short, a wordline short, a read disturb on the last two rows and two stuck cells fill the log many times over, software frees late, early, one at a time and in bursts through the APB and the TAP, and every entry (address read, operation index, bits, SEQ) must equal the model's fails, with the read and write port accesses equal to the model's stream and no ERR.WDOG under a WDOG of 256. The same program without faults must take the same cycles from ``own_req`` to ``irq`` with and without LOG_EN
   * - ``repair_port_faults``
     - the port-interaction faults of the two-port memories under the two-port March (ALG 12) with ``BIRA_EN`` and ``REPAIR_EN``, one new die per case (see Two-port register files): a wordline short of row 5 with itself (on the column-mux-1 memory of the large and small builds, the review case), a wordline short of the row next to the spare test's targets, a wordline short of a row with its neighbor, a bitline short inside one bit, read disturb between two rows, a write-decoder and a read-decoder fault, and a stuck cell that pairs read. The passes are replayed as in the other repair tests, the spare records must equal the replay's and stay clean where only pair reads failed on a spare row's test target, and MEM_REPAIRED must follow the model's exhaustive allocator, whose check must pass on the block's entries. The wordline shorts of one row must take exactly one spare row on it. A two-port March without analysis then passes exactly when the memory was repaired, and a repaired memory goes through the fuse append, a new power-up that loads the records, and the same March again
   * - ``repair_maps``
     - seeded fault maps on every memory at once through analysis, allocation, retest and the chain, the repair target, and the fuses end to end (see Repair target)
   * - ``cover_nested_loops``
     - a user program with an inner loop inside an outer loop bounded by each memory's rows, the inner count fixed at USTART 0 and bounded by the word backgrounds at USTART 40, on the four smallest memories with one stuck cell, results against the model
   * - ``cover_pause_abort``
     - CMD.ABORT while a retention pause counts: no read of the paused element, ABORTED well before the pause would end, ``MEM_DONE`` clear, then the whole program again against the model
   * - ``cover_early_aborts``
     - CMD.ABORT while the window waits for a held-back grant, and while image 1 of a session with analysis is shifting: no test access, the table back in the memory before its request falls, then a March C- against the model

``fuse_blank_record_small`` and ``fuse_blank_record_large8`` pass in 6.4 and 2.5 CPU
seconds. On both builds the blank bit takes one pulse and leaves USED at 0, the two entries
then take 44 pulses from record 0, the append after the reload starts at record 2, and the
zero payload's blank word 2k+1 takes 20 pulses and leaves USED at 0. The late bit stops its
append before any read-back with USED at 1, and the append over it stops after the first
word with USED at 2.

Most tests have a line on the small build and one on large8, whose eight memories are the
first eight of the large build, table rows included, in the same four groups. The large
build simulates about eight times slower per cycle, so it keeps the lines that need its 32
lanes. These are the four groups of eight memories (``marchc_group``, ``por_on``), the
register map and the repair chain of 32 memories (``regs_reset``, ``regs_random``,
``chain_readback``), the memories that only it has (``builtins``, ``dr4_disturb``,
``safe_periodic``, the per-algorithm campaigns, the NPSF lines, and ``safe_targets`` at
L = 1 on 1,024 words), one run of each cycle target (``cycle_target`` and ``log_cycles`` up to 256
words, ``npsf_cycles``), run 0 of the repair target on memories 8 to 31 (``repair_maps``)
and the analysis cycles of its 128-word memory. The 8,192-word memory is memory 1 of both
builds, so its March C- cycle figures, with and without LOG_EN, its analysis cycles and its
in-field figures come from the large8 lines. The analysis cycles with fails run on large8's
1,000-word memory, because one memory runs alone there and large8 has the same spares.
The large campaign of ``fault_campaign`` runs memories 8 to 31 on the large build
(``+groups=0xe``) and memories 0 to 7 on large8 with the same seed, which gives them the
same faults and rounds.

The register file tests run on the small build and on the large one. ``twoport_targets``
runs on the large build rather than large8, because memories 13, 17 and 27 are register
files of that build only, and its memories 3 and 6 have the table rows of large8's.
``functional_traffic`` has a large line for the same reason. ``twoport_mixed`` keeps its
sessions short by taking single-port memories of up to 256 words on the large build, 1,024
on large8 and 2,048 on the small build, and ``user_programs`` with ``+pairs`` adds a
register file to every random run.

The TARGET lines of ``twoport_targets`` gave these cycle counts, from the first access cycle
of the START write to ``irq``, on the register files alone with no fault, both before and
after the two-port lanes, sequencer, register file and engine were integrated. Four more
seeds of the large line, run before the integration, moved memory 13 by at most 3 cycles.

.. list-table::
   :header-rows: 1

   * - build, memory
     - N
     - L, stages
     - two-port March (16N+64)
     - March C- (10N+64)
   * - large, 3
     - 256
     - 1, 2
     - 4,149 (16N+53)
     - 2,614 (10N+54)
   * - large, 6
     - 512
     - 2, 0
     - 8,243 (16N+51)
     - 5,171 (10N+51)
   * - large, 13
     - 300
     - 2, 2
     - 4,857 (16N+57)
     - 3,056 (10N+56)
   * - large, 17
     - 100
     - 2, 0
     - 1,650 (16N+50)
     - 1,050 (10N+50)
   * - large, 27
     - 128
     - 1, 2
     - 2,103 (16N+55)
     - 1,333 (10N+53)
   * - small, 4
     - 512
     - 2, 0
     - 8,244 (16N+52)
     - 5,171 (10N+51)
   * - small, 5
     - 100
     - 1, 1
     - 1,654 (16N+54)
     - 1,052 (10N+52)

Unit testbenches in SystemVerilog cover the access unit (``tb_tap``, ``tb_apb``), the
scheduler (``tb_sched``), the sequencer (``tb_seq``), the lane (``tb_agen``, ``tb_port``,
``tb_lane``), the fuse controller (``tb_fuse``), the repair chain (``tb_rchain``) and the
diagnosis log (``tb_log``, ``tb_log_large``). Each computes its expected values from the
specification, prints one "N passed, M failed" line and starts its design under test from a
random state.

``tb_lane``, ``tb_lane_npsf`` and ``tb_safe_lane`` share one include,
``dv/unit/lane/tb_lane_env.svh``. It holds the check counters, the memory model (a cell array
behind the pin scramble, bit layout and twist, with the stuck-at cell, the static NPSF and
the neighborhood record) and the sequencer stand-in that broadcasts an element and waits at
the barrier. ``tb_safe_lane`` uses the model with one row per word and no scramble, so its
memory is indexed by the pin address.

``tb_port`` runs both port types at every stage count and read latency with both polarity
sets. Its two-port units read and write two different words in one cycle, and the test
checks the read and write pins of every operation, the complement-write through the write
port, the pass-through of both addresses, and drops on either port outside test mode. The
memory model of ``tb_lane_env.svh`` is two-port for memories 4 and 5 of the small build,
and fails a cycle in which both ports meet on one word. There ``tb_lane`` runs the two-port
March on the checkerboard over every memory and counts the cycles with both ports active
against the pairs whose partner exists. It then reads a stuck cell through form-1 and
form-0 pairs and checks the log record (address read and operation index), the pair-read
flag and the row that the analysis takes, which is the row that the write port wrote.

``hb_lane_chk`` follows each pair in the issue stream (secondary access, form and partner
address), and its rule vector adds CREDIT_AT_END (when a logged run ends, the credits that
the lane counted equal the log's free entries that it reloads from) and PORTS_APART (a
two-port lane never enables both ports on one address in test mode). ``tb_lane`` keeps its
log stand-in consistent for that rule, taking an entry for every fail of a logged run and
returning it with its credit.

The log credit of a clean read must come back from the return registers on a lane with
return stages (see Credits in the design description). ``tb_lane`` checks this with a
logged read element that has a single credit, on memories 2, 3, 5 and 7 of the small build
(the lanes with return stages and at most 1,024 words). A read decided in cycle 0 reaches
the return registers in cycle 1 + 2S + L, and the next read is decided one cycle later, so
every read must follow the one before it by exactly 2 + 2S + L cycles (6, 7, 5 and 5). A
credit taken one cycle later from the compare register makes that gap one cycle longer.

``hb_port_chk`` covers both ports of a two-port memory. Its FUNCTIONAL_PINS rule includes
the write address there, CHIP_ENABLE follows only the reads at the pins, and WRITE_ENABLE
holds the write enable to the writes and complement-writes on either port type. Three of
the planted faults of ``fv_port`` (see Formal proofs), put into a copy of the tree one at a
time, also made ``tb_port`` fail, on FUNCTIONAL_PINS, CHIP_ENABLE and WRITE_ENABLE
respectively.

``tb_agen`` runs one address generator per memory of both builds against a stream of slots
built from the address sequence rules. For the analysis hold each memory's checker drives
``lane_bira_hold`` from a plan over that stream, with holds before the first read, in the
middle of the element, at its last read, on consecutive reads, at hammer turns, on every
read, and on random slots that include writes and the write half of an RWC. A hold that is up
in one cycle must keep the next read out of the issue register in the following cycle and
keep the tag from coming back. A hold anywhere else changes nothing, and every slot of the
unheld stream must still issue once and in order.

Pairs run on every memory of both tables. The checker applies the partner rule itself (row
r + ``PROW``, position (c + ``PCOL``) mod cmux, secondary access only inside the array and off
the current word). On a two-port memory it expects ``agen_pair_s1``, the read and write flags
of each form and the partner's pin address, and it compares the issue-stage copy of the
partner's row, position and ``SPOL`` for every operation whose partner row exists. On a
single-port memory a pair must issue as a plain read (form 0) or write (form 1) of the current
word with ``PPOL``, and every partner output must stay zero. The pair elements cover every
partner offset in both directions and orders, the two lists of the two-port March, targets of
``AMODE`` 1 and 2 on the first and last three rows of each two-port memory (64, 75, 100 and 128
rows), hammer counts up to 3, holds and aborts.

Some elements run in a logged session with 0 to 3 credits. Each checker then returns credits
at random on all three return inputs, never more than three in hand or on the way, and keeps
its own count from the reads of its expected stream. ``agen_read_p`` must fire for exactly the
reads that happen, so a pair whose read is lost spends nothing. A read that finds the count
empty must be held, with ``agen_hold`` in the next cycle, and ``agen_hold`` must stay low
everywhere else.

``tb_sched`` drives the scheduler with behavioral models of the sequencer, the lanes, the
memory owners, the fuse controller, the repair chain and the spare allocator. In a run with
analysis each memory follows a script: it fails its first k passes, and the allocator finds
it unrepairable at a chosen pass or once its free spares are used up. The script can also
make a memory's pair reads fail in its first passes, and the model lane then defers them
while the scheduler asks it to. From that script and
its own session plan the testbench works out the passes, broadcasts and retests of every
session and the resulting MEM_UNREP, MEM_REPAIRED and ERR.UNREP, and it also checks the
order of fuse load, broadcast and first session at power-on, the requests held through
allocation and broadcast, aborts during both, and REPAIR_APPLY with and without loaded
fuses.

``tb_log`` runs the real lanes of one build (small, or large for ``tb_log_large``) in front
of ``hb_log``, with a word-level memory model whose faulty addresses return their word XOR a
fixed mask. The model follows each element at the pins and lists every read that differs
from the last good write, in order, as the expected entries. A software process reads the
slots over the window bus, checks every word of an entry against that list, and frees it.

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - entries in order with the right fields and SEQ, none lost or doubled
     - every expected fail found once with all eight words, frees in random order after random delays, a run of more than 256 fails for the wrap
   * - stop and resume
     - frees only at LOG_WAIT: LOG_WAIT falls within 8 cycles of the LOG_FREE write and the held read reaches the memory within 16
   * - LOG_WAIT
     - never without every slot valid, always when a held lane meets a full log
   * - credits across sessions
     - a second session on another lane starting with a partly full log
   * - ERR.LOG and byte strobes
     - no error pulse after reset, a free naming no valid entry, a free without byte 0, a good free
   * - emptying at START
     - ``sched_clr_p`` with entries valid, then a run whose SEQs start at 0
   * - abort while waiting
     - the lane stops, LOG_WAIT falls and the full log keeps exactly the fails issued before
   * - no cycle cost
     - March C- on the slowest read loop (L = 2, two stages) and on L = 1, logged and unlogged, with the same cycle count
   * - reads dropped at the port
     - a logged run outside test mode drops every operation and still ends, with nothing logged

``tb_fuse`` places a fuse macro model behind the pins, with a busy time of 16 to 200 cycles
drawn per bit and knobs for a busy that never falls or lasts a chosen time and for a run of
bits that do not blow. The model ignores ``rst_n``, so a bit whose pulse was issued is still
blown after a reset, also when its busy outlasted the time-out. Its table model loads the
same array by the rules of the specification, and its append model issues the specified
pulses and reads against its own copy of the array, so it stops exactly where a time-out or
a mismatch must stop the block, and it counts a record as used at its first read-back with
a 1 bit. After a time-out the copy takes the bit still blowing as blown. A payload of 0
reads word 2k back without a pulse, so without waiting for busy, and the testbench lets such
a bit land before it appends one.
``tb_rchain`` chains one serial repair port model per memory and can flip or force any
bit that a memory captures.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``tb_fuse``, ``tb_fuse_small``
     - blank fuses, good records, every kind of bad record the build can hold, duplicates, a full array, a second load request, allocator writes, appends with the exact pulse and read order, busy at 255 and 256 cycles and stuck, an append that meets a macro still busy from a time-out (its time-out counted from the command, the record left blank and not counted, and every fused entry found again by the next load), a left-over busy that holds the first pulse of an append for 224 cycles, a weak bit in each word and in the commit field, a weak bit 0 in each word, a stray record behind the blank one, no free record, a reset during each of the 22 pulses of a record followed by a new load, a one-bit payload (memory 1, spare 0, target 0) whose bit does not blow followed by an append of two entries at records 0 and 1 and a reload that finds both with USED 2, a zero payload whose 20 bits of word 2k+1 all stay blank (record still blank and free, USED unchanged, then fused there), a time-out on a one-bit payload whose bit blows later, so that the next append of another entry reads back wrong and takes the record and the reload reads it as bad, twelve random rounds of loads, allocations and appends with faults, each checked by a reload that must find every fused entry again with USED grown only by a non-blank free record, REPAIR window reads and FUSE_STATUS
   * - ``tb_rchain``, ``tb_rchain_small``
     - the bit stream of both shifts against the specified order, one update then one capture, every repair register after the update, a clean readback, a flipped or stuck bit in one memory and faults in two memories against the memory of the first mismatching bit, a reset inside a broadcast, back-to-back broadcasts and the cycle bound

``tb_bira_alloc`` drives the spare allocator's lane inputs directly, in the large build and
in the small one (``tb_bira_alloc_small``). For every memory of every pass it takes the
written entries and checks them against the coverage rules of the specification, and it
decides whether a memory is repairable by trying every assignment of the free spares to
the rows and bits of the stored cells. A memory must be reported unrepairable exactly when
that search finds no cover. The passes are directed cases (faulty old spares on the same
targets, online columns, full stores, the example of the design notes) and several hundred
random ones whose cells, old entries and online spares share a few rows and bits.

``tb_bira_lane`` runs the lane analysis on five geometries of the large build's spare shape
(two rows, two columns) and two of the small build's (one row), from 8 to 72 bits and with
column parts of 0 to 4 address bits, and on lane 8 of the large build through its ``LANE``
parameter. Each pass loads an old table, often with spares on the rows and bits that then
fail (faulty spares), and sends a fail stream at full rate with random gaps. The streams
are single cells, whole rows and columns, clusters, repeated cells, multi-bit and dense
words, maps built to be repairable, full stores that still have a cover, and store
overflows, after 20 directed passes. Deferred pair-read words are mixed into the passes,
and they must change neither the results nor the hold. The expected outcome comes from a complete search
written in the testbench from the cover rules of the specification. It tries the row and
the column of the first open cell, each with the lowest usable spare, at most R+C levels
deep. For every pass the test checks that:

* a pass flagged unrepairable has no cover;
* every new spare is free, above the old ones on its target, the lowest such spare, the
  only one on its target and needed by every cover;
* every fail cell is covered by a new spare or stored, and every stored cell is open,
  unique and leaves no must-repair undone;
* the new spares and the store have a cover exactly when the whole fail map has;
* the results hold from the fourth cycle after the last fail, also while new entries are
  then written into the table.

``dv/run_tests.py`` builds and runs the list in ``dv/testlist.txt`` on every core, prints one
line per test and a closing "N passed, M failed" line, and fails on any failure, crash,
time-out or missing tool. A ``harness`` line Verilates a wrapper of ``dv/unit/`` with the C++
file of the same name and the model, once for all lines that share them, and reads the same
"N passed, M failed" line as a unit test. A test named in ``dv/known_issues.txt`` is reported
but does not fail the run. Seeds have names, which the runner hashes into the simulator's seed.
Each test has 900 seconds of wall time. Under ``make ci`` the test, coverage and mutant
runners take a slot of one shared pool (``HB_RUN_SLOTS``, a folder of lock files, one per
core) before each build, run or equivalence job, and the limit counts from there, so a test
that waits for a core behind the other steps does not spend its limit waiting.

Every build compiles its C++ through ccache where it is installed, and ``.ci/run`` installs
it. The cache is kept in ``build/ccache``, and paths under the tree are hashed relative to
the object folder, so a mutant copy or a second build with the same flags takes the objects
that an earlier build compiled. The cache keys on the preprocessed source and the flags
(its direct mode is off), so a changed file or option always compiles again.

The repair tests cannot know in advance which cover the allocator picks, because the
choice is free. They replay each memory's passes instead. The SRAM model records the value
of the repair register at every ``rep_update``. A session with analysis starts with the
spare test, so the replay first expects the memory's images from the model's
``hb_spare_test`` and then its table entries again, runs each image's pass on a copy of the
memory and feeds its fails to the model's recorder. For each analysis pass the testbench
then takes the next value that differs, checks that it keeps every old entry, covers every
fail cell of the pass and hides the recorded positions of its new spares, and runs the
retest on a copy of the memory with that value. The model's complete cover search under
the same rules tells whether a cover existed, so a memory that the block marks
unrepairable is checked as well. The fail counts, the number of passes (seen as test
reads, spare-test passes included), ``MEM_REPAIRED``, ``MEM_UNREP`` and the final table all
come from this replay. Faults that a test places in a spare after its first allocation go
into the copy only after the spare test, because the memory did not have them then. The fuse model keeps its array across resets of the BIST domain
and logs every program pulse and read, so an append is checked pulse by pulse.

Formal proofs
-------------

``make formal`` proves unit properties with SymbiYosys. Each harness sits beside its unit's
testbench as ``dv/unit/<unit>/fv_<name>.sv`` with its job file ``fv_<name>.sby``, and each
task of a job proves the harness at one size. Yosys reads only immediate assertions and a
clocked assertion of one expression, so the harnesses use immediate assertions. Every
property is also a rule of the unit's bound checker in ``dv/sva``, so the simulator checks
it in every test that binds that checker. Reset is asserted in the first step and is free
afterwards unless the task says otherwise, and every input is free apart from the
assumptions below.

Every proof is unbounded. Most tasks use the property-directed reachability engine of ABC
(``abc pdr``). ``fv_fuse.large_counts`` uses 4-induction with Yices, and the two
``fv_rchain`` tasks and ``fv_fuse.small_due`` and ``fv_fuse.large_due`` use 3-induction with
Yices, and ``fv_release.rlat2`` uses 12-induction with Yices. No task is a bounded model
check, so no task has a depth. The response times of the table ("within 3 edges") are
bounds proved for every trace, not proof depths.

The target runs the tasks of ``FORMAL_TASKS`` as parallel make jobs (``FORMAL_PARALLEL``,
8 by default), each under a time-out of ``FORMAL_TIMEOUT`` seconds (900). It prints one
line per task, such as ``formal fv_log tiny: proved (unbounded, 41 s)``, and fails when a
task fails, ends undecided or times out. One task runs alone with
``make formal-fv_log.tiny``. Logs and counterexample traces are written to ``build/formal``.

Two runs of the whole target were timed on the eight-core machine while other work was
running on it. With ``FORMAL_PARALLEL=2`` it took 521 s, and one task at a time it took
483 s, of which ``fv_fuse.small`` took 186 s and ``fv_fuse.large`` 172 s. Every other task
took under a minute. With eight jobs in parallel the target should therefore take about as
long as ``fv_fuse.small``, near 3 minutes, but a run on eight idle cores was not made.
With the wait and chain count tasks added, the whole target took 291 s with
``FORMAL_PARALLEL=3`` on the loaded machine (196 CPU seconds). The four induction tasks
take 1 to 7 CPU seconds each. ``fv_release.rlat2`` took 17 s alone (9 CPU seconds).

The tasks called ``tiny`` replace the build's memory table by a short table in the job file
(the ``[file hb_cfg.vh]`` section), so the unit elaborates with two memories and every
state the proof must cover stays small. The other tasks take a shipped build's
``hb_cfg.vh``.

.. list-table::
   :header-rows: 1

   * - task
     - size
     - properties
     - checker rules
   * - ``fv_fuse.small``
     - small build (8 memories, 8 entries, 16 records)
     - no valid or fused bit falls, fused implies valid, a valid entry keeps its target,
       ``fuse_rd`` and ``fuse_pgm`` never together, no two pulses in a row, pins only while
       busy, FUSE_STATUS.BUSY, done only when loaded, window data only after a read, a
       program pulse only over a low ``fuse_busy``, a ``fuse_busy`` still high in the 256th
       cycle after its pulse ends the append with ERR.FUSE in the next cycle, and the wait
       after a pulse raises ERR.FUSE at no other time, USED at most the record count, BAD at most USED,
       and the USED rules of ``fv_fuse.large_counts``
     - ``hb_fuse_chk``: VALID_STAYS, FUSED_STAYS, FUSED_VALID, TARGET_STAYS,
       PINS_EXCLUSIVE, PGM_SINGLE, PINS_BUSY, STATUS_BUSY, DONE_LOADED, WIN_QUIET,
       PGM_OVER_IDLE, PGM_TIMEOUT, ERR_AT_TIMEOUT, STATUS_USED, STATUS_BAD, USED_STEP,
       USED_COUNTS, PINS_RECORD
   * - ``fv_fuse.large``
     - large build (32 memories, 128 entries, 128 records)
     - the rules of ``fv_fuse.small`` without the busy-wait and the counts
     - as above, without PGM_OVER_IDLE, PGM_TIMEOUT, ERR_AT_TIMEOUT, STATUS_USED,
       STATUS_BAD, USED_STEP, USED_COUNTS and PINS_RECORD
   * - ``fv_fuse.large_counts``
     - large build
     - USED at most the record count, BAD at most USED. With the table loaded, USED moves
       only by one and only after a read of record USED returned a word with a 1 bit (the
       word is ``fuse_rdata`` in the cycle after ``fuse_rd``), so every record below USED
       holds a blown bit and no blank record stands in front of a used one. Such a read is
       counted before the next pin operation and before the controller goes idle, and
       pulses and reads reach only record USED or the one below it
     - ``hb_fuse_chk``: STATUS_USED, STATUS_BAD, USED_STEP, USED_COUNTS, PINS_RECORD
   * - ``fv_fuse.small_due``, ``fv_fuse.large_due``
     - small and large builds
     - a bit that is due (the controller holds a 1 bit of the record it has not pulsed)
       waits at most 256 cycles after its first for a low ``fuse_busy``, and the wait ends
       with its pulse, or with ERR.FUSE exactly when ``fuse_busy`` was still high 256 cycles
       after the bit fell due
     - ``hb_fuse_chk``: DUE_TIMEOUT, DUE_ENDS
   * - ``fv_rchain.small``, ``fv_rchain.large``
     - small and large builds (sum(LEN) 64 and 904)
     - at most one of ``rep_shift``, ``rep_update`` and ``rep_capture``, controls only
       while busy, serial data only with a shift, busy low with the done pulse, exactly
       sum(LEN) shifts before ``rep_update``, ``rep_capture`` in the cycle after it, exactly
       sum(LEN) shifts again before the done pulse, and busy for at most 2 sum(LEN)+16
       cycles from the start
     - ``hb_rchain_chk``: CONTROLS_ONEHOT, CONTROLS_BUSY, SDI_WITH_SHIFT, DONE_IDLE,
       UPDATE_AFTER_SHIFT, CAPTURE_AFTER_UPDATE, DONE_COUNTS, DONE_IN_TIME, BUSY_IN_TIME
   * - ``fv_log.tiny``
     - 2 memories (3 and 5 bits wide), 4 log entries
     - a record taken under a credit is written exactly once (a write for every accepted
       record and none without one), the mux stage holds the failing lane's fields, a
       picked record keeps its slot, its SEQ and its fields until it is freed or cleared,
       SEQ counts the accepted records from the clear, a window read of the picked record
       returns its words, LOG_STATUS.COUNT is the number of valid slots
     - ``hb_log_chk``: SLOT_FOR_RECORD, WRITE_FROM_RECORD, RECORD_FIELDS, SEQ_KEPT,
       ENTRY_KEPT, NEXT_STEPS, NEXT_CLEARED, COUNT_VALID
   * - ``fv_xing.steady``
     - one crossing, 5-bit payload and response, two free clocks, resets only at the start
     - every request is latched by the receiver exactly once, in order and with its own
       payload, is served once, and its done carries its own response; no request is
       withdrawn; the receiver holds a new request within 3 of its clock edges, and the
       sender drops the request within 3 of its edges after the acknowledge rose
     - ``hb_xing_chk``: a_latched_once, a_payload_delivered, a_done_own_request,
       a_response_for_waiting, a_seen_within_3, a_ack_within_2
   * - ``fv_xing.resets``
     - as ``steady``, with either domain free to reset again at any time and for any
       length of time
     - every done carries the response of its own request
     - ``hb_xing_chk``: a_done_own_request, a_response_for_waiting
   * - ``fv_xing.hold``
     - as ``resets``, with every BIST-domain reset lasting at least one sender cycle
     - every done carries the response of its own request
     - ``hb_xing_chk``: a_done_own_request, a_response_for_waiting
   * - ``fv_sched.small``
     - small build's memory table, WDOG below 16
     - the in-field claim is granted only to a free engine and never with an accepted
       START, while the manager holds the engine the scheduler starts nothing and its lanes
       are the manager's, requests only during a manufacturing run, a running session keeps
       its lanes and every one of its memories requested, ERR.WDOG within 3 cycles of the
       idle count reaching WDOG, pair-read fails deferred only with analysis on and only in
       the first analysed pass of a session, at most R+C+2 analysed passes in a session, and
       a memory repaired only after an entry in its session
     - ``hb_sched_chk``: GRANT_FREE, SAFE_QUIET, REQ_OWNER, SESSION_HELD,
       SESSION_STABLE, WDOG_BOUND, and ``hb_tally_chk`` (see Deferred pair-read fails):
       PASS_BOUND, DEFER_FIRST_ONLY, REPAIRED_ENTRY
   * - ``fv_port.direct``, ``fv_port.staged``, ``fv_port.twoport``
     - 3 address and 4 data bits, no stages and read latency 1 with active-high pins
       (direct), two stages each way and read latency 2 with the other polarities (staged),
       and a two-port memory with one stage each way, read latency 2 and the polarities of
       staged (twoport)
     - outside test mode, in reset too, every memory pin is the functional pin (the write
       address of a two-port memory included) and the read data goes straight back, no
       window in reset, the window flag only with the request, it rises only after a grant
       sampled high over the request and holds until the request falls, a BIST operation
       at the pins outside test mode raises the port error, a read comes back exactly when
       it was taken at the pins in test mode, and in test mode the chip enable is active
       exactly for an operation at the pins (for a read on a two-port memory) and the
       write enable exactly for a write or complement-write
     - ``hb_port_chk``: FUNCTIONAL_PINS, READ_COPY, RESET_FUNCTIONAL,
       WINDOW_NEEDS_REQUEST, WINDOW_NEEDS_GRANT, WINDOW_HOLDS, PORT_ERROR,
       RETURN_FROM_TEST, CHIP_ENABLE, WRITE_ENABLE
   * - ``fv_safe.tiny``
     - 2 memories of 4 words, SAFE_GNT_TO below 16
     - at most one request, raised only over a low grant and only while the manager holds
       the engine, engine commands only while it holds the engine, a check or march starts
       only on a window that a high grant over the request opened, without a grant the
       request falls between SAFE_GNT_TO and SAFE_GNT_TO + 4 cycles after it rose
     - ``hb_safe_chk``: a_req_one_hot, a_req_one_memory, a_req_after_gnt_low,
       a_req_held, a_commands_held, a_command_in_window, a_gnt_timeout_late,
       a_gnt_timeout_early
   * - ``fv_bira_lane.tiny``
     - one lane of 4 rows and 4 bits, one spare row and one spare column, no stages and
       read latency 1 (a queue of 6 entries)
     - the lane holds before the queue can overflow, the credits equal the queue depth less
       the reads in flight, the word in the filter, the filter drop and the queue, a hold
       only with a backlog, every accepted word is dropped or queued and every queued word
       reaches the step once, a word leaves the queue only into stage 1 or once the lane is
       unrepairable, a dropped word has a cover for each failing bit, and the lane's fail
       flag is set exactly by a fail that entered the analysis and its deferral flag exactly
       by a deferred one
     - ``hb_bira_lane_chk``: a_no_overflow, a_credit_sum, a_hold_backlog, a_word_once,
       a_pop_to_step, a_drop_covered, and for the deferral flag DEFER_FLAG of
       ``hb_defer_chk``, which is bound into ``hb_lane`` (see Deferred pair-read fails)
   * - ``fv_release.rlat2``
     - 1 memory of 64 words (16 rows of 4 columns, read latency 2, two stages each way),
       SAFE_PERIOD below 4, SAFE_GNT_TO below 16
     - once the manager sees the grant low inside the window, the request falls within
       2N+64 = 192 cycles
     - ``hb_safe_chk``: a_release_bound

Each harness assumes what the neighbouring units guarantee, as listed here, besides the size
limits of the table:

* ``fv_log``: a logged session holds one memory, and a lane hands over a record only
  while ``log_credit_free`` is not zero. The solver picks one record to follow, which
  enters while no valid entry holds its SEQ.
* ``fv_xing``: the front end starts an access only while ``tx_far_up`` is high, and the
  server answers only a granted request. Both resets pass a reset synchronizer as in
  ``hb_acc``. In ``hold`` and ``resets`` the sender clock runs no faster than the receiver
  clock, and in ``hold`` the BIST-domain reset changes only at sender clock edges, so it
  lasts at least one sender cycle.
* ``fv_sched``: the register file accepts a command one cycle before its pulse, only while
  the engine is free, and shows it on ``acc_cmd_pend`` in both cycles. The sequencer ends
  only a session it was started on, a lane sets its window only over a request of the
  cycle before, and WDOG holds still during a run. The lanes' deferral flags are free.
* ``fv_port``: the scheduler's power-on flag is low in reset.
* ``fv_safe``: the scheduler grants a raised claim once, and a lane sets its window in the
  cycle after it saw the grant high over the request and keeps it until the request falls.
* ``fv_bira_lane``: a read reaches the compare a fixed number of cycles after it issues, a
  pass starts with no read in flight, the repair table holds still after the first cycle,
  and a failing read has a failing bit. Whether a failing read is a deferred pair read is
  free, and such a read gives its credit back as a clean read, as in ``hb_lane``.

* ``fv_release``: the harness holds ``hb_safe``, ``hb_seq`` and the lane of the one memory,
  so only the scheduler is assumed. It grants a raised claim once, only while the sequencer
  is idle, and while the manager holds the engine it passes on the manager's memory and
  transparent March C-. The program store returns any value on its read ports, which only
  widens the proof, because in-field tests run from the ROM. The owner's grant and the read
  data are free.

The count proofs of the fuse controller need facts about the load walk that the solver did
not find on the large table within several minutes, so the harness states them as lemmas and
proves them with the counts: before the table is loaded USED equals the index of the
record being read, and it is zero while the controller is idle, the load states occur
only before the table is loaded and the append states only after, and during an append it
is the record index, or the record index plus one once a read-back of the record has shown
a 1 bit. The harness's flag for a read of record USED that returned a 1 bit is clear before
the table is loaded, is clear outside the check state unless USED has just moved, and in
the check state equals the registered read-back word being non-zero for record USED. These
lemmas name internal registers and have no checker rule. With them 4-induction closes the large build
in under a minute, and the table rules of the large build are proved by
``fv_fuse.large`` on their own.

The repair chain's counts did not close by themselves in several minutes at the small size,
because the walk counts memories, spares and bit positions rather than shifts. The harness
therefore computes how many chain bits the walk has passed from its memory, spare and
position registers and the memory table, and states for every phase where the pin counts
and the cycle count stand against that number. In the first shift, for example, the shifts
seen at the pins are the bits walked less the one or two still in the two register stages,
and the cycle count is the bits walked plus one. With these lemmas the whole harness is
3-inductive, and the large build's 904-bit chain closes in a few seconds. The scheduler
is assumed to start a broadcast only while the chain is idle (START_IDLE).

The wait before a pulse closes the same way with one lemma: while the controller is in its
bit state, its own wait count equals the number of cycles the bit has been due. Because the
rule needs nothing from the table, the large build proves it as quickly as the small one.

The LOG_WAIT timing is checked in simulation only.

The release bound needs lemmas for the same reason as the repair chain. The restore runs
over up to N addresses, so the cycles left depend on how far it has walked. The harness
counts the cycles of the release and, separately, those of the restore and of the lane's
drain, and states where each phase stands:

* In the self-check the release has lasted at most one cycle more than the check's own wait
  count, which ends at 31.
* In the march the sequencer leaves RUN or PAUSE within one cycle of the release, the
  address generator is busy for at most 6 cycles, the port for at most 18 and the lane for
  at most 20, and the stop lasts at most 33 cycles in all.
* While the lane issues, the restore has lasted at most 2 + 2k cycles, where k is the count
  position of the next address in the element's order (N once a restore to the end has
  wrapped), and a restore that ends at the cut never passes it.
* The drain takes at most 12 cycles, and the manager stays in its restore state for at
  most 2N + 18 cycles.

Together these keep the count at or below 2N + 52 cycles, under the bound of 2N + 64 = 192. The other
lemmas tie the manager to the sequencer and the lane. The sequencer runs only while the
manager is in its march, an idle sequencer has no element or abort in flight, the lane's
element tag equals the sequencer's unless an element is in flight, an in-field test has no
log or analysis, and the lane restores only while the manager is in its restore state.
Like the fuse lemmas they name internal registers and have no checker rule. With them the
harness is 12-inductive. The bound is also
checked in simulation by ``hb_safe_chk`` in every top-level test, the ``safe_*`` tests
among them.

Every new property was shown able to fail. For each, one line of the RTL was changed in a
copy of the tree under ``build/faults``, never in the project, and the task was run on the
copy. Every run below ended FAIL with a counterexample on the property named.

.. list-table::
   :header-rows: 1

   * - task
     - planted fault
     - first property to fail
   * - ``fv_log.tiny``
     - the mux-stage flag also holds itself (``rec_fail_s2``)
     - a write for every accepted record and none without one
   * - ``fv_log.tiny``
     - the first free slot is always slot 0
     - LOG_STATUS.COUNT (the picked record is overwritten)
   * - ``fv_log.tiny``
     - every record's MEM field is 0
     - the picked record keeps its slot, its SEQ and its fields
   * - ``fv_log.tiny``
     - NEXT steps by 2
     - SEQ counts the accepted records
   * - ``fv_log.tiny``
     - window word 1 returns word 0
     - a window read of the picked record
   * - ``fv_log.tiny``
     - a free is not taken off COUNT
     - LOG_STATUS.COUNT
   * - ``fv_xing.steady``
     - the response register loads the payload
     - the done carries its own response
   * - ``fv_xing.steady``
     - a served request goes back to pending
     - latched exactly once, served once
   * - ``fv_xing.steady``
     - the payload pins follow the unregistered input
     - the payload is delivered
   * - ``fv_xing.steady``
     - the receiver never leaves idle
     - the receiver within 3 edges
   * - ``fv_xing.steady``
     - the sender keeps the request after its done
     - the sender within 3 edges
   * - ``fv_xing.hold``
     - the response register loads the payload
     - the done carries its own response
   * - ``fv_xing.hold``
     - the acknowledge ignores ``rx_withdrawn_q``
     - the done carries its own response
   * - ``fv_xing.resets``
     - the acknowledge ignores ``rx_withdrawn_q``
     - the done carries its own response
   * - ``fv_xing.resets``
     - the echo is not set by the BIST reset (the sender as it was before the fix below)
     - the done carries its own response
   * - ``fv_sched.small``
     - the claim is granted whatever the owner
     - a grant only to a free engine
   * - ``fv_sched.small``
     - the lane mask ignores the in-field client
     - the manager's lanes while it holds the engine
   * - ``fv_sched.small``
     - the requests stay up at the end of a session
     - the scheduler starts nothing while the manager holds the engine, requests only
       during a manufacturing run
   * - ``fv_sched.small``
     - the requests drop with an abort while the sequencer runs
     - a running session keeps its memories requested
   * - ``fv_sched.small``
     - the watchdog expires one count later
     - ERR.WDOG within 3 cycles
   * - ``fv_safe.tiny``
     - the whole mask is taken as the memory
     - at most one request
   * - ``fv_safe.tiny``
     - the request rises over a high grant
     - a request only over a low grant
   * - ``fv_safe.tiny``
     - the claim is low while the request is up
     - a request only inside the claim
   * - ``fv_safe.tiny``
     - a window opened on a low grant starts the test
     - a check or march only on a granted window
   * - ``fv_safe.tiny``
     - the skip comes 4 cycles late
     - the grant timeout, late bound
   * - ``fv_safe.tiny``
     - the skip comes 4 cycles early
     - the grant timeout, early bound
   * - ``fv_port.staged``
     - a BIST operation outside test mode drives the chip enable
     - functional pins outside test mode
   * - ``fv_port.direct``
     - the window flag is set without a grant
     - the window rises only after a grant
   * - ``fv_port.direct``
     - the window flag stays after the request fell
     - the window only with the request
   * - ``fv_port.staged``
     - a read taken outside test mode comes back
     - a read comes back only when taken in test mode
   * - ``fv_port.direct``
     - the port error ignores the power-on test mode
     - the port error
   * - ``fv_port.twoport``
     - the write address follows the BIST operation outside test mode too
     - functional pins outside test mode
   * - ``fv_port.twoport``
     - the write address takes the functional read address outside test mode
     - functional pins outside test mode
   * - ``fv_port.twoport``
     - the read enable is active for every operation at the pins
     - the enables in test mode
   * - ``fv_port.staged``
     - the write enable is active for every operation at the pins
     - the enables in test mode
   * - ``fv_fuse.small``
     - a pulse is given whatever ``fuse_busy``
     - a pulse only over a low ``fuse_busy``
   * - ``fv_fuse.small``
     - the time-out comes one cycle later
     - a busy still high ends the append
   * - ``fv_fuse.small``
     - USED steps by 2 in the load
     - the load lemma
   * - ``fv_fuse.small``
     - an append may use one record past the last
     - USED at most the record count
   * - ``fv_fuse.small``
     - BAD steps by 2
     - BAD at most USED
   * - ``fv_fuse.small``
     - USED steps at the first pulse of a record
     - USED moves only after a read of record USED returned a 1 bit
   * - ``fv_fuse.small``
     - USED steps at every read-back, blank or not
     - USED moves only after a read of record USED returned a 1 bit
   * - ``fv_fuse.small``
     - USED never steps in an append
     - a read with a 1 bit is counted before the next pin operation
   * - ``fv_fuse.small``
     - read-backs go to the next record
     - pins reach only record USED or the one below
   * - ``fv_fuse.small_due``
     - the wait before a pulse times out one cycle later
     - a due bit waits at most 256 cycles
   * - ``fv_fuse.small_due``
     - the wait before a pulse times out one cycle earlier
     - the wait ends with its pulse or with ERR.FUSE at the time-out
   * - ``fv_fuse.small_due``
     - the wait before a pulse never times out
     - a due bit waits at most 256 cycles
   * - ``fv_fuse.small_due``
     - the wait count is not cleared when the next bit is taken after a pulse
     - the wait ends with its pulse or with ERR.FUSE at the time-out
   * - ``fv_rchain.small``
     - every row field is one bit short
     - exactly sum(LEN) shifts before ``rep_update``
   * - ``fv_rchain.small``
     - the update state goes straight to the second shift
     - ``rep_capture`` in the cycle after ``rep_update``
   * - ``fv_rchain.small``
     - the second shift starts at bit 1 of the first field
     - exactly sum(LEN) shifts before the done pulse
   * - ``fv_rchain.small``
     - the drain counter never advances
     - busy for at most 2 sum(LEN)+16 cycles
   * - ``fv_bira_lane.tiny``
     - a clear gives the lane one credit more than the queue depth
     - the credit sum
   * - ``fv_bira_lane.tiny``
     - the filter ignores the "more" flag of a word
     - a dropped word has a cover for each failing bit
   * - ``fv_bira_lane.tiny``
     - the queue also pops while stage 2 holds a step
     - a word leaves the queue only into stage 1
   * - ``fv_bira_lane.tiny``
     - the filter takes any stored cell of the word's row as the word's cell
     - a dropped word has a cover for each failing bit
   * - ``fv_release.rlat2``
     - the restore issues one address at a time (``RS_RD0`` always goes on to ``RS_GAP``),
       so it takes three slots per address
     - the restore at two slots per address (a lemma), see below

In the induction tasks themselves these faults end undecided (UNKNOWN), because the base
case of 3 steps is too short to reach them and the induction step then fails on a lemma.
``make formal`` counts that as a failure. To see the property itself fail, each fault was
also run as a bounded check on a copy of the harness without its lemmas, and each ended
FAIL with a counterexample from reset on the property named. For the repair chain this
took a depth of 140 to 150 steps on the small build. For the fuse wait the copy also
shortened ``HB_FUSE_PGM_TIMEOUT`` to 16 in ``hb_defs.vh``, which the controller and the
harness both take, so that a depth of 60 reaches the time-out, and the same copy without a
fault passed that depth.

The pop fault of ``fv_bira_lane`` first proved, because the harness counted every pop as a
word taken by the step. We added the rule that a word leaves the queue only into stage 1,
in the harness and as a_pop_to_step in the checker, and the fault now fails on it.

The release fault also ends undecided in ``fv_release.rlat2`` itself, where the induction
step fails on the restore lemma. A bounded check of the harness with its lemmas on the
faulty copy (``abc bmc3``) ended FAIL at step 103 on that lemma. The release there cuts
element 1 after two addresses, and the second address of the restore starts one slot late.
The bound itself breaks only after a restore of more than about 50 addresses, several
hundred steps from reset. A bounded check of the bound alone on the same copy reached 215
steps in 4 minutes without a failure and was stopped there.

Two of these faults say more about the property than about the design. Moving the skip
of ``fv_safe`` one cycle early still proves, because the specification allows the request
to fall anywhere in a window of 4 cycles. Removing the window flag from ``window_open``
was first caught by the early bound of the grant timeout rather than by the window rule,
so the window rule is shown able to fail by the fault that starts the test on a window
opened over a low grant. On
``fv_fuse.large_counts`` the last two faults end undecided (UNKNOWN) rather than failed,
because 4 steps from reset are too few to reach them and the induction step then fails.
``make formal`` counts that as a failure.

The crossing task with free resets (``fv_xing.resets``) first failed. Its counterexample
needed resets of the BIST domain that start and end between two sender clock edges:

#. A short reset of the BIST domain drops the receiver's link while the sender's
   synchronized copy of the link still shows an older level. After the reset the receiver
   raises its link as soon as its echo synchronizer shows the sender's echo low, and that
   echo is older than the sender's present view of the link.
#. The sender loads request A on a link it believes up, and the receiver latches A.
#. The sender's copy of the link then shows the drop, so it withdraws A with ``tx_abort``
   (PSLVERR on APB). The receiver serves A anyway. Its request synchronizer still shows A
   high when the server finishes, so ``rx_withdrawn_q`` stays low and the acknowledge
   rises.
#. The sender has meanwhile loaded request B, 4 of its cycles after the last reset was
   released. It takes the acknowledge of A as its own and completes B with A's response,
   and the receiver then serves B's payload with no request waiting for it.

By the specification B is served normally with its own response. The sender now sets its
echo from the BIST reset pin through its far-reset synchronizer (see Clock crossings in
the design notes), so the receiver never raises its link on an echo from before its own
reset. With that change all three ``fv_xing`` tasks are proved, and ``fv_xing.resets``
is part of ``FORMAL_TASKS``. It took between 11 s and 19 s in runs beside one or two other
tasks, and the whole-target timings above were taken before it was added.

To make sure the proof is not won by a crossing that never completes after a short reset,
a copy of the harness under ``build`` added two cover statements, and ``smtbmc`` reached
both: a done after a BIST-domain reset pulse that no sender edge sampled (step 31), and a
done after two such pulses (step 32). The checker rule a_response_for_waiting was checked
the same way. Written as an immediate assertion in a copy of the harness, with the
harness's own done assertion taken out, it failed on the sender from before the fix and
was proved on the fixed one, in ``resets`` and in ``hold``.

Equivalence of text changes
---------------------------

A change that must leave the logic as it is, such as a file split, a shared include or a
renamed wire, is proved equal to the RTL before it with ``make equiv``. The target reads
``rtl/`` of a named revision and of the working tree with one build's memory table and one
top module, synthesizes each side, and proves each side's netlist against the other side's
RTL with the equivalence checker, so the claim holds both ways. Registers are matched
freely, because synthesis drops constant and merged registers. Every output is compared on
every input sequence, the resets included, with the reference free to power up in any
state, so a changed reset value fails as well. With more than one clock the control rule
is off, as in the proof of the routed netlist, so glitches on clocks and resets and the
clock crossings are not judged. The target passes only when both proofs close, and a
difference, a budget that runs out or a tool that cannot run fails it. It is not part of
CI. Its variables and files are listed in ``tools/README.rst``. For example::

   make equiv EQUIV_REF=d003b9d EQUIV_BUILD=small
   make equiv EQUIV_REF=d003b9d EQUIV_BUILD=large EQUIV_TOP=hb_bira_alloc
   make equiv EQUIV_REF=d003b9d EQUIV_BUILD=large EQUIV_TOP=hb_bira_lanes \
     EQUIV_FILES=dv/equiv/hb_bira_lanes.v

The top is read with its default parameters, and ``hb_top`` (the default) gives every unit
the parameters of the build. A unit whose parameters come from its instance is proved
through a wrapper that instantiates it as the builds do, read on both sides from the working
tree. ``dv/equiv/hb_bira_lanes.v`` holds ``hb_bira_lane`` and ``hb_bira_spare`` of every
lane of the build with their ``LANE``, each with inputs of its own, so the 32 lanes of the
large build are proved without the rest of ``hb_top``. ``hb_bira_alloc`` takes its sizes
from the memory table alone and is proved as its own top.

The shared includes of the analysis unit were proved this way. The spare and cell counts of
the lane and allocator parts moved into ``rtl/include/hb_bira_params.vh``, ``col_taken``
and ``lowest_at`` into ``rtl/include/hb_bira_funcs.vh``, and ``hb_bira_cells`` and
``hb_bira_order`` lost their ``STORED`` parameter, which every instance set to the same
count. The reference was commit d003b9d. The cell counts are those of the target's own
synthesis, which has no constraints, and both sides gave the same count in every row. The
times are wall seconds on the shared eight-core machine under a load of 30 to 60. A whole
call took 85 s for ``hb_bira_alloc``, 517 s for ``hb_top`` of the small build, 861 s for
``hb_bira_lanes`` of the large build and 1,195 s for ``hb_top`` of large8.

.. list-table::
   :header-rows: 1

   * - build
     - top
     - netlist
     - synthesis of d003b9d and of the tree
     - tree against d003b9d
     - d003b9d against the tree
   * - small
     - ``hb_top``
     - 127,578 cells, 14,484 registers
     - 100 s, 132 s
     - proved, 171 s
     - proved, 114 s
   * - small
     - ``hb_bira_lanes``
     - 7,810 cells, 2,024 registers
     - 3 s, 3 s
     - proved, 6 s
     - proved, 7 s
   * - large8
     - ``hb_top``
     - 329,703 cells, 26,452 registers
     - 339 s, 410 s
     - proved, 242 s
     - proved, 204 s
   * - large
     - ``hb_bira_alloc``
     - 24,037 cells, 1,455 registers
     - 12 s, 14 s
     - proved, 27 s
     - proved, 31 s
   * - large
     - ``hb_bira_lanes``
     - 579,707 cells, 35,919 registers
     - 426 s, 229 s
     - proved, 105 s
     - proved, 101 s

To see that the target can fail, two scratch copies of the tree each took a one-bit change
and were run against d003b9d with ``hb_bira_lanes`` on the small build. One set the reset
value of ``bira_recheck_q`` in ``hb_bira_lane`` to 1, and the other changed the mask of
``lowest_at`` from ``- 16'd1`` to ``- 16'd0``. Neither was proved in either direction
(exit 1, not equivalent, after 103 to 385 s, where the clean tree proved in seconds), and
the target failed both times. The changes were not kept.

The earlier proofs of this kind cannot be rerun from the repository. The file splits of
release 1.0 (the lane analysis into ``hb_bira_lane_queue``, ``hb_bira_lane_step`` and
``hb_bira_lane_pick``, the allocator into ``hb_bira_cells``, ``hb_bira_order`` and
``hb_bira_best``, the scheduler into ``hb_sched`` and ``hb_sched_run``, and the sequencer
into ``hb_seq`` and ``hb_seq_lanes``) and the later timing change of the update step and of
the log count were each proved equal to the module before them by Yosys equivalence runs on
the flattened modules, with shared registers matched and induction closed, at both builds'
tables. Those runs were made from build folders whose scripts were not kept, and they were
not repeated with ``make equiv``.

Gate-level runs
---------------

``make pnr`` runs the synthesized netlist of each laid-out build (small and large8) in the
simulator with the PDK's cell models. The same runs are the target ``make gate-<build>``,
which needs only the synthesis step, so they can be repeated without a layout. Each
result line is added to ``build/pnr/<build>/summary.txt``.

One top-level test of the C++ testbench runs on each netlist: ``regs_reset_small`` on the
small build, and on large8 the test of ``regs_reset_large`` with that line's seed, built
against the large8 memory table (``dv/tb/hb_cfg_large8.h``, selected by
``HB_BUILD_LARGE8``). The testbench checks the table against its own facts of each build,
which for large8 are 8 memories, 4 groups, 2 spare rows, 2 spare columns and 32 log
entries.

``dv/gate/hb_gate_xreset_tb.sv`` then takes the netlist out of reset from an unknown state,
four-state and without timing. It holds every input idle but the write addresses, ties the
memories, repair ports and fuse macro to zero, and checks that every control output
(``tdo_en``, ``pready``, ``pslverr``, ``ready``, ``ready_pass``, ``irq``, ``alarm``,
``rep_shift``, ``rep_update``, ``rep_capture``, ``fuse_rd``, ``fuse_pgm``, ``mem_ce``,
``mem_we``, ``own_req`` and ``own_intact``) is known on every cycle from the fourth cycle of
reset on. ``fn_waddr`` takes
a new random value every cycle, and ``mem_waddr`` must equal it on every cycle from the
fourth of reset to the release and from ``ready`` on, when no memory is in test mode. It
runs twice:

* with ``por_en`` low, for 200 cycles after the release;
* with ``+por_en``, which drives ``por_en`` high, until ``ready`` rises and for 200 cycles
  after. The power-on sequence must read the fuses, pulse ``rep_update`` once, run its
  self-test on the memories and raise ``ready`` within a limit worked out from the memory
  table (10N+64+320 cycles for the deepest memory of each group, four cycles per fuse word,
  the broadcast and 1,024 cycles more). The limit only catches a hang. Because every memory
  reads zero, the self-test fails and ``ready_pass`` ends low, which the run reports but does
  not check.

.. list-table::
   :header-rows: 1

   * - run
     - small
     - large8
   * - top-level test on the netlist
     - ``regs_reset_small`` passes
     - ``regs_reset`` (seed amber) passes
   * - reset from X, ``por_en`` low
     - 46 control outputs known from cycle 4 to 215, ``mem_waddr`` equal to ``fn_waddr`` on
       all 208 cycles checked
     - 46 control outputs known from cycle 4 to 215, ``mem_waddr`` equal to ``fn_waddr`` on
       all 208 cycles checked
   * - reset from X, ``por_en`` high
     - 46 known from cycle 4 to 82,323, ``ready`` 82,107 cycles after the release (limit
       83,600), ``mem_waddr`` equal on all 214 cycles checked
     - 46 known from cycle 4 to 154,193, ``ready`` 153,977 cycles after the release (limit
       156,644), ``mem_waddr`` equal on all 214 cycles checked

These figures were taken on netlists of the present RTL from the synthesis step alone
(``make gate-small`` and ``make gate-large8``), with no layout. The RTL of both builds
reaches ``ready`` on the same cycles in the same testbench. The routed netlists are not
simulated.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator, because the
simulator counts neither. The runner builds the tests named in ``dv/coverage/tests.txt``
with Verilator's line and cover property counters (``run_tests.py --coverage``), runs them
on one worker per core (``COVERAGE_JOBS``) and keeps one ``coverage.dat`` per test.
``dv/coverage/report.py`` then merges the files with ``verilator_coverage``, writes annotated
sources and prints the figures of every RTL file and of the whole RTL. The figures are kept
per memory table, because the two tables elaborate different RTL (spare columns and four
power groups only in the large one). A test counts toward the small figures or the large
ones: a top-level test by its build, large8 with the large build, and a unit test by the
table its file list includes. The runner writes that name into a ``configuration`` file
beside each ``coverage.dat``, and the report merges and annotates each configuration on its
own (``build/coverage/small/annotated`` and ``build/coverage/large/annotated``) and prints
one row per RTL file with both pairs of figures.
The target fails when either configuration is below 90% of its lines or of its branches,
when a cover property of the bound checkers is never reached in either or the data of a
configuration holds none, when a test fails, crashes or leaves no data, and when an
exclusion no longer matches the source. The report reads the same list (``--tests``) and
fails on any listed test without a ``coverage.dat``.

Verilator places a point on every statement block and case item and one on each arm of an
``if`` and of a ``?:``. We count a source line as covered when a point that spans it was hit
in some instance by some test, and a branch as covered when its arm was taken. Case items
count as branches too. Only files under ``rtl/`` are counted, so the bound checkers and the
unit testbenches are left out. The top-level testbench frees its model before it returns,
so coverage builds bind a small module into ``hb_top`` (``dv/coverage/hb_cov_dump.sv``)
whose ``final`` block writes the counters. The unit testbenches write them at ``$finish``.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line with its reason. A line
names a file and either ``*`` for the whole file or the exact text of one source line, and
``to "text"`` extends it to the first later line with that text. The text must be found on
exactly one line of the file, so an edit that changes an excluded line fails the target
until the exclusion is updated. The only exclusions are the constant functions of
``hb_bira_alloc`` and ``hb_sched_pack``, which size parameters at elaboration, so no
simulation runs their lines.

Test set
~~~~~~~~

The test step already runs every line of the test list under the simulator with all bound
checkers, so the coverage step runs only the tests that its figures need. We chose them
from one coverage run of 147 candidates: the 144 tests of the earlier list (every top-level
test of the small build, 44 of large8 and thirteen unit tests) and the small-table unit
tests ``tb_fuse_small``, ``tb_rchain_small`` and ``tb_sched_small``. Tests were picked by the
lines and branches each adds per CPU second of its run (and of its own build, for a unit
test), and then every test whose part the others already reach was dropped again. The list
keeps each figure about a point or more above 90%, so RTL added later has a little room
before a test must be added. Every test in it reaches something that no other test in it
reaches, and ``report.py --unique`` prints how much.

.. list-table::
   :header-rows: 1

   * - group
     - tests
     - why they are there
   * - large8 top level
     - 9
     - ``repair_smoke_fuse_large8`` alone takes a run through analysis, the spare test, repair
       and the fuse append. The others reach the register file, the TAP, the log and the
       in-field manager
   * - small top level
     - 18
     - ``fuse_append_small`` reaches most of the fuse controller, ``builtins_small`` and
       ``npsf_patterns_small`` the ROM, and the ``cover_*`` tests the sequencer's nested loops
       and the early aborts
   * - unit tests
     - 4
     - ``tb_seq`` gives the sequencer's elements, loops and built-in programs at the large
       table for less CPU than the top-level program tests. ``tb_bira_alloc_small``,
       ``tb_safe`` and ``tb_sched_small`` add 12 small branches of the allocator, the in-field
       manager and the scheduler

``dr6_resets`` is the only top-level test of either build that reaches ``c_request_withdrawn``
(``tb_tap`` reaches it too, in the large configuration), so each configuration keeps it.

With every candidate counted the small figures were 93.6% of lines and 91.2% of branches,
and the large ones 99.6% and 98.3%. Beyond the list the small build gains only one branch of
``tb_fuse_small`` and one of ``tb_safe_lane``, whose build alone took about 460 CPU seconds.
The large figures lose what only the left-out tests reach. Most of it is the scheduler's
packing of several groups under the power budget (23 branches of ``hb_sched_run``, all
reached by ``tb_sched``), the fuse busy time-out and the walk over a second spare
(``tb_fuse``), a few TAP paths, and rarer arms of the lane analysis that ``tb_bira_lane``,
``repair_maps_large8`` and ``log_repair_large8`` reach.

The candidate run was made at four workers on a machine loaded many times over, and took
6,391 CPU seconds there. Its costliest items were the builds of large8 (743 CPU seconds),
``tb_safe_lane`` (463), ``tb_log`` (393), ``tb_bira_lane`` and ``tb_safe_large`` (309 each),
and the runs of ``log_repair_large8`` (405, and 872 s of its 900-second limit),
``log_fill_large8`` (258) and ``log_abort_large8`` (203). The build of ``tb_log_large``, whose
testbench carries all 32 lanes of the large table, ran past the runner's 1,800-second build
limit and is not among the candidates counted above. The large figures of the earlier list,
which counted it, were the same as those of the candidate run without it.

The large build's own top-level tests are left out, because its coverage build of 32 lanes
did not finish within the runner's one-hour build limit. The large8 build has the same
lanes, spares and groups with eight memories. Eight repair tests name memories by their
large-build numbers (up to 29), so they do not run on large8.

To choose again after an RTL change, we write a list of every candidate, run it with
``make coverage COVERAGE_TESTS=<list>``, and weigh the counts of ``report.py --unique`` on its
data against the CPU seconds of each ``BUILT`` and ``PASS`` line.

Builds
~~~~~~

Compiling the counted C++ takes most of a coverage run, so the coverage builds use their own
optimization. Everything is compiled with -O1, except the set-up code (constructors and the
registration of every coverage point), which runs once and is compiled with -O0. A build of
large8 timed file by file on a quieter machine took 385 CPU seconds, of which the generated
model took 189 at -O1, its set-up code 53 at -O0, the testbench and the reference model 75,
Verilator's runtime 12 and the conversion about 45. With -O0 for everything the small build
took 147 CPU seconds in place of 180, but a run of ``fuse_append_small`` was still going after
48 CPU seconds against 9.6 at -O1, so the top-level builds stay at -O1. Turning the counters
off in the bound checkers and the unit testbenches, whose lines are not counted anyway, saved
only 4% of the small build, and we left them on.

A unit test may also ask for -O0 after its name in ``dv/coverage/tests.txt``. The four in the
list do, because each runs for a second or two. ``-fno-gate`` turns off Verilator's gate pass
for a unit build. It served ``tb_tap`` while that test was in the list, where the pass took
390 of the 415 s of its conversion with the counters, and the run gave the same points and
counts without it (checked on one seed). The runner prints a ``BUILT`` line with the wall and CPU seconds of
every build.

The in-field unit testbenches and ``tb_log`` first ran under the simulator only, and four
habits of theirs needed changing for Verilator 5.052. They are best avoided in every
testbench:

- Two non-blocking assignments to one signal in the same time step, made from tasks that
  wait on the clock, were committed in the wrong order, so a word sent right after another
  one was dropped and every signature compare failed. A task now makes one assignment per
  signal and edge.
- A ``wait`` on a function call never wakes, because Verilator does not look inside the
  function for the signals to watch. The testbench samples the condition at the clock.
- A task inside a generate block cannot reach an instance of that block by name. The memory
  model of ``tb_safe_lane`` now keeps its own copy of the contents and counts the changed
  words itself.
- A reset that is low from time zero has no falling edge, so under Verilator the
  asynchronous resets act only at the first rising clock edge, and a monitor that samples
  that edge sees the random start state. ``tb_log`` failed this way with "lane N access with
  no element", because the chip enable of a lane without output stages comes straight from a
  random address generator flop. The simulator starts from unknown values, and an unknown
  chip enable is not an access there, so the test passed. The reset of ``tb_log`` now falls
  at 1 ns, before the first clock edge, as in the top-level testbench.

Results
~~~~~~~

The figures below come from one ``make coverage COVERAGE_JOBS=6`` from an empty build folder,
on a machine that other work was also using. It took 426 s and 991 CPU seconds (user and
system time of the whole target): 788 in the six builds (large8 425, small 173, the four unit
tests 190) and about 200 in the 31 runs, of which the nine large8 runs took 162. The large8
build (347 s) and the large8 runs after it (the longest 76 s) set the wall time. With the
earlier list the step took 2,669 s and 9,427 CPU seconds in the last full CI run.

.. list-table::
   :header-rows: 1

   * - configuration
     - tests
     - lines
     - branches
     - cover properties
   * - small
     - 21
     - 3,014 of 3,238 (93.1%)
     - 1,096 of 1,204 (91.0%)
     - 3 of 3
   * - large
     - 10
     - 3,169 of 3,253 (97.4%)
     - 1,128 of 1,212 (93.1%)
     - 3 of 3

The cover properties are ``c_held_then_served`` and ``c_error_response`` in ``hb_apb_chk`` and
``c_request_withdrawn`` in ``hb_xing_chk``. The large line total is one lower than with every
candidate, because a line of ``hb_bira_lane`` (the ``g_new_col`` loop) carries a point only in
the unit build of ``tb_bira_lane``. Each test reached exactly the same points in this run as in
the candidate run. The files below 100% in either configuration are these:

.. list-table::
   :header-rows: 1

   * - file
     - small lines
     - small branches
     - large lines
     - large branches
   * - ``rtl/acc/hb_regs.v``
     - 148 of 148 (100.0%)
     - 63 of 63 (100.0%)
     - 148 of 148 (100.0%)
     - 61 of 63 (96.8%)
   * - ``rtl/acc/hb_tap.v``
     - 97 of 101 (96.0%)
     - 77 of 82 (93.9%)
     - 97 of 101 (96.0%)
     - 73 of 82 (89.0%)
   * - ``rtl/acc/hb_xing_rx.v``
     - 27 of 27 (100.0%)
     - 23 of 24 (95.8%)
     - 26 of 27 (96.3%)
     - 22 of 24 (91.7%)
   * - ``rtl/bira/hb_bira_alloc.v``
     - 139 of 140 (99.3%)
     - 48 of 50 (96.0%)
     - 140 of 140 (100.0%)
     - 47 of 50 (94.0%)
   * - ``rtl/bira/hb_bira_best.v``
     - 54 of 55 (98.2%)
     - 17 of 18 (94.4%)
     - 51 of 55 (92.7%)
     - 16 of 18 (88.9%)
   * - ``rtl/bira/hb_bira_cells.v``
     - 76 of 84 (90.5%)
     - 8 of 12 (66.7%)
     - 84 of 84 (100.0%)
     - 11 of 12 (91.7%)
   * - ``rtl/bira/hb_bira_lane.v``
     - 43 of 49 (87.8%)
     - 6 of 10 (60.0%)
     - 44 of 48 (91.7%)
     - 8 of 10 (80.0%)
   * - ``rtl/bira/hb_bira_lane_pick.v``
     - 100 of 125 (80.0%)
     - 15 of 26 (57.7%)
     - 125 of 125 (100.0%)
     - 26 of 26 (100.0%)
   * - ``rtl/bira/hb_bira_lane_queue.v``
     - 65 of 76 (85.5%)
     - 16 of 20 (80.0%)
     - 75 of 76 (98.7%)
     - 18 of 20 (90.0%)
   * - ``rtl/bira/hb_bira_lane_step.v``
     - 184 of 255 (72.2%)
     - 16 of 38 (42.1%)
     - 253 of 255 (99.2%)
     - 34 of 38 (89.5%)
   * - ``rtl/bira/hb_bira_order.v``
     - 64 of 72 (88.9%)
     - 17 of 22 (77.3%)
     - 67 of 72 (93.1%)
     - 22 of 22 (100.0%)
   * - ``rtl/bira/hb_bira_spare.v``
     - 160 of 190 (84.2%)
     - 26 of 46 (56.5%)
     - 188 of 190 (98.9%)
     - 42 of 46 (91.3%)
   * - ``rtl/bira/hb_bira_word.v``
     - 19 of 48 (39.6%)
     - 0 of 8 (0.0%)
     - 63 of 64 (98.4%)
     - 13 of 16 (81.2%)
   * - ``rtl/hb_top.v``
     - 16 of 18 (88.9%)
     - 13 of 16 (81.2%)
     - 16 of 18 (88.9%)
     - 12 of 16 (75.0%)
   * - ``rtl/lane/hb_addr_map.v``
     - 13 of 13 (100.0%)
     - 14 of 14 (100.0%)
     - 13 of 13 (100.0%)
     - 13 of 14 (92.9%)
   * - ``rtl/lane/hb_agen.v``
     - 80 of 80 (100.0%)
     - 34 of 34 (100.0%)
     - 77 of 80 (96.2%)
     - 34 of 34 (100.0%)
   * - ``rtl/lane/hb_cmp_lane.v``
     - 22 of 22 (100.0%)
     - 7 of 8 (87.5%)
     - 22 of 22 (100.0%)
     - 7 of 8 (87.5%)
   * - ``rtl/lane/hb_safe_lane.v``
     - 123 of 124 (99.2%)
     - 54 of 56 (96.4%)
     - 123 of 124 (99.2%)
     - 55 of 56 (98.2%)
   * - ``rtl/repair/hb_fuse.v``
     - 218 of 231 (94.4%)
     - 59 of 62 (95.2%)
     - 205 of 231 (88.7%)
     - 55 of 62 (88.7%)
   * - ``rtl/repair/hb_rchain.v``
     - 112 of 117 (95.7%)
     - 28 of 29 (96.6%)
     - 112 of 117 (95.7%)
     - 27 of 29 (93.1%)
   * - ``rtl/safe/hb_safe.v``
     - 258 of 260 (99.2%)
     - 99 of 102 (97.1%)
     - 256 of 260 (98.5%)
     - 96 of 102 (94.1%)
   * - ``rtl/sched/hb_sched_pack.v``
     - 56 of 56 (100.0%)
     - 11 of 12 (91.7%)
     - 55 of 56 (98.2%)
     - 12 of 12 (100.0%)
   * - ``rtl/sched/hb_sched_run.v``
     - 245 of 248 (98.8%)
     - 99 of 106 (93.4%)
     - 230 of 248 (92.7%)
     - 78 of 106 (73.6%)
   * - ``rtl/seq/hb_seq.v``
     - 241 of 245 (98.4%)
     - 104 of 104 (100.0%)
     - 245 of 245 (100.0%)
     - 104 of 104 (100.0%)

Most of what the small configuration misses is the spare-column logic of the lane analysis
(``hb_bira_lane_step``, ``hb_bira_lane_pick`` and ``hb_bira_word``), of the spare test
(``hb_bira_spare``) and of the allocator. Its statements are elaborated, but the small table
has no spare column, so their loops never iterate and their arms are never taken. No
exclusion is taken for them.

In the large configuration, besides what only the left-out tests reach (see Test set), the
``default`` arms of state machines that no state encoding reaches stay uncovered (for example
in ``hb_rchain`` and ``hb_safe_lane``), and so do the capture of a port error in ``hb_engine``,
which only a test access in functional mode would raise, and the repair chain's error
capture, which ``chain_readback`` reaches on the small build only. These stay in the count.

Mutation table
--------------

``make mutants`` checks that the tests catch real faults. ``dv/mutants.txt`` holds 42
one-line faults of the RTL. Thirty of them are drawn rows, shared among the units by size and
split evenly between control logic (state, handshakes, flags, timers and counters of
progress) and data logic (addresses, data, compares, fields and counts of results). Six more
were drawn from the lines that the two-port register files changed (see Rows of the two-port
feature), and four from those of the deferred pair-read fails (see Rows of the deferred
pair-read fails). The other two are returned rows of an earlier table, described below, which count
in no share. A
unit's size is the number of non-blank, non-comment lines of its files, without the
generated ``hb_seq_rom.v``, and the shares of the 30 drawn rows are taken by largest
remainder:

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - rows
     - control
     - data
   * - acc
     - ``rtl/acc/*.v``
     - 6
     - 3
     - 3
   * - seq
     - ``hb_seq.v``
     - 2
     - 1
     - 1
   * - agen
     - ``hb_agen.v``, ``hb_addr_map.v``, ``hb_addr_scramble.v``
     - 1
     - 0
     - 1
   * - dgen
     - ``hb_dgen.v``
     - 0
     -
     -
   * - port
     - ``hb_port.v``
     - 1
     - 0
     - 1
   * - cmp
     - ``hb_log.v``, ``hb_cmp_lane.v``
     - 1
     - 1
     - 0
   * - bira
     - ``rtl/bira/*.v``
     - 5
     - 2
     - 3
   * - fuse
     - ``hb_fuse.v``
     - 2
     - 1
     - 1
   * - rchain
     - ``hb_rchain.v``
     - 1
     - 1
     - 0
   * - sched
     - ``rtl/sched/*.v``
     - 3
     - 2
     - 1
   * - safe
     - ``hb_safe.v``, ``hb_safe_lane.v``
     - 3
     - 2
     - 1
   * - lane
     - ``hb_lane.v``, ``hb_lane_port.v``
     - 2
     - 1
     - 1
   * - top
     - ``hb_top.v``, ``hb_engine.v``, ``hb_repair.v``
     - 3
     - 1
     - 2
   * - lib
     - ``rtl/lib/*.v``
     - 0
     -
     -

Every unit has passing tests and its full share in the table, so no unit's share is still to
come. The first table was drawn on commit 4812e1e with the seed ``tamarisk``, from a few
units only, and was later redrawn by unit size on commit 241db62. Five rows of the first
draw (m08, m09, m19, m26 and m32) were kept and count against the shares of acc, fuse and
cmp. The other 25 drawn rows come from the redraw, which took them with ``shuf`` from the
assignment and condition lines of each unit, one unit at a time with the seed ``heron``, in
order while their kind still had room. The header of the table gives both commands, the
files of each unit and every line that was skipped and why. One drawn row was rewritten
since, because the line it drew has moved: m107 flips the same order choice in
``hb_addr_map.v``, which took over the stepping of ``hb_agen.v``. m123 and m124 keep their
text and name ``hb_engine.v``, where the split of ``hb_top`` moved the port error capture.
Each row gives the file, the exact old text, which must occur once in the file, the new text
and the test that must catch the fault. A unit's own testbench is the test wherever one
reaches the line, and the rows of the top unit use the shortest top-level test that runs the
line (``log_empty_small`` and ``chain_readback_small``).

The redraw also dropped two rows of the first table, m12 and m62, which had survived their
test and were only waived. Both are reset values of ``hb_fuse`` registers. They are back at
the end of the table as returned rows, with their places and faults of the first draw, and
each is now proved equivalent (see below). A returned row carries ``returned:`` and its
origin. It is run and counted like any other row but belongs to no share.

These are deliberate bugs. ``dv/mutants.py`` copies ``rtl``, ``dv`` and ``tools`` to
``build/mutants/<row>/``, applies the row there and runs the row's test in the copy with the
simulator. The checked-in RTL is never changed. Every named test first runs on a clean copy,
and a row whose test fails there is an error. The top-level binaries of the faulty copies are
built as soon as the clean binary of their build is done, so that they take its testbench
objects from the compiler cache, and the faulty tests start only when every clean run has
finished. A row is killed when its test fails in the copy. For a unit test that means the
testbench reached its summary line and reported a failure or a failed assertion, and for a
top-level test a FAIL verdict, which includes the cycle watchdog. A build error, a time-out of
the runner, a crash without a verdict and an old text that is missing or found twice are
errors, never kills. A surviving row may name a job after ``equivalent:`` that proves the
faulty copy equal to the clean one, and at most two rows may carry ``waived:`` with a reason.
The run ends with the counts per unit and per kind, returned rows included, and
``make mutants`` fails on any other survivor, on any error and on a table whose drawn rows do
not match the shares above.
``MUTANT_JOBS`` sets the number of workers and defaults to the number of cores.

Faults in a reset value are proved with SymbiYosys miters, because eqy pairs the registers
of both designs by name and starts each pair equal but free, so such a fault can never look
equivalent to it. A miter places the clean and the faulty module side by side with shared
inputs, asserts reset in the first step and proves with ``abc pdr`` that the outputs stay
equal. ``dv/equiv/tap_miter.sby`` does this for the TAP, with each copy behind its own reset
synchronizer and crossing sender as in ``hb_acc``. The TAP works on both edges of TCK, so that job runs with ``multiclock on``,
and TCK, ``trst_n``, the far reset and every crossing input are free inputs. The sender's
payload flops have no reset and differ between two clean copies until they are first
loaded, and the receiver reads them only while a request is up, so the miter compares the
payload from the first request on. TDO, its enable, the request and the echo are compared
in every step. mcy would need this same miter as its test script, so the job is written for
SymbiYosys directly. Placed
against a copy whose Test-Logic-Reset loads BYPASS instead of IDCODE, a fault that a DR
scan shows, the same job finds a difference after 13 steps.

Two more reset faults sit in modules that are too large for such a pair. ``abc pdr`` had not
decided a whole ``hb_seq`` pair after ten minutes, and a whole ``hb_lane`` pair took four
minutes for lane 1 alone, so we cut these proofs down to the logic that the faulty register
reaches within one cycle. ``dv/equiv/seq_miter.sby`` and
``dv/equiv/lane_miter.sby`` first set the register's reset value alike in both copies and
check that the copies are then structurally equal, so the job fails on a fault anywhere
else. Next they check which flops and outputs the register reaches within a cycle, and they
fail if that set ever changes. For ``seq_win_param_data_s1`` it is the output
``seq_win_rdata`` alone. For ``lane_bc_iter_s0`` it is the address generator's
``agen_row_s1`` and the data generator's ``dgen_data_s1``, in each of the eight lanes of the
small build. On the two-port lanes 4 and 5 it also reaches the partner's row register and
word, and the address generator's decision whether a pair's secondary access happens
(``pair_second``), which decides whether the slot reads and so reaches most of the lane.
There the structural check runs with that decision of the faulty copy taken from the clean
copy, so that the decision is the only further way out of the listed logic, and the proof
lists the decision beside the flops. The faulty copy then takes every other signal that
enters this logic from the clean copy, and ``abc pdr`` proves the listed flops and outputs
equal from reset on.

The cut is sound because of the order in which a difference can spread. As long as the
listed flops and outputs agree, every other flop of the two copies sees the same values and
holds the same state, so the signals taken from the clean copy are exactly those that the
faulty copy computes itself. The first difference between two whole copies would have to
appear in a listed flop or output, and the proof shows that none ever does. The program
store of ``hb_seq`` and its read registers have no reset, and both copies are taken to power
up with the same contents. Undefined bits of out-of-range selects in the lane are taken as
zero in both copies.

Both jobs were seen to fail. Each rejects at its structural check the other row of its file
(m105, m121) and a fault in its cut logic that the unit test catches, such as the window read
register loaded from entry 0 only or the lane register loaded with bit 0 cleared. With the
structural check taken out, ``abc pdr`` finds a counterexample for each of these two faults
within five steps. The sequencer job takes about a minute and the lane job about two, most
of it in building the model.

The two returned rows need a third kind of proof. ``fuse_readback_q`` is read only in
``ST_APP_CHK``, and the one way into that state is ``ST_APP_CAP``, which loads the register
from the fuse macro. ``fuse_word1_q`` is read only in ``ST_LOAD_CHECK``, whose one way in is
``ST_LOAD_CAP1``, which loads it. An earlier miter of two whole ``hb_fuse`` copies that
compared the outputs alone had timed out undecided, because equal outputs say nothing about
the table and counters behind them. ``dv/equiv/fuse_readback_miter.sby`` and
``dv/equiv/fuse_word1_miter.sby`` therefore compare more than the outputs. Both use
``fv_fuse_pair.tcl``, which turns every flop of both copies except the faulty register into
an output, builds a miter of the two copies over the same inputs and compares all of these
outputs in every step after reset. The register itself is compared only while the state is
the one that reads it, whose encoding the script takes from the clean source by name. With
these lemmas the property is inductive. No step can make another flop differ, because the
only state in which the register matters is one where it is equal, and entering that state
loads it in both copies. Unlike the cut proofs, the copies share their inputs and nothing
else, so the proof holds for a fault anywhere in the faulty copy. ``abc pdr`` proves each job in
about 25 seconds. The lemmas are 1-inductive, and ``smtbmc`` with 1-induction also proved
the word job, in 3 seconds.

Both fuse jobs were seen to fail. Against a copy that loads ``fuse_word1_q`` with bit 0
flipped, the word job finds a counterexample at step 6, and against a copy that loads
``fuse_readback_q`` with bit 31 flipped, the read-back job finds one at step 47. The word job
also rejects m12, whose register it compares in every step, at step 1.

Rows of the two-port feature
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six rows (m126 to m131) were drawn on commit c73cef2 with the seed ``osprey`` from the lines
that the two-port register files added or changed since 0d81198, in the hand-written RTL
that the feature touched (``hb_regs.v``, ``hb_engine.v``, ``hb_top.v``, ``hb_agen.v``,
``hb_lane.v``, ``hb_lane_port.v``, ``hb_port.v`` and ``hb_seq.v``). The grep and the order
are those of the redraw, except that only lines which ``git diff -U0 0d81198 c73cef2`` shows
as added take part (95 lines) and one ``shuf`` draws from all files at once. The feature's
share is three control and three data rows. Such a row carries ``feature:`` with the
feature's name and counts in the feature's share instead of its unit's. The table's header
lists the places that were skipped.

Two rows are caught by ``tb_agen`` as they are: m128 (the partner polarity of a one-port
lane set to 1) and m131 (a pair's secondary access issued whether or not the partner row
exists). m130 moves the early log credit to lanes with two or more stages, so a one-stage
lane takes its credit from the compare register one cycle late. No run without fails holds
for that, because the loop of such a lane still fits into eight credits, and ``tb_lane``
passed with the fault until it got the one-credit check (see Testbench). That check fails
on memories 2, 5 and 7, whose reads come 7, 6 and 6 cycles apart instead of 6, 5 and 5.

The other three rows change reset values and are proved equivalent.
``dv/equiv/agen_partner_miter.sby`` serves m126 and m129, the partner range flags
``sweep_here_q`` and ``stepped_q``. Both are loaded in every cycle after reset, and the job
places a clean and a faulty ``hb_agen`` on the same inputs for each of the two-port lanes 4
and 5 of the small build, asserts reset in the first step and proves with ``abc pdr`` that
every output stays equal. The copies share nothing else, so the proof holds for a fault
anywhere in ``hb_agen.v`` that changes these lanes alone. In two runs on the loaded machine
it took 136 and 154 seconds for m126 and 291 and 31 seconds for m129, and on the copy of
m131 it found a counterexample on lane 5 in 39 seconds. ``dv/equiv/seq_pair_miter.sby`` serves m127, the reset value of
``seq_el_pair_s2``. It is a cut proof like ``seq_miter.sby``. It first checks that the
copies are structurally equal with the register's reset value set alike, then that the
register reaches only its own hold multiplexer and ``seq_bc_pair_q`` within a cycle. The
faulty copy takes the issue, the fetch and the fetched element from the clean copy, and
``abc pdr`` proves the broadcast pair fields equal from reset on, in 292 and 417 seconds in
two runs. The proof
rests on the issue needing ``seq_el_valid_s2``, which only a fetch sets, and that fetch
also loads the register. Against the copy of m106 the job stops at its structural check. The six rows took 460
seconds through ``dv/mutants.py`` on two workers, with a load average of about 20.

Rows of the deferred pair-read fails
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four rows (m132 to m135) were drawn on commit ceda98a with the seed ``kestrel`` from the
lines that the deferred pair-read fails added or changed since c6b56cc, including the data
generator's parameter that leaves the neighborhood patterns out of the partner's word. The
grep, the filter on added lines and the single ``shuf`` are those of the two-port rows, here
over 72 lines, and the share is two control and two data rows.

``tb_sched`` catches both control rows as they are. m132 lets the lanes defer in every
analysed pass of a repair run, not only in pass 1, and m133 starts a retest only after a
pass with new entries, so pair-read fails of pass 1 alone end the session at once.

The two data rows are proved equivalent. ``dv/equiv/dgen_partner_miter.sby`` places a clean
and a faulty ``hb_dgen`` with ``NPSF`` at 0 on the same free inputs, at the parameters of
every two-port lane of the small, large and large8 builds, and proves the words equal from
reset on. ``dv/equiv/sched_tally_miter.sby`` keeps one run state machine with its clean
tally and places the faulty tally beside it, with each input tied to the same input of the
clean one. The state machine's own inputs are free, and the job proves the outputs of the
two tallies equal from reset on. The state machine reads nothing else of its tally, so the
proof holds for any fault in ``hb_sched_tally.v``. Both jobs were seen to fail (see Miters
seen to fail).

A run of ``make mutants`` on four workers (``MUTANT_JOBS=4``) took 709 seconds of wall time,
with a load average of about 6 to 22 from other jobs on the machine's eight cores. The four
builds of the small top level, the TAP miter and the lane miter take most of it. That run
was made before the feature's six rows were added, and it gave these counts, the two
returned rows being data rows:

.. list-table::
   :header-rows: 1

   * - kind
     - rows
     - killed
     - proved equivalent
     - waived
     - survived
     - errors
   * - control
     - 15
     - 12
     - 2
     - 1
     - 0
     - 0
   * - data
     - 17
     - 12
     - 4
     - 1
     - 0
     - 0
   * - all
     - 32
     - 24
     - 6
     - 2
     - 0
     - 0

Every unit with passing tests has its share in the table, and no share is still to come,
because every unit runs at the top level and its tests pass.

The equivalent and waived rows are these:

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - why it is not seen
   * - m09
     - ``tap_ir_q`` resets to BYPASS
     - the TAP's reset comes only from ``hb_rst_sync`` and is released just after a rising
       TCK edge, at which the controller still sees reset. The next falling edge finds
       Test-Logic-Reset and loads IDCODE, and the IR is read only outside that state
       (proved by ``tap_miter.sby``)
   * - m117
     - ``group_any_s2`` in ``hb_sched_pack`` resets to all ones
     - ``found_s3`` then differs for one cycle after reset, while ``pack_valid`` is low, and
       ``hb_sched`` reads the found flag, the session and the group only together with
       ``pack_valid`` (proved by ``sched_pack_miter.sby``)
   * - m106
     - ``seq_win_param_data_s1`` resets to all ones
     - it reaches ``seq_win_rdata`` only while ``seq_win_param_s1`` is set, which happens only
       in the cycle after a parameter window read, and that read also loads it (proved by
       ``seq_miter.sby``)
   * - m122
     - ``lane_bc_iter_s0`` resets to 1
     - the address and data generators take it only while an element runs, and every element
       starts with ``seq_bc_start``, which loads it (proved by ``lane_miter.sby``)
   * - m126, m129
     - ``sweep_here_q`` or ``stepped_q`` of ``hb_agen`` resets to 1
     - both are loaded in every cycle after reset, and in the first cycle no element runs,
       so the partner range check is not read (proved by ``agen_partner_miter.sby``)
   * - m127
     - ``seq_el_pair_s2`` resets to all ones
     - it reaches the broadcast only at an issue, and an issue needs a fetched element,
       whose fetch also loads the register (proved by ``seq_pair_miter.sby``)
   * - m134
     - ``code_mirror`` of the data generator without neighborhood patterns is 7 instead of 0
     - only the partner's word is built that way, and there the neighborhood code reaches
       nothing, because the subgroup values are 0 and ``npsf`` is low
       (proved by ``dgen_partner_miter.sby``)
   * - m135
     - ``tally_clean_q`` of ``hb_sched_tally`` resets to all ones
     - it is read only at the reduce step of ``ST_TALLY``, and the one way into that state
       comes from ``ST_ALLOC`` at the allocator's done pulse, which loads it
       (proved by ``sched_tally_miter.sby``)
   * - m12
     - ``fuse_readback_q`` resets to 1
     - it is read only in ``ST_APP_CHK``, and ``ST_APP_CAP`` loads it on the one way into that
       state (proved by ``fuse_readback_miter.sby``)
   * - m62
     - ``fuse_word1_q`` resets to 1
     - it is read only in ``ST_LOAD_CHECK``, and ``ST_LOAD_CAP1`` loads it on the one way into
       that state (proved by ``fuse_word1_miter.sby``)
   * - m101
     - a crossing abort sends the APB slave back to ISSUE instead of REFUSE
     - waived: a crossing aborts only on a BIST reset, and the slave then also sees the BIST
       reset level low, so ISSUE refuses the access at once. In ``tb_apb`` every such access
       still ended with PSLVERR, 0 to 2 wait states later than without the fault (at most 11,
       where 16 are allowed)
   * - m124
     - the port error memory index is taken from a port without an error
     - waived: a port stays in test mode until ``own_req`` falls, and the block drops
       ``own_req`` only after its last access has reached the memory, so no operation ever
       reaches a port outside test mode and no test can reach the line

m117 needs a miter rather than eqy, because the two packers do differ at their own ports for
that one cycle, and eqy compares the outputs in every cycle.
``dv/equiv/sched_pack_miter.sby`` places the clean and the faulty ``hb_sched_pack`` of the small
build side by side with shared inputs, asserts reset in the first step, and proves with
``abc pdr`` that ``pack_valid`` is always equal and the other outputs are equal whenever it is
high. It takes a few seconds, and the same job fails within five steps on m116, a real fault
of the packer.

Eight rows survived the first tests and are now caught by tests written for them:

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - why the first tests missed it
     - test that catches it
   * - m08
     - an Update-DR with GO loads the access payload while an access is outstanding
     - in ``tb_tap`` an access that waited to be issued was always issued or refused before
       the next Update-DR, because that takes at least four TCK cycles
     - ``tb_tap``: TCK stands still while the BIST clock serves an access, and the BIST
       clock stops before the acknowledge falls. The next GO then waits for the
       acknowledge, a third GO with another address and data is refused, and once the
       clock runs again the waiting write must land in SCRATCH while BUDGET keeps its value
   * - m19
     - the busy wait before a fuse pulse counts by two, so it times out after 128 cycles
     - every busy time-out in ``tb_fuse`` and ``fuse_append`` happened while a pulse was
       being programmed, and the time-out of a bit held by a busy macro was not timed
     - ``tb_fuse``: a busy left over from a time-out holds the first pulse of the next
       append and falls 224 cycles after the command, so the append must wait and
       complete. The time-out of a bit that never gets its pulse must also come at least
       256 cycles after the command
   * - m26
     - the LOG_FREE request flop resets to 1
     - ``hb_log`` then raises ``log_err_p`` once after ``rst_n``. At the top level
       ``hb_regs`` is still in reset behind its synchronizer and drops the pulse, and
       ``tb_log`` did not look at ``log_err_p`` right after reset
     - rule ``ERR_FROM_WRITE`` of ``hb_log_chk``: ``log_err_p`` must follow a LOG_FREE
       write with byte 0 on the window bus two cycles earlier, and a write during reset
       does not count. ``tb_log`` also expects no error pulse between reset and the first
       free
   * - m32
     - the read-back compare of an append ignores bit 0
     - the read-back mismatch cases of ``tb_fuse`` and ``fuse_append`` never spoiled bit 0
       alone
     - ``tb_fuse``: the bit-0 pulse of word 2k fails to blow for memory 1 (payload bit 0
       and the target set), and the bit-0 pulse of word 2k+1 for memory 0, so only bit 0
       differs after the word is programmed, and each append must stop with ERR.FUSE
   * - m118
     - the first signature of the comparator self-check starts from the old signature, not
       from zero
     - ``tb_safe`` never left a signature that could collide with the self-check's
     - two rules in ``hb_safe_chk``: after the self-check's first and second word the
       signature register holds d1 and d1 XOR 2\ :sup:`b`, which is what entering each word
       from zero gives
   * - m120
     - the high half of the period counter steps one count early
     - ``tb_safe`` used no ``SAFE_PERIOD`` with an all-ones low half
     - ``tb_safe`` checks the claim cycle with ``SAFE_PERIOD`` 0x1FFFF, whose low half is all
       ones
   * - m121
     - the lane's log session is live without ``seq_bc_run``
     - ``tb_lane`` tied the log enable low
     - ``tb_lane`` runs a logged element after the lane has joined the session while the log
       still showed no free slot, then had every slot freed by START, and the element must
       run to its end
   * - m130
     - a lane with one return stage takes its clean-read credit from the compare register
     - a clean run never runs out of credits on such a lane even one cycle late, and
       ``tb_lane`` timed no logged run with scarce credits
     - ``tb_lane`` gives a logged read element a single credit and checks the gap between
       reads against 2 + 2S + L

``tb_apb`` also checks now that a write in flight when ``rst_n`` is asserted and answered
without PSLVERR does not land after the reset. That check does not catch m101, for the reason
given above.

m26 and m09 are faults that the block hides behind its reset synchronizers. m26 can still
be caught at the port of ``hb_log``, while m09 cannot be caught at any port of the block.

Miters seen to fail
~~~~~~~~~~~~~~~~~~~

A miter that cannot fail proves nothing, so every job that proves a row is also run on a
pair of copies where the row's fault does show. ``dv/equiv/miter_fail.py`` makes two copies
of ``rtl`` and ``dv/equiv`` for each row under ``build/miter_fail/``. Both copies take a
second change that lets the row's register reach an output that the job compares, and the
faulty copy also takes the row's new text. The copies then differ in the row's text alone,
the structural and fan-out checks of the cut proofs hold as before, and the counterexample
has to come from ``abc pdr``. The script passes a row only when its job ends FAIL and every
engine of the job file returned FAIL. A job that passes, stops with an error or runs out of
time fails the script, and so does a row of the table with a job but no case in the script.
It is not part of CI, and ``-k`` takes a list of rows::

   python3 dv/equiv/miter_fail.py -j 5

One run with five workers, on a machine shared with other runs, under a load average of about 30, gave
these results. The step is where the counterexample fails, with reset asserted in step 0,
and the time is the wall time of the job.

.. list-table::
   :header-rows: 1

   * - job
     - row
     - change in both copies
     - result
   * - ``tap_miter``
     - m09
     - Test-Logic-Reset keeps ``tap_ir_q`` instead of loading IDCODE
     - FAIL at step 14, 51 s
   * - ``seq_miter``
     - m106
     - ``seq_win_param_s1`` resets to 1
     - FAIL at step 1, 215 s
   * - ``sched_pack_miter``
     - m117
     - ``valid_s2`` of ``hb_sched_pack`` resets to 1
     - FAIL at step 2, 334 s
   * - ``lane_miter``
     - m122
     - an element start loads ``lane_bc_iter_s0`` with ``seq_bc_iter`` XOR its old value
     - FAIL at step 2, 1,283 s
   * - ``fuse_readback_miter``
     - m12
     - ``ST_APP_CAP`` keeps ``fuse_readback_q``
     - FAIL at step 47, 97 s
   * - ``fuse_word1_miter``
     - m62
     - ``ST_LOAD_CAP1`` keeps ``fuse_word1_q``
     - FAIL at step 6, 328 s
   * - ``agen_partner_miter``
     - m126
     - ``sweep_here_q`` keeps its value
     - FAIL at step 2, 163 s
   * - ``agen_partner_miter``
     - m129
     - ``stepped_q`` keeps its value
     - FAIL at step 2, 73 s
   * - ``seq_pair_miter``
     - m127
     - the issue no longer waits for ``seq_el_valid_s2``
     - FAIL at step 3, 182 s
   * - ``dgen_partner_miter``
     - m134
     - the subgroup values without neighborhood patterns are all ones
     - FAIL at step 2 on a lane of the large build, 21 s
   * - ``sched_tally_miter``
     - m135
     - the allocation step no longer loads ``tally_clean_q``
     - FAIL at step 12, 11 s

The last two jobs came with the deferred pair-read fails and were run later on their own
(``-k m134,m135``, two workers). Every miter found its counterexample, so none of the eleven
rows is a survivor for want of a failing run. The partner's data generator on the two-port lanes has no neighborhood patterns
now (``NPSF`` 0). It still holds the word register that ``lane_miter`` compares, and the job
proved m122 again on that RTL through ``dv/mutants.py``, in 1,676 s on the loaded machine.

Reference model
---------------

The reference model is plain C++17 in ``dv/model/`` and is written from ``interface.rst``
alone. It has two parts. ``hb_mem_model`` is the faulty SRAM of one memory, and the testbench
places one behind each memory's pins. ``hb_ref_model`` holds its own program store,
parameter table and built-in ROM, turns a program into the exact operation stream of each
memory, runs whole manufacturing runs on a set of memory models and predicts what the
block must report. Both read the memory tables that ``gen_cfg.py`` writes for the
testbench (``dv/tb/hb_cfg_<build>.h``).

Memory model
~~~~~~~~~~~~

The memory is a grid of physical cells. Main wordlines are rows 0 to ``rows-1``, and spare
row k is row ``rows+k``. Main bitlines are columns 0 to ``width*cmux-1``, placed by the
layout rule, and spare column k owns the ``cmux`` bitlines that follow, one per column
position. A pin address is unscrambled into a physical row and column position. A valid
spare row whose target equals the row part of the pin address selects its own wordline
instead, and a valid spare column whose target equals the bit index selects its own
bitline. The higher-numbered spare of one kind wins. A spare column also wins where it
crosses a used spare row, and the cell at that crossing is the one that is used. Every cell
holds the stored value, which is the pin bit XOR the twist of that cell's row and column,
so faults are defined on stored values.

The pin operations are ``write(addr, data, mask)`` with the mask as a bit enable,
``read(addr)`` and ``tick(cycles)``. A pin address at or above ``depth`` is counted in
``address_errors()`` and does nothing. ``randomize(seed)`` gives random initial contents,
spares included, and ``fill`` and ``poke`` set them directly. Pin polarities, read latency
and the holding of read data belong to the testbench's pin wrapper.

A two-port register file (``ports`` 2) has one more operation,
``cycle(read, raddr, rdata, write, waddr, data, mask)``, which is one clock of both ports.
The read returns the word as it was before the cycle's write, and only such a cycle with
both ports active lets the port-interaction faults act. ``read`` and ``write`` are the read
port and the write port used alone. A cycle that puts both ports on one pin address still
reads the old word and writes the new one, and it counts in ``same_word_cycles()``, which
the testbench treats as an error because the block must never do it.

The repair register is ``repair_bits()`` and ``set_repair_bits()``, in the order of the
serial repair port: spare rows first, each field its target and then its valid bit. The
testbench's serial port model shifts through it.

Fault models
~~~~~~~~~~~~

A fault is one ``hb_fault`` descriptor passed to ``inject``. Any number can be injected.
Cells are physical cells of the grid and values are stored values, so a fault on a twisted
cell sees the complement of the pin bit. A write is a write operation at the pins, and an
activation of a wordline is any read or write that selects it, once per access and selected
wordline (a read-then-write-complement activates it twice).

.. list-table::
   :header-rows: 1

   * - kind
     - behavior
   * - ``stuck_at``
     - the victim always holds ``value``, and neither writes nor other faults change it
   * - ``transition``
     - a write cannot take the victim from the other value to ``value`` (``value`` 1 is a rising transition fault), and the write the other way works
   * - ``coupling_inversion``
     - a write that changes the aggressor's stored value to ``trigger`` (1 rising, 0 falling) inverts the victim. A write that leaves the aggressor as it was, or moves it the other way, does nothing
   * - ``coupling_idempotent``
     - the same trigger sets the victim to ``value``, which does nothing when the victim already holds it
   * - ``npsf_static``
     - after every write that touches the base cell or one of its four neighbors, the base cell is set to ``value`` when the neighbors hold ``pattern`` (bit 0 north at row-1, bit 1 east at col+1, bit 2 south at row+1, bit 3 west at col-1). While the pattern holds, the base cell keeps ``value`` whatever is written to it
   * - ``npsf_blocked``
     - while the four neighbors hold ``pattern`` (bits as for ``npsf_static``), a write cannot take the base cell from the other value to ``value`` (``value`` 0 is a blocked fall, 1 a blocked rise), and a write the other way works. With the neighbors off the pattern the cell takes every write. The neighbors count as they are when the write begins, so a neighbor in the base cell's own word (column mux 1) counts with its old value
   * - ``disturb``
     - the victim flips on exactly the ``count``-th activation of wordline ``aggressor.row`` since the victim's last write, and only once until it is written again. The aggressor wordline must be next to the victim's row, and ``count`` is 1 to 65,535
   * - ``retention``
     - a victim that has not been written for ``count`` cycles of ``clk`` (at least 1) holds ``value`` from then on. Reads do not restart the time, a write does
   * - ``decoder_no_access``
     - the faulty word slot selects no cell
   * - ``decoder_many_to_one``
     - the faulty slot selects the other slot's cells instead of its own, so two addresses share them
   * - ``decoder_one_to_many``
     - the faulty slot selects its own cells and the other slot's cells
   * - ``wordline_short``
     - two-port only. While a write selects main wordline ``aggressor.row`` (r), a read of any row other than ``victim.row`` (r') returns in each main column the AND of its stored value and that of row r' before the write. ``|r - r'|`` is at most 1
   * - ``bitline_short``
     - two-port only. While a write drives main column ``aggressor.col`` (its mask bit set), a read that senses column ``victim.col`` returns the stored value driven, for columns at most one apart
   * - ``read_disturb``
     - two-port only. A read of the victim cell in a cycle whose write drives the aggressor cell, a physical neighbor in another word, with the opposite of the victim's stored value flips the victim, and the read returns the flipped value

A coupling aggressor may sit in the victim's own word, elsewhere on its wordline, on the next
wordline or far away. When both are in one word, one write moves both. Every written cell
takes its new value first and only then do the aggressor transitions of that write act on
their victims, so the coupling wins over the victim's own write whatever the bit order. For
example, with an idempotent fault ``<rising; 0>`` from bit 9 onto bit 5 of one word, writing
all ones leaves bit 5 at 0. Faults that act on a cell (coupling, pattern, disturb and
retention) set its stored value directly, past a transition fault, and only a stuck-at cell
ignores them. A blocked transition acts on writes only, as a transition fault does.

The two pattern kinds are the two halves of Definition 4 of "Fault Detection of
Semiconductor Random Access Memories Using Built-In Testing Techniques": a neighbor pattern
that changes the base cell (``npsf_static``) and one under which the base cell cannot make
a transition (``npsf_blocked``).

The neighbors of a main cell are main cells. A base cell on the edge of the main array
ignores the pattern bit of a neighbor that does not exist, so the spare row below the last
main row is never its south neighbor. The neighbors of a spare cell are the grid cells
around it.

The port-interaction faults always have their aggressor on the write port and their victim
on the read port. They sit on main lines and cells, and a spare acts on them only by taking
the access elsewhere. A spare row on r moves the write off wordline r and stops a wordline
short. A spare column on the failing bit makes the read sense its own bitline, which cures a
wordline short, a bitline short or a disturb victim in that bit. A spare row on the
aggressor's (or the victim's) row keeps the write (or the read) off the disturb cells. A
spare row on the written row leaves a bitline short, because the spare wordline's cells sit
on the same bitlines, and a spare row on r' leaves a wordline short. The injection refuses
these kinds on a single-port memory, rows or columns more than one apart, and disturb
cells that are not neighbors or lie in one word.

The decoder faults follow the three types of "Fault Detection of Semiconductor Random Access
Memories Using Built-In Testing Techniques", section II. Their ``port`` field places them on
both decoders (``hb_port::both``, the default), on the read decoder or on the write decoder
alone. On a single-port memory a read uses the read decoder and a write the write decoder,
so a one-port fault acts there on that kind of access only. They act on word slots, a
wordline and a column position, or on every position of a wordline when the column is -1.
Since they act after spare selection, a faulty main wordline is cured by a spare row, and a
faulty spare wordline shows up through the repair. A write to several slots writes them all.
A read of several cells gives the OR of their pin values, and a read of no cell gives 0.

The campaign helper ``hb_fault_campaign(cfg, spare_rows, spare_cols, seed_name)`` returns a
fixed list for one memory and one seed name. It places every class on the first and last
pin address, the first and last bit, both ends of the row and column counters and a few
random cells, and the decoder faults on the first and last word and on the first, last
and one random wordline. With ``include_spares`` it adds faults on spare cells and spare
wordlines. Each entry has a label that names it in test output.

``hb_class_faults(cfg, class, seed_name, count, limits)`` gives the per-algorithm campaigns
a fixed list of ``count`` faults of one class in the main array. Victims start on the four
corners, the middle and cell (1, 1), then are drawn at random, and each victim takes every
variant of its class in turn.

.. list-table::
   :header-rows: 1

   * - class
     - variants per victim
   * - ``stuck_at``, ``transition``
     - value 0 and 1
   * - ``decoder``
     - the three decoder kinds on the victim's word slot and on its whole wordline, paired with a random slot or wordline
   * - ``coupling_inversion``
     - both triggers, with the aggressor on another word of the victim's wordline (when ``cmux`` is above 1), at the same column on the next wordline, and on a random cell at least two wordlines away
   * - ``coupling_idempotent``
     - the same places, both triggers and both forced values
   * - ``coupling_inversion_word``, ``coupling_idempotent_word``
     - the same triggers and values with the aggressor on another bit of the victim's word
   * - ``npsf_static``
     - a random pattern, forced value 0 and 1
   * - ``npsf_blocked``
     - a random pattern, blocked fall and blocked rise
   * - ``disturb``
     - the wordline below and above as aggressor, and a count of 1, ``limits.disturb_limit`` or one drawn between them
   * - ``retention``
     - value 0 and 1, after ``limits.retention_time`` cycles
   * - ``decoder_read``, ``decoder_write``
     - the variants of ``decoder`` on the read decoder or the write decoder alone
   * - ``wordline_short``
     - write wordline r with read wordline r-1, r and r+1, on rows 0, rows-1, 1, rows-2 and the middle first, then random rows
   * - ``bitline_short``
     - write column c with read column c-1, c and c+1, on the first and last columns and both sides of the first and last bit-group boundaries first, then random columns
   * - ``read_disturb``
     - the four neighbors of the victim that lie in another word, on the same edge columns first

The last five classes are the port classes (``hb_port_class``). They give an empty list on a
single-port memory, and a bitline short list stops when every short of the memory is in it.

Programs and operation streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``prog_write``, ``prog_write_word`` and ``param_write`` mirror the PROG and PARAM windows,
and ``reset`` restores the reset values. ``hb_element`` packs and unpacks the 64-bit element
with its parity, and ``builtin(alg)`` returns the ROM copy of a built-in algorithm.

``schedule`` runs the sequencer for one session. It checks every fetched element, follows
loops and the two per-memory bounds to the session maximum, and lists each executed
element with its iteration value, loop counters, pause and hammer count. ``expand`` turns
one such step into the operations of one memory, and ``op_stream`` does the whole program.
Each operation carries its kind, pin address, physical row and position, element, operation
index, iteration and hammer pass, with the write data of a W or the expected data of an R
or RWC, twist included. ``element_slots`` gives the issue slots of every step (W, R and P one,
RWC L+1), so a testbench can check cycle budgets such as the 10N+64 of March C- without
trusting the design.

``hb_element`` has the pair fields ``prow``, ``pcol``, ``ppol`` and ``spol``, and
``reserved`` is bit 62 alone. A pair is an operation of kind ``pair`` with its form in
``form``. Its ``data`` is the current word's background at its own coordinates XOR PPOL.
``partner`` tells whether the secondary access happens (a two-port memory, ``row + PROW``
below ``rows`` and not the current word), and then ``partner_addr``, ``partner_row``,
``partner_position`` and ``partner_data`` (the partner's background XOR SPOL) give it.
``partner()`` applies the rule to one address. ``reads()``, ``read_addr()``, ``expected()``,
``writes()``, ``write_addr()`` and ``write_data()`` list the port accesses of any operation,
so a testbench can compare the pins with the stream without knowing the forms.

For example, March C- on large memory 3 (perm ``{1,0,7,6,5,4,3,2}``, pin bit 2 inverted)
starts at pin addresses 0x04, 0x06, 0x05, 0x07 and 0x84, and its first down element starts
at 0xFB.

Manufacturing runs
~~~~~~~~~~~~~~~~~~

``run(cfg, memories)`` takes the RUN_CFG, GROUP_EN, MEM_EN and BUDGET values and one memory
model per tested memory. It packs the sessions, applies each memory's stream (an RWC writes
back the complement of the word it actually read) and returns the prediction below.
``execute`` applies one operation, and a pair on a two-port memory is one ``cycle`` of both
ports. A failing read gives an ``hb_fail`` whose ``addr`` is the address read (the partner's
for form 1). ``pair_read`` marks a pair read on a two-port memory, and ``row`` is the row
part that the analysis takes, the row written in the same cycle for a pair read and the row
of ``addr`` otherwise. Memories of one session advance their clocks to the slowest lane at
each element, and a pause ticks every memory of the session, so retention faults see the
cycles of issue slots and pauses. Fixed pipeline and barrier overheads are not counted.

.. list-table::
   :header-rows: 1

   * - result
     - meaning
   * - ``refused``
     - the ALG value has no program (11 and undefined values), nothing ran
   * - ``done``, ``pass``, ``err``, ``elem``
     - STATUS.DONE, STATUS.PASS, the ERR bits PROG and BUDGET, and STATUS.ELEM after a program error
   * - ``mem_done``, ``mem_fail``, ``mem_skip``
     - MEM_DONE, MEM_FAIL and MEM_SKIP
   * - ``mems[i].count``
     - MEM_STAT.COUNT, saturating at 65,535
   * - ``mems[i].fails``
     - the failing reads in order, with element, iteration, operation, pin address, failing bits, pair read and analysis row
   * - ``sessions``
     - the memories of each session in order
   * - ``unmodeled``
     - the program's loops ran past the model's step limit, so the prediction is incomplete

Repair
~~~~~~

``hb_repair_model`` holds the repair side of the specification. ``hb_repair_table`` is the
table of one build, with an ``hb_repair_entry`` (valid, target, fused) per memory and spare
and the ``REPAIR[i][s]`` value of each. It encodes and decodes fuse records, loads a whole
fuse array (filling the entries and returning USED, BAD and ERR.FUSE), and plans an append:
the exact list of ``fuse_pgm`` pulses (word and bit) for every soft entry, the fuse array
after all of them or after any number of them, and which entries are fused at that point.
``append`` runs an append over a given array with the macro's answer to every pulse (blown,
left blank, another bit blown, timed out, or blown after its time-out). It stops where a
time-out or a read-back mismatch stops the block, counts a record as used at its first
read-back that shows a 1 bit, and returns the pulses, the words read back, USED, ERR.FUSE,
the array as the macro leaves it and the entries that became fused. The self-test runs it
over a sound macro against the plan, and over a blank bit 0, a zero payload whose word 2k+1
stays blank, a time-out before any read-back and a late bit that the next append meets.
It also gives each memory's repair register and the chain's bit stream for a broadcast, in
the order the bits are shifted in.

``hb_repair_alloc`` is the allocator of one memory under one built-in algorithm, March C-
unless the constructor names another (ALG 12 for the two-port memories). We first run the
algorithm with the old entries in use and collect the fail cells (row part, bit). A pair
read gives its cells at the row written in the same cycle, as the analysis does. Then we try
every cover of those cells by the free spares under the cover rule of the specification,
retest each cover, and cover the retest's cells with the spares still free, until a retest
is clean or no spare is left. The search branches on the first uncovered cell over every
free spare that covers it, so every row or bit that matters is tried and no other. A memory
is repairable when some sequence of covers ends clean, and ``solve`` returns the entries of
the first one found. To keep this fast, a retest runs only the rows that a fault or a spare
row touches, and the self-test shows that this gives the same cells as the whole memory. A
two-port memory under a program with pairs runs every row, because a pair reaches rows that
its own address does not.

Before pass 1 the model runs the spare test of the specification. ``hb_spare_test`` builds
the two images from a memory's table entries (the free spares of one kind on the lowest
targets that no valid entry of that kind uses) and turns the failing reads of each image's
pass into the records that ``SPARE[i][s]`` shows (``hb_spare_record``). ``spare_test`` runs
the algorithm on both images without the pair reads, and ``solve`` then searches only covers
that the spare rules allow. When a cover gives a spare a new entry, each recorded position
of that spare must be hidden by another spare on exactly that position, and a spare with
``MORE`` set is never given. The recorded bit of a spare row is hidden by any spare column
on that bit. The recorded row of a spare column is hidden when the winning spare row on that
row was free at the spare test, which its record shows by ``TESTED``. Such a spare row moves
the access of the row to another wordline than at test time, whether it was given in this
pass or in an earlier pass of the session. In ``heron.r23.m0``, for example, pass 1 gives
spare row 1 row 47, and the retest may then give spare column 1, whose record holds row 47.
A spare row that was valid at the spare test and sits above the free one on the same row
still wins, and the column's recorded cell is then still reached, so the column is refused.
``hb_position_hidden`` is this rule, and the testbenches call it rather than keeping copies.
The search therefore branches on the first open fail cell as before and, once every cell is
covered, on the first recorded position that is not hidden yet. ``hb_each_cover`` is that
one-pass search on its own, and ``hb_must_repair_pick`` gives the spare that online
must-repair takes next.

Positions are recorded in the order of the reads in which they first fail, and the failing
bits of one word in ascending bit index. The order matters only for the ``POS0`` and
``POS1`` values, never for a verdict, because the cover rule depends on the set of positions
and on ``MORE``. By default every reached wordline starts at zero, as in the retests. With
``keep_contents`` the test starts from the memory's own contents, which the top-level test
needs because a transition fault fails first in a different element depending on the value
its cell starts with.

``check`` is the independent judge of a result: it applies a set of entries to a copy of
the memory with ``set_spare_row`` and ``set_spare_col``, runs the reference model's whole
stream of the algorithm and reports the fails.

``hb_repair_map`` draws a fault map for one memory from a seed name (for example
``quarry.r3.m17``), made of one to five parts: single cells (stuck-at or transition), whole
wordlines, whole bitlines, clusters of a few neighboring cells, word decoder faults, more
cells on a wordline already hit, and faults in spare rows and spare columns. The mix is
tuned so that about a third of the maps are unrepairable. In the large build most
repairable maps take two spares or more, while a small-build memory has a single spare
row.

Self-test
~~~~~~~~~

``test_model`` checks the model against hand-computed values and against the algorithm table
of "Memory BIST Circuit Generator System Design Based on Fault Model", Table 1. It is built
and run with::

   g++ -std=c++17 -O2 -Wall -Idv/tb -Idv/model dv/model/*.cpp -o build/model/test_model
   build/model/test_model

Names of tests given on the command line run only those tests (for example
``build/model/test_model partner_rule twoport_detection``), and a name that matches no
test fails.

.. list-table::
   :header-rows: 1

   * - check
     - scope
   * - scramble is a bijection and the layout covers every bitline
     - every memory of the three builds
   * - built-ins have valid parity, one END, solid row-fast elements, and 4N to 19N operations as named
     - every built-in on every memory
   * - March C- is exactly 10N, visits each address once per element in order, and drives the twisted data
     - every memory of the three builds
   * - March C- detects every stuck-at, transition and decoder fault of the campaign, and the fault-free memory passes
     - every memory of the large and small builds
   * - March C- detects inter-word coupling faults, and March X inversion coupling faults
     - every memory of the large and small builds
   * - MATS to MATS++ detect the classes of the table, and MATS misses a falling transition fault that MATS++ finds
     - three memories of the large build
   * - sessions, budget skips, program errors, loops with per-memory bounds, hammer, RWC slots
     - hand-computed cases
   * - disturb and retention faults escape March C- and are found by the disturb test and by a pause
     - large memory 9
   * - neighborhood roles, pattern order, Procedure II elements and its stream, DR-3 coverage and the detection of both kinds of static NPSF
     - see Static neighborhood pattern test
   * - coupling of both kinds, both triggers and both forced values with the aggressor in the same word, the same row, the next row and far away, and a same-word write where the coupling wins whichever bit comes first
     - large memory 3 (twisted and scrambled)
   * - a pattern fault forces its base cell in its own pattern of the 16 and in no other, lets go when the pattern breaks, and ignores the spare row below the last main row
     - large memory 3
   * - a blocked transition of either direction fails in its own pattern of the 16 and in no other, the write the other way always works, a neighbor written in the base cell's word counts with its value from before the write, and a pattern above 15 is rejected
     - large memory 3, and 256 by 16 with column mux 1
   * - a disturb victim flips on exactly activation K (1, 2, 37 and 65,535), once, restarts its count at a write, ignores the other neighbor wordline, and the injection rejects K of 0 and 65,536 and a victim two wordlines away
     - large memory 3
   * - a retention victim holds its value for T-1 cycles, decays to 0 or 1 at T whether read or not, and a write restarts the time
     - large memory 3
   * - every algorithm row of the fault campaigns finds every fault of its claimed classes (eight per class and memory)
     - every memory of up to 1,024 words of the large and small builds
   * - class lists are deterministic, full and inside the main array
     - large memory 13
   * - repair register layout and round trip, spare selection and priority
     - hand-computed cases
   * - REPAIR values, fuse record coding, load with good, bad and duplicate records, append order, cut appends, no free record, appends over blank, late and timed-out bits
     - hand-computed cases
   * - the chain stream lands in every memory's repair register through the serial ports
     - every memory of the three builds
   * - allocator on hand-made cases: one cell, too many rows, every spare taken, a dead spare row, old spare columns
     - large memory 2
   * - restricted retests equal whole-memory runs, and the allocator agrees with an enumeration of every choice of spares under the spare rules
     - about 400 maps on the memories up to 1,024 words of both builds
   * - SPARE fields, test targets past valid entries, one kind per image, recording order, capacity and MORE, bits under a valid column left out, the small build's MORE on any bit
     - hand-computed cases
   * - the cover rule: a valid or new column hides a spare row's bit, a winning spare row with ``TESTED`` (new or from an earlier pass) hides a spare column's row, one below a spare row valid at the test does not, MORE is never given, and the must-repair pick order
     - hand-computed cases
   * - a dead wordline that both spare columns record (spare row 0 on it with spare column 0 on the failing bit), a bitline fault through both spare rows with a dead row, a spare-row cell under spare column 0 that only the retest finds, and old entries
     - large memory 0
   * - the restricted spare test gives the records of whole-memory runs from the memory's own contents
     - 168 maps on the memories up to 1,024 words of both builds
   * - fault maps are deterministic, lie inside the array, use every kind of part, and a third are unrepairable
     - eight maps per memory of both builds
   * - a two-port cycle reads the old word and counts a cycle with both ports on one word. Each port fault acts when sensitized and not when one condition is missing (read of r', another written row, one port alone, mask bit off, another position, the same value, another word), and each spare cures it or not as listed above
     - large memory 13 (layout 1, 75 rows)
   * - one-port decoder faults act on their own port only, and the injection refuses port faults outside their rule and on single-port memories
     - large memories 12, 13 and 27
   * - pair fields at bits 57 to 62, PROW 3 and bit 62 illegal, pairs illegal on BG 5 and 6 and legal on 0 to 4 and past NOPS
     - hand-computed cases
   * - the partner rule in both directions and orders, on the last rows, with the wrap, on the current word, at column mux 1, on rows that are not a power of two, under AMODE 1 and 2 with hammer 3, with the data of each word's own coordinates, and a pair in one slot
     - large memories 3, 6, 12, 13, 17 and 27
   * - fail records of pair reads (address read, operation index, analysis row, with and without the partner) and pairs on a single-port memory as plain reads and writes
     - large memories 12 and 13
   * - ALG 12 follows its element table, is 16N operations and slots, passes fault-free memories without a cycle on one word, changes no cell of a good memory, and stores the physical checkerboard through twist
     - every memory of up to 2,048 words of the three builds
   * - ALG 12 detects every injection of wordline shorts (every pair of rows), bitline shorts (every pair of columns), read disturb (edge rows and boundary columns), one-port decoder faults and the March C- classes with the aggressor in another word
     - every two-port memory of the three builds
   * - ALG 12 analysis: a wordline short, a bitline short and a read disturb give their fail cells at the written row in the failing bit and are repaired, and the spare test records no pair read
     - large memory 6
   * - port class lists are empty on single-port memories and otherwise full, legal, repeatable and start on the edge rows
     - every memory of the three builds

Fault campaigns
---------------

The test ``alg_campaign`` runs one algorithm (``+row``) against every fault class of
``hb_class_faults``. Every memory of a run holds exactly one fault, and the run tests
exactly those memories. A claimed class gets a run of its own in which every cover memory
(``+cover``) holds a fault of that class. The unclaimed classes, each on ``+spread``
memories, fill the other campaign memories of those runs and then runs of their own. The
port-interaction classes and the one-port decoder classes go to the two-port memories of
the campaign only. A claimed class of that kind gets ``+port_rounds`` runs (``+rounds`` by
default) in which every two-port campaign memory holds one, and each other memory takes the
first open slot of an unclaimed class that it can hold. An unclaimed port class goes on
``+port_spread`` memories per round (``+spread`` by default). After each run we read MEM_FAIL and
each memory's MEM_STAT. A fault counts as detected when its
memory's MEM_FAIL bit is set. On every injection the FAIL bit and the count must equal the
model's prediction (the model's ``run`` on the window snapshots, with the test's own program
store and parameters), whether the class is claimed or not. A claimed fault that the block
or the model misses fails the test. The test also fails when ERR is not zero, the run
aborts, MEM_DONE differs from the tested memories, STATUS.PASS disagrees with MEM_FAIL, or a
run does not finish within 5/4 of the model's cycles plus 64 per element and 4,000.

The claimed classes are those that the reference documents assign each algorithm:

.. list-table::
   :header-rows: 1

   * - row
     - ALG
     - claimed classes
     - source
   * - ``mats``
     - 0
     - stuck-at
     - "Memory BIST Circuit Generator System Design Based on Fault Model", Table 1
   * - ``mats_plus``
     - 1
     - stuck-at, decoder
     - same, Table 1
   * - ``mats_plus_plus``
     - 2
     - stuck-at, transition, decoder
     - same, Table 1
   * - ``march_x``
     - 3
     - stuck-at, transition, decoder, inversion coupling
     - same, Table 1
   * - ``march_c_minus``
     - 4
     - stuck-at, transition, decoder, inversion and idempotent coupling, read-decoder and write-decoder faults
     - same, Table 1, and "Fault Detection of Semiconductor Random Access Memories Using Built-In Testing Techniques", section II, for one decoder at a time
   * - ``march_c``
     - 5
     - stuck-at, transition, decoder
     - "Test Technology of Next-Generation Semiconductor Memories", Table 1
   * - ``march_a``
     - 6
     - stuck-at, decoder, inversion and idempotent coupling
     - same, Table 1
   * - ``march_b``
     - 7
     - stuck-at, transition, decoder, inversion and idempotent coupling
     - same, Table 1
   * - ``procedure_1``
     - 8
     - stuck-at, transition, decoder, inversion and idempotent coupling
     - "Fault Detection of Semiconductor Random Access Memories Using Built-In Testing Techniques", section III.1
   * - ``procedure_2``
     - 9
     - static neighborhood pattern, forced value and blocked transition
     - same, section III.2 and Definition 4
   * - ``disturb``
     - 10
     - disturb, with a count of at most the hammer count
     - "Test Technology of Next-Generation Semiconductor Memories", section V.2
   * - ``march_c_minus_column``
     - 31
     - as March C-
     - March C- with every element column-fast, which section V.1 of the same paper treats as March C- at the functional level
   * - ``pause``, ``pause_column``
     - 31
     - stuck-at, retention
     - ⇑(w0); pause; ⇑(r0,w1); pause; ⇑(r1), row-fast and column-fast (the column-fast one on the small build only, to save time)
   * - ``two_port``
     - 12
     - as March C-, wordline short, bitline short, concurrent-read disturb
     - the two-port March of the specification, whose pairs sensitize the port-interaction faults (``interface.rst``, Built-in algorithms)

The next-generation memories paper gives March C "some CF", so its coupling classes run
unclaimed. A decoder fault on one port's decoder is one of the three decoder types of
section II on that port alone. Only March C- and its column-fast form claim these two
classes, because they read every word after both an up and a down element, and the other
rows run them unclaimed (see Results). A single-port memory cannot show a
port-interaction fault, because it never reads and writes in one cycle, so no row but
``two_port`` claims those three classes.
Only ``procedure_2`` claims the blocked transitions (``npsf_blocked``), and the other rows
leave that class out of their unclaimed runs to keep their run time.
March A and March B are given "linked CF", which we read as covering the unlinked inversion
and idempotent faults. None of the tables assigns retention faults, so only the two pause
programs claim them, with a pause at least as long as the retention time. The documents
count one cell per address, so a coupling claim covers an aggressor in another word. No
algorithm claims the two ``_word`` classes, and they show what a solid background does with
an aggressor in the victim's own word.

The large build runs on memories 17, 18, 19, 21, 23, 27, 29 and 31 (``+mems=0xa8ae0000``),
two sessions whose deepest memories have 512 and 256 words, and the claimed classes go to
memories 18, 21, 27, 29 and 31. The small build runs on every memory of up to 1,000 words
(1, 2, 3, 4, 5 and 7), with the claimed classes on memories 1, 2, 3 and 7. The test checks
that the cover memories meet column mux 1, 2, 4, 8 and 16, twist 0 to 2, both layouts,
latency 1 and 2, 0 to 2 stages, depths that are and are not powers of two, and scrambled and
plain address maps. The small build waives column mux 16 (``+waive=cmux16``), because its
only such memory has 8,192 words and would make every run eight times longer. The large
build's memory 31 meets it. A claimed class gets 5 injections per line on the large build,
one per cover memory, and 8 on the small build, which runs two rounds (``+rounds=2``). An
unclaimed class gets 3 injections per line on the large build and 6 on the small
(``+spread=3``).

The two-port memories among these are 17 and 27 on the large build and 4 and 5 on the small
build, so every row places its port classes there. March C- and its column-fast form run
their one-port decoder classes in three rounds on the large build (``+port_rounds=3``, 6
injections) and in four on the small (8 injections). The ``two_port`` row has lines of its
own whose cover is the two-port memories: 13, 17 and 27 on the large build
(``+mems=0x08022000``), 3 and 6 on large8 in two rounds, and 4 and 5 on the small build in
four rounds, where the other memories of up to 1,000 words take the unclaimed classes. Each
of these lines waives the kinds that its two-port memories lack (``+waive``). Together they
meet every kind of the list except column mux 2, 8 and 16, which no two-port memory has.

The disturb test runs with a hammer count of 8 (``+hammer``, written to ``PARAM[2]``), and
the disturb faults have counts from 1 to 8. The retention time and the pause (``PARAM[3]``)
are four times the deepest memory, 2,048 cycles on the large build and 4,000 on the small.
Built-ins with long elements and the disturb test leave longer gaps than that between a
write and a read of a cell, so some unclaimed retention faults fail there.

The block spends a few cycles per element on the barrier and the pipelines that the model
does not count, so a retention fault whose gap between a write and a read is close to its
time may go either way. We predict every run twice, once as is and once with 64 idle cycles
after every element (``hb_run_cfg::element_gap``). When the two predictions differ, the
injection is timing dependent, and the block's count must lie between them and its FAIL bit
must equal one of them. Each line prints, per class::

   campaign march_b ALG 7 class coupling_idempotent claimed ... injections ran, ... detected,
   0 claimed missed, 0 disagreements, 0 timing dependent

Results
~~~~~~~

Each cell gives the faults detected (MEM_FAIL set) of those injected, claimed classes in
bold, and "t" counts the timing-dependent retention faults among them. WLS, BLS and CRD are
the wordline shorts, bitline shorts and concurrent-read disturb faults, and ADF read and ADF
write the decoder faults of one port. Every injection of every build agreed with the model
in FAIL bit and count, and no claimed fault was missed. The ``two_port`` row of the large
build comes from memories 13, 17 and 27, and the row marked large8 from memories 3 and 6.

.. list-table:: Large build
   :header-rows: 1

   * - row
     - SAF
     - TF
     - ADF
     - CFin
     - CFid
     - CFin word
     - CFid word
     - NPSF
     - disturb
     - retention
     - WLS
     - BLS
     - CRD
     - ADF read
     - ADF write
   * - ``mats``
     - **5/5**
     - 1/3
     - 3/3
     - 3/3
     - 1/3
     - 3/3
     - 1/3
     - 3/3
     - 2/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - 1/3
     - 3/3
   * - ``mats_plus``
     - **5/5**
     - 1/3
     - **5/5**
     - 3/3
     - 2/3
     - 3/3
     - 0/3
     - 2/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - 2/3
     - 3/3
   * - ``mats_plus_plus``
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 3/3
     - 3/3
     - 2/3
     - 2/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - 2/3
     - 3/3
   * - ``march_x``
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - 2/3
     - 3/3
     - 1/3
     - 3/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - 1/3
     - 3/3
   * - ``march_c_minus``
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 1/3
     - 3/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - **6/6**
     - **6/6**
   * - ``march_c``
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 3/3
     - 3/3
     - 2/3
     - 2/3
     - 1/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 3/3
     - 3/3
   * - ``march_a``
     - **5/5**
     - 3/3
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 1/3
     - 3/3
     - 2/3
     - 2/3 (2 t)
     - 0/3
     - 0/3
     - 0/3
     - 1/3
     - 3/3
   * - ``march_b``
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 1/3
     - 3/3
     - 2/3
     - 3/3
     - 0/3
     - 0/3
     - 0/3
     - 1/3
     - 3/3
   * - ``procedure_1``
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 1/3
     - 3/3
     - 2/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - 1/3
     - 3/3
   * - ``procedure_2``
     - 3/3
     - 3/3
     - 3/3
     - 3/3
     - 2/3
     - 3/3
     - 3/3
     - **5/5**
     - 2/3
     - 0/3
     - 0/1
     - 0/1
     - 0/1
     - 1/1
     - 1/1
   * - ``disturb``
     - 3/3
     - 3/3
     - 1/3
     - 1/3
     - 2/3
     - 3/3
     - 1/3
     - 2/3
     - **5/5**
     - 1/3 (1 t)
     - 0/3
     - 0/3
     - 0/3
     - 3/3
     - 2/3
   * - ``march_c_minus_column``
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - **5/5**
     - 3/3
     - 1/3
     - 3/3
     - 1/3
     - 0/3
     - 0/3
     - 0/3
     - 0/3
     - **6/6**
     - **6/6**
   * - ``pause``
     - **5/5**
     - 1/3
     - 3/3
     - 2/3
     - 1/3
     - 2/3
     - 2/3
     - 1/3
     - 2/3
     - **5/5**
     - 0/3
     - 0/3
     - 0/3
     - 2/3
     - 3/3
   * - ``two_port``
     - **3/3**
     - **3/3**
     - **3/3**
     - **3/3**
     - **3/3**
     - 3/3
     - 3/3
     - 1/3
     - 3/3
     - 1/3 (1 t)
     - **3/3**
     - **3/3**
     - **3/3**
     - **3/3**
     - **3/3**
   * - ``two_port`` (large8)
     - **4/4**
     - **4/4**
     - **4/4**
     - **4/4**
     - **4/4**
     - 4/4
     - 2/4
     - 2/4
     - 4/4
     - 1/4 (1 t)
     - **4/4**
     - **4/4**
     - **4/4**
     - **4/4**
     - **4/4**

.. list-table:: Small build
   :header-rows: 1

   * - row
     - SAF
     - TF
     - ADF
     - CFin
     - CFid
     - CFin word
     - CFid word
     - NPSF
     - disturb
     - retention
     - WLS
     - BLS
     - CRD
     - ADF read
     - ADF write
   * - ``mats``
     - **8/8**
     - 5/6
     - 6/6
     - 5/6
     - 2/6
     - 6/6
     - 2/6
     - 3/6
     - 4/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 4/6
     - 6/6
   * - ``mats_plus``
     - **8/8**
     - 3/6
     - **8/8**
     - 5/6
     - 4/6
     - 3/6
     - 2/6
     - 1/6
     - 5/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``mats_plus_plus``
     - **8/8**
     - **8/8**
     - **8/8**
     - 4/6
     - 3/6
     - 6/6
     - 3/6
     - 2/6
     - 5/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``march_x``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 4/6
     - 6/6
     - 3/6
     - 1/6
     - 5/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``march_c_minus``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 2/6
     - 2/6
     - 5/6
     - 1/6 (1 t)
     - 0/6
     - 0/6
     - 0/6
     - **8/8**
     - **8/8**
   * - ``march_c``
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 6/6
     - 6/6
     - 3/6
     - 3/6
     - 5/6
     - 1/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``march_a``
     - **8/8**
     - 6/6
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 3/6
     - 4/6
     - 5/6
     - 2/6 (3 t)
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``march_b``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 2/6
     - 2/6
     - 5/6
     - 3/6 (1 t)
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``procedure_1``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 2/6
     - 2/6
     - 5/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 4/6
     - 6/6
   * - ``procedure_2``
     - 6/6
     - 6/6
     - 5/6
     - 6/6
     - 2/6
     - 6/6
     - 5/6
     - **8/8**
     - 4/6
     - 0/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``disturb``
     - 6/6
     - 6/6
     - 3/6
     - 6/6
     - 5/6
     - 6/6
     - 3/6
     - 2/6
     - **8/8**
     - 3/6
     - 0/6
     - 0/6
     - 0/6
     - 6/6
     - 6/6
   * - ``march_c_minus_column``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 6/6
     - 2/6
     - 2/6
     - 5/6
     - 1/6 (1 t)
     - 0/6
     - 0/6
     - 0/6
     - **8/8**
     - **8/8**
   * - ``pause``
     - **8/8**
     - 5/6
     - 6/6
     - 5/6
     - 3/6
     - 6/6
     - 3/6
     - 3/6
     - 4/6
     - **8/8**
     - 0/6
     - 0/6
     - 0/6
     - 4/6
     - 6/6
   * - ``pause_column``
     - **8/8**
     - 5/6
     - 6/6
     - 5/6
     - 3/6
     - 6/6
     - 3/6
     - 3/6
     - 4/6
     - **8/8**
     - 0/6
     - 0/6
     - 0/6
     - 4/6
     - 6/6
   * - ``two_port``
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - 12/12
     - 7/12
     - 7/12
     - 9/12
     - 9/12 (8 t)
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**
     - **8/8**

The large build ran 714 injections with 491 detected and 4 timing dependent, large8 60
with 53 detected and 1 timing dependent, and the small build 1,494 with 1,004 detected and
14 timing dependent. Inside a word, the marches that read every cell after each of its
writes (March X and the longer ones) find every inversion coupling but only some idempotent
ones, because a forced value that equals the value just written to the victim leaves no
trace (for example ``<rising; 1>`` on an untwisted victim when the whole word goes from 0 to
1). The disturb test finds 4 of the 9 decoder faults it was given. Without a pause, a
retention fault is found only where the gap between a write and a read of its cell exceeds
the retention time, mostly in March A, March B, the disturb test and the two-port March.

No algorithm but the two-port March finds a wordline short, a bitline short or a
concurrent-read disturb fault, because none of the others ever reads and writes in one
cycle. The two-port March finds every one of them. A write-decoder fault leaves a wrong
value in the cells, so almost every algorithm finds it (the disturb test misses one of 3 on
the large build). A read-decoder fault leaves the cells right, and a read shows it only
where the other slot holds a different value at that moment. March C- reads every word
after both an up and a down element and finds all 14 of them, while MATS, March X, March A,
March B and Procedure I find only 1 of 3 on the large build. A one-to-many read fault on
slot 0 of memory 27 that takes the OR with row 119, for example, escapes March B in the
model, because whenever row 0 is expected to read 0, row 119 holds 0 as well. Under the
two-port March most of the retention faults are timing dependent (8 of 12 on the small
build), because its long elements leave gaps close to the retention time.

The test ``dr4_disturb`` runs the disturb test in one session on the group's memory with the
fewest rows and the one with the most (up to ``+max_depth`` words). On the large build that
is group 3 with memory 31 (16 rows) and memory 30 (512 rows, the most rows of any memory
that fits the test's time), and on the small build memory 7 (48 rows) and memory 6 (256
rows). Each memory gets three disturb faults on its last two rows, with counts of 1, the
hammer count (16) and the hammer count plus 2. Both memories must fail with the model's
count, and each must see exactly the reads and writes of the model's operation stream, so
the rows bound neither skips rows of the large memory nor adds any to the small one.

.. list-table::
   :header-rows: 1

   * - build
     - memory
     - rows
     - reads
     - writes
     - MEM_STAT.COUNT (block and model)
   * - large
     - 30
     - 512
     - 20,476
     - 3,072
     - 6
   * - large
     - 31
     - 16
     - 5,088
     - 768
     - 9
   * - small
     - 6
     - 256
     - 40,944
     - 6,144
     - 7
   * - small
     - 7
     - 48
     - 1,916
     - 288
     - 5

The blocked transitions (``npsf_blocked``), which only ``procedure_2`` injects, were all
found, 5 of 5 on the large build and 8 of 8 on the small build, each with the model's FAIL
bit and count.

The campaign lines, the ``two_port`` lines included, simulate about 1.81 million cycles on
the large build, 377,000 on large8 and 7.2 million on the small build, and took about 313,
11 and 147 CPU-seconds in the CI run of commit 3bbc773 on an eight-core machine. The port
classes add runs that hold only memories 17 and 27 (or 4 and 5), because no other campaign
memory can take them. Procedure II on those two memories alone takes about 45,000 cycles a
run, so ``campaign_procedure_2_large`` places one injection of each unclaimed port class
(``+port_spread=1``) instead of three. It takes 7 runs, 810,161 cycles and 154 CPU-seconds
(measured at a load average of about 12 on the 8-core machine, and 138 in that CI run), and
``campaign_two_port_large`` takes 21 in that run. ``campaign_procedure_2_small`` takes 27
runs, 3.81 million cycles and 81 CPU-seconds.
The lines run with::

   make test TEST_ARGS="-k 'campaign_*'"
   make test TEST_ARGS="-k dr4_disturb"

Pairs and port-interaction faults
---------------------------------

A two-port memory's pin model hands each cycle's read and write to the memory model
together (``hb_mem_model::cycle``), so a port-interaction fault acts exactly in the cycles in
which the block works both ports. The tests of this section log every run
(``RUN_CFG.LOG_EN``), read and free each entry as it appears, and compare the entries one by
one with the model's fails: SEQ, memory, element, operation index, the pin address read (the
partner's for a pair of form 1) and the failing bits. They also compare STATUS, ERR,
MEM_DONE, MEM_FAIL and every MEM_STAT with the model's run, and the test reads and writes at
each memory's pins with the model's operation stream, where a pair with its secondary access
counts one of each.

TP-1 (``tp_wordline_short``) runs the two-port March on the column-mux-1 memory of 100 rows
(large memory 17, small memory 5) once per wordline short: write wordline 0 with read
wordline 1, the last row with the one below it, rows 0 and 99 each with itself, and the two
edge pairs the other way round (1 with 0, 98 with 99). Every run must fail in the block and
in the model, with equal counts and entries.

TP-2 (``tp_bitline_short``) does the same on a column-mux-4 memory at three bit-group
boundaries (bits 0 and 1, the middle pair and the last pair), with 5 faults per boundary:
the bitline short from each side to the other, a disturb victim on each side, and a disturb
victim whose aggressor is one row away. A victim's aggressor is the cell across the boundary
when that cell is in another word (layout 0), and otherwise the victim's neighbor in its own
bit group, because in layout 1 both sides of a boundary belong to one word. The victims of
the three boundaries sit in row 0, the middle row and the last row. The memories are large
memory 13 (layout 1), memory 3 on large8 (layout 0) and small memory 4 (layout 1).

``pair_programs`` loads user programs at USTART 5 and runs them with ALG 31 on the two-port
memories of a line and on one single-port memory, where every pair is a plain access of the
current word. Before each program every memory gets a stuck cell in its last row, one in row
0 or 1 and an inversion coupling from the next row, and a two-port memory also gets one
fault of a port class, the classes in turn from the model's class lists. The parts
(``+part``) are these:

.. list-table::
   :header-rows: 1

   * - part
     - programs
   * - ``forms``
     - on BG 1 and BG 3 (``+backgrounds``), a fill and then a pair element for every partner offset (PROW 0 to 2, PCOL 0 and 1), direction and order, with both forms and a read between them in half of them. Every pair writes the value its word holds, so a good memory passes. The offsets include the same word (PROW 0 with PCOL 0, and PCOL 1 on column mux 1), the column-position wrap, partners past the last row, and the down direction on rows that are not a power of two (large memories 13 and 17, small memory 5)
   * - ``polarity``
     - on each of BG 0 to 4, a block per PPOL and SPOL pair: a fill with D XOR SPOL, form 1 up with PROW 1 and PCOL 1, a read of D XOR PPOL, form 0 down with PROW 1, and a read of D XOR SPOL, which fails row 0 when the polarities differ. BG 4 runs the blocks in a loop over the memory's word-oriented backgrounds. The single-port memory is left out, because there every word of a block with different polarities fails
   * - ``loops``
     - hammer counts of 3 up and down (column-fast), AMODE 1 over every row, AMODE 2 down over every row, an inner loop inside an outer one with ISEL 1 and 0, and an RWC followed by a pair on one address
   * - ``errors``
     - a fill and a pair element, then one of: a pair on BG 5, a pair at operation NOPS on BG 6, a pair code past NOPS on BG 5 (legal), PROW 3 with and without a pair, and bit 62 with and without a pair, then a last element. Every illegal element must end the run with ERR.PROG, STATUS.ELEM on it and none of its operations at the pins. Every second case runs with LOG_EN, so its memories run in sessions of their own and the error also keeps the later sessions from running

Results
~~~~~~~

Every line passed on both builds and on large8, with every entry, count and access count
equal to the model's. In TP-1 each of the six wordline shorts gives exactly one fail, on
both builds. The short of write wordline 0 to read wordline 1, for example, is seen only by
the form-1 pair of element 2 at row 0, which writes row 0 and reads row 2 and gets the AND of
rows 2 and 1. In TP-2 every fault was found:

.. list-table::
   :header-rows: 1

   * - memory
     - layout
     - bitline shorts, each
     - disturb victims, each
     - log entries
   * - large 13
     - 1
     - 146
     - 1
     - 885
   * - large8 3
     - 0
     - 64
     - 1 (2 for the victim right of the boundary)
     - 396
   * - small 4
     - 1
     - 252
     - 1
     - 1,521

On layout 0 the victim right of a boundary (position 0) fails twice. It flips when the
form-1 pair of element 0 at position 3 writes the aggressor and reads the wrapped partner, and
it keeps the flipped value until element 1 reads it. The victim left of the boundary flips
under the form-0 pair, and the form-1 pair of the same address writes it again at once.

.. list-table::
   :header-rows: 1

   * - line
     - memories
     - runs
     - log entries compared
     - CPU seconds
   * - ``pair_forms_small``
     - 1, 4, 5
     - 2
     - 5,430
     - 13.1
   * - ``pair_polarity_small``
     - 4, 5
     - 5
     - 1,281
     - 8.4
   * - ``pair_loops_small``
     - 1, 4, 5
     - 1
     - 102
     - 0.9
   * - ``pair_errors_small``
     - 1, 4, 5
     - 7
     - 18
     - 0.8
   * - ``pair_forms_large``
     - 13, 17, 23, 27
     - 1
     - 145
     - 11.4
   * - ``pair_polarity_large``
     - 13, 17, 27
     - 5
     - 1,822
     - 66.1
   * - ``pair_loops_large``
     - 13, 17, 23, 27
     - 1
     - 86
     - 5.3
   * - ``pair_errors_large``
     - 13, 17, 23, 27
     - 7
     - 24
     - 5.0
   * - ``pair_forms_large8``
     - 0, 3, 6
     - 2
     - 2,566
     - 10.4
   * - ``pair_polarity_large8``
     - 3, 6
     - 5
     - 1,454
     - 9.4
   * - ``pair_loops_large8``
     - 0, 3, 6
     - 1
     - 51
     - 1.0
   * - ``pair_errors_large8``
     - 0, 3, 6
     - 7
     - 18
     - 0.6

The large build's forms part runs on BG 1 alone (``+backgrounds=1``), because a bitline
short under BG 3 gave its line about 8,600 entries and three minutes of CPU time, and the
small build and large8 run BG 3 as well. The TP lines took 0.6 (TP-1, small), 7.6 (TP-1,
large), 8.7 (TP-2, small), 3.7 (TP-2, large8) and 44.0 CPU-seconds (TP-2, large). The lines run with::

   make test TEST_ARGS="-k 'tp*'"
   make test TEST_ARGS="-k 'pair_*'"

Repair target
-------------

The test ``repair_maps`` gives every memory of the build its own fault map and runs them
together. Each run of the test powers the block up on blank fuses (with ``por_en`` set,
or with ``por_en`` clear and ``CMD.REPAIR_APPLY`` when ``+por=0``), so the fuses are loaded
and the table is empty, and then starts March C- on every memory with ``BIRA_EN`` and
``REPAIR_EN``. After the run we read MEM_FAIL, MEM_REPAIRED, MEM_UNREP and every
``REPAIR[i][s]`` and judge each memory:

.. list-table::
   :header-rows: 1

   * - model
     - block
     - outcome
   * - repairable
     - MEM_REPAIRED, entries pass the check
     - hit
   * - repairable
     - not repaired
     - miss, printed with the map, its fail cells and the model's solution
   * - any
     - MEM_REPAIRED, entries leave fails
     - failure
   * - unrepairable
     - MEM_REPAIRED, entries pass the check
     - failure (the model missed a repair)

Every memory is also a failure when its REPAIR entries differ from the repair register that
its memory model received through the chain (compared by the model's ``hb_same_entries``
with the fused flags dropped, because the register holds none), when a spare that once held a target is
changed or dropped by a later broadcast, when MEM_FAIL differs from the model, or when a
failing memory is neither repaired nor unrepairable. The spare test is checked on its own.
Before the run the model runs it on a copy of each memory with its current contents, and
after the run every ``SPARE[i][s]`` must equal that record. The chain watch counts the
updates that equal image 1 or image 2 of the memory's table before its first new entry, and
each must reach the memory exactly once when it has free spares of that kind, and never
otherwise. The spare test's own entries are the only ones that may leave a memory again. The
test prints::

   repair target: H of R repairable maps repaired (P%)

and fails below 99% or on any failure. R counts the maps that fail and that the model can
repair. A second line splits the hits between maps with and without faults in the spares,
because a broken spare is what most often turns a legal cover into a dead end: the block may
give the broken spare row its first target, and the retest then finds a whole row that only
the spent spares could have taken.

With ``+fuses=1`` every run also goes end to end through the fuses. After the run we write
``CMD.FUSE_APPEND`` and compare every ``fuse_pgm`` pulse, in order, and the whole fuse array
with the model's plan, then check FUSE_STATUS.USED and that every entry is fused. A reset of
the BIST domain alone with ``por_en`` set then loads the fuses again. The table read back
must equal the model's fused entries and its load of the fuse array, the repair registers
must hold the same, and the power-on MEM_FAIL must match the model with the repairs in
place. With ``+rerun=1`` a second manufacturing run follows on the same faults, where every
entry is old. Old entries must stay as they are, and the results are judged as above
against the allocator given those entries.

``+runs=N`` sets the number of runs, ``+first=N`` starts them at run N, and ``+shards`` and
``+shard`` split them across testlist lines as in ``fault_campaign``. ``+groups=MASK``
splits one run by groups. Every memory still gets its map, but only the memories of the
named groups get their faults and are started and judged. The others must end the run with
no result bit, no table entry, no spare record and no image. Map names are the seed, the run
and the memory (``quarry.r3.m17``), so a printed miss can be rerun alone. ``+fuse_busy_min``
and ``+fuse_busy_max`` narrow the fuse macro's programming time (16 to 40 cycles by default,
within the specified 16 to 200) to keep appends short.

A top-level run is slow, and the spare test doubles the cycles of a large-build run (about
790,000), which then takes about four minutes. The large build therefore runs run 0 of seed
``tarn`` without the initial power-on, the fuses and the second run (``+por=0 +fuses=0
+rerun=0``), on memories 8 to 31 only, in two lines: group 1 (``_g1``) and groups 2 and 3
(``_g23``). Sessions run one group at a time anyway, so the lines test the same sessions on
the same maps as the whole run. Runs 0 to 12 of ``tarn`` (104 maps) run on large8 with the
same options, run 0 on ``repair_maps_first8_large8_run0`` and runs 1 to 12 on four more lines
(``repair_maps_first8_large8_0`` to ``_3``). A map depends only on its name (seed, run and
memory) and on the memory's table row, and large8 has the table rows of the large build's
first eight memories, so each of its memories gets the map that the same memory of the
large build would get in that run. Group 0 of the large build holds its 8,192-word memory,
which set the length of the old line of groups 0 and 1 (214 CPU seconds in a CI run); the
two lines that replace it took 67 and 65 CPU seconds on a loaded machine. Two small-build shards with everything on
cover 8 maps each in under half a minute. The 2,000 maps of the requirement would take
several hours this way, so they run on the analysis harness below. The lines run with::

   make test TEST_ARGS="-k repair_maps"

The spare test also adds checks that hold whatever the passes were. No spare whose record
has ``MORE`` may get a new entry, a new spare row needs a spare column on each of its
recorded bits, and a new spare column needs a spare row given in the run as the winning
spare row on each of its recorded rows.

The last measurement was taken with the allocator and the scheduler's spare test in place,
but before the lanes at the top level took the records into must-repair, so must-repair
could still give out a spare with ``MORE``:

.. list-table::
   :header-rows: 1

   * - build
     - maps
     - repairable
     - hits
     - misses
     - maps with a failure
   * - large
     - 128
     - 76
     - 63
     - 8
     - 31
   * - small
     - 16
     - 14
     - 14
     - 0
     - 1

Every failure is a broken spare rule, and every SPARE register and every count of test
images matched the model. All 46 repairable large-build maps without a fault in the spares
were repaired, and 17 of the 30 with one. These figures predate the lanes' pick rule, with
which every line passes.


Analysis harness
~~~~~~~~~~~~~~~~

The 2,000-map figure comes from ``tb_bira_maps``, a small wrapper in ``dv/unit/bira/`` with
one ``hb_bira_lane`` per memory of the build (``LANE`` = i) and one ``hb_bira_alloc``, wired to
each other as ``hb_top`` wires them. The repair table and the compare records are inputs of
the wrapper, and the allocator's writes and results are outputs. A C++ harness
(``tb_bira_maps.cpp``) keeps the table, drives it onto ``fuse_tab_valid`` and
``fuse_tab_target``, and plays the scheduler.

Each run gives every memory its own map from ``hb_repair_map`` (``heron.r12.m5`` is run 12,
memory 5). The spare test is not replayed, because the block records it in a recorder beside
each analysis lane, which the wrapper does not hold. The model runs it on every faulty memory from the empty
table, and the harness drives the records onto the wrapper's ``lane_spare_tested``,
``lane_spare_count``, ``lane_spare_more`` and ``lane_spare_pos`` for the whole run. The
wrapper passes them to the allocator and gives each lane its must-repair inputs,
``spare_flag`` (COUNT not zero) and ``spare_more``, as ``hb_top`` does. Then up to R+C+1
passes follow:

1. For every memory of the pass we compute its March C- compare stream from the model's
   operation stream and a copy of the faulty memory with the table's entries applied as
   spares. Cells start at zero in every pass, as in the exhaustive allocator's retests,
   and March C- writes every word before it reads one.
2. We pulse ``sched_bira_clr_p`` and then send every lane its stream at the same time, one
   operation per cycle, so a read gives a record in its own cycle and a write leaves the
   cycle empty.
3. Four cycles after every lane's ``bira_busy`` is low we pulse ``sched_alloc_start_p`` with
   the pass's memories in the mask and wait for ``alloc_done_p``. Each ``alloc_wr_p`` reaches
   the table one cycle later, as in the fuse controller, and becomes the memory's spare in
   the next pass.
4. Exactly the memories with ``alloc_new`` set are retested. A clean retest means repaired.
   A memory that is flagged in ``alloc_unrep``, or still fails in pass R+C+1, is
   unrepairable.

The harness checks every pass as it goes:

.. list-table::
   :header-rows: 1

   * - check
     - failure when
   * - fail cells
     - the harness stream and the model's ``fail_cells`` give different cells
   * - ``bira_fail``
     - it differs from whether the pass had fail cells
   * - writes
     - a write goes outside the mask, to an entry that is already valid or was written
       earlier in the run, or with a target at or above ``2^raw`` (rows) or ``width``
       (columns)
   * - must-repair
     - the spares that a lane took online, per kind, are not the first ones in the order of
       the pick rule (clean free spares in ascending index, then the other free ones without
       ``MORE``), or one of them was already valid
   * - new entries
     - ``alloc_new`` differs from the writes, the new entries leave a fail cell of the pass
       uncovered under the cover rule, or a new spare's recorded position is not hidden, or
       it has ``MORE`` set
   * - results
     - a clean pass gets ``alloc_new`` or ``alloc_unrep``, a failing memory gets neither,
       or it gets both
   * - time-outs
     - ``bira_busy`` stays high or ``alloc_done_p`` is missing for 100,000 cycles

At the end of the run every memory is judged against ``hb_repair_alloc::solve`` on the same
faults with an empty table and the same records, and every claimed repair goes through
``check``, as in the top-level test (hit, miss, failure). A map with a failure in any pass
is never a hit. A miss line gives the map, its recipe, every pass (its fail cells, ``new``
or ``unrep``, the lane's must-repair picks and its own ``bira_unrep``, the fewest spares of
a cover under the spare rules, and whether there was one at all), the table at the end, the
model's solution, the records and the fault list. The bound checkers of both units run in
every pass. A second summary line counts the maps with recorded spare fails and the spares
with ``MORE``.

Each testlist line prints::

   repair target: H of R repairable maps repaired (P%)

and the runner adds up the lines of the seeded maps per build and overall. A line fails
below 99% or on any failure. The large build runs 63 runs (2,016 maps) of seed ``heron`` in
nine lines of seven runs, and the small build 250 runs (2,000 maps) of seed ``wren`` in two
lines. A large-build run simulates about 180,000 cycles, most of them the 81,920 slots of
March C- on the 8192-word memory, in about 10 seconds of CPU time. A small-build run of 8
maps takes about half a second. The lines run with::

   make test TEST_ARGS="-k bira_maps"

Map mix
~~~~~~~

The maps are those of ``hb_repair_map``, drawn from the seed name alone. The number of
parts in the main array is 1 to 5 with weights 14, 30, 28, 18 and 10 percent when the
memory has two spares or more, and 1 or 2 (62 and 38 percent) with a single spare. Each
part is drawn as follows.

.. list-table::
   :header-rows: 1

   * - part
     - with spare columns
     - without (small build)
   * - one to three single cells (70% stuck-at, otherwise transition)
     - 26%
     - 60%, one or two cells
   * - a dead wordline or a broken stretch of 3 to 6 bits on a wordline
     - 18%
     - 25%
   * - a whole bitline stuck at one value
     - 16%
     - none
   * - a cluster of up to 3 by 4 neighboring cells
     - 18%
     - none
   * - a word decoder fault (no access, many to one, one to many)
     - 10%
     - 15%
   * - one to three more cells on the wordline of the last fault
     - 12%
     - 60% of the later parts

After that, a spare row gets a fault with 30% odds (14% without spare columns): one or two
stuck cells, a dead wordline or a wordline that also opens a main row. A spare column gets
one with 30% odds: a whole bitline stuck at 1 (a quarter of them) or one or two stuck
cells. Every map of these seeds fails in pass 1.

Results
~~~~~~~

Every memory of the build gets a map, so the two-port memories (large memories 3, 6, 13, 17
and 27, small memories 4 and 5) are among them. Their passes run March C-, which has no pair,
so a two-port lane analyzes them exactly as a single-port one. The wrapper feeds the analysis
units compare records directly, so it cannot see which row a lane gives a pair's read. The
port-interaction faults and that row rule are checked at the top level by
``repair_port_faults``.

The figures below were measured after large memory 17 and small memory 5 became 100-word
memories with column mux 1, which changed their maps, with every memory's records driven
for the whole run. The whole set of eleven lines took 344 CPU seconds with its two builds.

.. list-table::
   :header-rows: 1

   * - build
     - maps
     - repairable
     - repaired
     - misses
     - failures
     - repair target
   * - large
     - 2,016
     - 1,270
     - 1,268
     - 2
     - 0
     - 99.8%
   * - small
     - 2,000
     - 1,305
     - 1,305
     - 0
     - 0
     - 100.0%
   * - both
     - 4,016
     - 2,575
     - 2,573
     - 2
     - 0
     - 99.9%

No claimed repair was rejected by the checker, every lane's must-repair picks followed the
pick rule, and no new entry broke the spare rules. Each of the nine large-build lines and
both small-build lines meets the 99% target on its own. The spare test changed the
exhaustive allocator's verdict on 12 large-build maps and on none of the small build. Eleven
became repairable. In ``heron.r4.m26``, for example, spare column 1 has recorded row 130,
and the allocator now gives spare row 1 row 130 in the same pass although row 130 has no fail
cell, so the column's faulty cell is never reached. Without the record the retest found that
cell under a valid column, where no spare row may cover it. One map became unrepairable: in
``heron.r11.m9`` the wordline of spare row 1 also opens row 2, so image 1 records ``MORE`` on
its test target row 1, although the spare would work on row 2 itself.

Every miss comes from a spare fault that the spare test cannot see. ``heron.r26.m17``, whose
spare row 0 failed where it crosses spare column 0, was a third miss before memory 17 changed
shape, and its new map is no longer among the misses.

.. list-table::
   :header-rows: 1

   * - map
     - fault the test misses
     - block
     - exhaustive allocator
   * - ``heron.r13.m25``
     - faulty cells of spare column 0 that image 2 does not reach (it records row 81 only)
     - R0 row 81, C0 bit 10 and C1 bit 6 in pass 1, then the retest finds one more cell that no free spare covers
     - R0 row 23, R1 row 103 and C1 bit 6 in two passes
   * - ``heron.r60.m9``
     - spare row 0's wordline also opens row 0, its own test target in image 1
     - must-repair gives R0 row 1, and the retest fails on rows 0 and 1
     - R1 on row 1

A free spare row and a free spare column are never valid in the same image, so the cell where
they cross is first read in the retest. In ``heron.r22.m30``, ``heron.r23.m0`` and
``heron.r62.m20`` the retest then needs spare column 1 on the failing bit. Spare column 1 has
recorded the dead row of the map, and that row is held by a spare row that pass 1 gave out.
That spare row was free at the spare test and moves the access to another wordline, so the
cover rule hides the recorded row and both the model and the block give spare column 1 in
pass 2. An earlier form of the rule let only a new spare row of the same pass hide a recorded
row, which left these three maps and ``heron.r50.m9`` unrepaired.

The directed map ``bira_dead_spare_row_large`` puts two stuck cells, (row 1, bit 0) and
(row 2, bit 1), on every memory of the large build and kills the wordline of spare row 1 on
the even memories and of spare row 0 on the odd ones.
Image 1 sees every bit of the dead spare row fail, so its record has ``MORE`` set and the
allocator never gives it out. All 32 memories are repaired, and no cover uses the dead spare
row.

Cycle cost of analysis
~~~~~~~~~~~~~~~~~~~~~~

Analysis must cost nothing on a run without fails, and on a run with fails at most one
cycle per step that changes the analysis state, with at most 2RC + 2RC + R + C + 1 such steps in
a pass (21 on the large build, 2 on the small). ``ar1_clean_cycles`` and ``ar5_fail_cycles``
run one memory with its master quiet and its grant at once, first without ``BIRA_EN`` and
then with it, each with blank fuses loaded by ``CMD.REPAIR_APPLY``. Passes are told apart by
their access count, which the model gives for the program, and a pass costs the cycles from
its first to its last access at the memory. With blank fuses every spare is free, so a run
with ``BIRA_EN`` starts with two spare-test passes on the large build and one on the small
build. The testbench checks that the memory's repair register takes each image and then its
table entries, and counts the spare-test accesses with the rest.

AR-1 compares the analysis pass (pass 1) from its first access to ``irq`` with the run
without ``BIRA_EN`` from its first access to ``irq``. The START write crosses from ``pclk``
with a latency that varies by a cycle or two, and a run with analysis holds its window
through the spare test, so neither START nor ``own_req`` marks the start of pass 1. The
table broadcast that ends the spare test is seen at ``rep_update``, but pass 1 starts later
after it than a plain run starts after ``own_req``, so that distance is only printed. The
test prints one ``AR1`` or ``AR5`` line per run with every figure as ``name=value``,
including the whole run from START to ``irq`` with the spare test (``run``).

``+picks`` names the memories of ``ar1_clean_cycles`` (``deepest``, ``longest``, or both by
default) and ``+modes`` its runs with analysis (``bira``, ``bira+repair``, or both by
default). Each memory starts with its own run without ``BIRA_EN``, and both modes are
compared with it. The target holds for any N, so the large build measures its 128-word
memory, and the small build runs its 8,192- and 2,048-word memories on one line, which is
cheap with eight lanes. The 8,192-word memory of the large build is memory 1, whose table
row large8 shares, and the run touches no other memory, so it is measured on large8 with one
line per mode (``ar1_clean_cycles_large8_8192_bira`` and ``_repair``), each with its own run
without ``BIRA_EN``. On the large build each of these lines took about 190 CPU seconds,
and one line of both modes ran past the runner's limit on a loaded machine.

The fault cases are placed on physical cells once the table has been broadcast:

.. list-table::
   :header-rows: 1

   * - case
     - program
     - faults
   * - ``hammer``
     - wordline disturb with ``PARAM[2]`` reads a word (32 unless ``+hammer`` gives another count)
     - one cell stuck at 1, so each hammered read of its word fails
   * - ``bitline``
     - March C-
     - every cell of one bitline stuck at 0
   * - ``rows``
     - March C-
     - every word of two wordlines with its even bits stuck at 0 and its odd bits at 1
   * - ``every``
     - March C-
     - bits 0 and 1 of every word stuck at 0 and 1

``+faults`` picks the cases and ``+modes`` the runs with analysis. Each case starts with its
own run without ``BIRA_EN``, and the runs of both modes on a line are compared with that one
run. The bound does not depend on the depth, so the cases run on the 1,000-word memory 2 of
large8 and of the small build. Large8 has the lanes and the spares of the large build (two
rows and two columns, so the same bound of 21), and one memory runs alone, so its 32 lanes
are not needed. The small build runs the hammer case on one line and the other three cases
on another (``ar5_hammer_cycles_small_1000`` and ``ar5_fail_cycles_small_1000``). Large8 runs
each case on a line of its own (``ar5_bitline_cycles_large8_1000`` and so on), and the hammer
case once per mode (``ar5_hammer_cycles_large8_1000_bira`` and ``_repair``), each with its own
run without ``BIRA_EN``. These lines ran on the large build's 1,024-word memory 14 before,
where the five took about 475 CPU seconds in a CI run, and both modes of the hammer case on
one line came close to the runner's limit under load.

The repair results of every run with ``BIRA_EN`` are replayed on the model as in the repair
tests, and with ``REPAIR_EN`` the March C- cases are also judged by the model's exhaustive
allocator. STATUS, ERR, ``MEM_FAIL``, ``MEM_UNREP``, ``MEM_REPAIRED``, ``MEM_STAT``, the number of
accesses, the REPAIR window and the repair register of every memory must all agree, so a fail
that the analysis lost or took twice shows up here.

The table gives the figures of the current step. Only the hammer case takes an extra cycle,
one in its first pass. A clean pass with ``BIRA_EN`` ends 13 cycles after its last access, as
without it.

.. list-table::
   :header-rows: 1

   * - build, memory
     - case
     - extra cycles in each pass (bound)
     - last access to the broadcast or ``irq``, with and without ``BIRA_EN``
   * - large8, 8,192 words (memory 1 of both builds)
     - clean
     - 0 (0)
     - 13 and 13
   * - large, 128 words, L = 2, two stages
     - clean
     - 0 (0)
     - 13 and 13
   * - small, 8,192 and 2,048 words
     - clean
     - 0 (0)
     - 13 and 13
   * - large8, 1,000 words
     - bitline, rows and every
     - 0 (21)
     - 30 to 31 and 12
   * - large8, 1,000 words
     - hammer
     - 1 in pass 1, 0 in the retest (21)
     - 30 and 12
   * - small, 1,000 words
     - bitline, rows and every
     - 0 (2)
     - 27 and 12
   * - small, 1,000 words
     - hammer
     - 1 in pass 1, 0 in the retest (2)
     - 27 and 12

Spare test
~~~~~~~~~~

The spare tests replay each memory of a session in the same way as the repair tests, with
the spare test in front. The images come from the memory's table entries through the model's
``hb_spare_test``, as in the repair and cycle tests, and the memory's repair register must
take exactly those values,
then its table entries again, before pass 1. Each image's pass is run on a copy of the
memory, and its fails go to the recorder of the same ``hb_spare_test``, whose records
``SPARE[i][s]`` must show for every memory. Every cover that the block broadcasts must keep
the old entries, cover the pass's fail cells and hide each recorded position of a new
spare. The model's complete search under these rules (``hb_each_cover``) decides whether a
memory may be reported unrepairable.

Two-port register files
-----------------------

The two-port memories are memories 3, 6, 13, 17 and 27 of the large build, 3 and 6 of large8
and 4 and 5 of the small build. Three tests take them through the log, the repair path and
the in-field manager, each with a line per build. Expected values come from the model's
two-port cycle and its pairs. ``hb_op`` says whether a pair's secondary access happens
(``partner``), and ``hb_fail`` marks a pair's read (``pair_read``) and gives the row that the
analysis takes (``row``). The pin traces of a two-port memory list a cycle that uses both
ports as its read followed by its write, and compare them with the accesses of the model's
stream. The repair replay of the other repair tests takes its fail cells from ``row`` and
feeds no pair read to the spare-test recorder, so it serves the two-port March as it serves
March C-.

``log_pairs`` runs this program from ``USTART`` 40, all on the checkerboard:

.. list-table::
   :header-rows: 1

   * - element
     - operations
     - ``PROW``, ``PCOL``
     - ``PPOL``, ``SPOL``
   * - 0
     - ⇑(w0)
     - 0, 0
     - 0, 0
   * - 1
     - ⇑(r0,P1,P0)
     - 0, 1
     - 0, 0
   * - 2
     - ⇑(P0,r0,w1)
     - 1, 0
     - 0, 0
   * - 3
     - ⇓(P1,r1,P0)
     - 2, 1
     - 1, 1
   * - 4
     - ⇑(r1,P0,P1,w0)
     - 1, 1
     - 1, 1
   * - 5
     - ⇑(r0), ``END``
     - 0, 0
     - 0, 0

Every pair writes the value that its word holds and reads what its partner holds, so a good
memory passes. Element 1 wraps the partner to position 0 at the last position of every row,
and elements 2 to 4 have no partner on their last one or two rows, where a pair is its
primary access alone and a form-1 pair spends no log credit. The faults are a bitline short
from position 1 to position 2 of bit 5, a wordline short of the middle row with the row
above it, a read disturb of the second-last row by the last one, two stuck cells (one on row 3
at position 0, which element 1 also reads as a wrapped partner) and one under the program's
last read. That last cell makes the run end with entries still valid, so the lane's credits
are below the depth when its checker compares them with the free entries at the end of the
run. The test also checks that the model's stream has wrapped pairs and pairs without
partner, that the model's fails include pair reads, and that its last fail is the last read.

``repair_port_faults`` gives each case a new die (blank fuses and only that case's fault)
and runs the two-port March with ``BIRA_EN`` and ``REPAIR_EN`` on its memory alone. The
narrow memory is the build's column-mux-1 two-port memory (large memory 17, small memory 5,
and on large8, which has none, memory 3), and the wide one its last column-mux-4 two-port
memory (large memory 13, large8 memory 6, small memory 4). Rows are physical.

.. list-table::
   :header-rows: 1

   * - case
     - memory
     - fault
     - small
     - large8
     - large
   * - 0
     - narrow
     - write and read wordlines of row 5 shorted
     - one spare row on row 5
     - one spare row on row 5 (pin row 41)
     - one spare row on row 5
   * - 1
     - wide
     - wordlines of row R shorted, R the build's spare row count
     - one spare row on row 1 (pin row 2), spare row 0 clean after 4 failing pair reads on its
       test target
     - one spare row on row 2, spare row 1 clean after 2 failing pair reads
     - one spare row on row 2, spare row 1 clean after 4 failing pair reads
   * - 2
     - wide
     - write wordline of row 20 shorted to the read wordline of row 21
     - spare row on row 20
     - spare row on row 20
     - spare row on row 20
   * - 3
     - wide
     - bitline short from position 1 to position 2 of bit 3
     - unrepairable (128 failing rows, one spare row), and so is the model
     - spare column on bit 3 (the model's first cover also takes both spare rows)
     - spare column on bit 3
   * - 4
     - wide
     - read disturb of row 41 by row 40
     - spare row on row 40
     - spare row on row 40
     - spare row on row 40
   * - 5
     - narrow
     - read disturb of row 12 by row 13
     - spare row on row 13
     - spare row on pin row 45
     - spare row on row 13
   * - 6
     - wide
     - write decoder that opens no wordline for row 30
     - unrepairable
     - unrepairable
     - unrepairable
   * - 7
     - narrow
     - read decoder that opens row 34 for row 33
     - unrepairable
     - unrepairable
     - unrepairable
   * - 8
     - narrow
     - cell of row 33, bit 0, stuck at 1
     - unrepairable
     - spare column on bit 0
     - spare column on bit 0

The model agrees with the block in every case. Cases 6 to 8 show what the row rule of pair
reads does to faults of the array itself. A pair that reads the faulty word fails at the row
that the write port wrote in that cycle, so the fail cells of one faulty row spread over the
rows of its partners. In case 6 they lie on the row parts 28 to 32 (118 cells in the small build's run),
which no set of spares covers, and a single stuck cell (case 8) fails on rows 31, 33 and 35 of the
small build's memory 5. Under March C- that cell takes one spare row on row 33, and under the
two-port March the memory is unrepairable. With spare columns the cells of one bit are still
covered.

Each case checks the replayed passes, every SPARE register against the replay, a clean record
wherever only pair reads failed on a spare row's test target (cases 1 and 3), and
MEM_REPAIRED and MEM_UNREP against ``hb_repair_alloc`` for ALG 12 on the same faults and
records, whose ``check`` must pass on the block's entries. Cases 0 and 1 must end with exactly
one spare row on the shorted row. A two-port March without analysis follows and must pass
exactly when the memory was repaired. A repaired memory then goes through
``CMD.FUSE_APPEND``, a power-up with ``por_en`` clear whose ``CMD.REPAIR_APPLY`` loads the
record, and the same March on the fused repair, which must pass. ``+only`` names the cases to
run (``+only=0,1,5,8``), and the large build's line runs those four, its two column-mux-1
cases and its two cases of free spare rows next to a fault, to stay short.

``safe_two_port`` runs a whole window and releases in the self-check, in the middle of every
element and at the ends of elements 1 and 3 on each two-port memory of up to 1,024 words in
turn, with 400 cycles between windows in which the owner issues a read, a write or both
(never on one word) in 80% of the cycles. Every gap must have cycles with both ports in use.

The figures below come from this branch with the two-port RTL in it, where all nine lines
passed. The machine was shared with other work, so the CPU times (of the run, without its
build) are those of a loaded machine.

.. list-table::
   :header-rows: 1

   * - line
     - result
     - cycles
     - CPU time
   * - ``log_pairs_small``
     - pass, memory 4: 282 entries equal to the model's fails (275 of them pair reads, 135 read
       on another row than the written one), 42 stops handled (3 through the TAP), about 3
       entries valid at the end, 7,721 cycles from ``own_req`` to ``irq`` with and without
       LOG_EN
     - 118,523
     - 3 s
   * - ``log_pairs_large8``
     - pass, memory 3: 147 entries (140 pair reads), about 28 valid at the end, 3,884 cycles with
       and without LOG_EN
     - 198,601
     - 11 s
   * - ``log_pairs_mem13_large``
     - pass, memory 13 (75 rows): 176 entries (169 pair reads), about 2 valid at the end, 4,545
       cycles with and without LOG_EN
     - 196,164
     - 72 s
   * - ``repair_port_faults_small``
     - pass, 5 of the 9 cases repaired and cases 3, 6, 7 and 8 unrepairable, as the model says,
       2 spare rows clean after failing pair reads on their test targets
     - 228,670
     - 7 s
   * - ``repair_port_faults_large8``
     - pass, 7 cases repaired and cases 6 and 7 unrepairable, 3 spare rows clean after failing
       pair reads
     - 389,828
     - 19 s
   * - ``repair_port_faults_large``
     - pass, cases 0, 1, 5 and 8 repaired, 1 spare row clean after failing pair reads (all nine
       cases gave the large8 outcomes in a run of 368,371 cycles and 119 CPU seconds)
     - 155,267
     - 47 s
   * - ``safe_two_port_small``
     - pass, 20 of 20 windows intact on memories 4 and 5
     - 62,135
     - 2 s
   * - ``safe_two_port_large8``
     - pass, 20 of 20 windows intact on memories 3 and 6
     - 71,916
     - 4 s
   * - ``safe_two_port_large``
     - pass, 50 of 50 windows intact on memories 3, 6, 13, 17 and 27
     - 136,908
     - 49 s

On the same branch every other line of the log, repair, spare and in-field tests of the small
build and of large8 passed (the four ``repair_maps_first8_large8`` lines were not run), and so did the ``repair_maps`` lines of all three builds (the two
large-build lines, the two small-build shards and ``repair_maps_large8``), which give every
memory a map, the two-port memories included, and run March C- on them.

Deferred pair-read fails
------------------------

In pass 1 of a session with ``REPAIR_EN`` the analysis leaves out every fail of a pair's
read, and the memory is retested even when pass 1 gave it no entry. The ``defer_pairs`` test
checks this on one register file per line. Each line builds a new die (blank fuses, the
table loaded, only its own faults), runs the two-port March (ALG 12) with ``BIRA_EN`` and
``REPAIR_EN`` on that memory alone, and judges the run in two ways. The repair replay of the
other repair tests follows the run pass by pass, with the pair reads of pass 1 kept out of
its fail cells. A fresh model of the same faults then goes to ``hb_repair_alloc`` for ALG 12,
which searches every cover and says whether pass 1 defers, whether the memory is repairable
and in how many passes, and how deep a failing memory goes. ``MEM_REPAIRED``, ``MEM_UNREP``,
the pass count and the deferral must agree with it, the block's entries must leave no fail in
the model, and a two-port March without analysis afterwards must pass exactly when the memory
was repaired. The memory model flags every cycle that puts both ports on one word.

.. list-table::
   :header-rows: 1

   * - line
     - stimulus
     - judged by
   * - ``defer_stuck_cell_small_5``, ``defer_stuck_cell_large_17``, ``defer_stuck_cell_large8_3``
     - cell of row 33, bit 0, stuck at 1
     - replay and allocator, one new entry that covers row 33 bit 0 (in the small build the
       spare row on row 33), repaired in two passes with pass 1 deferred
   * - ``defer_wordline_short_small_5``, ``defer_wordline_short_large_17``
     - write and read wordlines of row 5 shorted, so only pair reads fail
     - replay and allocator, one spare row on row 5 after three passes, and exactly the
       broadcasts of the spare test and of pass 2 (pass 1 gives none)
   * - ``defer_pass_limit_small_5``
     - the wordline short of row 5, and a stuck bit placed in the spare row as soon as
       pass 2 takes it
     - replay and allocator, the memory still fails in pass R+C+2 = 3, is not retested after
       it and ends unrepairable
   * - ``defer_mixed_small_5``, ``defer_mixed_large8_3``
     - a stuck cell in row 5 and the wordline short of row 5 (small build), or three stuck
       cells on each of rows 33 and 40 and bitline shorts on bits 3 and 9 (large8)
     - replay and allocator, repaired with every spare of the memory
   * - ``defer_single_pass_small_5``, ``defer_single_pass_large8_3``
     - the stuck cell of row 33 with ``BIRA_EN`` and without ``REPAIR_EN``
     - one pass, which takes the pair reads at the written row. The model's fail cells lie
       on more than one row, ``MEM_UNREP`` must match the model's cover search, and the
       entries must cover the model's cells. In the small build the cells lie on rows 31, 33
       and 35, so the memory is unrepairable.
   * - ``defer_stops_small_5``
     - ``CMD.ABORT`` in the middle of pass 1 and of pass 2 of the wordline short, then
       ``WDOG`` limits from 1 up with a master that grants at once
     - ``STATUS`` (``DONE`` and ``ABORTED``), ``ERR``, ``MEM_DONE``, ``MEM_REPAIRED`` and
       ``MEM_UNREP`` clear, the table equal to the replay of the passes analysed before the
       stop, and the repair register equal to the table when the request falls
   * - ``defer_watchdog_small_5``
     - the watchdog at the end of pass 1 and of pass 2, from a program with an idle tail
       (see below)
     - the model's fails and reads per pass, and the rules of a stopped run
   * - ``defer_power_on_small_5``
     - power-on with ``por_repair_en`` and the stuck cell of row 33
     - power-on replay, memory 5 repaired and ``ready_pass`` high

The model's own check is ``deferred_pairs`` in ``test_model``. On small memory 5 it checks
that the stuck cell of row 33 gives the one fail cell (33, 0) in pass 1 and is repaired in
two passes, that the single pass without ``REPAIR_EN`` spreads it over rows 31, 33 and 35
with no cover, that the wordline short of row 5 gives pass 1 no fail cell and is repaired in
three passes. With a spare row that goes bad after the spare test, the wordline short
(pair reads only in pass 1) must end unrepairable in pass 3 (R+C+2), and the stuck cell,
which pass 1 takes, in pass 2 under the two-port March and under March C- alike. The same faults are checked
on the large build's memory 17, and a single-pass cover on large8 memory 3 must hide every
fail of a second run.

Watchdog stops
~~~~~~~~~~~~~~

``WDOG`` cannot be written during a run, and the wait for the window before a session is
longer than any idle stretch inside a run of the two-port March. With the grant at once,
``defer_stops_small_5`` saw limits 1 to 10 stop the run before its first test read and limit
11 let it finish, so that March gives no watchdog stop inside pass 1 or pass 2.
``defer_watchdog_small_5`` therefore runs a user program: the two-port March without its
``END``, then a loop of one-wordline reads (``AMODE`` 1) with an inner loop of 8, whose outer
count comes from ``PARAM`` and runs past the rows of memory 5. In the iterations beyond its
rows memory 5 issues nothing, so the program ends with a stretch in which no lane has an
operation in flight. The model gives the number of such element steps, and the limit is half
of it, because every executed element takes at least one cycle.

.. list-table::
   :header-rows: 1

   * - stop
     - set-up
     - idle steps, limit
   * - in pass 1
     - memory 5 alone, its spare row fused on another row, so the session has no spare test,
       and an outer count of 140
     - 400, 200
   * - in pass 2
     - memory 5 with memory 2 (125 rows) in one session, both spare rows free, and an outer
       count of 125. Memory 2 issues in every step, so the tail is idle only in the retest,
       which runs memory 5 alone.
     - 250, 125

Memory 5 carries the wordline short of row 5, so pass 1 fails only in pair reads and
defers them, and pass 2 would take a spare row on row 5. The stopped run must end
with ``STATUS.DONE`` and ``STATUS.ABORTED``, ``ERR.WDOG`` alone, ``MEM_DONE``,
``MEM_REPAIRED`` and ``MEM_UNREP`` clear for both memories, ``MEM_FAIL`` and the fail count
of memory 5 equal to the model's fails of the passes run, and exactly the test reads of the
spare-test pass and of the passes up to the stopped one. Because the stopped pass is not
analysed, the table must be the table of the start, and every memory of the session must
hold it when its request falls. The pass-2 case must see the image and then the table as its
only broadcasts, and the pass-1 case none. A third run of the pass-2 set-up without the
watchdog must repair memory 5 with one spare row on row 5 after three passes, which shows
that the stop is what keeps the table unchanged.

A loop counted by the memory's rows (``LCOUNT`` 14) does not give this tail, because such a
loop runs to the largest bound of the memories in the pass, and in the retest memory 5 runs
alone (the request fell 7 cycles after the last read). The test therefore counts from
``PARAM``.

Checkers
~~~~~~~~

Two bound checkers come with the feature. ``hb_defer_chk`` is bound into every ``hb_lane``
and ``hb_tally_chk`` into ``hb_sched_tally``. Both are part of every top-level build, and of
the unit testbenches ``tb_lane``, ``tb_sched`` and ``tb_sched_small``.

.. list-table::
   :header-rows: 1

   * - checker
     - rule
     - meaning
   * - ``hb_defer_chk``
     - DEFER_KEPT_OUT
     - no fail of a pair's read enters the analysis in a deferred pass
   * - ``hb_defer_chk``
     - OTHER_FAILS_IN
     - every other fail does
   * - ``hb_defer_chk``
     - DEFER_FLAG
     - ``lane_bira_defer`` is high exactly when a pair read of the pass failed while the
       pass deferred
   * - ``hb_defer_chk``
     - CREDITS_BACK, CREDIT_ONCE
     - every read of an analysis pass gives its analysis credit back exactly once, so none
       is open when the lane is idle
   * - ``hb_tally_chk``
     - PASS_BOUND
     - the pass count stays between 1 and R+C+2
   * - ``hb_tally_chk``
     - DEFER_FIRST_ONLY, DEFER_NEEDS_REPAIR
     - a lane defers only in pass 1 of a session with ``REPAIR_EN``
   * - ``hb_tally_chk``
     - LATE_RETEST_DEFERRED
     - only a memory with a deferred pass is retested after pass R+C+1
   * - ``hb_tally_chk``
     - RETEST_REPAIRABLE
     - an unrepairable memory is never retested
   * - ``hb_tally_chk``
     - REPAIRED_ENTRY
     - a memory is repaired only after an entry in its session

The formal tasks ``fv_sched.small`` and ``fv_bira_lane.tiny`` prove the same rules on their
units (see Formal proofs). The scheduler proof takes the lanes' deferral flags as free
inputs and shows that the scheduler defers only with analysis on and only in the first
analysed pass of a session, runs at most R+C+2 analysed passes in a session and repairs
only a memory that got an entry in it. The lane proof shows that the fail flag is set
exactly by fails that entered the analysis and the deferral flag exactly by deferred ones.
On the integrated RTL ``fv_sched.small`` was proved in 405 s and ``fv_bira_lane.tiny`` in 40 s, on
a machine shared with other runs.

Results
~~~~~~~

Every line below passed on the integrated RTL. The CPU times are those of the run without its
build, on a machine shared with other work.

.. list-table::
   :header-rows: 1

   * - line
     - result
     - cycles
     - CPU time
   * - ``defer_stuck_cell_small_5``
     - pass, spare row on row 33, repaired in 2 passes with pass 1 deferred, as the model
     - 8,032
     - 0.7 s
   * - ``defer_stuck_cell_large_17``
     - pass, spare row 0 on row 33, 2 passes, as the model
     - 23,574
     - 17.1 s
   * - ``defer_stuck_cell_large8_3``
     - pass, spare row 0 on row 33, 2 passes, as the model
     - 24,900
     - 3.5 s
   * - ``defer_wordline_short_small_5``
     - pass, pass 1 deferred with no fail cell, spare row on row 5 from 4 fail cells of pass
       2, clean pass 3
     - 9,672
     - 0.8 s
   * - ``defer_wordline_short_large_17``
     - pass, spare row 0 on row 5 in 3 passes, as the model
     - 25,233
     - 13.7 s
   * - ``defer_pass_limit_small_5``
     - pass, unrepairable after pass 3, the model's deepest pass 3
     - 7,732
     - 0.7 s
   * - ``defer_mixed_small_5``
     - pass, spare row on row 5 in 2 passes
     - 8,028
     - 0.6 s
   * - ``defer_mixed_large8_3``
     - pass, spare rows on rows 33 and 40 in pass 1 (6 fail cells), spare columns on bits 3
       and 9 in pass 2 (128 fail cells), clean pass 3, as the model
     - 29,509
     - 3.5 s
   * - ``defer_single_pass_small_5``
     - pass, 3 fail cells with no cover, unrepairable
     - 4,305
     - 0.3 s
   * - ``defer_single_pass_large8_3``
     - pass, spare column 0 on bit 0 covers the 2 fail cells, not reported repaired
     - 16,319
     - 1.8 s
   * - ``defer_stops_small_5``
     - pass, the abort stopped pass 1 after 1,504 test reads and pass 2 after 2,501, limits
       1 to 10 stopped the run before its first test read and limit 11 let it finish in 3
       passes
     - 23,233
     - 1.7 s
   * - ``defer_watchdog_small_5``
     - pass, stopped by ``ERR.WDOG`` after 1 pass (1,997 test reads, 2 fails) and after 2
       passes and the spare test (5,991 test reads, 4 fails), the request falling 212 and 137
       cycles after the last read, and the run without the watchdog repaired in 3 passes
     - 157,164
     - 10.2 s
   * - ``defer_power_on_small_5``
     - pass, memory 5 repaired with a spare row on row 33 at power-on, ``ready_pass`` high
     - 165,846
     - 10.4 s
   * - ``test_model deferred_pairs``
     - pass, 13 checks
     -
     - under 0.1 s

Static neighborhood pattern test
--------------------------------

Procedure II (ALG 9) writes a neighborhood pattern into every word, then reads, sets,
reads, clears and reads again the base cells with the neighbors held, 16 steps for set A
(BG 5) and 16 for set B (BG 6). The model computes each bit's role from its physical row
and column with ``hb_npsf_role_of`` and its value with ``hb_npsf_value``, as the
specification's Neighborhood patterns section defines them, and ``data_word`` uses them
for BG 5 and 6. The ROM copy of ALG 9 is the specification's five-element list, with
(r0,w1,r1,w0,r0) in elements 2 and 4.

We check both kinds of static NPSF: the forced value (``npsf_static``) and the blocked
transition (``npsf_blocked``). The final r0 is there for the blocked fall. Without it a
base cell that the pattern keeps at 1 is rewritten by the next step's pattern write before
any read sees it, and the model shows that the four-operation element (r0,w1,r1,w0) then
misses a blocked fall for about one cell and pattern in four. A blocked rise is always
found by the r1.

Pattern recording
~~~~~~~~~~~~~~~~~

``hb_npsf_observer`` sits beside one memory model. Before every read it takes, for each
bit of the word, the stored value of the selected cell and of its four physical neighbors
and marks that combination (value times 16 plus the pattern, bit 0 north, 1 east, 2 south
and 3 west, as in ``hb_fault``). The stored values are the ones that a static NPSF of the
memory model reacts to, so a read that sees a combination would find the fault of that
pattern and the opposite value. A cell passes when it saw all 32 combinations. Only cells of
the main array whose four neighbors are main cells are judged, because the cells of the
first and last rows and columns have fewer neighbors, and in the model's grid the last main
row and column can border a spare row or column that no test of the main array writes.

DR-3 is checked on the model, at the lane and at the top level:

.. list-table::
   :header-rows: 1

   * - where
     - memories
     - what runs
   * - ``test_model``
     - 256 words by 16 bits with column mux 2 and with column mux 1, each also with layout 1, twist 2 and a scrambled address (column mux 2) and with twist 1 and a scrambled address (column mux 1)
     - the model's own ALG 9 stream through the memory model, no RTL
   * - ``test_model``
     - every memory of the large and small builds up to 2,048 words, with the build's spares
     - the same
   * - ``tb_lane_npsf``
     - four 256 by 16 memories in a memory table of the test's own (``dv/tests/cases/npsf_lane/hb_cfg.vh``): column mux 2 and 1 plain, column mux 2 with layout 1, twist 2 and a scrambled address, column mux 1 with twist 1, a scrambled address and active-low pins, with read latencies 1 and 2
     - the RTL lanes (``hb_lane``) driven with the 65 elements of Procedure II as the sequencer broadcasts them, and an SRAM model that records the combinations
   * - ``npsf_patterns``
     - the memories whose physical arrays are nearest to those of 256 by 16 (rows plus columns apart): large memories 29 (160 by 24, column mux 2) and 27 (128 by 40, column mux 1), small memories 7 (96 by 12, column mux 2) and 5 (100 by 8, column mux 1)
     - the block at the top level, with the observer on the pin model's reads in the window

Neither build has a 256 by 16 memory, so the whole block is run on the nearest memories
and the exact shape is run at the lane. ``tb_lane_npsf`` stands in for the sequencer, so
the ROM and the loop are covered by the top-level tests only. After every element of the
first pass it checks that every cell holds its pattern value, at the end that no lane
failed, that every inner cell saw all 32 combinations and that each memory took 96N reads
and 97N writes. Three more passes place one fault in each memory, a forced value with the
east and west neighbors at different values, a base cell that cannot fall from 1 and one
that cannot rise from 0, and every lane must fail in each. The blocked falls are on cells
that the four-operation element misses on all four memories.

Self-test
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - scope
   * - roles equal the specification's drawing of rows 0 to 7, repeat every 8 rows and columns, every cell is a base cell of exactly one set
     - 24 by 24 cells
   * - every base cell has exactly one neighbor of each subgroup, at codes x+3, x-3, x-1 and x+1
     - 22 by 22 inner cells of both sets
   * - the 16 steps follow Table 4 of the reference as transcribed by hand, repeat after 16, and differ by one subgroup from step to step
     - all steps
   * - the specification's example (column mux 2, row 1, position 1, iteration 5)
     - bits 0 and 3
   * - the five elements and their fields, 65 executed elements, 193N operations and slots with 96N reads and 97N writes, no RWC, PARAM[1] of 1 and 20
     - every memory of the three builds
   * - after each pattern write every cell holds its value, exactly the cells of one subgroup changed, base cells are back at 0 after each step, step 0 of set B clears the T cells of set A, and every read passes
     - large memories 0, 9 and 23, small memory 7, and 256 by 16 with column mux 2, layout 1, twist 2 and a scrambled address
   * - DR-3, all 32 combinations at every cell with four neighbors
     - see the table above
   * - every one of the 32 faults (pattern and forced value) at ten victims (corners of the inner cells, two cells of the middle row, one of each set, and cells of the first and last rows and columns) is found, and one fault at every sixth inner cell with the pattern and value stepping through all 32
     - 256 by 16 with column mux 2 and 1, 1,863 faults in all
   * - every one of the 32 blocked transitions (pattern and direction) at the same ten victims is found, and both directions at every sixth inner cell with the pattern stepping through all 16
     - 256 by 16 with column mux 2 and 1, 3,086 faults in all
   * - the four-operation element, loaded as a user program, misses some blocked falls and no blocked rise: 54 and 26 of the 160 falls at the ten victims, and 159 of 630 and 151 of 593 falls at every sixth inner cell
     - 256 by 16 with column mux 2 and 1
   * - the same at the cells of ``npsf_blocked``, where all 32 blocked transitions are found: the four-operation element misses the falls under patterns 1, 3, 4, 5, 6, 9, A, C and F at small memory 7 (bit 11, row 24, position 1, physical column 22, set B) and 3, 4, 5, 6, 7, 9, A, C and F at large memory 9 (bit 10, row 2, position 5, physical column 165, set A)
     - with the build's spares
   * - ``run()`` gives the same fail count as the plain stream
     - seven faults on large memory 29

The edge victims here are in a memory model with no spares, so their missing neighbors are
outside the grid and the fault ignores them.

Top-level tests
~~~~~~~~~~~~~~~

Every top-level test compares STATUS, ERR, MEM_DONE, MEM_FAIL, MEM_SKIP and every
MEM_STAT with the model's prediction, and the number of test reads and writes at each
memory's pins with the model's stream (96N reads and 97N writes).

.. list-table::
   :header-rows: 1

   * - test
     - memories
     - what it checks
   * - ``npsf_clean``
     - large: 0, 3, 5, 8 and 9 in two sessions, and 17, 19, 21, 23, 27, 29 and 31 in two more (every memory of up to 256 words). Small: memories 1 to 7 in one session, and memory 0 in ``npsf_cycles``
     - no fault, PASS and the results of the model
   * - ``npsf_faults``
     - large: 0, 5, 8, 17 and 23 with forced values and 9 with blocked transitions (``+blocked_mems``) in four runs. Small: 1, 3, 5 and 7 in twelve runs with forced values and six with blocked transitions (``+blocked_runs``)
     - one fault per memory and run, on a corner of the inner cells, a cell of the first row or column, or a random inner cell, with the pattern and the value stepping through the 32 pairs. Every fault must be found by the model and by the block, and MEM_FAIL and every MEM_STAT count must equal the model's
   * - ``npsf_blocked``
     - small memory 7, bit 11, physical row 24, column position 1, and large memory 9, bit 10, physical row 2, column position 5, each alone
     - a blocked fall under a pattern whose fall the four-operation element misses in the model (5 on the small build, 9 on the large), then a blocked rise (A and 6), each in a run of its own. MEM_FAIL must be set, and every result must equal the model's
   * - ``npsf_patterns``
     - see the DR-3 table
     - DR-3 at the pins, and the results of the model
   * - ``npsf_cycles``
     - the smallest memory with L = 2 and two stages: large memory 8 (128 words), small memory 6 (2,048 words), and small memory 0 (8,192 words, L = 2, two stages) with ``+mem=0``
     - no fault and no functional traffic, cycles from the first access cycle of the START write to ``irq`` against ``193N + 5(E - 1) + 64`` with E = 65, that is 193N + 384, the model's 193N slots, 96N reads and 97N writes, and the results of the model

The fault victims avoid the last row and column, whose neighbors can be spare cells that
Procedure II never writes, so a fault there may never see its pattern. Such a victim would
give a count equal to the model's and no fail, which says nothing about the test.

Not run: every memory of the large build, because Procedure II on the 8,192-word memory
alone is about 1.6 million cycles, some five CPU minutes at the large build's simulation
speed.
User programs with BG 5 or 6 (other orders, directions, RWC and hammer) are not run at the
top level, because ``user_programs`` draws backgrounds 0 to 4 only.
The tests run with::

   make test TEST_ARGS="-k npsf"

Results
~~~~~~~

These figures come from one run of every line through the runner with ``-j 2`` on the RTL
with the five-operation base element, on the shared 8-core machine at a load average of 6
to 15 (CPU time of one core):

.. list-table::
   :header-rows: 1

   * - test
     - result
     - cycles
     - CPU time
   * - ``test_model``
     - pass, 1,263 checks, 62 of them in the Procedure II groups (``npsf_program`` to ``npsf_blocked``)
     -
     - 113 s, of which ``npsf_blocked`` takes 23 s
   * - ``tb_lane_npsf``
     - pass, 281 checks, 3,780 of 3,780 and 3,556 of 3,556 inner cells complete on column mux 2 and 1 in 96N reads, every lane failing in each of the three fault passes
     - four passes of 193N, N = 256
     - 2.2 s
   * - ``npsf_patterns_large``
     - pass, memory 29 3,588 of 3,588 cells, memory 27 4,788 of 4,788
     - 31,807
     - 6.5 s
   * - ``npsf_patterns_small``
     - pass, memory 7 1,012 of 1,012 cells, memory 5 588 of 588
     - 19,884
     - 0.5 s
   * - ``npsf_clean_large_0``, ``_1``
     - pass
     - 75,325 and 100,022
     - 15.5 s and 21.2 s
   * - ``npsf_clean_small``
     - pass
     - 395,854
     - 7.4 s
   * - ``npsf_faults_large_0``, ``_1``
     - pass, 12 faults each (10 forced values, 2 blocked transitions on memory 9), all found, every count equal to the model's
     - 128,056 each
     - 26.7 s and 26.2 s
   * - ``npsf_faults_small_0``, ``_1``
     - pass, 36 faults each (24 forced values, 12 blocked transitions), all found, every count equal to the model's
     - 450,015 each
     - 10.1 s and 10.4 s
   * - ``npsf_blocked_large``
     - pass, the blocked fall under pattern 9 and the blocked rise under 6 at physical cell (2, 165) of memory 9, MEM_FAIL set and COUNT 1 in each, as the model. The model finds no fail for the fall under the four-operation element
     - 26,589
     - 5.5 s
   * - ``npsf_blocked_small``
     - pass, the blocked fall under pattern 5 and the blocked rise under A at physical cell (24, 22) of memory 7, MEM_FAIL set and COUNT 1 in each, as the model. The model finds no fail for the fall under the four-operation element
     - 38,268
     - 0.9 s
   * - ``npsf_cycles_large``
     - pass, memory 8 (N = 128) took 24,997 cycles against 25,088
     - 25,632
     - 5.2 s
   * - ``npsf_cycles_small``
     - pass, memory 6 (N = 2,048) took 395,555 cycles against 395,648
     - 395,854
     - 8.6 s
   * - ``npsf_cycles_mem0_small``
     - pass, memory 0 (N = 8,192) took 1,581,346 cycles against 1,581,440
     - 1,581,643
     - 31.6 s

The 68 forced-value faults covered 29 of the 32 pairs of pattern and value, and the 28
blocked transitions of ``npsf_faults`` covered 23 pairs of pattern and direction. The model
gave the forced values 1 to 27 fails each and the blocked transitions 1 to 28. A run took
193N + 293 cycles at N = 128, 193N + 291 at N = 2,048 and 193N + 290 at N = 8,192, so 91
to 94 cycles inside the bound. The top-level lines add up to about 2.9 CPU minutes, and
the longest is ``npsf_cycles_mem0_small`` at half a minute.

In-field tests
--------------

The in-field tests take their expected values from ``dv/model/hb_safe_model``, a model of
one in-field test written from the "In-field test" section of the specification. It works
on a faulty memory model as the grant found it: it reads the self-check word twice, runs the
six elements of transparent March C- in row-fast order with the 72-bit signature and both
updates, compares after elements 1 to 5, and can stop at any point of an early release,
after which it restores the complemented addresses. It returns the prediction P, the end
signature of every element, the restore set, ``own_intact`` and the alarm code, and it picks
the memory of the next test in turn. A hook lets a fault appear before any operation, and
another changes a read word, so a case can be replayed exactly.

``test_model`` checks the model on its own. The inverse update undoes the forward one for
random words, and a worked example gives the feedback of bit 71 into bits 0, 19, 25 and 66.
A fault-free memory of every build matches in every element, elements 1, 2 and 5 end at P
and elements 3 and 4 at zero, and the contents come back unchanged. Stuck-at, transition
and coupling faults that appear inside the window mismatch, a stuck-at that sits at the
owner's value from the start shows in element 2, and a second self-check read that differs
from the first fails with code 2. For every stop at the start, the end and a random point
of the self-check and of every element, on every memory of up to 1,024 words, the restore
set equals the words that differ from the owner's data at the stop, found by replaying the
stream alone.

The testbench records every test access of each memory (edge, address, data and mask). When
a window ends, the test matches those accesses against the model's operation stream. A
window without a release must follow the stream access for access, and each complement-write
must carry the complement of the word read just before it. In a released window the longest
matching prefix gives the stop, and the rest must read and write back exactly the model's
restore set, each address once with the complement of its last read. The model then runs on
the copy of the memory taken at the grant, with that stop and with the same faults injected
before the same access, and the ``own_intact`` seen with the falling request must equal its
result. The memory as it stands at the falling request is compared word by word with the
copy taken at the grant, or with the model's copy when a fault was injected.

Window times run from the edge that samples the fresh grant with the request high to the
edge after which the request is low, and release times from the first edge that samples the
grant low to the same end. The bounds are 16N+256 and 2R+64. At read latency 1 the restore
of element 2 or 4 can look exactly like the element going on, so complement-writes of those
elements after the grant fell are counted as restored addresses for the release bound.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``safe_periodic``
     - SAFE_MASK with every memory (the large build's line leaves out the ten memories above 1,024 words to keep it under five minutes), the self-check on and a random BIT, and the functional masters running on every other memory: every memory once in turn and the first again, each window against the model, the contents word by word and ``own_intact`` high, the masters' own data checks, SAFE_STATUS.LAST after each window, STATUS.OWNER 3 with BUSY clear and ACTIVE during a window, no alarm, and no change to MEM_DONE, MEM_FAIL, MEM_SKIP, MEM_UNREP, MEM_REPAIRED, MEM_STAT, the repair table, LOG_STATUS and STATUS DONE, PASS and ABORTED
   * - ``safe_targets``
     - the window time on the 8,192-word memory at read latency 2 with two stages (memory 1 of large8, which is memory 1 of the large build, and memory 0 of the small) and on the deepest memory at read latency 1 with two stages (memory 20 of the large build, 1,024 words, memory 3 of large8 and of the small build, 256 words, because no build has an 8,192-word one), and the release time with the grant falling at the element 1 to 2 boundary, early in element 2 and, on the 8,192-word memory, at address 3,000 of element 2 (the DR-1 case), each printed as a TARGET line and failing above its bound. ``+rlat`` takes one read latency only, and the large build's line measures memory 20 alone (``+rlat=1``)
   * - ``safe_release``
     - four memories of at most 512 words in turn, with the grant falling at the start and at the end of the self-check and of every element and at two random addresses of every element: the stop, the restore set, the contents word by word, ``own_intact`` from the model, the release bound for the restored addresses, neither SAFE_FAILED nor SAFE_SKIPPED, the next memory in turn, and at least six of the seven states reached by a stop
   * - ``safe_fault``
     - a stuck-at (elements 1 and 4), a transition fault (element 2) and inversion and idempotent coupling faults (elements 1 and 3) that appear while the owner's data is in the memory, each opposite to what the cell then holds, and a second self-check read that the SRAM model changes: the alarm code, ERR.SAFE and ``alarm``, SAFE_FAILED, SAFE_STATUS.CODE and AMEM, ``own_intact`` low, ``irq`` with and without IRQ_EN.SAFE, and ``alarm`` and ``irq`` low once ERR.SAFE is cleared. Two more cases release the grant after a mismatch (in element 3, and at the element 4 to 5 boundary), where ``own_intact`` must still be low
   * - ``safe_stale_grant``
     - an owner that keeps its grant up 5 to 84 cycles after the request falls, followed at once by a March C- run on that memory or by the next in-field test on it: the next request rises only after the old grant has fallen, no access reaches the memory before two cycles after the fresh grant, and the run's results equal the model's
   * - ``safe_grant_timeout``
     - an owner that never grants, at SAFE_GNT_TO of 100, 37 and 1,000: the request falls 0 to 4 cycles after the time-out with ``own_intact`` high and no access, SAFE_SKIPPED, ERR.GNT, ``irq`` with IRQ_EN.SAFE, the engine free again, the other memory of the mask next in turn, and no request of a memory outside SAFE_MASK. An owner that keeps its grant up 1,200 cycles after a window, with SAFE_GNT_TO 200, must be skipped no earlier than the time-out after the window and within the time-out of the claim, with no request, no access and ``own_intact`` kept
   * - ``safe_resets``
     - ``presetn`` and ``trst_n`` alone a third of the way into a window, after which the window goes on to a full match with ``own_intact`` high and SAFE_CTRL unchanged, and ``rst_n`` alone, which drops ``own_req`` and ``own_intact`` at once, resets SAFE_CTRL and SAFE_STATUS and starts no further test
   * - ``safe_claim``
     - START, FUSE_APPEND and REPAIR_APPLY refused in a window with OWNER 3 and BUSY clear, an in-field test that falls due during a logged run with a fail, waits for its end, takes its memory from a SAFE_MASK written while it waited, and leaves the run's results and log alone, a waiting test dropped by clearing EN, no test with SAFE_PERIOD zero, and CMD.START written at 37 offsets of one cycle around the calibrated claim: an accepted START keeps the in-field request back until the run is done and its results equal the model's, a refused one finds the claim made, and both outcomes must occur
   * - ``safe_after_bira``
     - every memory without pipeline stages (small memories 1 and 4, large8 memories 0 and 6), one at a time: MATS with BIRA_EN, then an in-field test with the self-check and the memory alone in SAFE_MASK, MATS with BIRA_EN and REPAIR_EN, then an in-field test released in the middle of element 1 so that the restore runs, and last March C- with BIRA_EN and REPAIR_EN. Each run's results equal the model's with no repair and no table entry, each window equals the model's with ``own_intact`` high, the in-field tests leave the run registers and the table alone, and no bound checker fires
   * - ``safe_two_port``
     - the two-port memories of at most 1,024 words in turn (all five of the large build, memories 3 and 6 of large8, 4 and 5 of the small build), each with a whole window and releases in the self-check, in the middle of every element and at the ends of elements 1 and 3, while the owner drives both ports in one cycle between the windows: each window against the model, the contents word by word, ``own_intact`` high, no cycle of the window with both ports active, MEM_PORTS, and the masters' own data checks

The figures below were measured when the in-field manager was first merged, where all 17
lines passed. Every line now runs in the test step.

.. list-table::
   :header-rows: 1

   * - memory
     - L
     - window (bound 16N+256)
     - release at the element 1 to 2 boundary (bound 2N+64)
     - release early in element 2 (bound 2R+64)
   * - 8,192 words, large8 and small build
     - 2
     - 114,742 (131,328)
     - 16,407 (16,448)
     - 16,401 (16,444)
   * - 1,024 words, large build
     - 1
     - 10,292 (16,640)
     - 2,069 (2,112)
     - 2,061 (2,108)
   * - 256 words, small build
     - 1
     - 2,612 (4,352)
     - 533 (576)
     - 525 (572)

The release at address 3,000 of element 2 on the 8,192-word memory restored 5,192 addresses
in 10,405 cycles (bound 10,448). A grant time-out of T cycles dropped the request T+1 cycles
after it rose, for T of 37, 100 and 1,000. The 17 lines took about 20 CPU-minutes together on
a loaded machine, and the longest (the release part of ``safe_targets`` on the large build)
about 4 minutes. The 8,192-word memory is now measured by ``safe_targets_large8`` (memory 1
of large8, the same memory), which gave the same four 8,192-word figures, and the large
build's line (``safe_targets_large``) measures its 1,024-word memory alone, in 17 CPU
seconds.

``safe_after_bira_small`` and ``safe_after_bira_large8`` pass in 0.9 and 2.0 CPU seconds.
The whole windows took 684 cycles on the 64-word memories (small 1, large8 0) and 7,214 on
the 512-word ones (small 4, large8 6), and the releases in element 1 restored 35 and 258
addresses in 87 and 533 cycles.

Every test watches the requests of all memories: a request outside SAFE_MASK (while no run
may hold the engine), two in-field requests at once, or a request that rises after an edge
that sampled the old grant high is an error.

Two cases are not covered. A failed signature self-check (code 3) needs a signature
comparator that finds two different words equal, which the pins cannot cause without a
test switch in the RTL, so only the model checks that path. The tie between CMD.START and a
claim is swept at one-cycle steps, but the testbench cannot see the cycle in which the
register file accepted the START, so the exact cycle of the tie is not known.
