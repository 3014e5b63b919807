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
  Whole switch and Netlist checks sections of Timing give. Every unit
  layout of ``make pnr`` and its equivalence proof has the RTL of this
  release.

Targets missed
--------------

* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner (``make synth``). On commit ``9293e18`` the default build
  misses by 1.99 ns (1,343,613 cells), on a path in the scheduler of port 2
  from its pending pick count to the finish time of its projection, and the
  large build by 2.80 ns (2,680,166 cells), from the time base's state to
  the projected free time of the scheduler of port 0. Two rounds of changes
  aimed at the latest paths: the stream filter's meter was pipelined, and
  then the scheduler's projection, fit checks and shaper credit, the merge
  sublayer transmitter's fragment end time, the gate engine's near flags
  and tracker fetch and FRER's update stage. Each unit then meets the clock
  alone, but the final timing of the whole flat netlist draws wires from
  the whole area, so deep paths of any unit lose 2 ns or more and the
  latest path moves between units from run to run (the stream filter's
  meter, the scheduler's shaper, the merge sublayer transmitter, the
  scheduler's projection and the commit unit of the gate lists in the last
  seven runs). The time and the step are now
  registered at the input of every port slice and shared unit, with the
  time base one cycle ahead, and on commit ``d70363e`` the default build
  misses by 1.89 ns (1,352,412 cells) on a path inside the MAC of port 1,
  from the slice's time register through the 48-bit increment of the
  seconds of the transmit timestamp. The large build was not synthesized
  again. The step-free time frame of the schedulers, which would take the
  adders of the step out of their time registers, has not been built. The
  clock is therefore a listed miss of this release, with 1.89 ns on the
  default build and 1.22 ns on the large build (commit ``9237a4d``, which
  had the cut-through changes of this release but not the others) as its
  best figures. The runs and paths are in ``doc/timing.rst``.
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
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects 587.5 ns
  there for a pick whose head was not read ahead. Each context's reader
  now reads ahead the row and first beat of the head it expects, which
  brings the projection of that head down to 187.5 ns for an express frame
  and 212.5 ns for a preemptable frame on the 8- and 16-port builds. A frame
  that becomes the head while its gate is already open, a head of a class
  other than the one read ahead, an express resend, and an express frame
  while a preemptable one is picked or in progress still get the longer
  projection. An express resend held while its class is shut, the head of
  the highest class on an idle port when every class opens, therefore
  started up to 532 ns after the opening on the 16-port build in the
  top-level tests ``ends_held_express`` and ``ends_pick_behind_drop``,
  against the 400 ns of the second check of Guard band, and within it on
  the 3- and 8-port builds. In ``make top
  TEST=guard_tight CFG=GftCfgLarge`` every one of
  the 256 lone frames now starts in the window in which it fits, within
  175 ns of the first cycle in which it fits. With only the express head
  read ahead, 116 of 384 frames went to a later window, and the largest
  delay inside a window was 600 ns. The 3- and 8-port builds start every
  such frame within 237 ns and 175 ns.
  The shorter projection holds only while the first beat carries every
  byte the frame editor needs before its Start. On the 3-port build, whose
  beat is 16 bytes, the start came up to two cycles after it, so that build
  keeps the full delay. On the 8- and 16-port builds this rests on the tests
  that ran, not on a proof. The scheduler's assertion
  ``pre_start_by_projection`` compares the Start of every preemptable
  frame's first mPacket with its projection in those tests.
* Each gate engine is still about 25,000 cells (25,105 on the default
  build, from 27,961), most of it in the guard band's per-class bounds and
  scanners and in the two trackers. The per-class bounds are still held in
  flops, and moving them into a RAM was not tried.
* Whether ``.ci/run`` meets its 90 minutes on 2 cores is not known. On
  commit ``9835d71`` its jobs used 8,320 s of processor time on an 8-core
  machine (at least 69 minutes on 2 cores), and on commit ``8e78a5d``
  13,274 s (at least 111 minutes). A 2-core run was not made.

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
* The scheduler holds one resend per egress context, so the resends behind
  it wait in the reader until it is picked again, whatever their own gates,
  and the heads of their classes can be picked ahead of them. Express frames
  of classes 6 and 7 ended at one swap, with class 7 closed for the rest of
  the cycle, leave class 6's resends waiting for class 7's next opening, and
  later class 6 frames leave first. Early end at a gate close states the
  limit. Found in the review of the close bound, with no test. The fix
  needs resends held per class and picks of a class stopped while its
  resend waits in the reader.
* FRER is not yet built in the two lanes of Lanes and waits. It issues one
  operation a cycle, a header takes its cycle ahead of everything else,
  and a frame of a RECOVER stream needs three operations (header, end,
  done) or four when a good cut-through copy commits. Back-to-back 64-byte
  RECOVER frames on all 16 ports need 0.89 operations a cycle, 1.19 with
  cut-through, before the forced sweep's share, so FRER falls behind and
  the writers' end and done messages wait without bound. Runts with an
  R-tag at the shortest gap on 13 ports fill every cycle with headers, and
  then no end, done message or commit is taken while they last. Of the
  messages taken beside the lanes only the end of a frame that ended bad
  at ingress is built: one such end a cycle is taken beside the pipeline,
  releases its record at the execute stage and gets no verdict, also for a
  parked copy. Ends that are truncated, refused or over max SDU, done
  messages that commit nothing and expiries still take an issue cycle, and
  the generation of the row and the header lane's own counts are not
  built. Commits and messages
  now go first in alternate cycles, and an expiry is taken ahead of both,
  so a stream of commits no longer holds back the ends and a kept record's
  release. While headers take every cycle, no commit is taken either, so
  a third good frame of one context can report while two of its commits
  wait, and its commit is then dropped (assertion ``one_number_waits``)
  and its kept record released at the end of its wait, which lets a
  parked copy of the number pass a second time. Found by reasoning. The
  bounds of Lanes and waits have no assertion in the RTL. ``make top
  TEST=frer_runt_flood CFG=GftCfgLarge`` (runts with R-tags about one
  every 28 cycles on 13 ports, RECOVER pairs on the other 3) failed this
  way before the bad ends were taken beside the pipeline: every runt's bad
  end took an issue cycle beside the headers, the writers of the three
  RECOVER ports overflowed their end, closing and decision queues, and 7,
  7 and 5 of about 116 numbers left. With the side take it passes (1,466
  checks, 0 failed). Runts at 13 cycles on 13 ports, one header a cycle,
  were not run.
* The RTL keeps three records per context in its ring, where the
  specification gives 9 in flight on a port context and 6 on the CPU
  context (finding FLC-01 of the design review). Under waits near the
  bounds of Lanes and waits a fourth frame's header finds its record busy
  and is discarded, which can lose a number that only one path lost. Not
  changed because the larger ring doubles the records and the FRER proof
  of ``make formal`` was not run with it.
* A kept record's wait of the RTL starts 3 cycles after its end or done
  message is taken and lasts 289 cycles, where the specification counts
  292 cycles from the frame's last word with the elapsed cycles in the end
  message. The six places kept per express context cover every wait only
  while the time from a frame's last word to the taking of its end stays
  below about 33 cycles, which the RTL does not bound. A seventh record
  that had to wait stays in the ring, the context's headers that come to
  it are discarded, and the assertion ``aside_never_full`` fails. The
  ``frer`` unit test ends seven truncated frames of one context at that
  rate with no other load.
* Cut-through permission can let a frame overtake the stored copy of the
  frame before it from the same ingress context. Permission checks the
  egress class queue (condition 6), but not an earlier frame of the context
  that is still closing in the writer, waiting for its FRER verdict or
  being enqueued, which the ingress close bound and the FRER waits allow to
  last longer than the next frame's header takes on the 16-port build. The
  earlier frame is stored because its egress port is busy with the copy
  before it, and the next frame then finds the port free and the queue
  empty and cuts through. In ``make top TEST=frer_load_pairs
  CFG=GftCfgLarge`` frame 639 of port 10 was decided in cycle 17261 and
  stored, reached its queue in cycle 17315, and frame 640, decided in
  that cycle, cut through ahead of it to port 13. ``make top
  TEST=frer_load_single CFG=GftCfgLarge`` fails the same way on several
  ports, where two streams then count their first numbers out of order and
  the assertion ``pick_tail_is_latest`` of the egress projection failed
  once on port 13, and both tests list it. ``frer_load_pairs`` passed before the ends
  of discarded FRER copies took their turns in the outcome lane, which
  moved one verdict two cycles earlier and with it the egress timing. The
  mend needs a permission rule that also counts the frames of the context
  not yet enqueued, in the specification and the RTL, and was not made.
* In ``make top TEST=frer_commits_wait CFG=GftCfgLarge`` runts back to
  back on 14 ports (a header event about every 16 cycles, most of them 5
  to 8 bytes long and without a FRER role) overflow the writers of those
  ports: words are lost, close and decision queues overflow and frames stay
  closing past the ingress close bound. Every FRER number of the test left
  once and the FRER counters matched the model, before and after the ends
  of bad frames were taken beside FRER's pipeline, and the overflow was
  the same on the RTL before the FRER changes of this release, so it does
  not come from FRER's ends. Its cause in the writer's close path was not
  analysed.
* A port context holds at most three ended frames at its end stage, so
  runts at the shortest gap right behind a good frame whose end or done
  message waits more than about 30 cycles in FRER fill the writer's queue
  of ended frames (assertion ``end_queue_room``). The bounds of Lanes and
  waits (96 cycles on the 16-port build) do not keep within that. Found by
  reasoning, with no test.
* Runts at the shortest gap make a header every 13 cycles on each port, so
  on more than 13 ports headers arrive faster than the header pipeline's
  one a cycle, and the lookup RAMs then have no cycle for learning, aging,
  table commands and meter charges (finding FLC-04). The specification
  does not say how the header pipeline holds or sheds them. Found by
  reasoning, with no test.
* The ingress close bound of Buffer admission is now derived as the sum of
  the wheel wait and the grant rounds, 2W + 3 (2N + 1) + 4 cycles (41, 87
  and 167 cycles), because the last beat of a frame whose last word opens a
  cell cannot wait for its wheel slot before that cell is answered. The
  writer's assertion ``close_in_bound`` and the lost-start gap of the merge
  sublayer receiver (Reassembly) still use the larger of the two waits
  (25, 55 and 103 cycles), so a frame can close later than the gap allows
  for. On the 16-port build the express context of a port can also take
  two slots of a bank in a row, because its frames' first beats can come
  51 cycles apart against a wheel of 32. Found by reasoning. The assertion
  ``close_in_bound`` held in ``make unit U=buf_path`` on the three builds,
  with bad tails behind 40% and 90% of the frames.
* The receiver passes on, as bad frames, frames that end within their
  first four bytes or on their Start or preamble word, so that they are
  counted. Such frames can come every 5 receive words (about 13 cycles). A
  probe with 60 of them on each of 7 ports of the 8-port build overflowed
  the ingress writers' queues of ended frames and the parser's header
  buffer, leaked cells and lost 6 good frames. Runts of 6 words passed
  clean. The probe is not in the suite, and the writer and header path
  were not changed.
* Copies that reach the CPU port while it is in soft reset, queued before
  the reset or trapped, are taken and dropped by the CPU port without a
  ``DropSoftReset`` count, because the queue manager drops queued copies at
  a soft reset only for ports 0 to N-1. Found by reasoning, with no test.
* A copy that FRER discards at its header holds a record of its context's
  ring of three until its end is taken, so that a copy that then ends bad
  is counted in no FRER counter. Under waits near the bounds of Lanes and
  waits, a later header of that context finds its record busy more often,
  and is then discarded uncounted. Found by reasoning, with no test.
* FRER counts the latent error period in units of 1,024 ticks from
  ``rst_n``, not from the row write or the last test, so a latent error
  test can take place up to 1,023 ticks before its period ends. Found by
  reading the RTL, with no test.
* A time loaded into the last second, 2^48 - 1 s, wraps the seconds to 0
  while the linear count runs on, and the assertion
  ``linear_matches_ptp`` then fails. The specification does not say what
  follows the last second. Found by reasoning and a unit-test probe.
* A change time or base time 2^63 ns (about 292 years) or more away from
  the time is misjudged, because the commit unit and the gate engines
  compare 64-bit linear differences. Found by reasoning, with no test.
* An express frame picked after ``PREEMPT_EN`` is cleared, while a
  suspended preemptable frame is being finished, can start up to 162 ns
  after its projection, because the projection does not count the rest of
  the suspended frame (assertion ``start_by_projection`` in ``make top
  TEST=pe_disable_suspended`` on the three builds). In ``make top
  TEST=pe_write_resume_ahead`` on the 8- and 16-port builds two express
  frames start 163 ns after the test's bound, behind a continuation that
  resumed legally before they were picked, which the test's bound leaves
  out. Not analysed further.
* A preemptable frame can still start after its projection behind a frame
  that a hold stopped and the release resumed, because the scheduler's
  projected end of that frame stays about 1 us late after the release and
  the next frame is picked late (``make top TEST=pe_start_after_hold``,
  647 to 972 ns on the three builds). The scheduler's hold rules are
  approximations: a resume is charged at every hold start, and an express
  frame picked while a frame waits unstarted adds its whole span.
* A cut-through claim made within about two cycles of a preemptable start
  or resume can use a projection that has not seen the start yet, because
  the scheduler's state for cut-through is registered. Found by reasoning,
  with no test.
* An mPacket that runs dry after the frame's first mPacket went whole is
  counted as an abandoned remainder as well as cut. Found by reasoning,
  with no test.
* The read-ahead names its class one cycle after the class state it is
  chosen from. Found by reasoning, with no test.
* ``make unit U=egr_sched`` fails in its phase that writes
  ``PORT_PREEMPT`` while preemptable frames are under way. On the 8-port
  build the phase sees at most 2 express picks while ``PREEMPT_EN`` is
  clear, where it expects to reach the limit of 3, which is never passed.
  On the 16-port build the assertion ``pick_tail_is_latest`` fires once,
  1 ns off, which the testbench's model of the express line may cause. The
  first appeared when the scheduler's two sets of changes of this release
  were merged, the second with the phase itself, and neither was analysed.
* ``make top TEST=frer_latent_bad_path`` counts 3 latent errors where the
  model allows 1 to 2 at the read. The model keeps one open test window a
  stream, and the design counts its period from ``rst_n`` (above), and
  which one is wrong here was not settled. FRER discarded reads 0, as the
  model expects.

Verification gaps
-----------------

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
* The FRER proof harness never ends a discarded copy bad and checks no
  counters, and the Murphi models give a discarded copy no record. The rule
  that a copy that ends bad is counted in no FRER counter is checked by
  ``make unit U=frer``, ``make unit U=frer_ends`` and ``make top
  TEST=frer_latent_bad_path``.
* The gate engine part of the ``formal_sva`` unit test trips its own
  assertions when one more random number is drawn per step. The cause was
  not analysed, and the committed test keeps its random stream.
* ``frer_recover_skew`` on the 3-port build, built in Verilator as
  ``make top-vl`` builds it, fails 2 checks with seed 1: a FRER counter
  reads 58 where the model expects 56. The same failure shows on the RTL
  before this release's FRER changes, and the simulator passes the test,
  whose random draws differ. The coverage run of ``make ci`` builds only
  the default build in Verilator, so it does not run this case. The cause
  was not analysed.
* The FRER proof of ``make formal`` ties off the cut-through commit, so it
  never holds a record aside. Its harness sends headers in consecutive
  cycles and up to three frames a path, so it gives up parked copies. Only
  the Murphi models and the simulations reach the records held aside.
* The Murphi models of FRER recovery cut dimensions to finish within 300
  seconds. The message model has three records per context only with
  history 2. The pipeline model has one record per context besides the
  place aside, and its run with the cut-through commit allows two records
  in use at once on both paths and no number lost on both paths. Both
  models have the six places aside of the design as a constant, but no
  run has more than two, and their check allows the headers discarded
  behind a wait kept in the ring. Neither model has the counters, so the
  take-back of a lost count is not checked there. The pipeline model keeps
  the single update pipeline of the earlier design, through which every
  operation passes, and does not model the two lanes of FRER, the messages
  taken beside them or the commit queue of two commits per context. Only
  the message model sends stray numbers, and only without cut-through.
  Neither model has time, so the skew bound of the source also holds back
  every copy whose end is not yet taken.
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
  153 default-build top-level tests in Verilator, on commit ``9835d71``).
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
  pick to wire after a hold and after the preemptable frame before it, as
  Preemption contexts states. It compares a Start with the projection of
  its pick as such only on an otherwise idle preemptable context.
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
