Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not complete
---------------------

* Place and route (``make pnr``) reached 30 of the 48 units of
  ``rtl/gft.f`` in this release, because each run takes minutes on a shared
  machine. ``doc/timing.rst`` lists the units not laid out, among them the
  three above 40,000 cells at the small build. KLayout's DRC and LVS were
  not run on any layout.
* The routed netlist of ``gft_ct_egress`` is not proved equal to its RTL.
  The equivalence check ends with no answer because it pairs none of the
  registers (``make eqcheck U=gft_ct_egress CFG=GftCfgSmall`` with the
  routed netlist of ``make pnr U=gft_ct_egress``). Starting the claim from
  the reset (``EQ_RESET=rst_n=0``) did not change that.
* The routed netlist of ``gft_psfp_meter`` is not proved equal to its RTL.
  The equivalence check gave no answer within 1,800 s, with 1,742 compare
  points still open (``make eqcheck U=gft_psfp_meter CFG=GftCfgSmall``
  with the routed netlist of ``make pnr U=gft_psfp_meter``).
* ``make elab`` passes with 17 waived warnings in the frame replication,
  cut-through, forwarding, stream policing and egress reader units. Each is
  a read whose index can pass the end of an array whose depth is not a power
  of two, where simulation gives an unknown value and the netlist any value.
  These reads have not yet been rewritten as loop selects.
  ``tools/elab_waivers.txt`` lists each one with its reason.

Targets missed
--------------

* Cut-through latency on the 16-port build is 1,025 to 1,101 ns from
  delimiter in to delimiter out against the 1.0 us target (``make top
  TEST=ct_latency CFG=GftCfgLarge``). The reset ``CT_DELAY`` of 64 cycles
  covers 16 headers of cut-through classes at once, which the header
  pipeline takes one every two cycles. The receive path up to the delay
  line and the transmit path from it add about 18 cycles, and a copy that
  removes an R-tag starts 6 cycles later. The 3- and 8-port builds meet it.
* In ``make top TEST=ct_all_headers CFG=GftCfgLarge`` every port sends an
  R-tagged frame of a metered RECOVER stream in the same cycle, and all 16
  copies cut through, from S + 14 to S + 17 cycles, but they take 1,000 to
  1,038 ns, so the test fails on the 1.0 us target.
* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner on both builds (``make synth``, run on the design of this
  release before its last change to the merge sublayer receiver). The
  default build misses by 1.65 ns (1,348,661 cells), on a path in the
  stream filter's meter from its microsecond time to the excess of its
  colour fill. The meter did not change since a run that met the clock with
  0.11 ns to spare, whose latest path ran from the time base to a gate
  engine, and why its path now misses was not analysed. The large build
  misses by 0.02 ns (2,531,173 cells), on FRER's update stage from its
  operation register to its row register. Taking the scheduler's projected
  free time from registered tails of the pending picks removed the large
  build's earlier miss of 4.48 ns. The figures and paths are in
  ``doc/timing.rst``.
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
* On the large build the equivalence check of ``gft_cell_mgr`` gave no
  answer within 2,700 s, with 6,282 compare points still open (``make
  eqcheck U=gft_cell_mgr CFG=GftCfgLarge EQ_BUDGET_S=2700``). It passes on
  the default build.
* The test command of continuous integration aims at half an hour. The
  last run of ``.ci/run`` on a clean clone took 48 minutes on the 8-core
  machine, shared with a synthesis run, of which ``make coverage`` took 14
  and ``make formal`` about 9. ``make test`` now runs 190 cases.
* Each gate engine is still about 28,000 cells (27,961 on the default
  build, from 32,956), most of it in the guard band's per-class bounds and
  scanners and in the two trackers.

Open faults
-----------

* The 192 cycles that a FRER record waits for a good cut-through copy,
  after its stored frame failed, were chosen by reasoning from the largest
  ``CT_DELAY`` of 64 cycles and the egress FIFO. An assertion in FRER fails
  when a good cut-through copy comes after its record's wait ran out, and
  no test has made it fail, but no test drives the longest cut-through
  path with a failing stored frame.
* A FRER context holds one record aside for a wait for a cut-through
  commit. A second record that waits at the same time stays in the ring,
  and the third copy of the context after it is discarded, so that path
  loses the number, as the specification states. It needs two failing
  stored frames of one context within 192 cycles, each with a cut-through
  copy (``make unit U=frer``, the case of headers while a record waits).
* A frame already picked but not yet started when a late swap pulls its
  gate's close in can start after the close. The scheduler then ends it at
  once, but its first words leave under the closed gate. Only the frame on
  the wire when the swap is shown is sure to end before the close.
* A continuation that has entered the merge sublayer, but whose data
  words the MAC has not begun to send, is ended by the fragmenter and not
  by the MAC when a late swap ends its frame. Its Start, preamble, first
  words and Error word can then leave after the close, in particular when
  an express frame is sent ahead of it. Found by reasoning, with no test.
* While the time base runs at a changed rate, the figure by which the
  scheduler judges a preemptable mPacket on the wire can rise by about
  1 ns at a time late in a long mPacket. An mPacket whose frame ends a few
  nanoseconds before a late close could then be ended too late, with its
  Error word just after the close. Found by reasoning, with no test,
  because the merge sublayer unit test runs the time base at its nominal
  rate.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* The empty frame of a lost start waits until 53 cycles after the frame
  end before it, but it is passed on at once when the next preemptable
  mPacket starts, which can be about 30 cycles after that end. The
  ingress writer closed a bad frame within 19 cycles in ``make top
  TEST=pe_rx_short_orphan``, and no bound on its close time was derived.
  A runt from the MAC right behind a frame gives the writer a similar
  time, and no test sends one there. Both were found by reasoning.

Verification gaps
-----------------

* The FRER proof of ``make formal`` keeps two frames in flight per path and
  ties off the cut-through commit, so it never gives up a parked copy and
  never holds a record aside. Only the Murphi models and the simulations
  reach these rules.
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
* ``make coverage`` hits 180 of the 189 cover bins of the test plan (all
  95 default-build top-level tests in Verilator). Not hit are:

  * a transmitted runt or oversize frame, which the switch never sends,
    because a stored copy leaves only after its frame ended good, and a
    cut-through copy of a runt is padded to 64 bytes and one of an oversize
    frame ends at 2,000 bytes (``make top TEST=cov_ct_runt``),
  * a transmitted express frame whose FCS has the form of a non-final
    mPacket, which the switch never sends, because every express frame
    leaves with a new FCS,
  * a sent start or continuation mPacket with a bad check value, which can
    only be a stomped cut-through copy to a merge-capable port.
    ``cov_ct_merge`` sends such a copy, but the cover point did not see it
    as an mPacket with a bad check value, and this was not analysed,
  * four crosses of a reset with traffic (``presetn`` and ``rst_n`` with no
    frame moving, and a port's soft reset with only a frame sent or only a
    frame received). The ``cov_reset_*`` tests aim at them, and why the
    bins stay empty was not analysed.
* The reference model does not yet refuse a commit whose extension is at
  or above its cycle time, so ``make top TEST=gcl_ext_at_cycle`` fails on
  the model's expected response to the two refused commits. The register
  unit test checks the refusal against the specification.
* ``make top TEST=reset_power_on`` holds both resets low from time zero
  with no falling edge and passes in the simulator on the three builds and
  in Verilator on the default build. The gate-level run of ``make gls``
  still starts from a reset with an edge, and a netlist was not run from a
  reset held low at time zero.
