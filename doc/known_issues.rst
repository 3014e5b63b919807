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
  that reason. ``make top TEST=ct_latency`` measures 1,063 to 1,326 ns for
  64-byte frames on the default and large builds (938 to 976 ns on the
  small build) and 12,625 to 13,201 ns for 1,522-byte frames. The failing cases are
  ``ct_latency`` on the three builds, ``ct_busy``, ``ct_bad_fcs``,
  ``ct_max_sdu``, ``ct_reset_port``, ``ct_frer_recover`` and
  ``ct_multicast``.
* Preemption is not built on the transmit side. The merge sublayer sends
  express frames only, there is no preemptable egress context, and the
  express class mask is ignored. Receive reassembly of fragments is built and
  unit tested. The failing cases are ``pe_express``, ``pe_min_frag_64``,
  ``pe_min_frag_256``, ``pe_line_rate``, ``pe_hold_release``,
  ``pe_soft_reset_tx``, ``pe_soft_reset_rx`` and ``pe_frer``.
* The credit-based shaper is not built.
* Meters are not built. Their table fields are stored and read back, yellow
  is never set, and ``DropMeter`` is never produced.
* The FRER latent error test is not built, so counter 6 reads 0. The reset
  timer is built although the specification lists it as later.
* RMON counters beyond the basic per-port set are not built.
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
* The scheduler cannot see a frame's edits and always allows 10 bytes for
  them, so a frame that fits a gate window by up to 80 ns is held back.
* ``IN_RESET`` follows ``SOFT_RESET`` at once instead of waiting until the
  port's frames have released their cells. In the failing case, ``make top
  TEST=reset_port_cells``, some of the copies queued for the port also keep
  their cells after the port's gates open.
* FRER keeps one pending record per writer slot. A context that holds three
  frames (a held end of a parked copy and two decisions) drops the third
  header as a duplicate, and an assertion fires. This needs a copy that ends
  well after its parked twin, for example a CPU injection with long gaps.
  The failing case is ``make top TEST=frer_three_frames``.
* FRER accepts any number ahead of the window, where the specification
  calls a number at least the history length ahead rogue, and it does not
  check a copy that ends good after its number has fallen behind the window.
  The lost counter also counts a pending number that leaves the window even
  if it commits later. The failing cases are ``make top
  TEST=frer_rogue_ahead``, ``make top TEST=frer_late_window`` and ``make top
  TEST=frer_lost_commit``.
* Each gate engine is about 32,000 cells, about 290,000 for the nine engines
  of the default build, mostly in 64-bit times.
* A list entry, or the remainder of a truncated entry, shorter than 100 ns
  delays the next change by up to three cycles.
* Merge receive discards a continuation that arrives with no reassembly
  open (its SMD-S was lost) without counting it in ``RX_FRAGMENT``. The
  failing case is ``make top TEST=pe_rx_fragments``.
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
