Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not complete
---------------------

* Place and route (``make pnr``) reached 23 of the 48 units of
  ``rtl/gft.f`` in this release, because each run takes minutes on a shared
  machine. ``doc/timing.rst`` lists the units not laid out, among them the
  three above 40,000 cells at the small build. KLayout's DRC and LVS were
  not run on any layout.
* The routed netlist of ``gft_ct_egress`` is not proved equal to its RTL.
  The equivalence check ends with no answer because it pairs none of the
  registers (``make eqcheck U=gft_ct_egress CFG=GftCfgSmall`` with the
  routed netlist of ``make pnr U=gft_ct_egress``).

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
  slow corner on the large build by 0.26 ns (``make synth
  CFG=GftCfgLarge``, 2,358,217 cells). The latest path runs from the
  registered transmit free time of the scheduler of port 0 to the projected
  free time of the scheduler of port 10, through the chain of pending picks
  that the projection walks in one cycle. The default build meets the clock
  with 0.18 ns to spare (``make synth CFG=GftCfgDefault``). Both runs were
  made on the RTL as it stood before this release's changes to FRER, the
  counters, the merge sublayer, the cut-through path and the frame editor,
  and were not repeated after them. The figures and paths are in
  ``doc/timing.rst``.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects a longer
  delay there and the guard band is more pessimistic than the
  specification allows. A change that projected each express pick from
  its own wait for the port's wheel slot was tried and withdrawn, because
  in five top-level tests the transmit start then came up to three cycles
  after the projected start. In ``make top TEST=guard_tight
  CFG=GftCfgLarge`` 249 of 384 lone frames missed the window in which they
  fit with their first byte 400 ns ahead and were sent in a later one, and
  frames started up to 600 ns after the first cycle in which they fit. The
  3- and 8-port builds start every such frame within 288 ns and 400 ns.
* The gate-level run of ``acceptance`` on the synthesized default netlist
  (``make gls CFG=GftCfgDefault``) has not yet run to its end, so neither
  the test's result on the netlist nor the check that every control output
  is known after reset over the whole run is established. Its first
  cycles after reset showed every control output known except the
  extraction stream's unreset ``m_tkeep`` and ``m_tlast`` while
  ``m_tvalid`` was low. The details are in ``doc/timing.rst``.
* On the large build the equivalence check of ``gft_cell_mgr`` gave no
  answer within 900 s (``make eqcheck U=gft_cell_mgr CFG=GftCfgLarge
  EQ_BUDGET_S=900``). It passes on the default build.
* The test command of continuous integration aims at half an hour. One run
  of ``.ci/run`` on a clean clone took 52 minutes on the 8-core machine,
  partly shared with other runs, of which ``make coverage`` took 15 and
  ``make formal`` about 20, most of it the FRER cover task.
* Each gate engine is still about 28,000 cells (27,961 on the default
  build, from 32,956), most of it in the guard band's per-class bounds and
  scanners and in the two trackers.

Open faults
-----------

* A FRER context holds three frames behind a parked copy's waiting end,
  as the specification states. A fourth frame of the context that ends
  before the parked copy's outcome is final overflows the ingress end
  queue, which is not handled. A parked copy can wait that long when the
  accepted copy of its number is a long frame and the parked copy's path
  carries short frames. No test sends four such frames.
* The 192 cycles that a FRER record waits for a good cut-through copy,
  after its stored frame failed, were chosen by reasoning from the largest
  ``CT_DELAY`` of 64 cycles and the egress FIFO. An assertion in FRER fails
  when a good cut-through copy comes after its record's wait ran out, and
  no test has made it fail, but no test drives the longest cut-through
  path with a failing stored frame.
* A FRER record that waits for a cut-through commit stays in its context's
  ring of three records. When the context receives three more headers
  within that wait, as short frames can, the third of them finds the record
  busy and is discarded, so that path loses the number. Found by reasoning,
  with no test.
* A frame already picked but not yet started when a late swap pulls its
  gate's close in can start after the close. The scheduler then ends it at
  once, but its first words leave under the closed gate. Only the frame on
  the wire when the swap is shown is sure to end before the close.
* A late swap that pulls the close of a preemptable mPacket on the wire
  in to less than 250 ns before its end can let that mPacket run to the
  close, where it ends with an Error word just after the close. The
  scheduler judges the mPacket from the bytes the merge sublayer has not
  yet taken, which leaves out its last few words.
* A number that commits behind the window after its stream returned to
  take-any (a row write or the reset timer) lowers the lost counter,
  although it drew no lost count.
* An extension time at or above the cycle time is not supported, because
  the gate engine does not follow the specification's rule there.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* An injected frame under 60 bytes is dropped as ``DropShort``, but it is
  also counted in ``RX_RUNT`` of the CPU port, because the CPU port ends it
  as a runt. The reference model counts only the drop, and no test checks
  that counter after a short injection.
* A reset held low from time zero with no falling edge leaves the tables in
  their reset sweep in simulation. The testbenches give the reset an edge.
* A continuation that arrives with no reassembly open ends its empty
  ``RxFragment`` frame when the continuation ends. A continuation cut
  shorter than a minimum frame, right behind a frame the receiver closed on
  an error, can therefore end that frame while the ingress writer is still
  closing the one before, and the second end is lost. No test sends such a
  continuation.
* The switch does not yet give up a waiting parked FRER copy when a second
  frame of its context starts behind it, and it keeps a record that waits
  for a cut-through commit in its context's ring. ``make top
  TEST=frer_given_up`` (default and large builds), ``frer_three_frames`` and
  ``frer_ct_ring`` fail on these, because the reference model follows both
  rules.

Verification gaps
-----------------

* The Murphi models of FRER recovery cover the rogue rule and the
  cut-through commit only in part. The message model checks the
  cut-through commit with one slot per context, and two slots without
  cut-through, because larger runs pass 300 seconds. No run has three
  records per context, and the pipeline model has no cut-through commit
  message.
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
* ``make coverage`` hits 163 of the 189 cover bins of the test plan. Not
  hit are a drop for a short injection or a soft reset, any drop counted at
  the CPU port, a return to take-any by the FRER reset timer, a stalled
  extraction, a cut-through copy ended early or a stored copy stomped, a
  received or sent mPacket with a bad check value, an express mPacket
  marked as preempted on receive or transmit, transmitted
  frames of PCP 0, 1, 2 and 4, transmitted runts and oversize frames
  (which the switch never sends), and eight crosses of a reset with and
  without traffic.
