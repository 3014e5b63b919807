Formal proofs
=============

Three units are checked with SymbiYosys at small sizes: the cell manager
(cell conservation), the gate engine (list-swap atomicity) and FRER
(recovery). The gate engine has an unbounded proof, and the other two have
bounded proofs whose depths are given below. Each proof puts the unit in a
harness under
``dv/formal/<unit>/``. The harness drives the unit's ports from free inputs,
restricted only by the interface rules of the unit interfaces chapter, and
keeps a ghost model that the properties are stated against. The harness reads
some of the unit's internal signals by hierarchical name, for example the
return of a freed chain in the cell manager, but it never forces them.

Run every job with::

   make formal

The script ``scripts/formal.sh`` runs the jobs of ``dv/formal/jobs.txt`` in
parallel, longest first, and prints a table of results and run times. In
continuous integration (``make ci``) the jobs run beside the simulations on a
quarter of the machine's cores. It fails when a job
fails, errors, times out or ends undecided. A job listed in
``dv/formal/known_issues.txt`` may fail without failing the run, and its line
is printed. Traces and logs are written to ``build/formal/<job>``. Each job also has a
cover task that shows the properties are not vacuous.

A job is stopped when one of its processes uses 1,800 s of processor time
(``FORMAL_CPU_LIMIT``), which the table shows as ``ERROR``, or when the job
runs for an hour (``FORMAL_TIMEOUT``), shown as ``TIMEOUT``. Either fails
the run. The bound is on processor time because a busy machine stretches
the wall-clock time of a job several times over (``cell_mgr_cover`` took
597 s for 110 s of processor time in one run).

The cover tasks of the gate engine and FRER write their trace files with
the simulator of Yosys from the solver's witness (``vcd_sim on``). Without
it the solver's own trace dump asks the solver for every signal of every
step, which for the FRER harness, with its seven 64-bit counters per
stream row, took far longer than finding the trace (see Results).

The proof engines read the RTL through Yosys's built-in SystemVerilog
frontend, which accepts immediate assertions and clocked one-expression
assertions only. The harnesses therefore state each property as an immediate
assertion under ``FORMAL``, and the same properties are written again as
concurrent SVA with implications and sequences in ``gft_<unit>_sva.sv``. The
unit test ``formal_sva`` binds those SVA modules into the harnesses, drives
the free inputs at random with fixed seeds (including one reset under
traffic) and runs in the simulator and in Verilator::

   make unit U=formal_sva
   make unit-vl U=formal_sva BUILD_DIR=build/formal

Cell conservation
-----------------

The cell manager is checked with a 16-cell buffer: the small build
(``GftCfgSmall``, 3 ports, 7 contexts) with ``buffer_bytes`` set to 2,048.
Every existing context allocates, links, ends its frame with a frame table
write, lets copies be added and releases its reference. The four egress
readers and the queue manager drop references to any copy that has been
added. The cell limit of every port is free in every cycle.

================================  ===========================================
Property                          Meaning
================================  ===========================================
``cell_conservation``             Free cells plus cells handed out and not
                                  yet returned equal 16 in every cycle.
``cell_handed_once``              A granted cell is below 16 and is not held
                                  by any frame.
``frame_returned_whole``          A returned chain belongs to a frame whose
                                  count is zero and whose writer has let go,
                                  and its length is the number of cells the
                                  frame was given.
``frame_returned_in_time``        While the free pipeline holds a frame, one
                                  frame returns at least every 19 cycles.
                                  Each waiting cycle either fills a stage or
                                  links a cell, so two fill stages and the 16
                                  free cells bound the wait.
``ram_no_collision``              No RAM row is read and written in one
                                  cycle.
================================  ===========================================

The cell manager is proved only to a bounded depth of 10 cycles from reset
(``cell_mgr_bmc``). That depth does not reach a refill from the free list:
the cover job first reaches one at step 17 and a second use of a returned
cell at step 18, so the bounded proof says nothing about cells that come
back through the free list. The harness also carries invariants
(``inv_*``) that tie the ghost model to the unit's storage: the prefetch
FIFO, the free list in the next-pointer RAM in rank order, the chain of
every frame, the tail store, the reference counts and the free pipeline.
They are meant to make the properties inductive, and they hold in every
cycle of the ``formal_sva`` unit test. A separate bounded run reached depth
11 without a failure in 6 minutes. An unbounded proof with the invariants did
not finish: k-induction with yices and bitwuzla ran for more than 10 minutes
without an answer, and abc pdr on the combined property was still at
frame 8 after 25 minutes. In this release, k-induction of depth 1 with every
property and invariant asserted (``cell_mgr_kinduction``) passed its base
case, and its induction step had no answer after 50 minutes, of which
the solver had 10 minutes of processor time on a shared machine. The
jobs ``cell_mgr_induction`` (abc pdr) and ``cell_mgr_kinduction`` in
``dv/formal/jobs_long.txt`` repeat these attempts outside ``make formal``::

   bash scripts/formal.sh dv/formal/jobs_long.txt

The per-frame return bound is not proved. A released frame has at most nine
frames ahead of it in the free pipeline (two four-deep queues served
alternately, and the two stages), so with the 19-cycle bound it returns
within 190 cycles. The simulator checks that bound for every frame.

The egress readers' frame table and next-pointer reads are tied off in the
proof, because they change no count. Their port collisions are covered by
the unit's own test.

List-swap atomicity
-------------------

The gate engine is proved at GCL depth 8 with 8 gates (``GftCfgSmall``).
The time advances by 12 or 13 ns a cycle from any start below 2^48 ns, and
no step is applied. Admin writes and commits follow the register rules: one
at a time, none while a commit is pending, and a commit only of entries
written since reset. The change time is any time at or after now, which
includes commits closer than the commit unit ever sends, and any distance
ahead up to 2^32 ns. Intervals are at least 100 ns, and cycle times run from
100 ns to 2^29 ns.

================================  ===========================================
Property                          Meaning
================================  ===========================================
``gate_in_list``                  The gates of every cycle are one entry of
                                  the list that the status of the same cycle
                                  reports, or all open before any list. A mix
                                  of two lists fails this.
``gate_swap_entry0``              The swap cycle shows entry 0 of the new list,
                                  and its status reports the swap.
``status_in_step``                Pending clears in exactly the cycle that
                                  swapped sets, and never both are set.
``admin_write_to_admin``          An admin write never reaches the running
                                  bank, and none happens while a commit is
                                  pending.
================================  ===========================================

The gate outputs and the status both change in the swap cycle itself. The
invariants compare the tracker's registered state with the ghost's, because
both take the new list at the edge that ends the swap cycle. The job
``gate_status_lag`` runs the same-cycle check alone as a bounded proof to
depth 12.

The five invariants that make the proof inductive are ``inv_banks`` (every
written entry of both banks holds what was written), ``inv_reads_in_flight``
(each RAM read in flight belongs to the requester waiting for it and carries
its entry), ``inv_running_list`` (the main tracker runs the ghost's list),
``inv_pending_list`` (the pending list and its fetched entry 0 are the
committed ones) and ``inv_commit_status`` (only a commit sets pending, and no
step is in progress). They are also concurrent assertions with the same
expressions in ``gft_gate_engine_sva.sv``, so ``formal_sva`` checks them in
every cycle of its random run.

FRER recovery
-------------

FRER is checked with a history of 4 on a build of two streams
(``GftCfgSmall`` with ``frer_history`` 4 and ``num_streams`` 2). Stream 0 is
configured once after reset for recovery with a history length of 2 to 4,
and stream 1 is left off. Three contexts act as member paths. Each sends
frames in order with toggling slots, at most one header every two cycles,
and sends the end and done messages of its frames in frame order, with
free delays, good or bad ends and admission results. The properties are
stated against a ghost of the committed state kept by the rules of the
Recovery section of the specification.

The unit's sequence numbers are 16 bits wide and the unit has no parameter
to narrow them. The harness therefore draws every number from the 16 values
0xFFF8 to 0x0007, a 4-bit window that straddles the wrap. This leaves out
numbers that jump by more than 15, the loss count of such jumps, and a
window that moves so far that an old number becomes new again.

================================  ===========================================
Property                          Meaning
================================  ===========================================
``frer_passed_once``              A copy passes only when no copy of its
                                  number was delivered or is passed and
                                  waiting for admission.
``frer_good_not_lost``            A copy that ends good is discarded only when
                                  its number was delivered or lies behind the
                                  window.
``frer_records_owned``            Every pending record belongs to a copy in
                                  flight on a member path.
``frer_records_released``         A record is released within 6 cycles of
                                  its copy's last message.
================================  ===========================================

FRER keeps three records per context, and the harness keeps two frames in
flight per path, so the third record of a context is used only as the
records rotate. For the same reason a second frame never starts behind a
waiting parked copy, so no parked copy is given up. The cut-through commit
and the decision inputs are tied off, so the wait of a failed stored frame
for a cut-through copy, and the record held aside for it, are not proved
here (the Murphi models cover them with the cuts given in their own
chapter).

Header-time discards (a third copy, or a number already delivered) are not
checked against the ghost model, the counters are not checked, and the
reset timer and latent-error test are not exercised. The seven 64-bit
counters in every stream row make up most of the proof's state, which is
what limits the depth.

Proof depths
------------

A bounded job of depth N proves its properties in steps 0 to N - 1 of every
trace from reset (step 0 is in reset), and says nothing beyond them. A
cover job passes only when each of its covers is reached, so its depth
needs only to exceed the step at which the last cover is reached. The table gives what each depth does and does not
reach. The steps of first reach are those of the cover jobs.

====================  =====  ==================================================
Job                   Depth  What the depth covers
====================  =====  ==================================================
``gate_swap_prove``   2      Every trace, by k-induction. The base case checks
                             the first two cycles after reset, and the
                             induction step holds from any state that meets
                             the properties and the five invariants.
``gate_status_lag``   12     Steps 0 to 11: the first swap, reached at step
                             8, and three cycles after it, but not the second
                             swap (step 17). Its property is the expression of
                             ``gate_in_list``, which ``gate_swap_prove``
                             proves for every trace, so this job adds no
                             claim of its own. It is kept because it does not
                             rest on the invariants.
``cell_mgr_bmc``      10     Steps 0 to 9: the first grants from the
                             prefetch FIFO, frame table writes, copies added
                             and dropped, and the first frames entering the
                             free pipeline. The
                             unit grants at most one cell a cycle, so fewer
                             than 10 of the 16 cells are ever handed out and
                             a full buffer is not reached. No cell comes back
                             through the free list (first refill at step 17).
``frer_bmc``          19     Steps 0 to 18, so the shortest parked pass and
                             the shortest trace with a second commit (both at
                             step 18) only just fit. Headers come at most
                             every second cycle, so no trace holds more than
                             9 headers.
``cell_mgr_cover``    24     Refill at step 17, reuse at step 18.
``gate_swap_cover``   24     First swap at step 8, second at step 17.
``frer_cover``        24     Parked pass and second commit at step 18.
====================  =====  ==================================================

A bounded proof would cover every reachable state once its depth reached
the longest shortest path from reset to any reachable state of the harness
(its diameter). Neither bounded harness comes near that depth, as the
following lower bounds show.

* Cell manager. At most one cell is granted a cycle. A state in which all
  16 cells are handed out, each for the second time since reset, follows 32
  grants, so it lies at least 32 cycles from reset. The bounded job reached
  depth 11 in 6 minutes, and each further step costs more than the one
  before.
* FRER. The counters of the stream row are part of the proof's state. The
  rogue counter rises by at most one a cycle, so a state with a rogue count
  of 2^20 lies at least 2^20 cycles from reset. Such states are reachable,
  because once the window has moved past the low numbers of the harness's
  range, rogue headers can go on without end.

These harnesses therefore keep their bounded proofs, and the two units are
listed as known issues below.

Results
-------

The table gives each job as ``make formal`` runs it, with its engine and
depth. A k-induction depth of 2 assumes the properties in two consecutive
cycles and proves them in the next. The times are from one run of ``JOBS=2
make formal`` on a machine shared with other work, whose load average was
45 to 70 on 8 cores, so the wall-clock times are several times those of an
idle machine. The processor time is the one that sby reports. On an idle
machine with a core for every job, ``make formal`` takes about as long as
the processor time of its longest job.

====================  ===================  ===================================  =========  ==========
Job                   Engine               Result                               Processor  Wall clock
====================  ===================  ===================================  =========  ==========
``frer_bmc``          smtbmc bitwuzla      bounded, no failure to depth 19      497 s      2,743 s
``cell_mgr_cover``    smtbmc yices         list refill at 17, reuse at 18       107 s      492 s
``frer_cover``        smtbmc bitwuzla      parked pass and second commit at 18  187 s      1,305 s
``cell_mgr_bmc``      abc bmc3             bounded, no failure to depth 10      34 s       148 s
``gate_swap_cover``   smtbmc bitwuzla      first swap at 8, second at 17        17 s       80 s
``gate_swap_prove``   smtbmc bitwuzla      proved, k-induction depth 2          14 s       66 s
``gate_status_lag``   smtbmc bitwuzla      bounded, no failure to depth 12      12 s       40 s
====================  ===================  ===================================  =========  ==========

That run took 51 minutes and 878 s of processor time in all.

Before ``vcd_sim`` was set, ``frer_cover`` was the longest job of
continuous integration, at a little over 900 s of processor time. In a run
of that job alone in this release (``bash scripts/formal.sh`` with a job
list of ``frer_cover`` only), the solver reached the second commit at step
18 after 63 s. Writing that trace file then took 24.5 minutes, after which
the parked pass was reached at step 18 in another 9 s. The run was stopped
while it wrote the second trace file, after 666 s of the solver's processor
time. With ``vcd_sim on`` the same job, with the same two covers, depth and
engine, took 122 s, or 99 s of processor time, trace files included.

Known issues
------------

* The cell manager has no unbounded proof, and its bounded proof does not
  reach the free list (see Cell conservation).
* The FRER proof is bounded at 19 cycles. A parked copy first passes at
  step 18, so only the shortest parked pass is inside the bound.
* The FRER harness keeps two frames in flight per path and ties off the
  cut-through commit, so a parked copy given up by its context and a record
  held aside for a cut-through commit are not proved.
* Neither bounded proof reaches the diameter of its harness (see Proof
  depths), so neither says anything about a state farther from reset than
  its depth.
