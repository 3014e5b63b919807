Formal proofs
=============

Three units are checked with SymbiYosys at small sizes: the cell manager
(cell conservation), the gate engine (list-swap atomicity) and FRER
(recovery). The gate engine has an unbounded proof, and the other two have
bounded proofs whose depths are given below. For the cell manager, a proof of
one step also shows that its properties follow from its invariants. Each proof puts the unit in a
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

A job is stopped when one of its processes uses 2,700 s of processor time
(``FORMAL_CPU_LIMIT``), which the table shows as ``ERROR``, or when the job
runs for an hour (``FORMAL_TIMEOUT``), shown as ``TIMEOUT``. Either fails
the run. The limit was 1,800 s until ``frer_cut_bmc`` needed 1,686 s on
the RTL whose FRER rings follow the end queue, too close to it for a run on
another machine. The bound is on processor time because a busy machine stretches
the wall-clock time of a job several times over (``cell_mgr_cover`` took
597 s for 110 s of processor time in one run).

The cover tasks of the gate engine and FRER write their trace files with
the simulator of Yosys from the solver's witness (``vcd_sim on``). Without
it the solver's own trace dump asks the solver for every signal of every
step, which for the FRER harness, with its seven 64-bit counters per
stream row, takes far longer than finding the trace. In one run of
``frer_cover`` without it, writing the first trace file took 24.5 minutes
after the solver had reached the cover in 63 s, and with it the whole job
took 122 s.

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

The cell manager is proved to a bounded depth of 10 cycles from reset
(``cell_mgr_bmc``). That depth does not reach a refill from the free list:
the cover job first reaches one at step 17 and a second use of a returned
cell at step 18, so the bounded proof says nothing about cells that come
back through the free list. The harness writes frame-table rows of real
ports only, so a spare given back through a row whose source port is
``SparePort`` (Buffer admission) lies outside its traces, and no proof
covers that return. The ``cell_mgr`` and ``buf_path`` unit tests check it.

The harness also carries invariants (``inv_*``) that tie the ghost model to
the unit's storage:

====================  =======================================================
Invariant             Meaning
====================  =======================================================
``inv_fresh``         The cells never handed out are exactly those at or
                      above the fresh pointer.
``inv_prefetch``      Each prefetched cell sits in its own live slot of the
                      prefetch FIFO, and each live slot holds one.
``inv_list``          The free list runs from its head through the
                      next-pointer RAM in rank order to its tail, and its
                      length is the unit's count.
``inv_frames``        Every held cell lies on the chain of its frame, which
                      starts at the frame's head and ends at its tail.
``inv_counts``        The reference counts are the ghost's, and every drop
                      in flight is covered by a count.
``inv_writers``       Each writer's open frame is described by its
                      registers.
``inv_pipeline``      Each released frame sits once in a free queue or a
                      stage of the free pipeline, with its tail store entry.
``inv_timer``         The wait of the free pipeline is bounded by its stages
                      and the free cells.
``inv_census``        The cell counts of the frames add up to the cells
                      held.
====================  =======================================================

They hold in every cycle of the ``formal_sva`` unit test. ``inv_census``
gives the solver the count of held cells outright. Without it, each step of
``cell_conservation`` has to rule out more held cells than the free count
leaves, which follows from the locations only by a counting argument that
the solvers did not finish.

The unit itself checks the parts of these invariants that need no ghost
model with concurrent assertions in ``gft_cell_mgr.sv`` and in its reference
counts, ``gft_cell_refs.sv``, so every simulation of the switch runs them:

==========================  =================================================
Assertion                   Meaning
==========================  =================================================
``free_counts_in_range``    The fresh pointer, the prefetch count and the
                            free count stay within the buffer.
``list_read_needs_list``    A read of the next head happens only while the
                            free list holds cells.
``list_head_in_range``      The head and tail of a non-empty free list are
                            cells of the buffer.
``prefetch_cells_free``     Each prefetched cell is a cell of the buffer, has
                            no references and is prefetched once.
``released_frames_once``    Each frame in the free queues and stages is a
                            cell of the buffer, has no references and is
                            there once.
``returned_chain_whole``    A returned chain is not empty and fits the free
                            list.
``ref_count_in_range``      No reference count passes the number of copies
                            a frame can have.
==========================  =================================================

The induction step is run as a bounded job of two cycles whose registers
start free (``GFT_STEP``): the first cycle assumes every property and
invariant, unless it is in reset, and the second checks them. Because the
first cycle may also be in reset, the base case is part of the same check,
so a pass proves the properties for every trace. ``cell_mgr_step_props``
checks in the second cycle the five properties, ``inv_fresh`` and
``inv_timer``, which shows that they follow in one step from the invariants.
``cell_mgr_step`` checks every invariant as well, which would make the proof
unbounded. It had no answer (see Results), so it is listed in
``dv/formal/jobs_long.txt`` and cell conservation is not proved unbounded in
this release. Run the long jobs with::

   bash scripts/formal.sh dv/formal/jobs_long.txt

The same list holds abc pdr on the combined property
(``cell_mgr_induction``) and k-induction of depth 1 with yices
(``cell_mgr_kinduction``). In the runs recorded, which were made before
the census invariant was added, neither finished (pdr was still at frame 8
after 25 minutes, and the induction step of k-induction had no answer
after 50).

A part of the step that fails shows a state that meets every invariant and
breaks one of them a cycle later. Such a counterexample to induction names
the unreachable state that a new invariant must exclude. To tell a missing
invariant from a slow solver, the parts that had no answer were run again
on the same harness and invariants with an 8-cell buffer
(``GFT_FORMAL_CELLS`` set to 8, so ``buffer_bytes`` is 1,024), each fault
of a part as a check of its own. Every invariant is kept as a vector of
faults in the harness, one bit for each way it can break. No fault failed,
so no counterexample to induction was found and no invariant was added. Most
faults passed in seconds, where the whole parts had no answer in minutes.
Three faults still had no answer after 9 to 11 minutes of processor time
each: the next pointers of the free list in rank order (``inv_list``), the
next pointers of a frame's chain (``inv_frames``) and the live entries of
the free queues (``inv_pipeline``). The results are in the last table of
Results.

Without ``GFT_STEP_CHECK`` the step therefore asserts every fault of every
part on its own, which abc bmc3 takes as 56 outputs of their own. At 8 cells
this is the job ``cell_mgr_prove_small``, which would prove the properties
for every trace of the 8-cell harness. ``cell_mgr_step`` takes the same form
at 16 cells and was not run again in that form. ``cell_mgr_cover_small`` reaches a
refill from the free list and a second use of a returned cell at step 11 of
that harness. Both are in ``dv/formal/jobs_long.txt``, because
``cell_mgr_prove_small`` has not finished within the time that ``make
formal`` allows, so cell conservation is still not proved unbounded at
either size.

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
and stream 1 is left off. Three contexts act as member paths. A path sends
a header in any cycle, so headers of one stream can come in consecutive
cycles, and it sends the end and done messages of its frames in frame order,
with free delays and admission results. An end is good, failed (truncated,
refused or over max SDU) or ended bad, also for a copy discarded at its
header. An end that ended bad gets no verdict, and its writer moves on once
it is taken. The slot bit toggles with every header of the path. The properties are stated against a
ghost of the committed state kept by the rules of the Recovery section of
the specification.

The harness builds the unit with rings of 9 records a port context
(``RecPerCtx``) in place of the build's 1 + 5 + 6 = 12, because a path holds
at most three frames and never reaches the records beyond. On the RTL whose
rings follow the end queue, ``make formal`` with only the FRER jobs and two
slots gave ``frer_bmc`` a pass in 1,476 s of processor time with 12 records
and in 1,226 s with 9. ``frer_cut_bmc`` had no answer at step 15 after 30
minutes with 12 and was stopped, and passed with 9 in 1,812 s. Both took far longer than the times in the
table below, on a machine shared with other runs.

A path holds up to three frames. A frame ends only after every older frame
of its path has ended. A second frame may start while one is in flight, and
a third only once both frames ahead of it have ended. While three frames are
in flight the oldest end is marked urgent (``end_urgent``), which is how a
context gives up a parked copy whose end waits for its accepted copy. The
end and done messages go out for the oldest frame only, so a done message
always follows the end taken last, as the unit requires.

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
``frer_records_owned``            Every pending record that does not wait for
                                  a cut-through commit belongs to a copy in
                                  flight on a member path.
``frer_records_released``         Such a record is released within 6 cycles
                                  of its copy's last message.
``frer_cut_once``                 A good cut-through copy leaves only with a
                                  number that no other frame delivered.
``frer_kept_for_cut``             A record waits for a cut-through commit
                                  only for a number of a cut-through frame
                                  of its context whose stored copies failed
                                  or were all refused, and that did not end
                                  bad.
``frer_kept_released``            A record that waits for a cut-through
                                  commit is released within 3 cycles of the
                                  unit taking the commit of its context and
                                  number.
================================  ===========================================

The last three hold only in the job with cut-through
(``frer_cut_bmc``). The bound of 3 cycles of ``frer_kept_released`` is
tight: with 2 the random run of ``make unit U=formal_sva`` fails it.

``frer_good_not_lost`` does not judge a parked copy whose end was taken
while marked urgent, because the specification discards a given-up copy
even though its number is not yet delivered. ``frer_passed_once`` still
judges such a copy, so one that passes is still checked for a duplicate.
The harness pairs a record with its frame by context and slot bit only.
With three frames in flight the oldest and the youngest share a slot bit,
so a record left behind by the oldest is not caught by
``frer_records_released`` while the youngest is in flight.

The jobs ``frer_cut_bmc`` and ``frer_cut_cover`` set the harness's
``CutCommits`` parameter and run two paths. The harness then gives the
decision of an accepted copy in the cycle after its answer, at will with a
cut-through port, and a frame that cuts through and does not end bad may
send one good cut-through copy. The copy leaves at a free time after the
frame's end at ingress, one a path at a time, and at the latest 88 cycles
after that end, because a good copy reaches the commit queue within 92
cycles of the frame's last word. Its commit enters a queue of two commits
of its context, in frame order and only when there is room. Like the
commit queue of the switch, the harness offers the head of the next
context round robin whenever the offer is free or taken, and holds it
until the unit takes it, so that the unit's commit wait bound applies.
``cut_waiting_valid`` and ``cut_waiting`` show the unit each commit
reported in the cycle or queued, with its slot, number and stream, per
context. The ghost takes a
good cut-through copy as delivered and commits its number as the copy
leaves, and the stored copies of the same frame may still pass. The jobs
``frer_bmc`` and ``frer_cover`` keep three paths and tie the cut-through
inputs off.

The wait of a kept record for its commit runs for 192 cycles from the
frame's last word, so no trace of the bounded job reaches its end, and the release held while the
record's own commit is queued is not proved here. The Murphi models cover
the end of the wait and the held release with the cuts given in their own
chapter, and the unit test of FRER drives the commit queue and the release
rule.

The harness keeps ``over_sdu`` of the end message clear and writes the
stream's row only once, so the release of a frame over its max SDU at its
end and the rule for records from before a row write are checked by the
unit test of FRER only.

Every port of the unit that the harness drives is wired in one block of
the harness, so a change of the unit's ports is made there alone.
``FailedEndVerdict`` in the same block tells whether a failed end that did
not end bad gets a verdict.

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
needs only to exceed the step at which the last cover is reached. The table
gives, for every job of ``make formal``, what its depth covers and what it
does not. The steps of first reach are those of the cover jobs.

=========================  =====  =============================================
Job                        Depth  What the depth covers
=========================  =====  =============================================
``gate_swap_prove``        2      Every trace, by k-induction. The base case
                                  checks the first two cycles after reset, and
                                  the induction step holds from any state that
                                  meets the properties and the five
                                  invariants. The depth limits nothing.
``gate_status_lag``        12     Steps 0 to 11. They hold the first swap
                                  (step 8), which swaps the all-open state
                                  for a list, and three cycles after it. The
                                  second swap, the first one from one list to
                                  another (step 17), needs a depth of at
                                  least 18 and is not covered. The job
                                  therefore does not cover what its property
                                  is about, the swap of a running list. Its
                                  property is the expression of
                                  ``gate_in_list``, which ``gate_swap_prove``
                                  proves for every trace, so the claim rests
                                  on that job. ``gate_status_lag`` is kept
                                  because it does not rest on the invariants.
``cell_mgr_step_props``    2      One step from any state that meets every
                                  invariant, and the first cycle after reset.
                                  That is the whole of its claim, so the
                                  depth limits nothing, but the claim holds
                                  only where the invariants hold.
``cell_mgr_bmc``           10     Steps 0 to 9: the first grants from the
                                  prefetch FIFO, frame table writes, copies
                                  added and dropped, and the first frames
                                  entering the free pipeline. The unit grants
                                  at most one cell a cycle, so fewer than 10 of
                                  the 16 cells are ever handed out, a full
                                  buffer is not reached, and no cell comes
                                  back through the free list (first refill at
                                  step 17). The depth does not cover the reuse
                                  of cells that conservation is about.
``frer_bmc``               19     Steps 0 to 18. The shortest given-up parked
                                  copy, the shortest parked pass and the
                                  shortest second commit are all reached at
                                  step 17, so each is covered with one cycle
                                  to spare. A trace longer than 19 cycles is
                                  not covered, for example one in which a
                                  parked copy waits for a long accepted frame
                                  or a path gives up two parked copies. The
                                  shortest traces of such events were not
                                  measured.
``frer_cut_bmc``           16     Steps 0 to 15. A record is first set aside
                                  and its cut-through commit taken at step
                                  14, so the shortest such trace and one
                                  cycle after it are covered. The release of
                                  the kept record that
                                  ``frer_kept_released`` checks is first due
                                  at step 18 and is not covered, nor are the
                                  given-up parked copy, the parked pass and
                                  the discard of a parked copy behind a good
                                  cut-through copy (step 17). Step 16 alone
                                  took 22 minutes of processor time, so a
                                  depth of 19 is out of reach.
``cell_mgr_cover``         24     Refill at step 17, reuse at step 18.
``gate_swap_cover``        24     First swap at step 8, second at step 17.
``frer_cover``             24     Headers of one path in consecutive cycles
                                  at step 2, and a given-up parked copy, a
                                  parked pass and a second commit at step 17.
``frer_cut_cover``         24     A record set aside when its commit is
                                  taken at step 14, a second commit at 16,
                                  and a given-up parked copy, a parked pass
                                  and a parked copy discarded behind a good
                                  cut-through copy at 17.
=========================  =====  =============================================

A bounded proof would cover every reachable state once its depth reached
the longest shortest path from reset to any reachable state of the harness
(its diameter). Neither bounded harness comes near that depth, as the
following lower bounds show.

* Cell manager. At most one cell is granted a cycle. A state in which all
  16 cells are handed out, each for the second time since reset, follows 32
  grants, so it lies at least 32 cycles from reset. The bounded job reached
  depth 11 in 6 minutes, and each further step costs more than the one
  before. No upper bound on the diameter was derived, so no depth is known
  that would cover every reachable state. The free list can hold the cells
  in any order in which their frames came back, and the next-pointer RAM
  and the tail store keep a row for every cell, also while it is free, so a
  bound would have to give a short path to each such order and set of rows.
  The 8-cell harness is no exception: its first refill from the list is at
  step 11, and a state with all 8 cells handed out for the second time lies
  at least 16 cycles from reset.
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
cycles and proves them in the next. The processor time is the one that sby
reports. On an idle machine with a core for every job, ``make formal`` takes
about as long as the processor time of its longest job.

The rows of the FRER jobs come from ``.ci/run`` on commit ``319e6cc``, on
a machine whose load average was 9 to 12 on 8 cores, where the four jobs
took 4,019 s of processor time together. The cell manager's rows come from runs one job at a time on
a machine whose load average was 40 to 110, and the gate engine's rows
from an earlier run of ``JOBS=2 make formal`` at a load average of 45 to
70, so their wall-clock times are several times those of an idle machine.
``frer_cut_bmc`` is the longest job, at 62% of the limit of 2,700 s.

=======================  ===================  ===================================  =========  ==========
Job                      Engine               Result                               Processor  Wall clock
=======================  ===================  ===================================  =========  ==========
``frer_bmc``             smtbmc bitwuzla      bounded, no failure to depth 19      1,151 s    1,213 s
``frer_cut_bmc``         smtbmc bitwuzla      bounded, no failure to depth 16      1,686 s    1,811 s
``cell_mgr_cover``       smtbmc yices         list refill at 17, reuse at 18       138 s      328 s
``frer_cut_cover``       smtbmc bitwuzla      record aside at 14, second commit    610 s      627 s
                                              at 16, given-up and parked copies
                                              at 17
``frer_cover``           smtbmc bitwuzla      back-to-back headers at 2, given-up  572 s      587 s
                                              parked copy, parked pass and second
                                              commit at 17
``cell_mgr_step_props``  abc bmc3             passed, properties follow from the   92 s       213 s
                                              invariants in one step
``cell_mgr_bmc``         abc bmc3             bounded, no failure to depth 10      25 s       48 s
``gate_swap_cover``      smtbmc bitwuzla      first swap at 8, second at 17        17 s       80 s
``gate_swap_prove``      smtbmc bitwuzla      proved, k-induction depth 2          14 s       66 s
``gate_status_lag``      smtbmc bitwuzla      bounded, no failure to depth 12      12 s       40 s
=======================  ===================  ===================================  =========  ==========

The induction step of the cell manager was also run for each part alone,
with every property and invariant assumed in the first cycle and the one
part checked in the second (``GFT_STEP_CHECK`` set to the part's bit), by
abc bmc3. The machine's load average was 10 to 110, and the limits are
wall-clock times, so a part without an answer may have had only a fraction
of that time on a processor.

==================================================  ====================================
Part checked in the step                            Result
==================================================  ====================================
``cell_conservation``, ``cell_handed_once``,        passed, 38 s to 65 s each
``frame_returned_whole``,
``frame_returned_in_time``, ``ram_no_collision``,
``inv_fresh``
``inv_timer``                                       passed, 96 s
``inv_writers``                                     passed, 206 s of processor time and
                                                    270 s in all
``inv_counts``                                      passed, 360 s of processor time and
                                                    379 s in all
``inv_prefetch``                                    no answer in 600 s, also with only
                                                    ``inv_fresh``, ``inv_prefetch`` and
                                                    ``inv_list`` assumed
``inv_census``                                      no answer in 434 s
``inv_pipeline``                                    no answer in 840 s
``inv_list``, ``inv_frames``                        no answer in 150 s
All parts at once (``cell_mgr_step``)               no answer in 22 minutes, and none
                                                    with smtbmc bitwuzla in 15 minutes
==================================================  ====================================

The undecided parts were run again in a later run with smtbmc yices, with
every property and invariant assumed in the first cycle, on a machine whose
load average was 12 to 68 on 8 cores. The processor times are those of sby.
The 8-cell rows use the harness with ``GFT_FORMAL_CELLS`` set to 8, and a
fault row checks that one bit of the part's fault vector (for example
``inv_list_fault[1]``). The faults of the properties, ``inv_fresh``,
``inv_timer``, ``inv_counts`` and ``inv_writers`` were not run alone at 8
cells, and a run that had no answer was stopped after 15 to 25 minutes of
wall-clock time.

==================================================  ====  ====================================
Part or fault checked in the step                   Size  Result
==================================================  ====  ====================================
``inv_prefetch``, ``inv_list``, ``inv_frames``,     16    no answer after about 9 minutes of
``inv_pipeline``, ``inv_census``, each alone              processor time each (20 minutes in
                                                          all)
``inv_census``                                      8     passed, 24 s
``inv_prefetch``, each of its 4 faults              8     passed, 7 s to 42 s each
``inv_list``, faults 0, 2, 4, 5 and 6               8     passed, 7 s to 54 s each
``inv_list``, fault 1 (next pointers in rank        8     no answer after 10.9 minutes of
order)                                                    processor time
``inv_frames``, faults 0, 1, 5, 6 and 14            8     passed, 6 s to 182 s each
``inv_frames``, fault 2 (position within the        8     passed, 261 s
frame)
``inv_frames``, fault 3 (next pointers of the       8     no answer after 10.9 minutes of
chain)                                                    processor time
``inv_pipeline``, faults 0 to 9, 11 and 12          8     passed, 9 s to 138 s each
``inv_pipeline``, fault 13 (free queue entries)     8     no answer after about 9 minutes
                                                          of processor time
``inv_list``, ``inv_frames``, ``inv_pipeline``,     8     no answer after about 4.5 minutes
``inv_counts`` with ``inv_writers``, each whole           of processor time each
All parts at once, one assertion (smtbmc yices)     8     no answer after 8.8 minutes of
                                                          processor time, and none with abc
                                                          bmc3 after 8.5 minutes
``cell_mgr_prove_small``                            8     no answer after 14.2 minutes of
                                                          processor time (abc bmc3)
``cell_mgr_cover_small``                            8     list refill and reuse at 11, 10 s
==================================================  ====  ====================================

Known issues
------------

* The cell manager has no unbounded proof, and its bounded proof does not
  reach the free list. The properties follow in one step from the
  invariants, and so do ``inv_writers`` and ``inv_counts``, but the steps
  of ``inv_prefetch``, ``inv_list``, ``inv_frames``, ``inv_pipeline`` and
  ``inv_census`` had no answer with 16 cells. With 8 cells and each fault
  checked alone, no fault failed, but three faults and the whole step
  (``cell_mgr_prove_small``) still have no answer (see Cell conservation
  and Results).
* The FRER proof is bounded at 19 cycles. A parked copy is first given up
  and first passes at step 17, so only the shortest of each is inside the
  bound.
* The FRER proof with cut-through (``frer_cut_bmc``) is bounded at 16
  cycles, so the release of a kept record after its commit
  (``frer_kept_released``, first due at step 18) is not proved, and no
  trace reaches the end of a kept record's wait of 192 cycles. It runs two
  paths, one good cut-through copy per frame and one such copy on its way
  per path, and it checks only the last commit taken for its release.
* The FRER harness holds at most three frames per path, and
  ``frer_records_released`` cannot tell the records of the oldest and
  youngest of three frames apart.
* Neither bounded proof reaches the diameter of its harness (see Proof
  depths), so neither says anything about a state farther from reset than
  its depth.
* In runs of an earlier harness without ended-bad ends, splitting
  ``frer_bmc`` by property did not bring a job under 15 minutes of
  processor time. With the same depth and engine, ``frer_passed_once``
  alone took 1,054 s and the other three properties together 297 s, at a
  load average of 35 to 70. The abc bmc3 and smtbmc yices engines were
  tried on the whole job and were both stopped in step 16, after 11 and
  10 minutes. No unbounded proof of recovery was tried.
