Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not complete
---------------------

* FRER takes no commit from a cut-through copy. A copy leaves about
  ``CT_DELAY`` cycles after its frame has ended at ingress, so its commit
  arrives after the frame's end message and can no longer find the
  pending record, and the connection was taken out. When the stored frame
  of a RECOVER stream is truncated or refused while its cut-through copy
  left good, the number is released and the other path's copy is delivered
  as well, which is a duplicate. The failing case is ``make top
  TEST=ct_frer_recover``.
* Line and branch coverage is not measured, so the 90% coverage target has
  no figure.
* A gate-level test of the synthesized netlist was not run.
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
  slow corner in two attempts. The best figures are -1.48 ns on the default
  build (gate engine tracker to the guard band rescan) and -3.68 ns on the
  large build (time base to the scheduler's projected free time), measured
  by ``make synth CFG=GftCfgDefault`` and ``make synth CFG=GftCfgLarge``
  before the last merges. The figures and paths are in ``doc/timing.rst``.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects a longer
  delay there and the guard band is more pessimistic than the specification
  allows.
* Each gate engine is still about 28,000 cells (27,961 on the default
  build, from 32,956), most of it in the guard band's per-class bounds and
  scanners and in the two trackers.

Open faults
-----------

* FRER keeps one pending record per writer slot. While a parked copy waits
  for a long accepted copy, the next headers of the same context find the
  record busy and the writer's end queue full, and numbers are lost. The
  failing case is ``make top TEST=frer_three_frames``. The specification
  does not yet say whether a context's later frames wait behind a parked
  copy.
* A frame already picked but not yet started when a late swap pulls its
  gate's close in can start after the close. The scheduler then ends it at
  once, but its first words leave under the closed gate. Only the frame on
  the wire when the swap is shown is sure to end before the close.
* A preemptable frame is abandoned only when its gate actually closes, so a
  late swap that closes the gate of a preemptable frame on the wire lets
  that frame run until its next word after the close.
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

* The Murphi models of FRER recovery still describe the one-sided window
  and were not run again after the rogue rule was added.
* The 64-bit counter reads through the registers are checked only below
  2^32, because the specification gives no way to preset a counter. The
  rmon unit test presets counters in the counter RAM and checks counts
  above 2^32 and the wrap at 2^64.
* The reference model takes the commit of a cut-through copy at the end of
  its frame, up to ``CT_DELAY`` + 32 cycles before the copy's own end, so a
  test must not send the other path's copy of the number within that time.
* The receive reassembly counts a Delimiter error for each continuation
  that finds no reassembly open, so a lost start ahead of two
  continuations counts two.
