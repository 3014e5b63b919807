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
* FRER takes the commit of a cut-through copy only while the frame's
  record waits for its end, but a copy leaves about ``CT_DELAY`` cycles
  after its frame has ended at ingress. The writer counts a copy that cut
  through as admitted, so the frame's done message commits the number
  first, and FRER then flags the late commit with assertion errors ("not
  waiting", and "commits number twice" on a single path). The counters of
  ``make top TEST=ct_frer_recover`` match the reference model all the
  same.
* The reset ``CT_DELAY`` of the 16-port build leaves almost no margin over
  the longest header path since the stream filter's answer took two more
  cycles. Worked by hand from the measured idle lead (19 cycles at the
  default build) and 2 cycles per waiting express header, an R-tagged
  frame whose header waits behind 15 others reaches its port one cycle too
  late and is stored. No test sends 16 headers at once into a cut-through
  class.
* The reference model and the specification disagree on two cut-through
  cases, and the tests fail until one of them is changed. The model does
  not expect the stomped copy over the queue max SDU and stores it to the
  port as well (``make top TEST=ct_max_sdu``), and it does not expect the
  stomped copy cut short by a soft reset of its ingress port (``make top
  TEST=ct_reset_port``).
* ``make top TEST=ct_latency`` checks that the delimiter leaves within 17
  cycles of the start cycle S, where the specification allows 32. The
  copies leave at S + 21 to S + 27, so the test fails on every build until
  it follows the specification.
* Preemption is not built end to end. The merge sublayer transmitter
  fragments, holds, resumes, cuts and abandons preemptable frames (``make
  unit U=mms_tx``), and each merge-capable port has a preemptable reader and
  frame editor sharing the port's reads with the express ones (``make unit
  U=egr_share``). The scheduler picks for the preemptable context (``make
  unit U=egr_sched``), but that pick is tied off in ``gft_switch``, so the
  reader is never given a frame, the express class mask is ignored and every
  frame is sent whole as an express frame. No top-level preemption test exists.
  Receive reassembly of fragments is built and unit tested.
* A frame that the transmit path ends early is not kept for a resend. The
  reader can keep each frame until its end on the wire and hand a cut frame
  back (``make unit U=egr_share``), but the MAC and the merge sublayer do not
  yet report frame ends to it, so the switch builds every reader with that
  option off and ties the abort inputs of the merge sublayer and the MAC to
  zero. The scheduler's abort output and resend input are built and unit
  tested.
* The scheduler's cut-through reservation (``ct_state``, ``ct_hold``, the
  claim and ``ct_release``) is built and unit tested, but its ports are tied
  off in ``gft_switch`` until the cut-through path is connected.
* A resend that the scheduler has already taken when its port enters soft
  reset is released by nobody, because the reader takes no pick while it
  flushes. Found by reasoning, with no test.
* The merge sublayer reports a fragment as sent when its last word passes
  to the MAC, so a soft reset in the last few words of a continuation counts
  a fragment that ends with an Error word.
* The port statistics at 0x8000 + 0x200 p are not in the switch yet, so
  every read there ends with PSLVERR (``make top TEST=counters_stats``).
* Admin entries of the gate control lists cannot be read back yet, so a
  write to ``GCL_READ`` ends with PSLVERR (``make top TEST=gcl_readback``).
* Line and branch coverage is not measured, so the 90% coverage target is
  unmet and has no figure yet.
* Place and route, equivalence checks of a routed netlist and a gate-level
  test were not run.

Targets missed
--------------

* Cut-through latency on the 16-port build is 1,150 to 1,163 ns from
  delimiter in to delimiter out against the 1.0 us target (``make top
  TEST=ct_latency CFG=GftCfgLarge``). The reset ``CT_DELAY`` of 64 cycles
  covers the worst header arbitration of 16 ports, and the editor, which
  holds five words before it decides a frame's edits, with the transmit
  MAC's start adds about 29 cycles.
* The whole switch synthesized in one piece misses the 12.5 ns clock at the
  slow corner (``make synth``), by 1.48 ns on the default build and 3.68 ns
  on the large build in the last runs. The figures and latest paths are in
  ``doc/timing.rst``.
* On the large build the 32-slot access wheel alone can use the whole
  400 ns budget from a pick to the wire, so the scheduler projects a longer
  delay there and the guard band is more pessimistic than the specification
  allows.

Open faults
-----------

* A list swap resolved less than one frame time ahead of its change now
  ends the frame on the wire with an Error word before the change, and the
  frame keeps its cells for a resend. ``make top TEST=swap_on_wire`` still
  fails, because its monitor counts the Error word as a format error.
  ``make top TEST=step_on_wire`` passes.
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
* A number that commits behind the window after its stream returned to
  take-any (a row write or the reset timer) lowers the lost counter,
  although it drew no lost count.
* FRER keeps one pending record per writer slot. A context that holds three
  frames (a held end of a parked copy and two decisions) drops the third
  header as a duplicate, and an assertion fires. This needs a copy that ends
  well after its parked twin, for example a CPU injection with long gaps.
  The failing case is ``make top TEST=frer_three_frames``.
* FRER accepts any number ahead of the window, as the specification's
  one-sided window asks. IEEE 802.1CB calls a number the history length or
  more ahead rogue, and the release's list of open faults asked for that
  rule. It was not built because it contradicts the specification, whose
  FRER recovery models show that a committed recovery number lags the
  pending copies, and because the rule drops every later copy after both
  paths lose the same run of numbers until the reset timer fires. The
  choice between the two rules is open, and ``make top
  TEST=frer_rogue_ahead`` fails until it is made.
* A copy that ends good after its number has fallen behind the window is
  discarded and counted in FRER counter 3, but its port counts it as
  ``DropFrerDuplicate`` instead of ``DropFrerRogue`` (``make top
  TEST=frer_late_window`` and ``make top TEST=frer_lost_commit``).
* Each gate engine is still about 28,000 cells, about 252,000 for nine
  engines, most of it in the guard band's per-class bounds and scanners and
  in the two trackers (see Timing, Gate engine area).
* Merge receive discards a continuation that arrives with no reassembly
  open (its SMD-S was lost) without counting it in ``RX_FRAGMENT``. The
  failing case is ``make top TEST=pe_rx_fragments``.
* CPU extraction uses only the idle slots of the access wheel, so it can
  pause inside a frame while every port is busy.
* The transmit timestamp of an injected gPTP frame behind an R-tag is read
  without skipping the R-tag, so its messageType and sequenceId are wrong
  (``make top TEST=ptp_rtag``). The receive side traps and stamps such
  frames.
* A reset held low from time zero with no falling edge leaves the tables in
  their reset sweep in simulation. The testbenches give the reset an edge.
