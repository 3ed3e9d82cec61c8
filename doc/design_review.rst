Design review
=============

The plan was reviewed before design work began. Each finding below came with a concrete
failing case, and the plan was changed to remove it. The last column names the test or run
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
     - The window flag is built and checked by ``hb_port_chk`` in every simulation and by ``functional_traffic``. The preemption and restore tests need the in-field manager, which has not landed.
   * - DR-2
     - A manufacturing run accepted while the in-field manager waited for grant, or after ``ready`` while functional masters ran, let two programs drive the sequencer and wrote march data into live memory.
     - high
     - One engine arbiter with a stated winner on a tie. The in-field manager claims the engine before it requests a memory. A manufacturing run after ``ready`` takes every memory through request and grant.
     - ``tb_sched`` (claims, refused starts and the tie) and ``functional_traffic`` (a run after ``ready`` with busy masters). The tie with a real in-field manager is not tested, because it has not landed.
   * - DR-3
     - A 256 by 16 memory with column mux 2: a bit's east and west neighbors lie in one neighbor word, so word-level writes never apply half of the 16 patterns.
     - high
     - The neighborhood test works on physical cells, with each bit's set, role and value from its physical row and column.
     - Not landed: the neighborhood test is not built.
   * - DR-4
     - One session with 16-row and 2,048-row memories: a single disturb loop count skipped rows of the large memory or hung the barrier on the small one.
     - medium
     - Loop counts may name a per-memory bound. The sequencer runs to the session maximum, and a lane past its bound reports at once.
     - ``tb_seq`` (the disturb test on lane subsets with different row bounds). No top-level disturb test has landed.
   * - DR-5
     - An 8-entry log with every read failing: with the free count two cycles late, ten reads issued for eight slots and two entries were lost.
     - high
     - The lane owns the log credits, spending one per read and getting it back on a clean compare or when software frees the entry.
     - ``tb_log`` and ``tb_log_large``: the full 8-entry and 32-entry logs on a memory with L = 2 and two stages and on one with every address faulty, no entry lost or repeated, and the held read resuming within 16 cycles of the free. The lane and log checkers assert that no read issues without a credit and that a failing record always finds a slot. The top-level log tests have not landed.
   * - DR-6
     - ``presetn`` asserted while a write crossed: the payload flops reset under the receiver, which wrote a mixed value. A TAP reset after a read that popped a log entry lost the entry.
     - high
     - Payload flops have no reset and load only while request and acknowledge are low, the receiver latches on first sight of the request, no register has a read side effect, and sticky bits are write-one-to-clear.
     - ``tb_apb`` and ``tb_tap`` (reset of each domain at every offset), ``dr6_resets`` and ``domain_reset_run``.
   * - DR-7
     - An append cut short after two bits blew gave an even-weight record that passed parity and loaded as a repair for another memory.
     - high
     - Every field is stored with its complement, a commit field is blown last, and a duplicate record for a fused spare is a fuse error.
     - Not landed: the fuse controller is not built. The record format is specified.
   * - DR-8
     - Grant drops just after element 1 of an 8,192-word memory: a restore by read-then-write-complement at L+1 slots took 24,602 cycles against 16,448.
     - high
     - The port's complement-write primitive lets the restore issue L reads and then their L complement-writes, two slots per address.
     - The complement-write primitive is checked in ``tb_port``. The release-time measurement needs the in-field manager, which has not landed.
   * - DR-9
     - A wordline fault with column mux 8 gives 8 fails in 8 cycles, each needing row, column and duplicate matches over 8 store entries, so a single-port store cannot keep up.
     - medium
     - Each lane's spare state and fail store are plain flops with every entry visible.
     - Not landed: redundancy analysis is not built.
   * - DR-10
     - Row 7 takes spare row 0 whose bit 3 is stuck: a single retest fails and the memory is reported bad although spare row 1 is free.
     - medium
     - A retest with analysis on follows every repair pass, up to R+C+1 passes, and repair is claimed only after a clean retest.
     - Not landed: redundancy analysis is not built.
   * - DR-11
     - Update-DR to Capture-DR is at least 125 ns at 20 MHz, shorter than the crossing's round trip, so captures returned stale data with no flag.
     - medium
     - The register-access DR captures a done flag with the last completed access, an update while busy is refused and flagged, and the specification gives the minimum Run-Test/Idle count.
     - ``tb_tap`` and ``dr11_idle`` (zero and the minimum idle count), and ``openocd`` (polling DONE).
