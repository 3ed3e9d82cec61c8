Design review
=============

The plan was reviewed before design work began. Each finding below came with a concrete
failing case, and the plan was changed to remove it. DR-26 to DR-28 came from a later
reading of the built design, and the design was changed for each. The last column names the test or run
that covers the finding in this repository. A finding whose test has not landed says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The owner drops grant in element 2 of transparent March C- at address 3,000 of 8,192. Test mode followed the raw grant, so the in-flight writes and the restore were dropped and the owner got complemented data back. A BIST-domain reset inside a window gave no sign that data was lost.
     - high
     - A window flag, set on grant with the request high and cleared only when the request drops, drives the mux and the port check. An intact flag, low after reset, travels with the request.
     - The window flag is built and checked by ``hb_port_chk`` in every simulation and by ``functional_traffic``. ``tb_safe_lane`` cuts transparent March C- inside, right after the start of and after every element on every memory of the small build and checks each word after the restore, ``tb_safe`` checks ``own_intact`` after a mismatch before a release and after a BIST reset in a window, and ``hb_lane_safe_chk`` asserts that no in-field access is dropped at a port. At the top level ``safe_targets`` releases at address 3,000 of element 2 of the 8,192-word memory and checks every word, ``safe_release`` releases at random points and at both ends of every element, ``safe_fault`` raises a mismatch before a release and checks that ``own_intact`` stays low, and ``safe_resets`` resets each domain alone inside a window.
   * - DR-2
     - A manufacturing run accepted while the in-field manager waited for grant, or after ``ready`` while functional masters ran, let two programs drive the sequencer and wrote march data into live memory.
     - high
     - One engine arbiter with a stated winner on a tie. The in-field manager claims the engine before it requests a memory. A manufacturing run after ``ready`` takes every memory through request and grant.
     - ``tb_sched`` (claims, refused starts and the tie) and ``functional_traffic`` (a run after ``ready`` with busy masters). ``hb_safe_chk`` asserts that every engine command of the in-field manager lies inside its granted claim. The claim is held off while a command is on its way from the register file, so an accepted START always wins. At the top level ``safe_claim`` sweeps a START at offsets around the in-field claim and checks refused starts while the in-field client holds the engine, and ``safe_stale_grant`` starts a run at once after a window whose grant falls late.
   * - DR-3
     - A 256 by 16 memory with column mux 2: a bit's east and west neighbors lie in one neighbor word, so word-level writes never apply half of the 16 patterns.
     - high
     - The neighborhood test works on physical cells, with each bit's set, role and value from its physical row and column.
     - ``test_model`` runs the model's Procedure II on 256 by 16 memories with column mux 2 and 1 (plain, with layout, twist and scramble) and checks all 32 combinations at every cell with four neighbors. ``tb_lane_npsf`` does the same on the RTL lanes with a memory table of four 256 by 16 memories, and ``npsf_patterns`` on memories of both builds at the pins. ``npsf_faults`` injects static NPSF faults on column mux 1 to 16 at the top level.
   * - DR-4
     - One session with 16-row and 2,048-row memories: a single disturb loop count skipped rows of the large memory or hung the barrier on the small one.
     - medium
     - Loop counts may name a per-memory bound. The sequencer runs to the session maximum, and a lane past its bound reports at once.
     - ``tb_seq`` (the disturb test on lane subsets with different row bounds) and ``dr4_disturb`` at the top level, with the disturb test in one session on the group's memories with the fewest and the most rows (16 and 512 rows on the large build, 48 and 256 on the small one; no memory has 2,048 rows) and disturb faults in the last rows of each.
   * - DR-5
     - An 8-entry log with every read failing: with the free count two cycles late, ten reads issued for eight slots and two entries were lost.
     - high
     - The lane owns the log credits, spending one per read and getting it back on a clean compare or when software frees the entry.
     - ``tb_log`` and ``tb_log_large``: the full 8-entry and 32-entry logs on a memory with L = 2 and two stages and on one with every address faulty, no entry lost or repeated, and the held read resuming within 16 cycles of the free. The lane and log checkers assert that no read issues without a credit and that a failing record always finds a slot. At the top level ``log_fill`` fills the 8-entry and 32-entry logs with every read failing at two stages and L = 2, frees late, early, in bursts and one at a time through APB and the TAP, and compares every entry with the model's list.
   * - DR-6
     - ``presetn`` asserted while a write crossed: the payload flops reset under the receiver, which wrote a mixed value. A TAP reset after a read that popped a log entry lost the entry.
     - high
     - Payload flops have no reset and load only while request and acknowledge are low, the receiver latches on first sight of the request, no register has a read side effect, and sticky bits are write-one-to-clear.
     - ``tb_apb`` and ``tb_tap`` (reset of each domain at every offset), ``dr6_resets`` and ``domain_reset_run``, and ``log_resets`` (a TAP or APB reset just after a log read loses no entry).
   * - DR-7
     - An append cut short after two bits blew gave an even-weight record that passed parity and loaded as a repair for another memory.
     - high
     - Every field is stored with its complement, a commit field is blown last, and a duplicate record for a fused spare is a fuse error.
     - ``tb_fuse`` (reset at every bit of an append, then a load that reads the cut record as bad and every earlier one as good) and ``dr7_append_cut`` at the top level (the next power-on or REPAIR_APPLY, FUSE_STATUS.BAD, unchanged fused entries, and the next append after the cut record).
   * - DR-8
     - Grant drops just after element 1 of an 8,192-word memory: a restore by read-then-write-complement at L+1 slots took 24,602 cycles against 16,448.
     - high
     - The port's complement-write primitive lets the restore issue L reads and then their L complement-writes, two slots per address.
     - The complement-write primitive is checked in ``tb_port``. ``tb_safe_lane`` measures the restore at most 9 cycles over 2R on every memory of the small build, and ``hb_safe_chk`` asserts the 2N+64 bound in every simulation. ``safe_targets`` measures the release at the element 1 to 2 boundary of the 8,192-word memory at L = 2 (16,407 cycles against 16,448).
   * - DR-9
     - A wordline fault with column mux 8 gives 8 fails in 8 cycles, each needing row, column and duplicate matches over 8 store entries, so a single-port store cannot keep up.
     - medium
     - Each lane's spare state and fail store are plain flops with every entry visible.
     - ``tb_bira_lane`` (wordlines, bitlines and bursts of single cells at one fail per cycle against a complete cover search), ``bira_many_fails`` at the top level, and ``bira_maps`` (2,000 maps per build against the model's exhaustive allocator).
   * - DR-10
     - Row 7 takes spare row 0 whose bit 3 is stuck: a single retest fails and the memory is reported bad although spare row 1 is free.
     - medium
     - A retest with analysis on follows every repair pass, up to R+C+1 passes, and repair is claimed only after a clean retest.
     - ``dr10_spare_large8`` (a spare row and a spare column with a stuck bit, each taken by the first allocation and replaced after the retest, then a March C- on the repaired memories), ``dr10_spare_small`` (a memory whose only spare row has a stuck bit is found unrepairable) and ``bira_dead_spare_row_large``.
   * - DR-11
     - Update-DR to Capture-DR is at least 125 ns at 20 MHz, shorter than the crossing's round trip, so captures returned stale data with no flag.
     - medium
     - The register-access DR captures a done flag with the last completed access, an update while busy is refused and flagged, and the specification gives the minimum Run-Test/Idle count.
     - ``tb_tap`` and ``dr11_idle`` (zero and the minimum idle count), and ``openocd`` (polling DONE).

Second review of the plan
-------------------------

A second reading of the plan against the requirements found five more cases, all of which
held for the plan as written. They are numbered on from the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-12
     - An owner whose grant falls a few cycles after the request: a run accepted in that gap raises the request, sees the old grant, opens the window and writes march data over live contents, and the late fall of the grant then reads as an early release.
     - high
     - A request rises only while the memory's grant is low, and the owner must see the request low and drop its grant before its next access. The scheduler already raised requests this way, so only the test was missing.
     - ``stale_grant`` (a master that holds its grant up to 20 cycles after the request falls, and a second run started at once).
   * - DR-13
     - Memory 0 is tested and returned to its owner in the first session, and the spares are allocated and broadcast only after the run, so the broadcast remaps a memory in functional use and its reloaded data disappears.
     - high
     - A session with analysis holds its memories from its start through allocation, broadcast and every retest. Every broadcast writes the whole table, and every memory already holds its own entries, so a memory outside the session gets the value it has.
     - ``repair_ownership`` (two sessions, the first memory's repair register and its owner's data after it is returned), ``tb_sched``.
   * - DR-14
     - A cell of the owner's data develops a transition fault before a transparent test. The signatures fail and the cell ends up wrong, but the request still falls with the intact flag high, and the owner goes on with corrupted data.
     - high
     - The intact flag rises only when every signature compared in the window matched and any restore completed, and stays low after a mismatch found before a preemption.
     - ``safe_fault`` (stuck-at, transition and coupling faults that appear in the owner's data inside the window, with and without a release after the mismatch), ``tb_safe``.
   * - DR-15
     - The in-field self-check only exercises the lane's word comparator, which the transparent test does not use. A signature comparator stuck at "match" is never found, and no alarm is raised for any memory.
     - medium
     - The self-check also compacts a short read sequence twice with one bit inverted the second time and requires the signature comparator to report a mismatch.
     - ``tb_safe`` forces the signature comparator's result to "match" during the self-check and expects alarm code 3. The pins cannot cause this case, so at the top level only the reference model covers it.
   * - DR-16
     - A fuse append accepted during a run with analysis burns a soft entry that the run later writes back as soft, so a second append burns the same spare twice and every later power-on reports a fuse error.
     - high
     - There is one repair table and no lane copy is written back. An append is refused unless the engine is free and the fuse controller idle, a run is refused while the fuse controller or the chain is busy, and a command write with two commands is refused.
     - ``repair_cmds`` (refused append during a run, refused start during an append, two commands in one write), ``tb_sched``.

Cases found while building
--------------------------

Six more cases came up after the reviews, three from proofs and tests and DR-26 to DR-28
from a later reading of the built design. They changed the design, so they are kept here with the
same columns.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-17
     - ``rst_n`` is released a few picoseconds before a rising ``clk`` edge. Units that take the pin directly leave reset on that edge or the next one, depending on each flop's recovery time, so flops of one domain can leave reset a cycle apart, and the register file, behind a synchronizer of its own, two cycles after the others.
     - medium
     - One reset synchronizer in ``hb_top`` drives every BIST-domain unit and the register file. Only the crossing senders see the pin, so they can refuse accesses as soon as it falls.
     - ``domain_reset_phase`` (release at six phases around a ``clk`` edge), ``hb_rst_chk``.
   * - DR-18
     - A reset of the BIST domain shorter than one ``pclk`` or TCK period. The receiver raises its link again on an echo that the sender sent before the reset, the sender withdraws a request that the receiver still serves, and the next access completes with that request's response.
     - high
     - The sender's echo is set by the BIST reset through the sender's own synchronizer of it and held until its link synchronizer holds only samples taken after the reset.
     - ``fv_xing.resets`` (free resets, every sender and receiver clock ratio), ``a_response_for_waiting`` of ``hb_xing_chk``.
   * - DR-19
     - A fuse append meets a macro still busy from an earlier time-out and stops before its first pulse. The record was counted as used but stays blank, a later append writes behind it, and the next power-on load stops at the blank record, so the later fused repair is lost.
     - high
     - A record counts as used from its first read-back that shows a 1 bit (see DR-26). One stopped before any read-back, a time-out included, is still free, and the next append starts there again.
     - ``tb_fuse`` (append while the macro stays busy, the next append, and a reload that finds every fused entry), ``fv_fuse``.
   * - DR-26
     - A one-bit payload whose only bit does not blow (small build: memory 1, spare row 0 on row 0, payload 0x00001; large build: memory 0, spare row 0 on row 1, payload 0x80). USED steps at the pulse, word 2k reads back 0 and the append stops with ERR.FUSE, so record 0 stays blank among the used ones. The next append fuses two entries at records 1 and 2, and after a reset the load stops at record 0, so both fused repairs are lost and a later append programs over used records.
     - high
     - USED steps at the first read-back of a record that shows a 1 bit, in either word and whether it matches or not. A record whose pulsed bits all stayed blank, or that timed out before its first read-back, is still free, so every record in front of a used one holds a blown bit. A zero payload pulses nothing in word 2k and is counted at the read-back of word 2k+1.
     - ``tb_fuse`` (the one-bit payload with its bit blank, an append of two entries and a reload that finds both with USED 2, a zero payload whose word 2k+1 stays blank, and a time-out whose bit blows later and is read back wrong by the next append), rules USED_STEP, USED_COUNTS and PINS_RECORD of ``hb_fuse_chk``, ``fv_fuse.small`` and ``fv_fuse.large_counts``.
   * - DR-27
     - Small memory 7 (96 by 12, column mux 2) under ALG 9, with a base cell at bit 11, physical row 24 and column position 1 that cannot fall from 1 to 0 while its neighbors hold one of the 16 patterns. In that step the base element reads 0, writes 1, reads 1 and writes 0, the cell stays at 1, and the pattern write of the next step clears it before any read, so the memory passes. About half of the cells and patterns of this kind passed on every memory tried.
     - high
     - The base elements of both sets end with a read, ``⇑(r0,w1,r1,w0,r0)``, so every base cell is read after it is cleared, at every step. A blocked rise was already found by the read after the write of 1. Procedure II now issues 193N operations.
     - ``npsf_blocked_*`` (base cells with a blocked transition at the top level, against the model), ``tb_lane_npsf`` (on each of its four memories a base cell that cannot fall from 1 under one pattern, in set A or set B, and one that cannot rise from 0, all of which every lane must fail, the falling cells chosen among those that the four-operation element missed), ``tb_seq`` (the ROM's element stream) and ``npsf_faults_*``.
   * - DR-28
     - ``CMD.REPAIR_APPLY``, MATS with ``BIRA_EN`` on small memory 1 alone (no pipeline stages), clean, then ``SAFE_CTRL`` with ``EN`` and ``SELFCHECK_EN`` on that memory and a short period. The sequencer kept the run's analysis enable while idle, so the lane analysis counted the reads of the self-check. Without stages a clean compare returns a credit that no address-generator read took, the credit count passed the queue depth, and ``a_credit_sum`` of ``hb_bira_lane_chk`` and ``CREDIT_ONCE`` of ``hb_defer_chk`` fired.
     - medium
     - The sequencer clears its log and analysis enables when a run finishes, so both are low whenever it is idle. The self-check and the restore after an early release, which run with the sequencer idle, and every other path that drives the lanes between runs, see them low.
     - ``safe_after_bira_*`` (in-field tests with the self-check after a run with ``BIRA_EN``, at the top level), ``tb_seq`` (a run with both enables, then idle cycles under the in-field client), and the ``ENABLES_IN_RUN`` rule of ``hb_seq_chk``, which fails any simulation in which either enable is high while the sequencer is idle or the transparent flag is set.

Review of the analysis step and the spare test
----------------------------------------------

The online analysis was redrawn as a filter, a queue and a two-stage update step, and a spare
test was added in front of the first analysis pass. Both were reviewed in the same way as the
plan, and the cases below changed the design. DR-22 is the case that led to the spare test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-20
     - A clean 8,192-word memory, L = 2, two stages, analysis on. A read's queue credit comes back about 10 cycles after issue, so a queue of four words lets four reads through per 10 cycles and March C- takes about 13.5N cycles.
     - high
     - The queue is at least as deep as the lane's credit loop, with compact entries (row, up to four failing-bit indices, a flag for more), so a pass without fails never holds.
     - ``ar1_clean_cycles_large8_8192_*``, ``ar1_clean_cycles_large_128`` and ``ar1_clean_cycles_small`` (the 8,192-word memory and the memory with the longest stages, each pass against the same pass without analysis), ``cycle_target_*``, ``log_cycles_*``, and the credit sum of ``fv_bira_lane``.
   * - DR-21
     - A hammer read of a word with one stuck cell. The words behind a state change also pass the filter, so about 21 times the queue depth of words reach the step instead of about 42, and a failing pass can hold for hundreds of cycles.
     - low
     - The step's first stage checks its word again and discards in one cycle a word that changes nothing. Only the words that change the state cost an extra cycle each, at most 21 per memory and pass on the large build.
     - ``ar5_*`` (hammer of a stuck cell, a stuck bitline, two dead rows and a fail on every read, on a 1,024-word memory of the large build and a 1,000-word memory of the small one, against the bound of the specification), the hammer cases of ``tb_lane``, and the drop and pop rules of ``fv_bira_lane``.
   * - DR-22
     - A cover of pass 1 gives spare row 1 to a failing row although spare row 1 has a faulty cell. The retest fails at that row again and leaves a whole row that no free spare can take, so the memory is given up, while the exhaustive allocator, which knows where the spares fail, covers the map with spare row 0. Every large-build miss of the map harness (93.6% before the change) had this form.
     - high
     - Before pass 1 the free spares are tested through two test images. Each spare records where it fails, and the allocator may only give a spare whose recorded positions the cover hides.
     - ``bira_maps_*`` (2,000 maps per build with faults in the spares), ``repair_maps_*``, ``spare_maps_*`` and the cover-rule cases of ``test_model`` and ``tb_bira_alloc``.
   * - DR-23
     - A run after ``ready`` on memory 3 while memory 7 is in use. Image 1 maps memory 7's free spare rows over its rows 0 and 1, so its master's writes land in untested spare cells and are lost when the table is broadcast again.
     - high
     - Only memories of the session get test spares. Every other memory gets exactly its table entries in every image.
     - ``spare_traffic_*`` (a run on one memory while the masters use every other memory and check their data), and ``hb_sched_image_chk``, which checks at every ``rep_update`` that a memory without its window gets exactly its table entries.
   * - DR-24
     - A dead wordline on row 5 and bit 3 failing in rows 10, 20 and 30. Image 2 sees both spare columns fail at row 5. Retiring them on that fail loses the cover of spare row 0 on row 5 with spare column 0 on bit 3.
     - medium
     - A spare records where it fails, up to the other kind's spare count and a flag for more, and a cover may use it when its other spares hide each recorded position. Must-repair counts every free spare.
     - ``spare_maps_*`` (a dead wordline and a bitline fault that reach into the spares, and a spare row that fails only under a spare column of the cover), the directed cases of ``tb_bira_alloc``, and ``test_model``.
   * - DR-25
     - ``rst_n`` alone during image 1. The table is emptied while the memories keep the test image, and with ``por_en`` low ``ready`` rises while spare rows sit over rows that were never repaired.
     - medium
     - No change to the reset rule. The power-on sequence broadcasts the table before ``ready``, and the specification says that with ``por_en`` low the memories keep their last image until software applies the repairs.
     - ``spare_resets_*`` (a reset of the BIST domain in each image with ``por_en`` high, then every repair register against the fused table after ``ready``).

Review of two-port register files
---------------------------------

The pair operations, partner addresses and port-interaction faults were reviewed before they
were built. Four findings came with failing cases, and the design was changed for each. A
fifth, TP-5, came up later from the analysis rule of TP-4 and changed that rule. The
reviewer found no fault in the timing of the partner path, the decoder faults on either
port, RWC and restore on two ports, the window on both ports, mixed sessions, or the visited
order under both orders, directions and hammer.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TP-1
     - A 200-row memory with column mux 1 and the write wordline of row 0 shorted to the read wordline of row 1. With row offsets of one, the only pairs that write row 0 read row 1, the shorted line itself, so no program sees the short (and likewise rows 199 and 198).
     - high
     - Partner row offsets of 0, 1 and 2. The two-port March pairs every word with the word two rows up in its element 2, so writing row 0 while reading row 2 returns row 2 AND row 1 and fails.
     - ``tp1_wordline_short_*`` (every short of the first and last rows, and of each row with itself, on the 100-row column-mux-1 register files of both builds, against the model), ``campaign_two_port_*``, and the model's detection check of ALG 12 over every row pair in ``test_model``.
   * - TP-2
     - Column mux 4, layout 0: physical columns 3 (bit 0, position 3) and 4 (bit 1, position 0) are neighbors three positions apart, so a bitline short or a disturb between them needs a write at position 3 and a read at position 0 in one cycle, which offsets of one position never give.
     - high
     - The column-position offset wraps within the row, modulo the column mux. Element 0 of the two-port March pairs each position with the next one, the wrap included, and element 2 reaches the layout-1 boundaries, whose neighbor columns share a position.
     - ``tp2_bitline_short_*`` (bitline shorts and disturbs on the bit-group boundary columns of the column-mux-4 register files, layout 0 on large8 memory 3 and layout 1 on large memory 13 and small memory 4), ``campaign_two_port_*``, and the partner wrap cases of ``tb_agen`` and ``pair_forms_*``.
   * - TP-3
     - A logged run on column mux 4 with 256 rows, with pairs that read the partner at the last position. If the partner's range were known only after issue, every such slot would spend a credit that no compare returns, and after 32 rows the lane would wait on an empty log forever.
     - high
     - Whether the secondary access happens is decided at issue from the current coordinates, and a read that does not happen spends no credit and waits for none.
     - ``log_pairs_*`` (logged pair programs whose partners leave the array at every row end, with the log filled, freed and resumed, on both builds), the ``CREDIT_AT_END`` rule of ``hb_lane_chk`` (the lane's credits equal the log's free entries at the end of every logged run), and the credit checks of ``tb_agen``.
   * - TP-4
     - Column mux 1, the write and read wordlines of row 5 shorted. Pairs that write row 5 fail at the rows they read (4 and 6), so both spare rows go there, the retest still fails and the memory is declared unrepairable, while one spare row on row 5 cures it. The spare test would also mark a good spare row on target 4 as failing.
     - medium
     - The analysis takes a fail of a pair's read at the row that the write port wrote in the same cycle, with its failing bits, and the model's allocator does the same. The spare test does not record fails of pair reads, and the retest passes catch a spare with a port-interaction fault.
     - ``repair_port_faults_*`` (a wordline short of a row with itself and with its neighbor, a bitline short and a disturb on a register file of each build, through the spare test, fuses, chain and retest, judged by the model's exhaustive allocator, the row-5 case included), and the pair-read flag and analysis row of ``tb_lane``.
   * - TP-5
     - A stuck cell in row 33 of small memory 5 under ALG 12 with ``BIRA_EN`` and ``REPAIR_EN``. Pair reads of the stuck cell fail too, and under the rule of TP-4 pass 1 took each of those fails at the row written in its cycle. The analysis saw fail cells in rows 31, 33 and 35 and declared the memory unrepairable with its one spare row, which on row 33 alone cures it.
     - medium
     - Pair-read fails are deferred to the retest passes. Pass 1 of a session with ``REPAIR_EN`` records no fail of a pair's read, and the memory is retested even when pass 1 gave it no new entry. Later passes, whose spares already cure the cell faults that ordinary reads see, and the single pass without ``REPAIR_EN`` take a pair-read fail at the written row as before.
     - ``defer_stuck_cell_small_5`` and its large and large8 twins (``defer_stuck_cell_*``), and ``repair_port_faults_*`` (port-interaction faults that only pair reads see, repaired in the passes after pass 1).
