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
* ``make gls CFG=GftCfgLarge`` was not run in this release. The synthesis
  of the large build on the release's design was stopped by the kernel for
  lack of memory on the shared machine, so no netlist was left to simulate
  (Timing, Gate-level simulation).
* Of the unit layouts of ``make pnr`` and their equivalence proofs, 8 were
  made from the RTL of commit ``ee6d437``, 14 from that of commit
  ``e46a9db`` and 25 from earlier RTL of this release. A unit whose RTL
  changed after its layout has not been laid out or proved again.
* ``make elab`` passes with 17 waived warnings in the frame replication,
  cut-through, forwarding, stream policing and egress reader units. Each is
  a read whose index can pass the end of an array whose depth is not a power
  of two, where simulation gives an unknown value and the netlist any value.
  These reads have not yet been rewritten as loop selects.
  ``tools/elab_waivers.txt`` lists each one with its reason.

Targets missed
--------------

* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner (``make synth``). On the default build of this release it
  misses by 3.42 ns (1,348,496 cells), on a path in the scheduler of port 2
  from its pending pick count to its projected free time (``make
  synth-paths CFG=GftCfgDefault``). Synthesis meets the clock in every
  module by its own estimate, but the final timing of the whole flat
  netlist draws wires from the whole area, so deep paths of any unit lose
  2 ns or more and the latest path moves between units from run to run
  (the stream filter's meter, the scheduler's shaper, the merge sublayer
  transmitter and the scheduler's projection in the last four runs). The
  meter was pipelined, and none of its paths is among the 200 latest
  endpoints now. The large build misses by 0.18 ns (2,532,574 cells), on
  FRER's update stage from its operation register to its row register
  (``make synth CFG=GftCfgLarge``). The figures and paths are in
  ``doc/timing.rst``. Both runs were made before FRER's update stage was
  shortened. The FRER unit alone now meets a clock of 11.5 ns on the large
  build, and the merged design of this release was not synthesized whole.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects 587.5 ns
  there for a pick whose head was not read ahead, and the guard band is
  more pessimistic than the specification allows. Two changes were tried.
  The first projected each express pick from its own wait for the port's
  wheel slot and was withdrawn, because the transmit start then came up to
  three cycles after the projection in five top-level tests. The second,
  which is in this release, has the express reader of an idle port read
  ahead the row and first beat of the head it expects, which brings that
  head's projection down to 187.5 ns on the 8- and 16-port builds. A frame
  that becomes the head while its gate is already open, a head of a class
  other than the one read ahead, a preemptable frame, and an express frame
  while a preemptable one is picked or in progress still get the longer
  projection. In ``make top TEST=guard_tight CFG=GftCfgLarge`` 116 of 384
  lone frames start in a later window than the one they fit in (249 before
  the read-ahead), the largest delay from fit to start inside one window is
  600 ns, and every frame that the model reports late is preemptable. The
  3- and 8-port builds start every such frame within 288 ns and 400 ns.
  The shorter projection holds only while the first beat carries every
  byte the frame editor needs before its Start. On the 3-port build, whose
  beat is 16 bytes, the start came up to two cycles after it, so that build
  keeps the full delay. On the 8-port build (32-byte beats) this rests on
  the tests that ran, not on a proof.
* The test command of continuous integration aims at half an hour. The
  last run of ``.ci/run`` on a clean clone took 48 minutes on the 8-core
  machine, shared with a synthesis run, of which ``make coverage`` took 14
  and ``make formal`` about 9. ``make test`` now runs 190 cases. ``make
  ci`` now runs the formal proofs beside the other targets, and its estimate
  of 29 minutes on an idle machine rests on an earlier run, not on a run of
  ``make ci`` itself. It leaves out the equivalence proofs of the surviving
  mutants, which joined ``make mutants`` after that run and run one after
  the other once every mutant has run, so the half-hour aim is not shown to
  be met.
* Each gate engine is still about 28,000 cells (27,961 on the default
  build, from 32,956), most of it in the guard band's per-class bounds and
  scanners and in the two trackers.
* Two kinds of long path stay in one cycle in each gate engine. The near
  flags of the engine (``main_near``, ``shadow_near`` and ``swap_near``)
  subtract 64-bit times and compare the difference with 2^30 ns, a carry of
  64 bits, and ``swap_near`` feeds the tracker's swap in the same cycle. The
  tracker's fetch adds the cycle time to the cycle end, subtracts the
  start from the limit, compares the interval with the room left and adds
  it to the start, three 32-bit carries in a row. Both met the clock in the
  unit runs (0.094 ns to spare for ``main_near`` in the estimate of ``make
  synth-paths CFG=GftCfgDefault``) and were not pipelined in this release.
  In the same run the guard band's bounds, from the main tracker's state,
  are the latest endpoints of the gate engines, 20 of the 200 latest of
  the whole switch, with about 1.6 ns more slack than the latest path.

Open faults
-----------

* The 289 cycles that a FRER record waits for a good cut-through copy are
  derived in the specification from the longest path to the commit. The
  commit queue's share of it rests on frames of at least 64 bytes on every
  port and on the CPU port's injection rate of the RAM access budget, which
  nothing in the switch enforces. An assertion in FRER fails when a good
  cut-through copy comes after its record's wait ran out. The ``frer`` unit
  test drives the longest path at FRER's ports, but no top-level test
  drives it through the switch.
* A FRER context holds two records aside for waits for a cut-through
  commit. A third record that waits while both are in use stays in the
  ring, and the third copy of the context after it is discarded, so that
  path loses the number, as the specification states. It needs three
  failing stored frames of one context within 289 cycles, each with a
  cut-through copy. Found by reasoning, with no test.
* A continuation that has entered the merge sublayer, but whose data
  words the MAC has not begun to send, is ended by the fragmenter and not
  by the MAC when a late swap ends its frame. Its Start, preamble, first
  words and Error word can then leave after the close, in particular when
  an express frame is sent ahead of it. The first mPacket of a preemptable
  frame picked before such a swap is ended the same way, because only
  express frames are handed back unsent at their Start. Found by
  reasoning, with no test.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* The empty frame of a lost start waits until 53 cycles after the frame
  end before it, but it is passed on at once when the next preemptable
  mPacket starts, which can be about 30 cycles after that end. The
  ingress writer closed a bad frame within 19 cycles in ``make top
  TEST=pe_rx_short_orphan``, and no bound on its close time was derived.
  A runt from the MAC right behind a frame gives the writer a similar
  time, and no test sends one there. Both were found by reasoning.
* With a FRER history of 2, a number lost on both paths makes every later
  number rogue by the rule ahead (the history length or more past N) until
  the reset timer sets take-any. ``make top TEST=frer_recover_skew
  CFG=GftCfgSmall`` (skew of one frame, 10% loss on each path, no reset
  time) delivers 10 of the 298 numbers that at least one path carried, and
  the FRER counters agree with the reference model, so the switch follows
  the specification and the rule misses the delivery target at this
  history. On the 16-port build (history 64) the test passes.
* A frame picked behind an express frame that is handed back at its Start
  can start later than its projected first byte, by up to the time the
  MAC takes to drop the handed-back frame's words at one word a cycle
  (about 380 cycles for a 1,522-byte frame). Its own fit is checked again
  at its Start, so it leaves no byte after its close, but it can be handed
  back in turn. Seen in the scheduler unit test, which therefore lets the
  MAC drop each handed-back frame before its next case, and in ``make
  coverage``, where ``gate_step`` in Verilator fails on the scheduler's
  assertion ``start_by_projection`` (a start 799 ns after its projection).
  The same test passes in the simulator. Before the hand-back it passed in
  both.
* A cut-through copy that removes bytes relies on the receive schedule that
  the specification states (every word within one cycle of 25 in 64). A
  frame whose first three words are taken back to back starts its copy up
  to three cycles early against its later words, and a copy that removes
  10 bytes can then underrun and leave stomped. At the stated bound a model
  of the path keeps one cycle of margin. No test drives words off the
  schedule.
* In ``make top TEST=ct_line_rate CFG=GftCfgSmall`` every frame arrives,
  but one stored frame of 260 bytes from port 0 leaves port 2 21,283 ns
  after its reception ended, past the reference model's bound of 17,240 ns.
  The design before the header pipeline took a header every cycle fails in
  the same way on the same frame. The cause was not analysed.
* With an extension of the cycle time less 1 ns, a commit whose change
  time falls 2,500 ns into an old cycle holds the closed end of the
  previous cycle until the change, as specified, but 36 of 40 frames of
  class 7, whose gate is open in every entry of both lists, never leave
  (``make top TEST=gate_ext_below_cycle``). With an extension of 2,000 ns
  all 80 frames of the test leave. The cause was not analysed.

Verification gaps
-----------------

* The FRER proof of ``make formal`` ties off the cut-through commit, so it
  never holds a record aside. Only the Murphi models and the simulations
  reach that rule.
* The Murphi models of FRER recovery cut dimensions to finish within 300
  seconds. The message model has three records per context only with
  history 2. The pipeline model has one record per context besides the
  place aside, and its run with the cut-through commit allows two records
  in use at once on both paths and no number lost on both paths. Neither
  model has the counters, so the take-back of a lost count is not checked
  there.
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
* ``make coverage`` hits 184 of the 189 cover bins of the test plan (the
  113 default-build top-level tests in Verilator, on commit ``caa637e``).
  The reset crosses are all hit since ``cov_reset_idle`` and the sampling of
  a port's soft reset in the setup phase of its write. Not hit are:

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
* FRER's latent error test takes place within 4,096 cycles after it falls
  due, a bound worked out while headers came at most every second cycle.
  Headers of cut-through classes can now come in consecutive cycles and
  hold off the forced sweep for a burst, and the bound was not worked out
  again.
* The hand-back of an express frame at its Start is checked only in the
  scheduler unit test, whose stand-in for the reader does not return
  frames. No test yet sends a handed-back frame again through the reader
  and the held resend, which is the path a frame ended early takes
  (``make top TEST=swap_on_wire``).
* The proofs of cell conservation and FRER recovery are bounded at 10 and
  19 cycles. Induction with the cell manager's invariants shows that the
  properties follow in one step from the invariants, but the steps of five
  of the nine invariants had no answer. Both depths fall far short of the longest shortest path from
  reset in their harnesses, as the Proof depths section of Formal proofs
  shows, so no depth was found that covers every reachable state.

* No top-level test sends the worst case of the cut-through budget, a copy
  that removes both its VLAN tag and its R-tag while every port sends at
  once. ``ct_latency`` removes each tag alone and ``ct_all_headers`` sends
  unedited copies, so the 937.5 ns of that case on the 16-port build comes
  from the budget, not from a test of the suite.
* Aging at its fastest setting against cut-through headers staggered over
  32 cycles, the case that made the tables serve their work in every cycle
  without a lookup, is not driven by any test.
* The top-level tests ``pe_rate_fast`` and ``pe_rate_slow`` check late
  closes of preemptable mPackets with the time base 1,000 ppm fast and
  slow. The model's check of a swap time allows 1 ns after a rate change,
  because the testbench takes a new increment after its register access
  ends while the design takes it inside the access.
