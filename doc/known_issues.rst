Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not complete
---------------------

* Line and branch coverage is not measured, so the 90% coverage target has
  no figure.
* Place and route, equivalence checks of a routed netlist and a gate-level
  test were not run.

Targets missed
--------------

* Cut-through latency on the 16-port build is 1,150 to 1,163 ns from
  delimiter in to delimiter out against the 1.0 us target (``make top
  TEST=ct_latency CFG=GftCfgLarge``). The reset ``CT_DELAY`` of 64 cycles
  covers the header arbitration of 16 ports, and the editor, which holds
  five words before it decides a frame's edits, with the transmit start
  adds about 29 cycles. The 3- and 8-port builds meet it.
* The reset ``CT_DELAY`` of the 16-port build leaves almost no margin over
  the longest header path since the stream filter's answer took two more
  cycles for the meters. Worked by hand, an R-tagged frame whose header
  waits behind 15 others reaches its port one cycle too late and is
  stored instead of cut through. In ``make top TEST=ct_all_headers
  CFG=GftCfgLarge`` every port sends an R-tagged frame of a metered
  RECOVER stream in the same cycle, and all 16 copies cut through, from
  S + 24 to S + 28 cycles, but they take 1,138 to 1,176 ns, so the test
  fails on the 1.0 us target.
* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner on the large build by 0.26 ns (``make synth
  CFG=GftCfgLarge``, 2,358,217 cells). The latest path runs from the
  registered transmit free time of the scheduler of port 0 to the projected
  free time of the scheduler of port 10, through the chain of pending picks
  that the projection walks in one cycle. The default build meets the clock
  with 0.18 ns to spare (``make synth CFG=GftCfgDefault``). The figures and
  paths are in ``doc/timing.rst``.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects a longer
  delay there and the guard band is more pessimistic than the specification
  allows.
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
* A reassembly that grows above 2,000 bytes is closed with ``RxOversize``,
  so its frame counts in ``RX_OVERSIZE``, where the specification counts
  every discarded reassembly as ``RxFragment``. Found by reading the
  receiver, with no test. Its ``MM_RX_BAD_MPACKET`` count is right.
* A reset held low from time zero with no falling edge leaves the tables in
  their reset sweep in simulation. The testbenches give the reset an edge.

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
