Known issues
============

This page lists what this release does not do, the targets it misses, and
the faults found by tests, probes and reasoning that are still open. Each
line gives the issue and its reason. Failing test cases that stay in the
suite are also named in ``dv/known_issues.txt``, which ``make test`` reads
so that they are reported without failing the run.

Features not built
------------------

* The scheduler does not yet report its cut-through state, honour
  ``ct_hold`` or take claims. Until it does, the switch judges a copy from
  the port's queue heads, gate states, reader activity and transmitter free
  time, and counts the port busy while its reader holds any frame. A stored
  frame picked between a copy's decision and its start still reaches the
  egress mux first. The copy then waits behind it, and when its eight-word
  FIFO fills it is ended with a stomped byte and the rest of it is dropped.
* The cut-through counts ``CT_SENT``, ``CT_STOMPED``, ``CT_TRUNCATED`` and
  ``CT_STORED`` are produced in the switch but not yet connected to the
  port counters.
* With uniform tagged traffic at line rate on every port and one class
  cutting through, six stored frames end up to 3.8 us past the reference
  model's pacing bound (``make top TEST=ct_line_rate``). The same six fail
  with ``CT_MASK`` at 0, so the drift comes from the store-and-forward
  egress idling between frames of this mix, not from cut-through. No frame
  is lost.
* FRER takes the commit of a cut-through copy only when it arrives before
  the frame's end message, but a copy leaves about ``CT_DELAY`` cycles after
  its frame has ended at ingress. A RECOVER stream whose stored frame ends
  bad or is refused after a good cut-through copy can still release the
  number.
* Preemption is not built on the transmit side. The merge sublayer sends
  express frames only, there is no preemptable egress context, and the
  express class mask is ignored. Receive reassembly of fragments is built and
  unit tested.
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

* Cut-through latency on the 16-port build is 1,151 to 1,163 ns from
  delimiter in to delimiter out against the 1.0 us target (``make top
  TEST=ct_latency CFG=GftCfgLarge``). The reset ``CT_DELAY`` of 64 cycles
  covers the worst header arbitration of 16 ports, and the editor, which
  holds five words before it decides a frame's edits, with the transmit
  MAC's start adds about 29 cycles.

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
