Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not built
------------------

* Cut-through is not built, so every frame is stored and forwarded. The
  cut-through latency target of 1.0 us from SFD in to SFD out is missed for
  that reason. ``make top TEST=ct_latency`` measures 1,100 to 1,326 ns for
  64-byte frames on the default and large builds (938 to 975 ns on the
  small build) and 12,625 to 13,201 ns for 1,522-byte frames. The failing cases are
  ``ct_latency`` on the three builds, ``ct_busy``, ``ct_bad_fcs``,
  ``ct_max_sdu``, ``ct_reset_port``, ``ct_frer_recover`` and
  ``ct_multicast``.
* Preemption is not built end to end. The merge sublayer transmitter
  fragments, holds, resumes, cuts and abandons preemptable frames (``make
  unit U=mms_tx``), and each merge-capable port has a preemptable reader and
  frame editor sharing the port's reads with the express ones (``make unit
  U=egr_share``). The scheduler has no preemptable pick yet, so that reader
  is never given a frame, the express class mask is ignored and every frame
  is sent whole as an express frame. No top-level preemption test exists.
  Receive reassembly of fragments is built and unit tested.
* A frame that the transmit path ends early is not kept for a resend. The
  reader can keep each frame until its end on the wire and hand a cut frame
  back (``make unit U=egr_share``), but the MAC and the merge sublayer do not
  yet report frame ends to it, so the switch builds every reader with that
  option off and ties the abort inputs of the merge sublayer and the MAC to
  zero.
* A resend that the scheduler has already taken when its port enters soft
  reset is released by nobody, because the reader takes no pick while it
  flushes. Found by reasoning, with no test.
* The merge sublayer reports a fragment as sent when its last word passes
  to the MAC, so a soft reset in the last few words of a continuation counts
  a fragment that ends with an Error word.
* The port statistics take no events from the transmit path, preemption,
  cut-through or the merge sublayer receive yet, so TX_CLASS_c and the
  merge sublayer and cut-through counters read 0. The failing case is
  ``make top TEST=counters_stats``, whose other statistics agree with the
  model.
* Line and branch coverage is not measured, so the 90% coverage target is
  unmet and has no figure yet.
* Place and route, equivalence checks of a routed netlist and a gate-level
  test were not run.

Targets missed
--------------

* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner. The best figures are in ``doc/timing.rst``.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects a longer
  delay there and the guard band is more pessimistic than the specification
  allows.

Open faults
-----------

* A list swap resolved less than one frame time ahead of its change can
  close the gate of a frame already on the wire. The scheduler raises
  ``abort`` for it, but the transmit path does not act on it yet, so the
  frame completes and bytes can leave after the close. The failing case is
  ``make top TEST=swap_on_wire``. A step waits until every line is idle, and
  ``make top TEST=step_on_wire`` passes.
* The scheduler picks for the preemptable context, but the transmit path
  does not take those picks yet, so preemption stays off at the top.
* Buffer admission follows the architecture plan rather than the
  specification. The queue manager checks the class reserve and the shared
  pool per egress queue when a frame is enqueued, where the specification
  charges each class from the frame's decision and refuses later cells. A
  port limit refusal is counted as ``DropTruncated`` instead of
  ``DropPortCells``, because the cell manager's answer carries no reason.
  The failing case is ``make top TEST=admission``.
* A frame already picked but not yet started when a late swap pulls its
  gate's close in can start after the close. The scheduler then ends it at
  once, but its first words leave under the closed gate. Only the frame on
  the wire when the swap is shown is sure to end before the close.
* The preemptable context abandons a frame only when its gate closes, so a
  late swap that closes the gate of a preemptable frame on the wire lets
  that frame run until its next word after the close.
* ``IN_RESET`` follows ``SOFT_RESET`` at once instead of waiting until the
  port's frames have released their cells. In the failing case, ``make top
  TEST=reset_port_cells``, some of the copies queued for the port also keep
  their cells after the port's gates open.
* A number that commits behind the window after its stream returned to
  take-any (a row write or the reset timer) lowers the lost counter,
  although it drew no lost count.
* FRER keeps one pending record per writer slot. A context that holds three
  frames (a held end of a parked copy and two decisions) drops the third
  header as a duplicate, and an assertion fires. This needs a copy that ends
  well after its parked twin, for example a CPU injection with long gaps.
  The failing case is ``make top TEST=frer_three_frames``.
* The FRER recovery models of ``make model`` still describe the one-sided
  window and were not run again since a number the history length past the
  newest accepted one became rogue.
* FRER takes no commit from cut-through. The writer's done message commits
  a number when a copy cut through, but a frame whose stored copies end bad
  or are truncated while a cut-through copy left good releases its number,
  and a parked copy can then pass as well.
* Each gate engine is still about 28,000 cells, about 252,000 for nine
  engines, most of it in the guard band's per-class bounds and scanners and
  in the two trackers (see Timing, Gate engine area).
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* When the receive MAC aborts a frame for a soft reset, it passes on only
  the oldest word it holds.
* The parser does not recognise a gPTP frame behind an R-tag, so such a
  frame is forwarded instead of trapped and stamped (``make top
  TEST=ptp_rtag``).
* The specification gives no lower bound on the aging rate. At one bucket
  per tick and a full table, a sweep takes longer than the two-sweep bound
  (``make top TEST=fdb_age_full``).
* A reset held low from time zero with no falling edge leaves the tables in
  their reset sweep in simulation. The testbenches give the reset an edge.
