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
  that reason, and no latency figure was measured.
* Preemption is not built on the transmit side. The merge sublayer sends
  express frames only, there is no preemptable egress context, and the
  express class mask is ignored. Receive reassembly of fragments is built and
  unit tested.
* The credit-based shaper is not built.
* Meters are built and pass the stream filter unit test (``make unit
  U=psfp``), but the reference model does not model them, so no top-level
  test covers a metered stream yet.
* The port statistics are built (``make unit U=rmon``), but the events of
  the transmit path, preemption, cut-through and the merge sublayer receive
  are not connected yet, so TX_CLASS_c and the merge sublayer and
  cut-through counters read 0. The reference model does not model the statistics, so
  no top-level test compares a mixed run with it.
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

* A list swap resolved less than one frame time ahead of its change, or a
  PTP step, can close the gate of a frame already on the wire. The frame
  completes, so bytes can leave after the close. The specification's rule
  (end the frame with a stomped FCS and send it again) is not built. The
  failing cases are ``make top TEST=swap_on_wire`` and ``make top
  TEST=step_on_wire``.
* Buffer admission follows the architecture plan rather than the
  specification. The queue manager checks the class reserve and the shared
  pool per egress queue when a frame is enqueued, where the specification
  charges each class from the frame's decision and refuses later cells. A
  port limit refusal is counted as ``DropTruncated`` instead of
  ``DropPortCells``, because the cell manager's answer carries no reason.
  The failing case is ``make top TEST=admission``.
* The gate engine shows a swap on its gates in the swap cycle but reports
  it in its status one cycle later, where the specification asks for both in
  the same cycle. The failing proof is ``gate_status_lag`` of ``make
  formal``.
* The scheduler cannot see a frame's edits and always allows 10 bytes for
  them, so a frame that fits a gate window by up to 80 ns is held back.
* ``IN_RESET`` follows ``SOFT_RESET`` at once instead of waiting until the
  port's frames have released their cells.
* A number that commits behind the window after its stream returned to
  take-any (a row write or the reset timer) lowers the lost counter,
  although it drew no lost count.
* FRER keeps one pending record per writer slot. A context that holds three
  frames (a held end of a parked copy and two decisions) drops the third
  header as a duplicate, and an assertion fires. This needs a copy that ends
  well after its parked twin, for example a CPU injection with long gaps.
* FRER accepts any number ahead of the window, as the specification's
  one-sided window asks. IEEE 802.1CB calls a number the history length or
  more ahead rogue, and the release's list of open faults asked for that
  rule. It was not built because it contradicts the specification, whose
  FRER recovery models show that a committed recovery number lags the
  pending copies, and because the rule drops every later copy after both
  paths lose the same run of numbers until the reset timer fires. The
  choice between the two rules is open.
* Each gate engine is about 32,000 cells, about 290,000 for the nine engines
  of the default build, mostly in 64-bit times.
* A list entry, or the remainder of a truncated entry, shorter than 100 ns
  delays the next change by up to three cycles.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* When the receive MAC aborts a frame for a soft reset, it passes on only
  the oldest word it holds.
* The parser does not recognise a gPTP frame behind an R-tag.
* The specification gives no lower bound on the aging rate. At one bucket
  per tick and a full table, a sweep takes longer than the two-sweep bound.
* A reset held low from time zero with no falling edge leaves the tables in
  their reset sweep in simulation. The testbenches give the reset an edge.
