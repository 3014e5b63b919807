FRER recovery and its models
============================

``gft_frer`` recovers FRER streams at ingress with the vector algorithm of
IEEE 802.1CB over a 16-bit sequence space. The decision for a copy is taken
at header time, so that an accepted express copy can cut through, but it
stays tentative until the copy has ended and been enqueued. Two Murphi
models check these rules before and alongside the RTL. ``make model`` runs
both with rumur (see `Running the models`_).

Recovery rules
--------------

Each stream row holds the committed state: the recovery number R, the
history bits (bit i is number R - i), the take-any flag, the sequence
generator, the tick of the last pass and the seven counters. The committed
state changes only when a copy commits, never at header time.

Each context has a ring of three pending records, taken in the order of
its headers, and two places aside for records that wait for a cut-through
copy. A record holds the stream, the number, the slot, the role
(accepted or parked), a state and two flags. The state is waiting for its
end, passed and waiting for its done message, lost to a partner copy that
committed the number, or waiting for a cut-through copy. The flags tell
that the frame cuts through (set from the decision) and that a cut-through
copy has already committed the number. A copy whose number is held by
another record is its junior and has the role ``FrerParked``.

A copy of a RECOVER stream that carries an R-tag is decided as follows,
with d the signed 16-bit distance from R to its number and H the stream's
history length.

=====================================================  ==================================
Condition, first match wins                            Outcome
=====================================================  ==================================
The context's next record is busy                      ``DropFrerDuplicate``, not counted
Two records hold the number, or one in state lost      ``DropFrerDuplicate``, discarded
d from -(H-1) to 0 and its history bit set             ``DropFrerDuplicate``, discarded
One record holds the number                            ``FrerParked``
Take-any is set                                        ``FrerAccepted``
d from 1 to 32767 (ahead of R)                         ``FrerAccepted``
d from -(H-1) to 0                                     ``FrerAccepted``
d from -32768 to -H                                    ``DropFrerRogue``, rogue
=====================================================  ==================================

A number ahead of R is never rogue, however far ahead. Its commit moves
the window there, and the numbers it leaves behind become rogue. The C
model of the testbench and the two Murphi models below follow the rule of
this table.

The end message of a copy with a role gives its verdict.

=============================  ===============================================
Record state and frame         Verdict and effect
=============================  ===============================================
Waiting, good                  Pass, unless the number is now behind the
                               window (rogue). The record waits for its done
                               message.
Waiting, truncated, refused    No pass. The record waits for a cut-through
or over max SDU, cut-through   copy.
frame not yet committed
Waiting, bad or otherwise      No pass. The record is freed, and a junior of
refused                        this copy becomes accepted.
Lost, good                     No pass, counted as discarded.
Lost, bad                      No pass.
Committed by cut-through       Pass when good. The done message that follows
                               commits nothing.
=============================  ===============================================

A frame that ends bad never waits for a cut-through copy, because every
cut-through copy of it is stomped. Both Murphi models below release such a
record at its end, and a parked copy that ends bad is released at its end
without waiting for its accepted copy.

The end message of a junior copy is not taken (``end_ready`` stays low)
while its accepted partner is still waiting or has passed. It is taken once
the partner has ended bad, been refused or committed. A parked copy can
therefore never pass ahead of its accepted copy. When a second frame of its
context starts behind it while it waits, its writer raises ``end_urgent``,
and the parked copy is given up: its end is taken at once, it is discarded
and its record freed, and its accepted copy keeps its role. The number is
then lost if the accepted copy fails too.

The done message of a passed copy commits the number when ``admitted`` is
set and releases it otherwise. Either way the record is freed and a junior
becomes accepted, except that a cut-through frame not yet committed and
with no stored copy admitted waits for a cut-through copy instead.

A good cut-through copy sends its context, slot and number. It commits the
number at once when it finds the accepted record of that number in its
context not yet committed, moves the record's partners to the lost state,
and frees the record if it was waiting for it. Any other such message is
ignored. A record that waits for a cut-through copy is freed without a
commit 192 cycles after its end or done message, and a junior then becomes
accepted. A copy that cut through does not count as admitted. A commit moves a junior that is still arriving to the lost
state. A commit does the following to the row:

* With take-any set, R becomes the number, the history holds bit 0 only and
  take-any clears.
* A number d ahead shifts the history by d, sets bit 0 and makes the number
  R. The lost counter grows by d less the set history bits that left the
  window (all H bits when d is H or more).
* A number inside the window sets its history bit. A number behind the
  window changes no bit and takes back the lost count it drew when it left
  the window. Both count as out of order when d is below 0.
* Every commit counts as passed and records the tick as the last pass.

Rogue and duplicate copies are counted at header time, and a copy that
ends good after its number fell behind the window is counted rogue at its
end. Counter 6 counts the failures of the latent error test, which the
sweep runs.

Update pipeline
---------------

Every operation passes through one pipeline: a header, an end or done
message, a cut-through commit, the end of a record's wait for one, a table
command, or a sweep of one row. The header has priority, then a forced
sweep, an urgent end message, a cut-through commit and the end of a wait.
Headers can come in consecutive cycles. A round-robin arbiter
over the end ports, the done ports and the table port takes any other
cycle, and a cycle with none of these sweeps the next row.

=======  ==============================================================
Stage    Work
=======  ==============================================================
A        Take the header or the granted message, look up the record's
         stream and number
B        Read the stream row from ``gft_ram_2p``
C        Register the read data, and choose the operation's record and
         its context's free places aside, following the update that
         stage D makes in the same cycle
D        Take the newest row (see below), compare the number with every
         pending record, decide, and update the records
E        Write the row and drive ``rsp``, the verdict or the table answer
=======  ==============================================================

A header in cycle t is answered in cycle t + 4. The rows written in the
three cycles after the read are not yet in the read data, so stage D takes
the row from stage E, from the row written one cycle earlier or from the
row written two cycles earlier, newest first, when its stream matches. A
read of the row that stage E writes in the same cycle is suppressed, and
the row written two cycles earlier supplies it. Back-to-back operations on
one stream thus see each other's updates without a stall.

After reset the sweeper writes every row to zero (mode off) before the
table port is served, and a header meanwhile sees its stream as off. Later
sweeps run the reset timer. A RECOVER row with a reset time that has seen no
pass for that many ticks gets take-any set and its reset counter
incremented.

The message model
-----------------

``model/frer_msgs.m`` takes every step of the protocol as one atomic rule,
so it covers every order of the steps of the two lanes and of the messages
taken beside them. A source sends each number on two member paths, and each
copy may be lost. A path's context headers its copies in order into the
records of its ring in turn, and a header comes only after the context's
last frame has ended. The header reads the committed state and the records
and makes a record for every copy that it does not drop for want of one:
accepted, parked or discarded. A discarded copy's record is no partner of
any other copy and is released at the copy's end, and its frame counts as a
frame behind a waiting parked copy, so a second frame behind the parked copy
gives it up. A copy with a role ends good or bad, with a fate that says
whether admission would take it. An accepted copy may be cut through, and
then its stored frame has no copy to admit, and its cut-through copy can
leave good or stomped whatever the stored frame's end.

A good cut-through copy is on the wire at once. Its report is a separate
step that can come before or after the frame's end and done messages, and
it enters its context's commit queue of ``QueueDepth`` commits, taken oldest
first. A report waits for room, because the queue never replaces a commit.
A taken commit commits its number when the context holds the accepted record
of it, not yet committed, and is dropped otherwise. A record that starts a
wait for a cut-through commit moves aside with its report when the context's
place aside is free. The wait ends only when no report of its number is
still on its way to the queue, and its release is held while the record's
own commit waits in the queue. Any message the current state does not
expect is an error.

``Standard`` set selects the rule of IEEE 802.1CB (``ROGUE_AHEAD`` set), by
which a number ``History`` or more ahead of R is rogue. Clear, a number is
rogue from half the sequence space less ``History`` ahead of R on, and new
below that. With ``Strays`` set, one good copy per run carries a number
from ``History`` to half the sequence space ahead of R, on either path and
at any time while take-any is clear, so that a restart of the window meets
the late copies of the old window. A good copy whose number such a restart
has left behind the window is rogue at its end, as the rules say.

The reset timer is a visit of the sweep. Without ``LateReset`` it fires only
when no copy is in flight. With ``LateReset`` set it fires at any time while
take-any is clear, and the numbers in flight at that moment may then pass a
second time or be lost, as take-any allows.

It checks these properties:

* No number is delivered twice while take-any is clear. A number in flight
  when the reset timer fired may be delivered once more after it.
* A copy is dropped at header time only when its number was delivered,
  when its context's next record is held by a wait for a cut-through
  copy that found every place aside in use, or when it is rogue ahead.
* A good copy that admission would take is discarded at its end only when
  its number was delivered. A parked copy that is given up is exempt, as
  the rules allow. Together with the check above, a number is lost only
  when every copy of it failed or was given up.
* After a stray copy, the numbers that a restart leaves behind are lost by
  rule, so both loss checks are off from then on, and only the check that
  no number is delivered twice remains. The numbers in flight at a late
  reset are likewise left out of the loss checks.
* A commit never finds its history bit set, and no number has more than two
  records besides the discarded ones.
* The state graph has no deadlock.

It leaves out the following:

* Numbers are stored relative to the next number the source sends, which
  removes the translation symmetry of the sequence space. Every distance is
  still taken modulo the sequence space (16 numbers, or 32 where a run
  says so), so every window straddles zero.
* Each path holds at most one copy on its wire, the paths are a symmetric
  scalarset, and no copy lives longer than a live window behind the source.
* The source keeps every copy on a wire, still arriving or with its end
  not yet taken within a skew bound (H - 1) of the newest number, so a
  copy of a number not yet delivered never falls behind the window. The
  bound stands for the time in which the switch takes an end, which the
  model does not have. Without it an end left untaken while the window
  moves on would be discarded as rogue, as the rules say.
* A header waits while its context's next record is busy with anything
  but a wait for a cut-through copy, because those outcomes come within a
  few cycles and a frame takes longer. The discard of a header that finds
  its next record busy is therefore explored only for a second wait kept
  in the ring.
* A discarded copy never ends good, which only its counters would tell
  apart, and a frame has one cut-through copy, so reports are never merged.
* Reports may enter the queue in any order, which includes the frame order
  that the specification gives.
* The ring is turned after every record taken, so that the next record
  is always the first. This merges states that differ only in where the
  ring starts.
* The counters are not modelled, so the lost counter's take-back is not
  checked.
* Enqueue and done message are one step, and an end message that can be
  taken at once is taken with the frame end.

The pipeline model
------------------

``model/frer_pipe.m`` runs the two lanes of FRER cycle by cycle with the
same paths, writers, records, places aside (``Aside`` of them) and commit
queues as the message model. Each cycle applies its changes in the order of
Lanes and waits in the specification: one message taken beside the lanes,
then a header, then the operation that leaves the outcome lane. The header
lane judges a header against the committed state and the records as they
stand at that point, so a header sees every outcome of an earlier cycle, a
header that meets a commit of its own number in its cycle is parked against
the committing record, and a release in its cycle leaves it no record. The
outcome lane takes at most one operation a cycle and applies it
``LaneDepth`` cycles later: a good end, whose verdict then goes to its
writer, a done message that commits, or the oldest commit of a context's
queue. The messages taken beside the lanes are an end that is not good,
a done message that commits nothing and the end of a wait for a cut-through
commit. Every choice of a cycle is free, so every order of the arbiters is
covered, and the lane may idle, which stands for a visit of the sweep.

A context presents one message at a time, and its next end only after its
done message is taken. A parked copy's good end does not ask for the lane
while its accepted copy's outcome is not final. A done message waits while
a commit of its record is in the outcome lane, and the end of a wait is
held while a commit of its number waits in the queue or in the lane. A
verdict or message that its writer does not expect is an error, and the
end-to-end checks of the message model apply.

It leaves out the following:

* Only one message is taken beside the lanes in a cycle. Two such messages
  of different contexts in one cycle are covered by the same messages in
  consecutive cycles.
* The header's answer reaches its writer in the header's cycle, not
  ``FrerLatency`` cycles later. A frame cannot end within that time, so
  the model only adds orders.
* It has one stream and sends no stray copies. It has no table commands,
  and the reset timer fires only when nothing is in flight.
* It has one slot per context, so the ring holds one record besides the
  places aside, and a parked copy is never given up.
* A queued commit whose record is gone takes a lane cycle and commits
  nothing, where the specification drops it from the queue. Both change no
  state of the stream.

Decisions
---------

* The window is one-sided, as given above.
* A parked copy waits for its accepted copy through the end handshake
  rather than by a deferred verdict, so that every end message has exactly
  one verdict, four cycles after it is taken.
* A copy whose context's next record is still busy at header time is
  dropped with ``DropFrerDuplicate`` and not counted. A record that starts
  a wait for a cut-through copy moves aside when one of the context's two
  places aside is free, so only a third such wait in one context can hold
  up the ring.
* A parked copy is given up when a second frame starts behind its waiting
  end, so a context never holds more than two frames behind it.
* A number that commits behind the window takes back its lost count only
  when it drew one while a copy of it was pending.

Counterexamples
---------------

The first draft of the rules let a parked copy that ended good pass while
its accepted copy was still arriving, with the accepted copy then given no
pass at its end, and discarded a parked copy whose accepted copy had
already passed. The message model refuted both. Each trace is a directed
case of the unit test (``case_zero_skew`` and ``case_parked_first``).

======  ==============================================  ==========================
Trace   Steps                                           Fault
======  ==============================================  ==========================
1       Both paths carry number n. Path 0 is            n is lost although path 1
        accepted and path 1 parked. Path 0 ends good    delivered it.
        and passes. Path 1 ends good and is
        discarded behind the passed copy. Path 0 is
        refused by admission.
2       Path 1 delivers n - 1 alone. Both paths         n is lost although path 0
        carry n, path 0 is accepted and path 1          delivered it.
        parked. Path 1 ends good first, although
        admission would refuse it, and passes. Path
        0 ends good and is discarded.
3       Path 0 is accepted and cut through, path 1      n is delivered twice.
        parked. Path 1 ends good first and passes.
        Path 0 ends good on the wire. Path 1 is
        admitted.
======  ==============================================  ==========================

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

The checks were shown to fail on copies of the models with one rule
broken. These are deliberate test faults, never a switch in the models.
Each row gives the run whose constants the copy had and the states
explored up to the failure. No run of ``make model`` on the models
themselves found a fault in the rules.

====================================================  ===================  ========================
Fault in the copy                                     Run                  Result
====================================================  ===================  ========================
A stored frame of a cut-through copy with no copy     ``msgs_h2``          Number delivered twice
admitted releases its record at once instead of                            after 375 states
waiting for a cut-through commit
A queued commit looks for its record in the ring      ``msgs_h2``          Number delivered twice
only, not aside                                                            after 2,405 states
The same, in the outcome lane                         ``pipe_h2``          Number delivered twice
                                                                           after 36,771 states
The wait of a kept record ends while its own commit   ``msgs_h2``          Number delivered twice
waits in the queue                                                         after 1,382 states
The wait of a kept record ends while its own commit   ``pipe_h2`` with     Number delivered twice
is in the outcome lane                                ``MaxRecords`` 2     after 13,871 states
The restart rule takes every number ahead as new      ``msgs_h4_stray``    Number delivered twice
                                                                           after 110,543 states
====================================================  ===================  ========================

In the first fault, path 0 is accepted and cut through, its copy leaves
good while its stored frame has no copy admitted, the record is released,
and path 1's copy is accepted and delivered again. This is the case of
``make top TEST=ct_frer_recover``. In the fourth, the wait runs out while
the commit of the good cut-through copy is queued, the record goes, the
commit then finds nothing, and the other path's copy passes a second
time. In the last, path 1's copy of a number runs late while path 0
delivers it, and a stray copy far ahead of R on path 0 restarts the
window. Path 1's late copy lies more than half the sequence space behind
the new window, so it counts as ahead of it and passes a second time. The
round of ``make top TEST=frer_stray_ahead`` is this case.

A copy of the pipeline model in which a done message that commits nothing
is taken while a commit of its record is in the outcome lane found no
fault with ``MaxRecords`` 2 (60,101 states). The record then waits aside
or is already committed, and the lane's commit finds it there, so the
model does not show what that wait of the specification guards against.

Running the models
------------------

Run every configuration with::

   make model

``scripts/model.sh`` builds each configuration with rumur for one thread
(``MODEL_THREADS``), compiles it with ``gcc -O2 -mcx16`` and fails on any
error, on a missing tool, or when a run uses more than 300 s of processor
time (``MODEL_CPU_LIMIT``) or four times that on the wall clock. The
models are not part of CI. A slot below is one record of a context's ring.
Every run has two paths, one stream, one copy per path on its wire and one
place aside per context unless it says otherwise. The message runs have a
commit queue of two commits per context and the pipeline runs an outcome
lane of 3 stages (``LaneDepth``). Runs on 32 numbers have a sequence space
of 32, so that the restart rule's limit (rogue from 16 - H ahead) lies
beyond a restart at H ahead. The others have 16 numbers.

One run of ``make model`` on a machine whose load average was 2 to 6 on 8
cores gave the counts below. It took 598 s of processor time in all,
building included. Each run is single-threaded, so its time on the wall
clock, which the table gives, is close to its processor time.

=====================  ==============================================  =========  ======
Run                    Configuration                                   States     Time
=====================  ==============================================  =========  ======
``msgs_h4``            History 4, 32 numbers, skew 3, live window 5,   948,196    173 s
                       one slot, cut-through
``msgs_h2``            History 2, skew 1, live window 3, one slot,     12,890     1 s
                       cut-through
``msgs_h2_late``       As ``msgs_h2``, with the reset timer free to    59,917     7 s
                       fire with copies in flight
``msgs_h2_a2``         As ``msgs_h2`` with two places aside            30,956     3 s
``msgs_h2_s2``         As ``msgs_h2`` with two slots                   253,370    30 s
``msgs_h2_s3``         As ``msgs_h2`` with three slots                 532,346    83 s
``msgs_h2_std``        As ``msgs_h2`` with the rule of IEEE 802.1CB    12,268     1 s
``msgs_h4_stray``      History 4, 32 numbers, skew 3, live window 5,   281,176    36 s
                       one slot, no cut-through, one stray copy
``msgs_h4_stray_std``  As ``msgs_h4_stray`` with the rule of IEEE      221,761    26 s
                       802.1CB
``pipe_h2``            History 2, skew 1, live window 3, one slot,     244,908    94 s
                       cut-through, every record of both paths in use
                       at once, numbers lost on both paths
``pipe_h2_std``        As ``pipe_h2`` with the rule of IEEE 802.1CB    235,059    92 s
``pipe_h3``            History 3, skew 2, live window 4, one slot, no  36,605     10 s
                       cut-through
=====================  ==============================================  =========  ======

Each run covers every order of the steps that its configuration allows.
The runs with three and two slots have the shortest history, so a window
longer than 2 is checked with one slot only (``msgs_h4``). The pipeline
model has cut-through only with history 2: with history 3, skew 2 and
three records in use it took 784 s of processor time for 2,011,716 states,
and with four records it passed 300 s. Both models take the design's six
places aside as their default (``Aside``), but no run has more than two,
so a wait kept in the ring is explored only as the second or third wait
of a context, and the check allows the header discarded behind it. Only
the message model sends stray copies, and only without cut-through, and
only ``msgs_h2_late`` lets the reset timer fire with copies in flight.

Top-level tests of late swaps, kept records and reset corners
-------------------------------------------------------------

The tests below are written from the interface specification and judged by
the reference model of the top-level testbench. Each is run with ``make top
TEST=<name> CFG=<build>``. The strict gate check of the model covers express
frames. Preemptable mPackets are checked by a watcher of their own, which
fails any word of an mPacket (Start, delimiter, data or Error) sent while
its class's gate is closed.

========================  ========  ==============================================================
Test                      Build     What it shows
========================  ========  ==============================================================
``gate_late_pick``        Default   Back-to-back 1,522-byte frames, and a swap resolved 2.5 to 12 us
                                    ahead that closes their class near the end of the frame on the
                                    wire. The frame picked behind it sends no word after the close
                                    and leaves whole in a later window.
``gate_late_pick_idle``   Default   A lone frame on an idle port, with the commit written 450 to
                                    750 ns before a change time just ahead of its predicted Start
                                    word, so that the swap can resolve after the pick.
``pe_late_continuation``  Default   A preemptable frame split by an express frame, and a swap that
                                    closes its class while the continuation waits or just after the
                                    express frame. No Start, delimiter or Error word after the close.
``pe_close_fast_rate``    Default   The time base 1,000 ppm fast, windows cut in 25 ns steps so that
                                    the continuation after an express frame ends near the close.
``pe_close_slow_rate``    Default   The same 1,000 ppm slow.
``gate_ext_below_cycle``  Default   An extension of the new cycle time less 1 ns: the old cycle
                                    in which the change time falls never starts, the gate state
                                    follows the model, and every frame leaves.
``gate_ext_at_cycle``     Default   A commit with an extension equal to the cycle time, and 1 ns
                                    more, ends with PSLVERR, nothing is pending and the old list
                                    runs on.
``frer_ct_two_kept``      Default,  Two truncated stored frames of one port within the cut-through
                          Large     commit wait, each with a good cut-through copy on its own port,
                                    CT_DELAY at 64 and both tags removed, then three short frames.
                                    The other path's copies come later. Every number leaves once.
``frer_ct_longest``       Large     A truncated stored frame on the longest cut-through path
                                    (CT_DELAY at 64, VLAN tag and R-tag removed), with the other
                                    path's copy during the wait or after it.
``cpu_short_once``        Default   Injected frames under 60 bytes count once, in ``DropShort`` of
                                    the CPU port, and not in ``RX_RUNT`` or ``DropRxError``.
``reset_from_zero``       Default   Both resets low from time zero with the clocks running, so they
                                    never fall. The first table access after the bridge's eight
                                    cycles completes and reads ``BUSY``, a table command then ends
                                    with PSLVERR, and the switch forwards once the tables clear.
``cov_reset_idle``        Default   ``presetn`` and then ``rst_n`` asserted with no frame moving,
                                    for the reset cover crosses.
========================  ========  ==============================================================

``frer_recover_skew`` and ``gate_timing`` also run on the small and large
builds. The skew of ``frer_recover_skew`` is the build's history less one
frame, and ``gate_timing`` fills the build's list depth with 500 ns entries
and two 5 us windows, comparing only the gate bits of the build's classes.

Top-level tests of late closes, kept records, aging and runts
-------------------------------------------------------------

These tests follow the same rules as those above. The preemptable watcher
covers every round of the merge sublayer tests, and their expected frames,
frame numbers and counts come from the reference model and the mPacket
monitor. A frame ended by Error words in place of its delimiter has used no
frame number, and a frame cut on the wire counts as abandoned only when its
first mPacket was sent whole.

============================  ========  ==========================================================
Test                          Build     What it shows
============================  ========  ==========================================================
``pe_close_entered``          Default,  A continuation read into the merge sublayer but not yet
                              Large     on the wire when a swap closes its class, behind an express
                                        frame. No preemptable word after the close.
``pe_close_first_pick``       Default,  A lone preemptable frame picked just before a swap that
                              Large     closes its class near its Start. No word after the close,
                                        and the resend within the idle-port lead.
``pe_swap_behind_express``    Default   A preemptable frame picked behind an express frame, its
                                        class closed around the express frame's end.
``pe_ahead_express_open``     Default,  An express frame on an otherwise idle port starts within
                              Large     400 ns of its gate opening while a preemptable frame waits
                                        behind its closed gate.
``pe_preempt_off_ahead``      Default   ``PREEMPT_EN`` cleared while a preemptable frame waits for
                                        its gate. Every frame whole, once.
``gate_handback_resend``      Default   A frame handed back at its Start by a late swap is read
                                        again and sent first in its class when the port is free.
``frer_ct_three_kept``        Default   Three failing stored frames of one port within the
                                        cut-through commit wait, each cut through. Every number once.
``frer_ct_bad_aside``         Default   Three, then six, frames with a bad FCS of one port, each
                                        cut through stomped and its record released at its end,
                                        then four good frames.
``frer_ct_wait_end``          Large     The 16 commits of every port at once on the longest path,
                                        with the other path's copy parked behind each.
``ct_latency_all_ports``      Large     Both tags removed with every header in one cycle, against
                                        S + 20 and 962.5 ns.
``ct_delay_change_edge``      Default   ``CT_DELAY`` changed at the first word of a frame. Each copy
                                        with the old or the new delay, none stomped or underrun.
``fdb_age_ct_headers``        Default   Aging at its fastest setting against cut-through headers
                                        spread over 32 cycles.
``rx_runt_behind``            Default   Runts at the minimum gap behind good frames.
``pe_rx_orphan_after_error``  Default   A short continuation with no reassembly open right behind a
                                        frame that closed on an error.
============================  ========  ==========================================================

