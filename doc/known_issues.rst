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
* The forwarding pipeline ``gft_fwd_pipe`` (64,934 cells at the small
  build) is laid out as its five submodules, so its own pipeline registers
  and the logic between them are not laid out or timed after routing. A
  whole layout of the unit misses hold by 0.10 ns at the slow corner and
  0.13 ns at the fast corner, because the hold repair stops at its buffer
  limit (``make pnr U=gft_fwd_pipe``).
* ``make gls CFG=GftCfgLarge`` was not run in this release. The large
  build's whole-switch synthesis now finishes on the shared machine (18.5
  minutes and 7.8 GB at its peak in ``make synth CFG=GftCfgLarge
  SYNTH_THREADS=3``), but its netlist was not simulated.
* Of the unit layouts of ``make pnr`` and their equivalence proofs, 8 were
  made from the RTL of commit ``ee6d437``, 14 from that of commit
  ``e46a9db`` and 25 from earlier RTL of this release. The RTL of these
  units changed after their layout and has not been laid out or proved
  again: ``gft_cell_mgr``, ``gft_egr_reader``, ``gft_ing_writer``,
  ``gft_ct_delay`` (now two SRAM macros a line), ``gft_ct_egress``,
  ``gft_ct_permit``, ``gft_ct_frer``, ``gft_frer`` (with the new
  ``gft_frer_records``), ``gft_frer_update``, ``gft_fwd_pipe``,
  ``gft_gate_engine`` (with the new ``gft_gcl_step``), ``gft_gcl_guard``,
  ``gft_gcl_scan``, ``gft_gcl_tracker``, ``gft_mms_rx``, ``gft_psfp_meter``,
  ``gft_regs`` (with the new ``gft_regs_table``), ``gft_egr_sched`` (with
  the new ``gft_egr_proj``), ``gft_egr_shaper``, ``gft_egr_share``,
  ``gft_mac_tx``, ``gft_mms_frag`` and ``gft_mms_tx``.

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
  seven runs). The clock is therefore a listed miss of this release, with
  1.99 ns on the default build and 1.22 ns on the large build (commit
  ``9237a4d``, which had the cut-through changes of this release but not
  the others) as its best figures. The
  runs and paths are in ``doc/timing.rst``.
* The ingress writer's queue of closing ends and its decisions kept in
  frame order, which fixed the loss of a frame end behind a runt, added
  about 90,000 cells to the default build (1,253,225 cells on commit
  ``28be5ba`` before it, 1,343,613 on commit ``9293e18``, where nothing
  else but four lines of the scheduler changed). That growth was not broken
  down by unit, and the queues were not moved into RAM.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects 587.5 ns
  there for a pick whose head was not read ahead. Each context's reader
  now reads ahead the row and first beat of the head it expects, which
  brings the projection of that head down to 187.5 ns for an express frame
  and 212.5 ns for a preemptable frame on the 8- and 16-port builds. A frame
  that becomes the head while its gate is already open, a head of a class
  other than the one read ahead, an express resend, and an express frame
  while a preemptable one is picked or in progress still get the longer
  projection. In ``make top TEST=guard_tight CFG=GftCfgLarge`` every one of
  the 384 lone frames now starts in the window in which it fits, within
  175 ns of the first cycle in which it fits (116 frames went to a later
  window, and the largest delay inside a window was 600 ns, with only the
  express head read ahead). The test still fails one check, because the
  model judges the idle-port start for 383 of the 384 frames. It judged the
  same 383 before the change, and the cause was not analysed. The 3- and
  8-port builds start every such frame within 238 ns and 175 ns.
  The shorter projection holds only while the first beat carries every
  byte the frame editor needs before its Start. On the 3-port build, whose
  beat is 16 bytes, the start came up to two cycles after it, so that build
  keeps the full delay. On the 8- and 16-port builds this rests on the tests
  that ran, not on a proof, and no assertion compares the Start of a
  preemptable frame with its projection.
* The test command of continuous integration aims at half an hour on eight
  cores. ``.ci/run`` on a clean clone of commit ``61e99e7`` with an empty
  home folder took 37.8 minutes on the 8-core machine with no other work,
  of which ``make ci`` took 2,261 s. ``make test`` (235 cases) took 1,321 s
  and ``make formal`` 1,839 s beside it on two jobs, and the coverage
  testbench took 1,873 s to build in Verilator beside them, so the run is
  held up by the longest tests, the FRER proof (``frer_bmc``, 1,584 s
  alone in an earlier run) and the Verilator build. The half-hour aim is
  missed by about 8 minutes, and a 2-core machine would take about four
  times as long.
* Each gate engine is still about 25,000 cells (25,105 on the default
  build, from 27,961), most of it in the guard band's per-class bounds and
  scanners and in the two trackers. The per-class bounds are still held in
  flops, and moving them into a RAM was not tried.

Open faults
-----------

* A good cut-through copy reaches FRER's commit queue within 89 cycles
  of the start of its record's wait, whatever the load, and FRER issues
  no release of a kept record while a commit waits in the queue, so the
  wait of 289 cycles no longer rests on the queue's share (FRER and
  cut-through). The queue holds one commit for each frame slot of each
  context, though, and the good copy of the context's frame two later
  replaces a commit that is still waiting. That report can come 83
  cycles after the first one with frames of at least 64 bytes, and in 83
  cycles of the worst load of the 16-port build (32 headers, 32 urgent
  ends, 11 forced sweeps and 6 CPU headers) FRER can have only 2 cycles
  for up to 32 waiting commits. Runts make it worse: every frame makes a
  header event, a runt can start 13 cycles after the one before it, so
  runts on 13 ports fill every cycle with an express header, and FRER
  then takes no commit, end, done message or release while they last. A
  lost commit of a record held aside lets the record run out and a
  parked copy of its number pass, which duplicates the number. The
  commit queue's assertion ``one_number_waits`` fails when a commit is
  replaced, and ``cut_within_wait`` in FRER when a good copy commits
  after its wait. The same rule holds every kept record, and so every
  place aside, for as long as the queue never empties, which FRER falling
  behind can cause (below). Found by reasoning, with no test. The fix
  needs a share of FRER's cycles that headers cannot take, which changes
  the rate of the header pipeline, and a release held only while a commit
  of the record's own context and slot waits.
* Each express context holds six FRER records aside for waits for a
  cut-through commit. Only frames that end good wait, so frames of the
  context end at least 53.76 cycles apart, and six places cover every wait
  while the taking of an end and the issue of a release together take less
  than 33 cycles (FRER and cut-through). No bound on those two delays under
  full load was derived. A seventh record that had to wait would stay in
  the ring, and the headers of the context that come to it would be
  discarded, and FRER's assertion ``aside_never_full`` fails if that
  happens. The ``frer`` unit test ends seven truncated frames of one
  context at that rate with no other load.
* A preemptable frame that reaches the merge sublayer on an idle line when
  a late swap has already brought its close within the 200 ns lead of the
  scheduler's early end can send its Start before the end reaches the MAC,
  which takes three cycles from the frame's first word. Its Error word then
  follows in the next valid word, which can be after the close when the
  frame arrived less than about 60 ns before it. Found by reasoning. The
  merge sublayer transmitter unit test ends lone frames 1 to 16 cycles after
  their first word, with the close 150 ns after the end, and sees no byte
  after the close.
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
* In ``make top TEST=ct_line_rate CFG=GftCfgSmall`` every frame arrives,
  but one stored frame of 260 bytes from port 0 leaves port 2 21,283 ns
  after its reception ended, past the test's bound of 17,240 ns. By strict
  priority it waits for the 1,522-byte frame on the wire and then for a
  1,074-byte frame of a higher class that arrived after it, so the order is
  the specified one and the port never idles. The bound, one longest frame
  plus 5 us, holds for FIFO order only. The test is kept with its bound
  until a check that the port never idles while a frame whose gate is open
  is queued replaces it.
* The express reader closes a frame that the MAC has ended only while no
  frame before it waits to be settled, which is when the oldest end it
  holds belongs to the frame being sent. A frame ended while an earlier
  frame still waits, for a release slot or because a resend is held, is
  sent to its end and dropped by the MAC at one word a cycle, as before.
  Found by reasoning, with no test.
* The ``egr_sched`` unit test on the 16-port build fails two checks in
  its contexts run with closes pulled in under the frame on the wire, which
  now runs 800,000 cycles so that the 3-port build sees enough express
  early ends. At cycle 3,319,961 the scheduler ends an express frame early
  while the testbench's line holds no express frame (checks "express abort
  with a frame on the wire" and "express abort of a frame that would not
  fit"). The run of 400,000 cycles passes on the 8- and 16-port
  builds, and the 800,000-cycle run passed with the design before the
  scheduler's projection was pipelined. The cause was not analysed.
* A preemptable frame whose first mPacket is ended early at a close is
  held and sent again, but the scheduler keeps the projected end of the
  whole first attempt as the end of the preemptable line, so the resend
  starts about 6.5 to 6.8 us after the first cycle in which it fits
  instead of within the 400 ns of an idle port (``make top
  TEST=pe_close_first_pick`` on the 8- and 16-port builds). No word leaves
  after the close. A change that freed the line when the last preemptable
  frame ends was tried, and with it ``make top TEST=pe_starvation`` ended
  one preemptable mPacket at a close of an unchanged list, so the change
  was taken back. The cause of that cut was not analysed.
* ``make top TEST=frer_ct_wait_end CFG=GftCfgLarge`` sends on every port a
  1,000-byte frame of its own RECOVER stream that cuts through while its
  stored frame is truncated, and right behind it the other path's 64-byte
  copy of another port's number, in three rounds. FRER counter 1
  (discarded) of the first port's stream reads 2 where the reference model
  gives 3, while every number leaves once and the last port's stream reads
  3. The cause was not analysed. The ``frer`` unit test checks that a
  parked copy given up while its partner waits aside is counted
  discarded.
* The ingress close bound was seen to be exceeded on the 16-port build
  when nearly every frame is followed by a bad tail. With the last phase
  of ``make unit U=buf_path CFG=GftCfgLarge`` changed to put a runt or an
  empty frame behind 90% of the frames instead of 40%, a preemptable
  context whose empty frames came 106 cycles apart took up to 116 cycles
  to close a frame, and two other contexts then lost words. The 8-port
  build passed the same change. The writer's queue of closing ends is
  sized from the bound, so a longer close can overflow it. The cause was
  not analysed.
* FRER issues one operation a cycle, and a frame with a FRER role takes
  three of them (its header, its end and, once passed, its done message),
  or four when a good cut-through copy commits. On the 16-port build,
  frames of 64 bytes of RECOVER streams on every port need 16 x 3 / 53.76
  = 0.89 operations a cycle, or 1.19 with cut-through, before the forced
  sweep's eighth of the cycles, so FRER falls behind and the end and done
  messages of the writers wait without bound. The 8-port build needs
  0.45 and 0.60. The specification states no limit on the share of such
  frames. Found by reasoning, with no test.

Verification gaps
-----------------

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
  take-back of a lost count is not checked there.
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
  125 default-build top-level tests in Verilator, on commit ``61e99e7``).
  Not hit are:

  * a transmitted oversize frame, which the switch never sends, because a
    stored copy leaves only after its frame ended good, and a cut-through
    copy of an oversize frame ends at 2,000 bytes (``make top
    TEST=cov_ct_runt``),
  * a transmitted express frame whose FCS has the form of a non-final
    mPacket, which the switch never sends, because every express frame
    leaves with a new FCS,
  * a sent start or continuation mPacket with a bad check value, which the
    specification does not produce, as ``dv/coverage_exclusions.txt``
    explains.

  * a transmitted runt or oversize frame, which the switch never sends,
    because a stored copy leaves only after its frame ended good, and a
    cut-through copy of a runt is padded to 64 bytes and one of an oversize
    frame ends at 2,000 bytes (``make top TEST=cov_ct_runt``),
  * a transmitted express frame whose FCS has the form of a non-final
    mPacket, which the switch never sends, because every express frame
    leaves with a new FCS,
  * a sent start or continuation mPacket with a bad check value, which the
    specification does not produce, as ``dv/coverage_exclusions.txt``
    explains.
* ``make top TEST=reset_power_on`` holds both resets low from time zero
  with no falling edge and passes in the simulator on the three builds and
  in Verilator on the default build. The gate-level run of ``make gls``
  still starts from a reset with an edge, and a netlist was not run from a
  reset held low at time zero.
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
  of the nine invariants had no answer. Both depths fall far short of the longest shortest path from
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
* The bound of 26 cycles on the MAC's drop after a hand-back, which the
  scheduler adds to the line's free time, rests on the assertion
  ``drop_within_lead`` in the tests that ran, not on a proof.
* The read-ahead of the preemptable head is checked only by the top-level
  tests (``guard_tight`` on the three builds and the ``pe_*`` tests). The
  scheduler unit test ties its ready input low, and no unit test drives the
  preemptable reader's read-ahead against express row requests in the
  read share.
* No top-level test puts a port in soft reset while a record of its frame
  waits aside for a cut-through commit, where the stomped copy must commit
  nothing and the other path's parked copy must pass once the wait has run
  out.
* The reference model of the top-level testbench keeps every FRER record
  as long as its copy needs it, with no ring of three per context and no
  limit of places aside, so a header discarded because its context's next
  record is still in use is not predicted. The tests stay within those
  limits, and ``make top TEST=frer_ct_bad_aside`` sends six failing frames
  of one context in a row but not seven.
