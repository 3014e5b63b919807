Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not complete
---------------------

* KLayout's DRC and LVS decks of the PDK were not run on any unit layout
  of ``make pnr``. Only the router's own violation count is judged.
* The netlist runs of ``make gls`` and the whole-switch synthesis of
  ``make synth`` were made from earlier RTL of this release, as the
  Whole switch and Netlist checks sections of Timing give.

Targets missed
--------------

* The large build of the whole switch was not synthesized on this
  release's RTL. Its last run, on commit ``9293e18`` before the registered
  time distribution and FRER's records, missed the 12.5 ns clock by 2.80 ns
  (2,680,166 cells), from the time base's state to the projected free time
  of the scheduler of port 0 (Timing, Whole switch). The default build
  meets the clock with 0.03 ns (``make synth`` on commit ``d07e81b``).
* ``gft_frer`` synthesized alone at the default build misses the clock by
  0.18 ns (``make synth-one SYNTH_TOP=gft_frer CFG=GftCfgDefault`` on
  commit ``8464b28``, 385,087 cells), on the path from its cut-through
  commit input ``cut_msg`` to its ready outputs (``done_ready``,
  ``end_ready``), which enters and leaves the unit without a register and
  so has 7.25 ns of the cycle in a unit run. In the whole switch that path
  runs from the commit register of a slice's cut-through egress to the
  ingress writers, and the whole switch meets the clock.
* The ingress writer's queue of closing ends and its decisions kept in
  frame order, which fixed the loss of a frame end behind a runt, added
  about 90,000 cells to the default build (1,253,225 cells on commit
  ``28be5ba`` before it, 1,343,613 on commit ``9293e18``, where nothing
  else but four lines of the scheduler changed). A decision entry now holds
  only what the end stage needs, and both queues are sized from the cell
  slots. ``make synth-one SYNTH_TOP=gft_ing_writer`` (a port context) gives
  13,314 cells on the default build, from 15,145, and 16,889 on the large
  build, from 21,611, but 11,602 on the small build, from 9,712, where the
  queue of closing ends grew from 2 to 5. The whole switch was not
  synthesized again, and the queues were not moved into RAM.
* On the large build the 32-slot access wheel alone can use the whole 400 ns
  budget from a pick to the wire, so the scheduler projects 587.5 ns there
  for a pick whose head was not read ahead. Each context's reader now reads
  ahead the row and first beat of the head it expects, which brings the
  projection of that head down to 187.5 ns for an express frame and 212.5 ns
  for a preemptable frame on the 8- and 16-port builds. A frame that becomes
  the head while its gate is already open, a head of a class other than the
  one read ahead, and an express frame while a preemptable one is picked or
  in progress still get the longer projection. A resend held by the
  scheduler is read ahead in place of the head of its class, in either
  context. While no class of a context can go, the head of the highest
  class that opens at the next change of the list, within 16,328 ns, is
  read ahead, so a class that opens first after an early end is picked
  with the shorter projection. A class that the list opens two or more
  changes ahead is still read ahead only when it is the highest with a
  frame. In ``make top TEST=guard_tight CFG=GftCfgLarge`` every one of the
  256 lone frames now starts in the window in which it fits, within 175 ns
  of the first cycle in which it fits. With only the express head read
  ahead, 116 of 384 frames went to a later window, and the largest delay
  inside a window was 600 ns. The 3- and 8-port builds start every such
  frame within 237 ns and 175 ns. The shorter projection holds only while
  the first beat carries every byte the frame editor needs before its Start.
  On the 3-port build, whose beat is 16 bytes, the start came up to two
  cycles after it, so that build keeps the full delay. On the 8- and 16-port
  builds this rests on the tests that ran, not on a proof. The scheduler's
  assertion ``pre_start_by_projection`` compares the Start of every
  preemptable frame's first mPacket with its projection in those tests.
* Each gate engine is about 84,000 cells (83,571 with 12,860 registers and
  an area of 1,408,304 on the default build in ``make synth-one
  SYNTH_TOP=gft_gate_engine``, from 55,679 with 7,345 registers and
  955,610 with the queues of 32 closes and their refill). Most of it lies
  in the guard band's windows, 37 a class of two 16-bit times each, and in
  the two trackers. The windows are held in flops, and moving them into a
  RAM was not tried.
* For up to 110 us after a swap's commit resolves or a step applies, the
  second check of Guard band (a head that fits starts within 400 ns on an
  idle port) is not required to hold. In that time the gate engine's walker
  reads the list again from the next entry, and the bound of an open class
  lies at the end of what it has read until it is 16,800 ns ahead. By the
  read rate stated in Guard band this takes about 2.8 us on a list of
  100 ns entries and up to about 110 us on a list of two entries with a
  cycle time of 101 ns while software writes the admin list as fast as it
  can. These figures are derived from the read rate and were not measured,
  and no test checks the second check in that time.
* The layout of ``gft_frer`` at the small build misses the clock at the
  slow corner with the setup margin of 0.4 ns set for it, by 0.91 ns with
  182,382 routed cells on commit ``7cdb969`` (``make pnr``), whose RTL is
  that of this release, and so ``make pnr`` fails. The best figure of this
  RTL's line is a miss of 0.57 ns on commit ``9e16db5``. A re-pipelined
  issue stage that registers the cut-through commit before the records are
  searched met the clock with 0.30 ns in one layout, but it lets a commit
  wait one more cycle, was not tested against the whole suite, and is not
  in this release. ``gft_frer_records`` now meets the clock (0.27 ns).
* ``make gls`` does not build on this release, because the bounds checks of
  the top-level testbench (``dv/top/tb_bounds.svh``) read signals inside
  the port slices, which the netlist wrapper does not have. The netlist of
  ``make synth`` on commit ``d07e81b`` was therefore not simulated, and the
  netlist figures of Timing are those of earlier RTL.
* ``.ci/run`` took 4,190 s (70 minutes) on 8 cores on commit ``319e6cc``,
  on a machine that also ran two unit layouts, over the 30 minutes of the
  target. The jobs used 28,829 s of processor time on ``319e6cc`` (22,096 s
  on ``467d6e0``, 13,288 s on ``0e1326d``), which on 2 cores gives at least
  240 minutes, over the 90 minutes of that target and over the two hours
  at which a landing's run is cut. A 2-core run was not made. The time
  grows with the top-level tests of every release. It goes into simulating the top-level
  tests, into running the default-build cases a second time in Verilator
  for coverage, and into the two bounded FRER proofs, for which every other
  engine tried was slower. Leaving out the testbench and constraints files
  of smtbmc's traces and the line counters of the testbench saved about 3%.

Open faults
-----------

* A step can apply while a cut-through copy is on the wire. Cut-through
  permission does not look at a pending step, and a port reports itself
  ready for a step without counting a copy that it has claimed, so a copy
  decided before the port sees the step pending can send its Start up to
  about 20 cycles later, after the port reported ready. A step that then
  moves the close of the copy's class nearer than the copy's end breaks
  the rule that a step never finds a frame on the wire, and bytes can leave
  under a closed gate. The registered time distribution lengthens the
  window by two cycles. Found by reasoning, with no test.
* The commit unit's leads of 256, 2,000 and 400 ns are sized for the
  nominal 12.5 ns a cycle. At an increment far above it, resolving a passed
  base takes longer than its lead, and S0 can come one or more cycles later
  than the smallest. Found by reasoning, with no test.
* ``make top TEST=pe_late_start`` and ``pe_late_start_list`` on the 3- and
  8-port builds fail in a few pairs, where the express frame starts about
  3 us after the test's bound behind a class 0 frame that reached the wire
  225 to 340 ns after the express frame's last word. The scheduler's own
  check ``start_by_projection`` holds, so that frame's first mPacket began
  in the merge sublayer before the express pick, which Preemption contexts
  allows, but the ports cannot show it. Preemption contexts bounds the
  lead of an mPacket's begin over its Start at 17 cycles, but the
  specification gives no latest or earliest time from a frame's last word
  to its queue, so the test's bound is taken from the design's delay of a
  lone frame. On the RTL before the held start 22 and 14 of 36 pairs
  failed by 2.9 to 3.6 us.
* A preemptable mPacket can begin while an express frame or a cut-through
  copy is partway through the merge sublayer, when the express feed offers
  no word for two cycles in a row after the MAC has taken one. The merge
  sublayer holds the preemptable side only while the express check stage
  or its input holds a word, and a picked frame or claimed copy holds it
  only until its Start. Such an mPacket waits for the end of that frame,
  far beyond the 17 cycles of Preemption contexts. Whether the frame
  editor or the egress FIFO of a copy can leave that gap was not analysed.
  The assertion ``start_within_bound`` of the top-level testbench held in
  every case run. Found by reasoning.
* The specification gives no latest time from a good frame's last word to
  its enqueue (Buffer admission), because the enqueue grant is not
  bounded. The queue manager holds back for a cycle a request that shares
  a class queue with the request granted in the cycle before, and its
  round robin can grant a later context in that cycle and move past the
  held one. A request can therefore wait for more than one grant of each
  other context, for as long as the others keep asking, and how often they
  can ask was not bounded. While each of the other 2N contexts asks at most
  once, a request is granted within 4N + 1 cycles. The end charge of a
  frame whose decision came after its close meets the same pattern among
  the cell requests, where a class charge is held in the cycle after any
  class charge. The wait for the decision, which for the shortest frames
  can come after the last word, was not bounded either. The waits for the
  frames ahead in the context follow from these, and so does the wait of a parked FRER copy and of the frames
  behind it, which lasts until the accepted copy of its number has passed
  its own end stage on the other path. The steps that are bounded are
  checked by the top-level assertions ``row_write_bound`` (2N + 1 cycles)
  and ``verdict_after_end`` (4 cycles), and FRER checks the wait of the end
  message. ``enqueue_within_bound`` still holds every frame whose end stage
  meets no FRER message to the ingress close bound, which is not a derived
  figure for it. In the buffer, FRER, cut-through, preemption and
  forwarding cases of ``make top``, such frames reached their queues at most
  35 cycles after their last word on the 8-port build (``line_rate_b2b``),
  and 18 and 73 in the fewer cases run on the 3- and 16-port builds, an
  enqueue request
  waited at most 8 cycles, and frames behind a FRER message reached their
  queues up to 297 cycles after their last word (``frer_recover_zero``).
  Found by reading the RTL, with no test that makes a request wait past
  4N + 1 cycles.
* Base and change times are judged by their 48-bit seconds against the
  time, up to 2^47 s either way (Commit and swap), and these findings of a
  review of that rule were not worked: a step after a load that left the
  time more than 2^47 s from a running list's S0 can place the list off its
  phase when the cycle time does not divide 2^48 s (TBW-01), a load can turn
  a pending base into one about 2^47 s ahead, and no register withdraws a
  pending commit (TBW-02), and an old cycle that starts while a commit is
  still being resolved can break the extension rule (TBW-07).
* The commit queue holds two commits of each express context. Its depth
  rests on the first of two waiting commits being taken within 48 cycles
  on the 16-port build. While every context keeps the commit class busy, a
  context's commits are taken up to 48 cycles apart, and a run of five or
  more good cut-through frames of one context at the shortest spacing of
  41.92 cycles (FRER and cut-through) then brings reports faster than
  that, so a report could find two commits waiting (assertion
  ``one_number_waits``). Found by reasoning, with no test.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* A lost start that finds seven empty frames waiting passes no frame, and
  under dense preemptable traffic the empty frames can wait a long time
  for a quiet gap. In ``make unit U=mms_rx``, whose random section sends
  many stray continuations close together, 12, 17 and 66 of 363 lost
  starts pass no frame on the 3-port, 8-port and 16-port builds.
* A cut-through copy that removes bytes relies on the receive schedule that
  the specification states (every word within one cycle of 25 in 64). A
  frame whose first three words are taken back to back starts its copy up
  to three cycles early against its later words, and a copy that removes
  10 bytes can then underrun and leave stomped. At the stated bound a model
  of the path keeps one cycle of margin. No test drives words off the
  schedule.
* A reader shows the class of a cut frame that has already left it only
  once the frames ahead of it have settled, and an express frame of that
  class whose Start check falls in that wait, or a preemptable frame whose
  first word reaches the merge sublayer in it, is not held back. No bound
  on that wait is derived. Found by reasoning, with no test.
* A context whose reader keeps six resends, each behind a held resend of
  its class, picks only those held resends until one of their gates opens
  (finding RPC-04). The class rule appears to keep a reader from reaching
  that state, but this rests on reasoning only.
* The handshake that gives the scheduler a reader's resend is combinational
  across the reader, the port slice and the scheduler (a priority choice
  over six entries and a class lookup). The classes that the readers show
  also feed the register of the projection's Start check, and a cut report
  feeds the reader's ready and so the pick. None of these paths has been
  synthesized or timed.
* A head that expires under the maximum residence time in the cycle in
  which the scheduler picks it may be dequeued and dropped in that cycle,
  because the scheduler's ranking is a cycle older than the queue heads.
  The queue manager's assertion ``dequeue_of_presented_head`` would then
  fail. Found by reasoning, with no test.
* The cut-through target of 1.0 us is met for a copy whose port is idle as
  Start time of Cut-through defines it, which leaves out a port that still
  has to send an earlier stored copy of the copy's ingress context and
  class. A burst of one class at the shortest gap behind such a stored copy
  is therefore stored frame by frame, each above 1.0 us, until a pause lets
  the stored copies leave (finding CTO-01). ``make top
  TEST=ct_order_after_stored`` keeps the frame order and cuts through the
  first frame after every pause within 1.0 us (738 to 751 ns on the 8-port
  build and 838 to 850 ns on the 16-port build).
* Frame order is kept per class and ingress context. On a merge-capable port
  a frame of the express context can cut through ahead of a frame of the
  same class on the preemptable context that is still closing, or parked
  behind a FRER copy (finding CTO-05). ``make top TEST=order_contexts_ct``
  fails in those rounds on the 8- and 16-port builds. The specification
  orders only the frames of one ingress context.
* ``make top TEST=buf_end_queue_runts`` drives SPC-02 (frames that carry a
  decision behind a FRER frame, then 5-byte runts every 12.8 cycles, under
  line-rate RECOVER load on every other port). Every frame left once and
  every runt counted once on the 8- and 16-port builds, but the longest
  wait of a FRER end message was 3 and 15 cycles, far below the bound of
  Lanes and waits, so the case did not reach the full end queue.
* The depth of the end queue (Buffer admission) leaves out the waits that
  the specification does not bound: the decision of a frame decided after
  its last word, the end charge and the meter charge, and an enqueue grant
  while other contexts ask more than once. Such waits added to a long end
  stage can still fill the end queue (assertion ``end_queue_room``). In
  the phase of ``make unit U=buf_path`` whose FRER frames' end and done
  messages each wait their full bound, with 21-byte frames that end bad 8
  receive words apart behind them (the shortest spacing of Receive), at
  most 5, 7 and 13 ended frames were held on the 3-, 8- and 16-port
  builds. Found by reasoning.
* That phase of ``make unit U=buf_path`` does not fill the end queue at
  its earlier depth of 6, 11 and 20 either. The FRER frame's done message
  came at most 94, 163 and 299 cycles after its last word on the 3-, 8- and
  16-port builds, well inside the close bound and end stage hold of Buffer
  admission (146, 264 and 504 cycles), because the close, row write and
  enqueue grant of the unit test stay far below their bounds. The phase
  therefore also checks the depth against the sizing of Buffer admission,
  worked out in the test, and on the RTL before the depth was raised only
  that check failed. No simulation has shown the end queue full at either
  depth, and none rules it out at the new one.
* A probe of the same phase with every decision one cycle after byte 17,
  faster than the header path allows, overflowed the closing queues of
  ports 14 and 15 of the 16-port build and lost words. Each bad frame then
  took a first-cell grant and a class charge, about 1.5 grants a cycle
  against the cell manager's single grant a cycle, of which at most every
  second may charge a class. In the suite the decisions come 14 to 20
  cycles after byte 17, the short bad frames end before them, take no class
  charge and start in the spare, and the phase passes. The grant rate needed
  by frames that end bad after their decision, at the spacing that Receive
  now allows, was not derived against the cell manager's. The probe is not
  in the suite.
* The writer of the CPU context also marks its ends urgent while port N is
  in soft reset, so that a parked copy injected from the CPU is given up
  there too (Port soft reset), but no test drives a soft reset of port N
  with a parked copy waiting.
* The ``buf_path`` phase of a soft reset with ended RECOVER frames queued
  checks the writers, not ``PORT_STATUS.IN_RESET`` itself or FRER: its
  FRER stand-in does not park copies, so the giving up of a parked copy at
  the reset is checked only as the urgent mark of every end presented in
  the reset. No top-level case of it was run on this change.
* The scheduler keeps the state of one cut-through claim a port (its end,
  and whether its copy has started), and the permission keeps one claimed
  end a port. A later copy to a port can be claimed while the earlier one
  is still to start or still leaves its delay line, when ``CT_DELAY``
  leaves a lead of about 25 cycles or more. The earlier copy's Start is
  then taken for the later copy's, and the earlier copy's release pulls
  the end of the express line, and the claimed end held against the next
  decision, in to its own release tail, before the later copy's end. A
  stored frame picked after that release can be projected to start before
  the later copy ends. Found by reasoning, with no test.
* The ingress close bound of Buffer admission is now derived as the sum of
  the wheel wait and the grant rounds, 2W + 3 (2N + 1) + 4 cycles (41, 87
  and 167 cycles), because the last beat of a frame whose last word opens a
  cell cannot wait for its wheel slot before that cell is answered. The
  writer's assertion ``close_in_bound`` uses this bound, but the lost-start
  gap of the merge sublayer receiver (Reassembly) still uses the larger of
  the two waits (25, 55 and 103 cycles), so a frame can close later than the
  gap allows for. On the 16-port build the express context of a port can
  also take two slots of a bank in a row, because its frames' first beats
  can come 51 cycles apart against a wheel of 32. Found by reasoning. The
  assertion ``close_in_bound`` held in ``make unit U=buf_path`` on the three
  builds, with bad tails behind 40% and 90% of the frames.
* The receiver passes on, as bad frames, frames that end within their first
  four bytes or on their Start or preamble word, so that they are counted.
  Such frames can come every 5 receive words (about 13 cycles). A probe with
  60 of them on each of 7 ports of the 8-port build overflowed the ingress
  writers' queues of ended frames and the parser's header buffer, leaked
  cells and lost 6 good frames. Runts of 6 words passed clean. The probe is
  not in the suite and was not run again. The runt phase of ``make unit
  U=buf_path`` now sends such frames in every receive word on every context
  and passes on the three builds.
* While a preemptable frame is in progress the scheduler's projected end of
  it stays approximate: a resume is charged at every hold start, a hold is
  charged from its first cycle rather than from the boundary the frame stops
  at, and an express frame picked while a frame waits unstarted adds its
  whole span. The excess is dropped when the frame leaves the merge
  sublayer, so it can delay the pick of the frame behind it only until then.
  Found by reading the RTL, with no failing test.
* A cut-through claim decided in the cycle in which a preemptable mPacket
  begins in the merge sublayer uses the scheduler's state of the cycle
  before, which has not seen the begin, so the copy can meet an mPacket
  that its projection did not count (finding PCR-04). Claims decided in the
  four cycles after the begin are refused. Holding preemptable starts behind
  every cut-through candidate would close it, but the Start bound of
  Preemption contexts does not allow for that. Found by reasoning, with no
  test.
* A preemptable frame has no bound on its wait under express load. While
  some express pick always waits for its Start, no preemptable mPacket
  begins, even where the line is idle between express frames (finding
  PCR-01). Preemption contexts states this. Found by reasoning, with no
  test.
* After an express frame picked before a preemptable frame is ended early,
  the scheduler holds the preemptable Start to the express frame's
  projected end, and the drop of the ended frame was not shown to end
  before it. The reviewer's case misses the preemptable bound by up to
  about 80 ns (finding PCR-08). Found by reasoning, with no test.
* An mPacket that runs dry after the frame's first mPacket went whole is
  counted as an abandoned remainder as well as cut. Found by reasoning,
  with no test.
* The read-ahead names its class one cycle after the class state it is
  chosen from. Found by reasoning, with no test.

* The specification gives no bound in cycles from a soft reset to
  ``IN_RESET`` for a pick in flight or the hand-back of held resends
  (finding SRD-06). The RTL counts each of them once as ``DropSoftReset``,
  but the releases share the cell manager's release path with the other
  ports, and no bound was derived.
* A preemptable frame whose first word has reached the MAC but whose Start
  never leaves is counted as ``DropSoftReset`` (finding SRD-01), because
  the readers follow the Start of its first mPacket. This rests on reading
  the RTL. No sweep has produced such a frame, so no test shows the count.
* Before the scanner's stop and the queue of closes, a variant of
  ``guard_open_bound`` with frames 0.75 to 3 us apart failed one round of
  48 on the small build, where a class that opened at the swap to a list in
  which it never closes kept its head queued for 2 ms, until the next list
  of the port. That variant is not in the suite and was not run on the RTL
  of this release.

* FRER and cut-through and Lanes and waits take the last words of two good
  frames of one context at least 41.92 cycles apart, from the one-cycle
  tolerance that Receive gave before its rule was stated once. Receive now
  allows two cycles and adds one for the receiver's pass-on, which gives
  39.92 cycles. Six places aside (6 x 39.92 = 239.52 cycles against the
  220 of a record's life) and the commit queue's two commits (2 x 39.92 -
  27 = 52.84 cycles against 48) still hold, but the release wait and the
  wait beside the lanes of Lanes and waits, and FRER's assertion
  ``side_wait_bound``, are derived from 41.92. On the 16-port build the
  release wait becomes floor(16 / (1 - 16 / 39.92)) = 26 cycles against
  25 (finding NCR-12). Found by reasoning, not simulated.
* Findings NCR-04, NCR-07 and NCR-10 to NCR-16 of the design review of
  this release's guard band refill, read-ahead at the next change, FRER
  wait, end queue depth and cut-through limit were found from the
  specification alone and are open, with no test. The Medium ones are a max
  SDU rewritten mid-frame (NCR-04), a resend that never fits again (NCR-07)
  and the frame table reads of a read-ahead that follows the next change
  (NCR-10). The others are Low.
* The top-level cases ``frer_old_partner`` (NCR-03) and
  ``frer_split_rewrites`` (NCR-06) were written from the specification and
  failed on the RTL before the mends: the number of an accepted copy and
  its parked partner, both received before a row write, left twice, and
  after two or four writes of a SPLIT row the numbers went on from before
  the writes. Both pass on the default build. ``frer_parked_rewrites``, the
  RECOVER part of NCR-06, passes with the rule that a parked copy whose
  record is two writes old loses its number at the second write.
* ``frer_records_end_queue`` (NCR-01), ``buf_end_queue_gap`` (NCR-02) and
  ``buf_reset_end_queue`` (NCR-05) pass, but they do not show that the
  finding's condition was reached, and they passed on the RTL before the
  mends too. A case cannot see how many frames wait behind the one at the
  end stage, and the testbench's bound figures show short waits under
  their load: the longest FRER end message took 12 cycles and the longest
  enqueue behind a FRER message 77 cycles after its last word on the large
  build (5 and 35 on the default build), where the end stage hold H of
  Buffer admission is 337 and 177 cycles. The mends of these findings are
  shown by the unit tests that the design review names. The cases of the
  default build were run once in Verilator (``make top-vl``), before the
  mends. The large build was not run in Verilator.

Verification gaps
-----------------

* The top-level stimulus follows ``SEED`` (Top-level testbench, Running a
  test), but ``make test`` and continuous integration run seed 1 alone,
  which draws the stimulus of the recorded results. Seeds 2 and 3 were run
  once each with ``make top`` on the default build, on 43 of the 54 cases of
  that build that draw random values: ``cov_cpu_stall``, ``counters_mm_ct``,
  ``cpu_inject_gaps``, ``cpu_soft_reset``, ``ct_busy``, ``ct_line_rate``,
  ``ct_multicast``, ``fwd_flood``, ``fwd_unicast``, ``frer_load_pairs``,
  ``frer_load_single``, ``frer_recover_skew``, ``frer_recover_zero``,
  ``frer_split``, ``frer_wrap``, ``gate_adjust``, ``gate_close_pick``,
  ``gate_commit_boundary``, ``gate_commit_future``, ``gate_commit_near``,
  ``gate_commit_past``, ``gate_entry_short``, ``gate_ext_at_cycle``,
  ``gate_ext_below_cycle``, ``gate_list_long``, ``gate_list_short``,
  ``gate_remainder``, ``gate_step``, ``gate_write_running``,
  ``gcl_ext_at_cycle``, ``gcl_ext_below_cycle``, ``line_rate``,
  ``line_rate_b2b``, ``pe_disable_suspended``, ``pe_line_rate``,
  ``pe_starvation``, ``random_init``, ``reset_apb``, ``reset_core``,
  ``reset_drops_picked``, ``reset_port``, ``residence`` and
  ``stream_gate_step``. Every one of them passed with both seeds.
  ``frer_split`` first failed its two tag checks with seed 3, because its
  run beside the seed 2 run wrote the same capture files. Each build and
  seed of ``make top`` now has its own capture folder, and the case then
  passed with seeds 1 and 3. The other 11 were not run with another seed for
  lack of time: ``buf_runt_class``, ``cpu_soft_reset_drops``,
  ``fdb_age_full``, ``frer_stray_ahead``, ``guard_open_bound``,
  ``guard_open_head``, ``guard_tight``, ``pe_late_start``,
  ``pe_late_start_list``, ``pe_start_after_hold`` and
  ``pe_underrun_read_ahead``. The shaper and meter cases and the other cases
  of the default build call none of the draws of the testbench, as read from
  its source, so every seed gives them the same stimulus.
  ``guard_dense_closes`` passed with seeds 1 to 3 on the default and small
  builds, and with seed 1 in Verilator (``make top-vl``) on the default
  build. No other case of the small or large build was run with another
  seed, nor any other case in Verilator.
* ``guard_dense_closes`` rarely meets the case that its class-order check
  judges, a lower-class Start while the head of a higher class fits. With
  seeds 1 to 3, ``make top TEST=guard_dense_closes`` judged 1, 1 and 0 such
  Starts on the default build and 3, 14 and 5 on the small build, and the
  case asks for none. Its head-frame rule judged 133 to 185 heads a run.
* The model keeps a copy that fits no window of its class, and the copies
  behind it, optional until that copy leaves. A later list that gives it a
  window does not make it, or them, expected, so a head that should leave
  under a new list and never does is not found. ``guard_dense_closes``
  fails when the model holds such a copy, and the other cases do not check
  for one.
* ``time_load_pps`` places the cycle in which a load takes effect only
  within its ``TB_CTRL`` write, which takes 12 cycles at the ports, so a
  carry ``pps`` up to about 5 cycles off the true change of the seconds
  would still pass. A PTP frame received after the load, whose receive
  stamp fixes its cycle, would narrow that to about one cycle, and is not
  part of the case.
* No simulation shows the race that a ``presetn`` alone during an access
  could cause in the APB bridge's core half. The bridge now keeps
  ``presetn`` out of its request path through a synchronizer, found by
  reasoning about its reset groups, and its unit test asserts ``presetn``
  at every phase of an access, but those phases also pass on the bridge
  before the change, because two-state simulation settles the race one
  way. No reset-crossing check is part of the flow.
* The release of ``rst_n`` is now timed at the top (``syn/gft.sdc``), but
  its recovery across the whole switch, about 146,000 flops, has not been
  measured, because synthesis leaves reset nets unbuffered and the whole
  switch is never laid out in one piece.
* The hold of a ``GCL_COMMIT`` until its engine has cleared its lists after
  ``rst_n`` is covered by no committed test. A probe of the register block
  with the real engines on the large build saw a commit written right after
  the reset complete after 2,037 cycles.
* The FRER proof harness and the Murphi models check no counters. The rule
  that a copy that ends bad is counted in no FRER counter is checked by
  ``make unit U=frer``, ``make unit U=frer_ends`` and ``make top
  TEST=frer_latent_bad_path``.
* The gate engine part of the ``formal_sva`` unit test trips its own
  assertions when one more random number is drawn per step. The cause was
  not analysed, and the committed test keeps its random stream.
* ``make unit-vl U=gate_engine`` fails 2 checks with seed 1 in its phase
  of bases 2^64 ns and more behind the time: a base is advanced to a
  change time that is not within a cycle of the check time, and the swap
  does not follow within 150 us. The same failure shows on the RTL and
  testbench before the guard band's queue of closes, and the simulator
  passes the test. The cause was not analysed.
* ``frer_recover_skew`` on the 3-port build, built in Verilator as
  ``make top-vl`` builds it, fails 2 checks with seed 1: a FRER counter
  reads 58 where the model expects 56. The same failure shows on the RTL
  before this release's FRER changes, and the simulator passes the test,
  whose random draws differ. The coverage run of ``make ci`` builds only
  the default build in Verilator, so it does not run this case. The cause
  was not analysed.
* ``make unit-vl U=buf_path CFG=GftCfgSmall SEED=2`` failed one check, and
  ``make test`` runs seed 1 alone. In Verilator the soft reset under
  traffic dropped no copy where the test asks for at least one. The check
  judges whether the random stimulus reached its case, not a result of the
  design. In the simulator the phase of bad tails once sent 10 of them where
  the test asks for more than 10 with that seed, but on the RTL that sizes
  the end queue on the receive rule seed 2 passed on the 3- and 8-port
  builds. Verilator was not run again. Seeds 1 to 3 passed on the default
  and large builds in the simulator before that change, and seeds 1 and 2
  in Verilator.
* ``make unit-vl U=egr_share`` fails the coverage checks of the phase of
  resends held back for thousands of cycles with seeds 1 to 3: a context
  never picks a held resend into a full reader, and with seed 1 keeps at
  most five frames. The simulator passes the test with seeds 1 to 4. The
  draws of the two tools differ, and the cause was not analysed. The
  checks of frame contents, order, releases and drops pass in both.
* The FRER proofs ``frer_bmc`` and ``frer_cut_bmc`` took 1,151 s and
  1,686 s of processor time in ``.ci/run`` on commit ``319e6cc``, against
  539 s and 462 s on the RTL before the rings followed the end queue and
  the row-write mark grew to two bits (1,226 s and 1,812 s in a run on a
  busier machine). The limit of a proof's process was raised from 1,800 s
  to 2,700 s for them. Which part of the change made them slower was not
  measured.
* The FRER proof with cut-through (``frer_cut_bmc``) is bounded at 16
  cycles, so the release of a kept record after its commit
  (``frer_kept_released``, first due at step 18) is not proved, and no trace
  reaches the end of a kept record's 192-cycle wait. The harness gives each
  end that does not pass an elapsed count of 0 or 511, so only a release at
  the end itself is reached. It runs two paths, and no more than one good
  cut-through copy per path is on its way at a time.
* The Murphi models cut dimensions to stay within 300 s of processor time on
  one core (FRER models, model runs). The pipeline model has cut-through
  only with history 2, one slot and one place aside, takes one message
  beside the lanes per cycle and sends no stray copies. No run has more than
  two places aside. Only ``msgs_h2_late`` lets the reset timer fire with
  copies in flight. Neither model has time or counters, so the skew bound
  still holds back every copy whose end is not yet taken, and the take-back
  of a lost count is not checked. A copy of the pipeline model in which a
  done message does not wait for a commit of its record in the outcome lane
  found no fault, so the models do not show what that wait guards against.
* A frame whose earlier frame of the same ingress context and class is still
  closing can be stored or cut through depending on a close time that the
  specification only bounds, with no change at the egress port, so the
  reference model cannot tell which outcome is right and accepts either
  (finding CTO-02).
* The 64-bit counter reads through the registers are checked only below
  2^32, because the specification gives no way to preset a counter. The
  rmon unit test presets counters in the counter RAM and checks counts
  above 2^32 and the wrap at 2^64.
* The reference model takes the commit of a cut-through copy at the end of
  its frame, up to ``CT_DELAY`` + 32 cycles before the copy's own end, so a
  test must not send the other path's copy of the number within that time.
  For the same reason no top-level test commits a number behind the
  window, which only a late cut-through commit can do from the ports. The
  rule that such a commit lowers the lost counter only for a number counted
  lost while its copy was pending is in the model but not exercised there.
* The random frame lengths of the top-level tests come from the
  simulator's own generator, so the simulator and Verilator run different
  stimuli and a failure seen in one is not replayed in the other.
  ``make top-vl TEST=pe_starvation`` once failed 23 checks on port 1 with
  the design before the resume fit check. There continuations were cut by
  Error words at the close of an unchanged list, which Frame preemption
  does not allow, and the test now fails on any such cut. The mismatches
  that followed each cut (a resent frame's first fragment matching no
  expected copy, whole frames seen twice) were not analysed, because that
  design is no longer run. With the current design the test passes in
  both, and ``make top TEST=pe_swap_suspended`` checks one cut
  continuation and its whole resend in the simulator.
* ``make coverage`` hits 185 of the 189 cover bins of the test plan (the
  191 default-build top-level tests in Verilator, on commit ``319e6cc``).
  Not hit are:

  * a transmitted frame over 2,000 bytes, which no default-build test
    sends, although the edits of a stored frame of 1,995 to 2,000 bytes can
    lengthen it to 2,010 bytes (Frame edits), and such a frame falls in no
    size band of the port statistics,
  * a transmitted express frame whose FCS has the form of a non-final
    mPacket, which the switch never sends, because every express frame
    leaves with a new FCS that is right or, for a stomped copy, inverted in
    every bit,
  * a sent start or continuation mPacket with a bad check value (two bins),
    which the switch never sends, because a preemptable frame comes only
    from the buffer, where a queued frame is never bad, and an mPacket
    ended early ends with an Error word.
* ``make top TEST=reset_power_on`` holds both resets low from time zero
  with no falling edge and passes in the simulator on the three builds and
  in Verilator on the default build. On the netlists of the default and
  large builds it passes too (``make gls GLS_TEST=reset_power_on``), and it
  was not run on the small build's netlist.
* The hand-back of an express frame at its Start is checked in the
  scheduler unit test, whose stand-in for the reader does not return
  frames, in the ``egr_share`` unit test for the reader's own early end, and at the ports by ``make top TEST=gate_handback_resend``. That
  test picks a frame behind a 1,522-byte one and then closes its gate with
  a commit written 560 to 800 ns ahead, but the ports cannot tell a frame
  handed back from one never picked, so the test does not show that the
  hand-back took place in any of its rounds.
* The proofs of cell conservation and FRER recovery are bounded at 10 and
  19 cycles. Induction with the cell manager's invariants shows that the
  properties follow in one step from the invariants, but the steps of five
  of the nine invariants had no answer. None of them failed, also with an
  8-cell buffer, where two of the five pass. Both depths fall far short of the longest shortest path from
  reset in their harnesses, as the Proof depths section of Formal proofs
  shows, so no depth was found that covers every reachable state.
* The worst case of the cut-through budget, a copy that removes both its
  VLAN tag and its R-tag while every port sends at once, is sent by ``make
  top TEST=ct_latency_all_ports CFG=GftCfgLarge`` only with the reset
  ``CT_DELAY`` and receive words on their schedule. It measured 913 ns at
  most on one run, against the budget's 962.5 ns.
* Aging at its fastest setting against cut-through headers staggered over
  32 cycles is driven by ``make top TEST=fdb_age_ct_headers`` at one
  header period (203 cycles a port), which leaves most cycles without a
  lookup. Headers in every cycle for longer than a burst of one header per
  port are not driven.
* The top-level tests ``pe_rate_fast`` and ``pe_rate_slow`` check late
  closes of preemptable mPackets with the time base 1,000 ppm fast and
  slow. The model's check of a swap time allows 1 ns after a rate change,
  because the testbench takes a new increment after its register access
  ends while the design takes it inside the access.
* The close bound of 26 cycles, which the scheduler adds to the line's free
  time after a hand-back, rests on the reader's close within 12 cycles of
  the end (assertion ``close_in_bound``) and on the words that the transmit
  path can hold ahead of the close, which the MAC and the merge sublayer
  drop at one a cycle. It is checked by ``drop_within_lead`` in the MAC's
  projection and ``drop_within_bound`` in the merge sublayer transmitter in
  the tests that ran, and was not proved.
* The check ``pre_start_by_projection`` moves a preemptable frame's
  projection by every express pick before its Start, and to the delay from
  pick to wire after a hold and after the preemptable frame before it, and
  waits for the projected end of the express frames picked before the Start,
  as Preemption contexts states. It compares a Start with the projection of
  its pick as such only on an otherwise idle preemptable context. The hold
  model of the scheduler unit test begins a preemptable mPacket and starts
  it in the same cycle, so the 4 to 11 cycles between the two are exercised
  only by the top-level tests.
* The read-ahead of the preemptable head is checked only by the top-level
  tests (``guard_tight`` on the three builds and the ``pe_*`` tests). The
  scheduler unit test ties its ready input low, and no unit test drives the
  preemptable reader's read-ahead against express row requests in the
  read share.
* The reference model of the top-level testbench releases the FRER record
  of a frame that ends bad at its end and holds no record aside, so it
  predicts no header discarded for a busy next record. It does not hold
  parked copies for the commit wait of a good frame, so it checks that a
  parked copy passes but not when.
* Unless a test turns on its cell accounting (``m_admission``), the
  reference model checks a port's cell limit against each frame's length
  alone.
  It does not know that a port still holds the cells of its previous frame
  until the writer has closed it, within the ingress close bound, so a
  frame that starts sooner can be refused at its first cell
  (``DropPortCells``) where the model expects it to pass. Tests with a low
  ``PORT_CELL_LIMIT`` leave the close bound after a truncated frame
  (``frer_ct_wait_end``, which before did not and saw a parked copy refused
  there, so FRER counted it not discarded).
* A FRER stream whose copies are parked behind a cut-through commit and
  sent to the CPU port gave extracted packets that matched no copy that the
  reference model expected, on the default and small builds, in a variant
  of ``frer_meet_ct_end`` that was run once outside the suite. Whether the
  design or the model is at fault was not found. The committed tests send
  that stream to an Ethernet port.
* No test makes a reset of a FRER record by the reset timer meet a
  cut-through commit within a cycle or two. The reset happens at the
  sweep's visit, which the model times only to within one tick, so the reset
  and out-of-order counts near that edge cannot be predicted.
