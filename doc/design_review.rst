Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations meeting on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Each finding below
shows a failing case, and the architecture and the interface specification
were changed to fix it. A test marked "not yet written" does not exist yet
and covers nothing so far.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-01
     - High
     - A 1,522-byte frame picked 12,265 ns before its gate closes reaches
       the wire about 20 cycles later and ends after the close. Picking
       only when the port is idle instead cuts 64-byte traffic to 80% of
       line rate.
     - The fit test uses the projected first byte, the MAC starts no later
       than projected, and the next frame is picked while the current one
       is sent (Guard band).
     - ``egr_sched`` unit test (frames picked within one frame time of a
       close on every class, back to back, and line rate with gates open);
       ``make top TEST=gate_close_pick`` and ``make top TEST=line_rate``.
   * - DR-02
     - High
     - With 1,024 entries of 244 ns and class 0 always open, a look-ahead
       that restarts at every gate event never sees more than 4.6 us
       ahead, so 1,522-byte class 0 frames never start.
     - The look-ahead walker runs continuously and restarts only at a swap
       or a step, and a second pointer rescans for a class that reopens
       behind it.
     - ``gate_engine`` unit test on the large build (the bound of the
       always-open class stays at least one 1,522-byte frame ahead). The
       top-level case with traffic is ``gate_list_1024`` where it is listed
       in ``dv/top/tests.txt``.
   * - DR-03
     - High
     - Nine headers arrive at once. A 64-byte frame served last ends before
       its decision, its cells are freed and reused, and the late enqueue
       sends another frame's bytes.
     - The writer holds its reference from the first cell, copies are added
       at enqueue, and a frame's end waits for its decision.
     - ``buf_path`` unit test (minimum frames ending together, late
       decisions) and ``make top TEST=min_frames`` on the three builds, with
       the conservation assertion on.
   * - DR-04
     - High
     - Two paths without skew. Copy A of number 500 is accepted at its
       header and then ends bad or is refused by admission, while copy B
       was already discarded, so 500 is lost although one path delivered
       it.
     - Acceptance stays tentative until the copy's outcome is final, later
       copies are parked and decided at their own end, and every
       whole-frame drop releases the number (FRER).
     - ``frer`` unit test (zero skew with one path bad or refused) and
       ``make top TEST=frer_recover_zero``.
   * - DR-05
     - High
     - A 1,500-byte CPU frame in a cut-through class starts on a port, then
       ``s_tvalid`` pauses for 2 us and the copy underruns.
     - Frames from the CPU and from preemptable contexts never cut through,
       because only express-capable Ethernet contexts have a delay line.
     - CPU injection with long ``s_tvalid`` gaps in a cut-through class,
       ``make top TEST=ct_cpu_gaps``, which passes.
   * - DR-06
     - High
     - A step of -1,000 ns in mid-cycle makes every engine close its gates
       while it resynchronizes, so a frame on the wire is under a closed
       gate and a closed stream gate drops both copies of a FRER stream.
     - Two-phase step: engines compute their positions on the new timeline
       and switch in the cycle the time changes, and no gate is forced
       closed.
     - ``gate_engine`` and ``timebase`` unit tests (steps in mid-cycle) and
       ``make top TEST=gate_step`` under traffic. The case with a FRER
       stream behind a stream gate is ``stream_gate_step`` where it is
       listed in ``dv/top/tests.txt``.
   * - DR-07
     - High
     - A commit whose base is 0.5 us ahead, closer than the divider's lead,
       swaps one whole cycle late.
     - A base still ahead is used as it stands with entry 0 prefetched, and
       only a passed base is advanced.
     - ``gate_engine`` unit test, ``make top TEST=gate_commit_near``,
       ``make top TEST=gate_commit_boundary`` and
       ``make top TEST=gate_commit_past``.
   * - DR-08
     - High
     - A soft reset of a port in mid-frame leaves a cut-through reader on
       another port trusting a stale frame table row, which sends 1,000
       wrong bytes with a good FCS and leaks cells.
     - Cut-through uses a delay line. A soft reset first ends every frame
       in flight as an error, passes the abort down the delay line and
       releases every reference.
     - Soft reset of each port in mid-frame with stored copies on other
       ports, conservation and stomp checks: ``buf_path`` unit test and
       ``make top TEST=reset_port`` for stored copies. The cut-through
       part is ``make top TEST=ct_reset_port``, which fails until
       cut-through is built (known issues).
   * - DR-09
     - High
     - ``rst_n`` pulses while ``presetn`` stays high, and the core half of
       the APB handshake either replays the held write into fresh
       registers or completes the next access without executing it.
     - Each reset is carried into the other domain and holds both halves of
       the bridge, and accesses end with PSLVERR until both are out of
       reset.
     - ``tb_apb_bridge``: each reset alone and both together in
       mid-access, then an access in the first cycle after, against a
       stand-in core (``make unit U=apb_bridge`` and ``make unit-vl
       U=apb_bridge`` pass), and ``make top TEST=reset_core`` and
       ``make top TEST=reset_apb`` under frame traffic.
   * - DR-10
     - High
     - 128 DMAC+VID streams in 64 four-way buckets overflow about 3.3
       buckets on average, so some ``stream_add`` fails in 96% of key sets.
     - Two four-way banks with different hashes and an eight-entry stash.
     - ``classifier`` unit test: the full stream count of random keys on
       64 seeds with no failure, at 16, 128 and 256 streams (``make unit
       U=classifier`` with ``CFG=GftCfgSmall``, the default and
       ``CFG=GftCfgLarge``).
   * - DR-11
     - High at 16 ports
     - At 16 ports of minimum frames the frame table needed 1.2 to 1.8
       accesses per cycle and the meter RAM 1.2.
     - The frame table is written once per frame and read once per copy,
       reference counts are in flops, and meters are read at the header
       and charged at the end.
     - The RAM access budget of the interface specification (worked by
       hand, not simulated), and ``make top TEST=line_rate
       CFG=GftCfgLarge`` with no loss.
   * - DR-12
     - High
     - At 16 ports the path through the packet memory gave about 1.5 us of
       cut-through latency, and the latency was to be measured on the
       default build only.
     - Cut-through takes a fixed delay line whose latency does not depend
       on the beat width, and the target is measured on all three builds.
     - ``make top TEST=ct_latency`` with ``CFG=GftCfgSmall``,
       ``GftCfgDefault`` and ``GftCfgLarge``. The 16-port build misses the
       target (Known issues).
   * - DR-13
     - Low
     - The header rate left out the CPU port, which adds about 5 million
       headers per second.
     - The figure was corrected to about 17 million against a capacity of
       40 million (8 ports).
     - None needed.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 35 25

   * - Case
     - Failing case
     - Outcome
     - Test or run
   * - 1
     - A preemptable frame that is suspended when its gate closes holds the
       preemptable MAC, so the other preemptable classes starve until it
       resumes.
     - A preemptable frame starts or resumes only if all of its remainder
       fits before its close. A remainder stranded by express traffic is
       abandoned, discarded by the receiver at the next frame's start, and
       sent again whole. Preemption is not in this release.
     - ``make top TEST=pe_starvation`` (two preemptable classes with
       alternating windows and a backlog of 1,522-byte frames), which
       fails until transmit preemption is built (known issues).
   * - 2
     - A copy whose sequence number was corrupted, and whose frame ends
       bad, moves the FRER window at its header and makes good copies
       rogue.
     - The recovery number, history and take-any flag change only at a
       commit, never at header time. Fixed.
     - ``frer`` unit test, case of a corrupted number in a copy that ends
       bad, and the message model of ``make model``.
   * - 3
     - One pending number per stream is too few when two paths each have a
       different number in flight.
     - Each ingress context has two pending records, one per frame slot.
       Fixed. A parked copy with a second frame starting behind its waiting
       end is given up, so the ingress end queue never overflows.
     - ``frer`` unit test, case of two different numbers pending at once,
       and both models of ``make model``.
   * - 4
     - A list swap resolved shortly before its change time, or a PTP step,
       closes a gate on a frame already on the wire.
     - The frame should end before the change with a stomped FCS, keep its
       cells and be sent again whole when its gate allows. Not built in
       this release and listed as a known issue. Still open.
     - ``swap_on_wire`` where it is listed in ``dv/top/tests.txt``, kept as
       a failing case in ``dv/known_issues.txt``.
   * - 5
     - A frame delivered by cut-through can have its FRER number released
       later, so a parked copy delivers it a second time.
     - The number is committed whenever any cut-through copy leaves with a
       good FCS, and the stream's max SDU truncates and stomps cut-through
       copies. Parked copies never cut through.
     - ``make top TEST=ct_frer_recover`` (a cut-through copy leaves good
       while its stored frame is truncated), which fails until cut-through
       is built (known issues).
   * - 6
     - A parked copy ends good before the accepted copy of its number has
       ended.
     - The suggested outcome (pass the parked copy and discard the
       accepted one) was refuted by the FRER message model, which found a
       number lost and a number delivered twice. The parked copy's end now
       waits until the accepted copy's outcome is final. Fixed.
     - ``frer`` unit test, cases ``case_parked_first`` and
       ``case_zero_skew``, and the message model of ``make model``.
   * - 7
     - Two stored frames of one context fail within the wait for a
       cut-through commit, each with a cut-through copy. The second record
       stays in the ring, and the third copy of the context after it is
       discarded, so its number is lost if the other path lost it too.
     - Each express context has six places aside, enough while frames are
       at least 64 bytes apart and ends and releases are taken promptly. A
       seventh such wait still stays in the ring (known issues).
     - ``frer`` unit test, cases ``case_cut_wait_ring`` and
       ``case_cut_wait_many`` (three and six records waiting at once).
   * - 8
     - A good cut-through copy whose commit is taken one or two cycles
       after its stored frame's failed end finds its record moved aside
       and commits nothing.
     - The commit's record is looked up again a stage before execute and
       follows a move aside. Fixed.
     - ``frer`` unit test, ``case_cut_after_end``.
   * - 9
     - The wait of 192 cycles for a cut-through commit rested on reasoning.
       On the 16-port build the commit can come 289 cycles after the
       stored end, because commits of every context share one queue with
       the headers, forced sweeps and urgent ends.
     - The wait is 289 cycles, derived in the specification. Commits are
       served round robin and ahead of records whose wait ran out. The
       assertion on late commits stays.
     - ``frer`` unit test, ``case_cut_longest``.
   * - 10
     - Headers of cut-through classes can reach FRER in consecutive cycles,
       two of them of one stream.
     - The row bypass already serves them. The assertion that headers come
       at most every second cycle was removed.
     - ``frer`` unit test, ``case_back_to_back``, and the pipeline model
       run ``pipe_h3`` of ``make model``.
   * - 11
     - With a history of 2, one number lost on both paths makes every
       later number rogue until the reset timer runs.
     - A number ahead of the window is new however far ahead, and its
       commit restarts the window there, which departs from IEEE 802.1CB.
       Only numbers behind the window are rogue. Fixed.
     - ``frer`` unit test, ``case_window_restart`` at history 2 and 8, and
       ``make top TEST=frer_recover_skew CFG=GftCfgSmall``.
   * - 12
     - With the time base 1,000 ppm fast, the figure by which the scheduler
       judges a preemptable mPacket on the wire rises by about 1 ns at a
       time late in a long mPacket, and an mPacket that passes its late
       close leaves a byte 1 ns after it. At 1,000 ppm slow the figure lies
       up to 27 ns beyond the last byte.
     - The merge sublayer counts the figure in cycles on the MAC's word
       grid and adds 1/512 of the time ahead for the rate. Fixed.
     - ``mms_tx`` unit test, late closes of 1,300 to 1,383-byte mPackets at
       1,000 ppm fast and slow, and ``make top TEST=pe_rate_fast`` and
       ``make top TEST=pe_rate_slow``.
   * - 13
     - An express frame picked but not started when a late swap pulls its
       gate's close in starts after the close, and its Start, preamble and
       first words leave under the closed gate before the early end.
     - The scheduler checks the fit of its next express frame again in
       every cycle, with a Start in two cycles, and the MAC drops a frame
       that no longer fits at its Start slot, unsent, and reports it cut,
       so that it is held and sent again like a frame ended early. Fixed.
     - ``egr_sched`` unit test, closes pulled in between a pick and its
       Start, from 300 ns before to 700 ns after the frame's wire time.

Faults found later
------------------

These faults were found by tests and by reasoning after the reviews. Each
row names the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 35 25

   * - Case
     - Failing case
     - Outcome
     - Test or run
   * - 1
     - An injected frame under 60 bytes is counted in ``RX_RUNT`` of the
       CPU port as well as in its ``DropShort`` counter.
     - The counters leave a runt end of the CPU port to its drop count.
       Fixed.
     - ``make top TEST=cpu_short_counters``, and the ``rmon`` unit test.
   * - 2
     - An extension at or above the cycle time is committed, and the gate
       engine does not follow the rule for it.
     - A commit with ``GCL_EXT`` at or above ``GCL_CYCLE`` is refused with
       PSLVERR. Fixed.
     - ``make top TEST=gcl_ext_below_cycle`` (an extension one below the
       cycle), ``gcl_ext_at_cycle`` and the ``regs`` unit test.
   * - 3
     - A continuation shorter than a minimum frame, with no reassembly
       open, right behind a start mPacket that ended bad, ends its empty
       ``RxFragment`` frame while the ingress writer still closes the frame
       before, and the second end is lost.
     - The merge sublayer receiver holds the empty frame until no frame is
       open and the lost-start gap (53, 57 and 105 cycles on the 3, 8 and
       16-port builds) has passed since the last frame end. A frame that
       starts meanwhile goes first. The ingress writer's close bound, from
       which the gap follows, is checked by the assertion
       ``close_in_bound``. Fixed.
     - ``make top TEST=pe_rx_short_orphan`` (continuations of 1 to 56
       bytes behind bad starts of 300 and 60 bytes), and the ``mms_rx``
       unit test.
   * - 4
     - A reset held low from time zero with no falling edge was reported to
       leave the tables in their reset sweep in simulation.
     - Not reproduced. Every table sweep counter is reset by a flop with an
       asynchronous reset, which also takes the reset at the first clock
       edge while ``rst_n`` is low, so no RTL change was made.
     - ``make top TEST=reset_power_on`` on the three builds (both resets
       low from time zero, released synchronously, then table commands and
       a frame through the VLAN table and the FDB).
   * - 5
     - A late swap ends a preemptable frame while its first mPacket, or a
       continuation resumed after a hold, waits in the merge sublayer
       behind an express frame. The fragmenter cuts it, and its Start,
       delimiter, first words and Error word leave after the close, up to
       4,545 ns late in the unit test.
     - The merge sublayer holds the MAC's abort for the preemptable context
       until the ended frame has drained, and the MAC drops every mPacket of
       it that has not sent its Start. The MAC numbers the frames by the
       SMD-S delimiters it sends, so a withdrawn first mPacket takes no
       number. A frame ended after its first mPacket left whole counts as an
       abandoned remainder. Fixed. A frame that reaches an idle line inside
       the 200 ns lead can still send its Start and Error word (Known
       issues of the specification).
     - ``mms_tx`` unit test (first mPackets and continuations ended behind
       express frames of 100 to 550 bytes, and lone frames ended 1 to 16
       cycles after their first word). ``make top
       TEST=pe_swap_behind_express`` sends late swaps behind an express
       frame from the ports, where it is listed in ``dv/top/tests.txt``,
       but it did not reach a waiting mPacket on the design before the fix,
       because that needs an express frame in the same cycle as the
       mPacket's first word.

   * - 6
     - With an extension of the new cycle time less 1 ns, a commit whose
       change time falls inside an old cycle left a class that is open in
       both lists with a guard bound in the past, so its frames never left.
     - A swap cuts the bounds back to the change time, the bounds of open
       classes are raised to the walker's start after a restart, and the
       tracker and scanners hold off only the old cycle that holds the
       change time. Fixed.
     - ``make top TEST=gate_ext_below_cycle``, and the ``gate_engine`` unit
       test (two commits with an extension of the new cycle less 1 ns).
   * - 7
     - A frame picked behind an express frame handed back at its Start
       started up to the MAC's drop time of the handed-back frame after its
       projection (799 ns in Verilator's run of ``gate_step``).
     - The express reader ends a frame that the MAC has cut and drops its
       remaining beats, and the scheduler counts the line busy for 26
       cycles and 64 ns after a hand-back, checked by the assertion
       ``drop_within_lead``. Fixed.
     - ``egr_sched`` unit test (late closes back to back), ``egr_share``
       unit test, ``make top TEST=gate_step`` and ``gate_handback_resend``.
   * - 8
     - A runt from the MAC right behind a frame reached the ingress writer
       while it still closed the frame before. The writer lost a word and a
       frame end, took a decision slot twice, and the context then gave
       later frames the decisions and lengths of others and leaked cells.
     - The writer keeps the ends of closing frames in a queue sized from its
       close bound and the shortest time between two ends, and its
       decisions in frame order instead of by a one-bit slot, with
       assertions on both queues and on the order. Fixed. A close past the
       bound under much denser bad tails was seen on the 16-port build
       (Known issues).
     - ``make unit U=buf_path`` (last phase), ``make top
       TEST=rx_runt_behind``.
   * - 9
     - With a runt or an empty frame behind 90% of the frames, a
       preemptable context of the 16-port build took up to 151 cycles to
       close an empty frame, past the close bound of 103 cycles. Runts of
       the express context of its port took the bank 0 slot of every wheel
       turn, and other contexts could then lose words.
     - The writer skips the last beat of a frame that ended bad, because
       such a frame is never read, so a runt or an empty frame takes no
       wheel slot. The queue of closing ends is sized from the four cell
       slots instead of the close bound, with 5 ends and 8 decisions on a
       port context, and the assertion ``close_queue_never_overflows``
       fails when an end finds it full. Fixed.
     - ``make unit U=buf_path`` (phase with bad tails behind 90% of the
       frames, on the three builds).
   * - 10
     - A preemptable frame that reaches the merge sublayer on an idle line
       10 to 60 ns before a close that a late swap pulled in can send its
       Start and then an Error word after the close.
     - The merge sublayer checks the gate of the frame's class when it
       takes the first word, and hands back unsent a frame whose gate is
       shut or closes less than 250 ns later, so no word of it reaches the
       wire. Fixed.
     - ``make unit U=mms_tx`` (lone frames 1 to 8 cycles before the close,
       which failed on the three builds before the fix), and ``make top
       TEST=pe_close_idle_late`` on the default and large builds (24
       rounds, no word after the close), which cannot show from the ports
       that a round reached the case.
   * - 11
     - Seven records of one context wait aside for a cut-through commit,
       one more than the places aside, when runts come closer than 64-byte
       frames can. The third header behind the seventh is discarded.
     - Fixed. A frame that ends bad releases its record at its end, because
       every cut-through copy of it is stomped, so runts never hold a place
       aside and only good frames, at least 53.76 cycles apart, can wait.
     - ``make top TEST=frer_ct_seven_aside`` (seven 32-byte runts in a row),
       which passes with every number leaving once and the FRER counters
       and duplicate drops as the model gives them.
   * - 12
     - Runts at the shortest gap start headers far more often than the
       289-cycle wait assumes, so a good cut-through commit could come after
       its record's wait ran out and a parked copy of the number pass too.
     - Not seen with runts of 16 to 40 bytes on 13 ports of the 16-port
       build, where the commit came within the wait and every number left
       once.
     - ``make top TEST=frer_ct_runts_wait`` on the default and large builds,
       which passes with one seed.
   * - 13
     - A frame ended while an earlier frame of its context still waited to
       settle (for a release slot, or because its resend was held) was not
       closed by its reader, which sent the rest of it to be dropped at one
       word a cycle, up to about 380 cycles. The next express frame could
       start up to about 4.4 us after its P, and resends held back for
       thousands of cycles filled the queues of frames waiting to settle,
       so an end was lost (``end_has_frame``) or a last word held back.
     - Fixed. The reader closes a frame whose end it holds beyond the
       frames that left it, cut frames move to a queue of resends so that
       whole frames behind them settle, and a context keeps at most six
       frames, the held resend included (Early end at a gate close).
     - ``egr_share`` unit test, phase of held resends, on the three builds,
       which fails on the earlier reader with ``end_has_frame`` and more
       than three words after an early end.
   * - 14
     - A 296-byte frame cuts through at a queue max SDU of 296 bytes, and a
       64-byte frame from another port 200 to 208 cycles later is stored
       (``CT_DELAY`` 64, 8-port build). The copy's last word leaves for the
       frame editor about 200 ns before its P + W, and the scheduler then set
       the end of the line to the release tail, 572 ns on, which lay past
       P + W and its gap. The stored frame, picked within the three cycles
       that the projection takes, got a P before that end, and the assertion
       ``pick_tail_is_latest`` failed. The permission also moved the port's
       claimed end out to its own release tail of 384 ns.
     - Fixed. A release ends the copy at the earlier of its claimed end and
       the release tail, in the scheduler and in the permission
       (Permission).
     - ``make top TEST=ct_queue_sdu_stomp`` on the 8-port build, the
       ``egr_sched`` unit test's phase of a copy at its limit released
       100 ns before its claimed end, and the ``ct_permit`` unit test's
       phase of a copy at its limit released late, which fail on the
       earlier RTL.
   * - 15
     - Under the line-rate RECOVER load of ``buf_end_queue_runts`` on the
       16-port build, a 64-byte frame was picked while an earlier pick had
       not yet started and the MAC was idle. The MAC's free time, the time
       now plus its 64 ns of Start slack, had passed the earlier pick's P
       in the last cycles before its Start, so the end of the line moved
       later between the two picks and ``pick_tail_is_latest`` failed on
       port 1. The earlier frame started before its P.
     - Fixed. A pick not yet started counts from its own P while the MAC
       is free (Guard band). Only the 16-port build picks far enough ahead
       for a second pick to land there.
     - ``make top TEST=buf_end_queue_runts`` on the 16-port build, and the
       ``egr_sched`` unit test's phase of a frame picked while the free
       MAC's time passes the P of a frame not yet started, which runs on
       the 16-port build only and fails there on the earlier RTL.

Cut-through path review
-----------------------

The change to one header a cycle for the express-capable contexts, table
commands in the cycles without a lookup, the start offset by wire time and
the start window of S + 20 was reviewed from the specification and the
design note before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - CTR-01
     - High
     - A stream gives frames a cut-through class that their PCP does not,
       so the arbiter, which sees only the PCP class, serves their 16
       headers one every two cycles and half of the copies are stored.
     - Every header of an express-capable context is taken in any cycle
       while ``CT_MASK`` is not 0.
     - ``fwd_pipe`` unit test on the three builds, every port's header in
       one cycle taken in consecutive cycles.
   * - CTR-02
     - High, refuted
     - Two headers of one stream and number in consecutive cycles: the
       second might not see the record that the first makes, and both
       copies could be accepted.
     - No change. FRER writes a header's record at the end of stage D and
       the next header searches the records in its own stage D, one cycle
       later, and the row passes from E to D by the bypass.
     - ``make model`` with headers in consecutive cycles (all six runs
       pass); ``fwd_pipe`` unit test, two headers of one stream back to
       back; ``frer`` unit test, ``case_back_to_back``.
   * - CTR-03
     - High, refuted
     - Two copies to one idle port from headers granted in consecutive
       cycles: the second is judged before the port state shows the first
       claim.
     - No change. The permission keeps its own claims and judges the next
       decision against them in the following cycle.
     - ``ct_permit`` unit test, decisions in consecutive cycles for one
       port, the later one stored.
   * - CTR-04
     - Medium
     - Staggered headers of 16 ports put a lookup in every odd cycle for
       32 cycles, so an aging visit due every 32 cycles misses its turn.
     - The tables serve commands, learning and aging in every cycle
       without a lookup. The FDB keeps each operation's own read and the
       row of a write that lands between its read and its compute, and the
       classifier keeps a command's buckets from its read.
     - ``classifier`` unit test, commands against lookups in every slot;
       ``fwd_pipe`` unit test, commands between bursts; ``make top
       TEST=fdb_age_full``.
   * - CTR-05
     - Medium
     - Words 0 to 2 taken back to back put the copy's start up to three
       cycles early against its later words, so a copy that removes 10
       bytes with A = 7 can underrun.
     - Receive now states the schedule that cut-through assumes (every
       word within one cycle of 25 in 64, within 1,000 ppm). At that bound
       a model of the path leaves one cycle of margin for 6 and 10 bytes
       removed.
     - No port-level test drives words off the schedule. ``make top
       TEST=ct_latency`` covers 4 and 6 bytes removed at 25 in 64.
   * - CTR-06
     - Medium
     - The rule bounds a 16-port copy at 962.5 ns, not 950 ns.
     - Not changed. The rule keeps the 1.0 us target with 37.5 ns spare,
       and the measured worst case keeps 50 ns (README).
     - ``make top TEST=ct_latency`` and ``ct_all_headers`` at
       ``CFG=GftCfgLarge``.
   * - CTR-07
     - Medium
     - A port that frees up just before P delays the copy's Start, so its
       delimiter leaves after S + 20.
     - P is the time of cycle S + 15, from which the Start and delimiter
       words still fit in the window.
     - ``ct_permit`` unit test (reference with the new allowance).
   * - CTR-08
     - Low
     - Condition 10 compares the decision with S, which can be several
       cycles before the frame's first word leaves its delay line.
     - Condition 10 now names the cycle in which the first word leaves the
       delay line.
     - None at the ports, which cannot see the decision cycle.
   * - CTR-09
     - Low
     - Sixteen headers in one burst fill the eight-entry learning queue,
       and a fixed grant order would drop the same sources every time.
     - No change. The grant order rotates within the level, and every
       dropped request is counted in ``SW_LEARN_DROPS``.
     - ``fwd_pipe`` unit test, learn queue overflow.
   * - CTR-10
     - Low
     - The entry offset and the delimiter offset of the budget did not
       match the measured path.
     - The text gives 6 to 8 cycles and the measured offsets with their
       make target.
     - ``make top TEST=ct_latency`` on the three builds.

Preemptable read-ahead review
-----------------------------

A read-ahead of the preemptable head, to bring a lone preemptable frame on
the 16-port build within the 400 ns of Guard band, was reviewed from the
specification and the design note before its RTL was written. The note
named the head of the highest preemptable class that can go now, projected
a pick of it with the short delay, and projected an express pick one wheel
turn later while a preemptable read-ahead request waits for its grant in
the port's read share. The review found that this moves the long
projection onto express frames, so the built design gives the express
reader's row requests priority in the read share instead.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - PRA-01
     - High
     - A 200-byte express frame queued behind a closed gate on an idle
       16-port port, while the preemptable reader reads a class 0 head
       ahead. When the express gate opens, its pick would be projected
       587.5 ns out and could start about 200 ns past the idle-port check,
       or miss a tight window.
     - A waiting preemptable row request gives way to an express one in the
       port's read share, and beat requests already go express first, so
       the express projection is unchanged.
     - ``make top TEST=pe_ahead_express_open`` on the default and large
       builds.
   * - PRA-02
     - High
     - A preemptable frame abandoned at its close is held ahead of a second
       frame of its class. A read-ahead of the queue head would hold the
       second frame's first beat when the held frame is picked.
     - The held frame is named for the read-ahead in place of the head of
       its class, and a pick of any other frame ends a read-ahead.
     - ``make top TEST=pe_resume_fit``, ``pe_reset_resend``,
       ``pe_swap_on_wire`` and ``pe_swap_suspended``.
   * - PRA-03
     - Medium
     - ``PREEMPT_EN`` is cleared while a preemptable head is read ahead, and
       the frame is then picked as an express frame.
     - The head is named only while ``PREEMPT_EN`` is set, and the reader
       ends its read-ahead when the name goes.
     - ``make top TEST=pe_preempt_off_ahead``.
   * - PRA-04
     - Low
     - Hold is set while a preemptable head is read ahead.
     - No change. No preemptable frame is picked under hold, so the
       read-ahead only waits.
     - ``make top TEST=pe_hold_release``.
   * - PRA-05
     - Medium
     - Both read-aheads and the reads of an express frame at line rate share
       one access per bank per wheel turn on the 16-port build.
     - The preemptable read-ahead runs only while the preemptable context
       is idle, and its beat takes a slot only when the express reader does
       not ask for that bank.
     - ``make top TEST=line_rate_b2b CFG=GftCfgLarge``, ``pe_line_rate``.

FRER records review
-------------------

The pending records of FRER were moved into a module of their own
(``gft_frer_records``) with no change at FRER's ports. The review worked
the cases in which a lookup or an update that crosses the new boundary one
cycle late, or misses the places aside, would show at the switch's ports.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - FRR-01
     - Medium
     - The change gave each express context six places aside while the
       specification still gave every context two, so the third of three
       failing frames with cut-through copies stays in the ring and the
       third copy of the context after it is discarded.
     - The specification gives each express context six places aside and
       the other contexts none, with the bound behind six (FRER and
       cut-through).
     - ``frer`` unit test, ``case_cut_wait_many`` with three and six
       records waiting, and ``make top TEST=frer_ct_three_kept`` and
       ``frer_ct_bad_aside`` (three and six failing frames in a row).
   * - FRR-02
     - High
     - A copy from another path whose number waits aside for a cut-through
       commit must be parked. A lookup of the ring alone accepts it, and
       the number leaves twice.
     - No change. The execute stage matches the number against every
       record, places aside included, and the commit's record is looked up
       in the ring and the places aside at issue and again a stage later.
     - ``frer`` unit test, ``case_cut_through`` and ``case_cut_wait_ring``,
       and ``make top TEST=frer_ct_two_kept`` (default and large builds)
       and ``frer_ct_longest``.
   * - FRR-03
     - High
     - Two headers of one stream in consecutive cycles must see each
       other's record. Matches registered at the boundary would let both
       be accepted.
     - No change. The matches are combinational in the execute stage, the
       record is written at its end, and the next header's record is
       chosen a stage ahead from the one being written.
     - ``frer`` unit test, ``case_back_to_back``, and ``make top
       TEST=frer_recover_zero``.
   * - FRR-04
     - Medium
     - The end and done pointers of a context moved with the records. A
       parked copy given up while four frames start behind it must be
       discarded and the frames behind it decided in order.
     - No change. The issue stage tells the records module which end it
       takes, in the same cycle as before.
     - ``make top TEST=frer_given_up`` (default and large builds) and
       ``frer_three_frames``.
   * - FRR-05
     - Medium
     - A port put in soft reset while its frame's record waits aside for a
       cut-through commit. The stomped copy must commit nothing, the record
       must be released when its wait runs out, and the other path's
       parked copy must then pass.
     - Only a good cut-through copy commits. The aborted frame ends bad, so
       its record is now released at its end and does not wait aside.
     - ``make top TEST=frer_ct_reset_aside`` (one whole copy of each
       number, the other path's copy leaving 2.1 to 3.1 us after the reset
       write).

Delay line memory review
------------------------

Moving the cut-through delay lines from flops into SRAM was reviewed from
the specification and the design note before its RTL was written. The note
proposed one RAM row a cycle shared by every line. The review found that
one read address gives every line one delay (DLM-02), so the built design
keeps a RAM of its own for each line.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DLM-01
     - High
     - A change of ``CT_DELAY`` taken one cycle early re-reads a row when
       D grows from 2 to 64 (the last word of a copy leaves twice) or skips
       it when D falls from 64 to 2 (the copy underruns). A change taken in
       the cycle a first word enters judges the copy with one D and sends
       it with the other.
     - No change to the rule. The quiet count is that of the flop line. A
       line takes the new value at the end of its 65th cycle without a
       word, so a word 66 or more cycles after the last takes the new D and
       an earlier one the old.
     - ``ct_delay`` unit test on the three builds, a first word 63 to 67
       cycles after the last with D going from 2 to 64 and back. A change
       one cycle early fails it. ``make top TEST=ct_delay_change_edge``
       changes the delay in the middle of frames from the ports.
   * - DLM-02
     - High
     - With one read address the lines share one D, so a new ``CT_DELAY``
       waits until every express port has been idle for 64 cycles at once,
       without bound under traffic, and software cannot read which D is
       in use.
     - The shared row was dropped. Each line keeps its own RAM of two
       64 x 32 two-port macros, so each line takes a new D after its own
       64 quiet cycles as before.
     - ``make top TEST=ct_all_headers CFG=GftCfgLarge`` (D changed on idle
       ports).
   * - DLM-03
     - Low
     - The RAM access budget did not list the delay line RAM, which is
       written and read in every cycle.
     - The budget has a row for it, with no spare access.
     - None.
   * - DLM-04
     - Medium
     - A 64-row macro gives its read data about 5 ns after the clock, too
       late to feed the egress FIFO and its stomp logic in the same cycle.
     - The line reads the row one cycle earlier into an output register.
       At D = 2 that row is being written, so the register takes the
       registered write data instead.
     - ``make synth-one SYNTH_TOP=gft_ct_delay`` (the latest path ends at
       the output register) and ``ct_delay`` unit test at D = 2.
   * - DLM-05
     - Medium
     - A shared row would keep writing a port's column while the port is
       in soft reset, and rows after core reset hold unknown words.
     - With a RAM per line, soft reset changes only what the port's own
       context delivers. The line reports no word until every row has been
       written once, counted from the release of ``rst_n``.
     - ``make top`` with ``ct_reset_port``, ``cov_ct_merge`` and
       ``cov_reset_core`` on the default build.

FRER header hold review
-----------------------

The change proposed to hold back the headers of an express context while
its next ring record is kept for a cut-through commit, so that a seventh
wait of the context no longer discards the headers behind it. The review
rejected it, and the change was not made. The fix of FHH-05 was taken
instead.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - FHH-01
     - High
     - Seven 24-byte runts with an R-tag at the shortest gap on port 0 of
       the 16-port build hold the context for about 124 cycles, while up
       to four more headers arrive and the parser's header FIFO holds 2.
     - None. The hold is dropped.
     - None.
   * - FHH-02
     - High
     - A held header holds its frame's decision, and the frames behind it
       cannot close within the ingress close bound (25 cycles on the
       3-port build), so the writer's end and decision queues overflow.
     - None. The hold is dropped.
     - None.
   * - FHH-03
     - Medium
     - A context released from a hold sends its backlog of headers in
       consecutive cycles, beyond the header count per port that the
       commit queue's share assumed.
     - None. The hold is dropped.
     - None.
   * - FHH-04
     - High
     - FRER issues no release of a kept record while any commit waits in
       the queue. A queue that never empties under cut-through traffic on
       every port keeps every record aside for good, so the places never
       free.
     - Fixed later (FRER lanes review). The release is held only while a
       commit of the record's own context and slot waits in the queue or is
       in FRER's pipeline, and it goes ahead of the commits.
     - ``make unit U=frer`` on the three builds,
       ``case_release_beside_commits`` (a kept record released at the end
       of its wait while commits of other frames wait in every cycle),
       which fails under the old rule.
   * - FHH-05
     - High
     - Every cut-through copy of a frame that ends bad at ingress is
       stomped, so a record of such a frame waits 289 cycles for a commit
       that cannot come, and runts with an R-tag are the only frames that
       can start seven waits of one context.
     - Fixed. The FRER end message carries ``ended_bad`` from the ingress
       writer, and such a record is released at once, as for a failed end
       without cut-through copies. Only good frames wait, at least 53.76
       cycles apart, and the assertion ``aside_never_full`` fails if a
       seventh record must wait. Six places hold while the time from a
       frame's last word to its end and the wait of a release stay below
       33 cycles together, which is not derived under full load and is
       listed in the known issues.
     - ``make unit U=frer`` on the three builds: nine bad ends with
       cut-through copies back to back, the other path's copies accepted
       and passed, nothing lost (fails on the old rule), and seven
       truncated frames at the port rate.

Writer decision memory review
-----------------------------

Moving the wide part of every port context's decision queue into one
two-port SRAM, written once per decision and read once per frame through a
round robin over the contexts, was reviewed from the specification and the
design note. The review did not approve it until the first two findings
have an answer. The change was not built in this release, so the writer
keeps its decisions in flops, with the narrower entry and the queue sizes
from the cell slots.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - WDM-01
     - High
     - A head read that waits up to 2N - 1 cycles adds that wait to the
       time from a frame's last word to the taking of its FRER end for
       some frames and not for others, so seven ends of one express
       context can come closer than the six places aside allow (seven
       64-byte frames of one RECOVER stream with bad FCS on port 0 of the
       16-port build).
     - Open. The end message must be taken before the read, which then
       feeds only the row and the enqueue, or the read wait must be
       bounded inside the 33 cycles of FRER and cut-through.
     - ``make top TEST=frer_ct_bad_aside`` and ``frer_ct_seven_aside``.
   * - WDM-02
     - High
     - A head read granted in the cycle in which the same row is written
       gives no defined data (an idle context whose decision arrives and
       is granted at once).
     - Open. The head request must start the cycle after the write, or
       the written data must be forwarded.
     - Writer unit test with a decision and a grant in one cycle on every
       context in turn, not written.
   * - WDM-03
     - Medium
     - Runts that carry a header end every 24.3 cycles on a port, and
       express frames and short continuations of a merge-capable port
       every 13 cycles, so the read rate can exceed one a cycle on 16
       ports for a while, and the RAM access budget does not list the
       memory.
     - Open. A frame with no header needs no read, and the budget needs a
       row for the memory with its rate and a bound on the end queue
       while the rate is exceeded.
     - ``make top TEST=frer_ct_runts_wait CFG=GftCfgLarge``.
   * - WDM-04
     - Medium
     - A frame that has started and waits for its read holds a decision
       that the decision queue size does not count.
     - Open. The queue must count one more decision, or the start must
       pop the decision only once the read is in.
     - ``make unit U=buf_path`` (decision order assertion).
   * - WDM-05
     - Medium
     - A read granted as the port enters soft reset, and a row not yet
       overwritten since the reset, could give the first frame after the
       release another frame's decision.
     - Open. Pointers reset with the port, and a granted read must be
       dropped when the port enters soft reset.
     - ``make top TEST=ct_reset_port``, which does not reach the row
       reuse.

Time distribution review
------------------------

Registering the time, the step and the port configuration at the input of
every port slice and shared unit, with the time base run one cycle ahead,
was reviewed from the specification and the design note before its RTL was
written. The note also proposed a step-free time frame for the schedulers,
which has not been built, so the findings below concern the registered time
and the step handshake. The review also asked whether ``pps`` gains a
cycle. It is registered once more in the time base, and the ``timebase``
unit test checks it in every cycle against the time that the units see.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - TDS-01
     - High
     - A step applies three cycles after the engines report ready, so an
       engine that must not change in that time can refuse every cycle.
       Two ports run lists of 100 ns entries 50 ns apart, and the AND of
       the ready bits is never 1, so ``STEP_BUSY`` stays set and a
       ``GCL_READ`` waits beyond its limit. The two-engine case failed
       before this change too, because each engine was not ready for about
       half of every entry while its shadow read the entry after the next
       one again.
     - An engine asks for no change in the two cycles before the apply
       only of its shadow list (26 ns) and of a swap due on the running
       list (66 ns). It no longer waits for the entry after the shadow's
       next one while that entry can be read again by the running tracker
       before the next one ends (128 ns ahead), so after each change an
       engine is ready again a cycle later.
     - ``gate_engine`` unit test (two engines on 100 ns lists 50 ns apart,
       steps of 50, -50, 1,000, -1,000, 1,013 and -987 ns, each ready
       within 2,048 cycles, with every gate change checked in its cycle),
       and ``make top TEST=step_short_lists`` on the small and default
       builds.
   * - TDS-02
     - Medium
     - A forward step past a pending change time would wait for the old
       timeline to reach it, because the swap is already due on the
       shadow.
     - No change. When the stepped time is at or past the pending change
       time, the shadow is placed on the new list and holds no pending
       swap. Only a swap due within 66 ns on the running timeline holds a
       step back, so a step never applies in the cycle of a swap.
     - ``gate_engine`` unit test (steps with a pending swap, one of them
       past the change time), ``make top TEST=gate_step``.
   * - TDS-03
     - High
     - A cut-through copy decided before a step is pending can send its
       Start after the port has reported ready, and the step then applies
       with the copy on the wire.
     - Open. The permission of cut-through does not look at a pending
       step, and the scheduler's readiness does not count a claimed copy.
       This was so before the change, which lengthens the window by two
       cycles. It is a known issue.
     - Not written.
   * - TDS-04
     - Medium
     - A base one cycle ahead of its resolution would swap a cycle late if
       the commit reached the engine through the slice's configuration
       register.
     - No change. The commit goes from the commit unit's register to the
       engine without a further register, and the port configuration is
       not registered at the slice either. Both units see the same time
       behind their own input registers.
     - ``make top TEST=gate_commit_near`` and ``gate_commit_boundary``.

Ended frame close review
------------------------

The change that lets each egress reader close an ended frame whatever
earlier frames of its context wait for, keeps cut frames in a queue of
resends and limits the frames kept per context to six was reviewed from
the interface specification and a change note, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - ECB-01
     - High
     - Six resends waiting in the reader and one held by the scheduler. The
       held resend becomes eligible, but its pick would be a seventh kept
       frame, so the reader refuses it and the context never picks again.
     - Fixed. A resend held by the scheduler does not count among the six
       kept frames, and the pick of a held resend into a full reader is
       taken when a younger resend of its class waits there, into a
       seventh place of the resend queue. The scheduler chooses the content
       of a pick without the reader's ready, so the reader's test of the
       frame adds no loop.
     - ``egr_share`` unit test, phase of held resends, which keeps six
       resends for thousands of cycles in each context on the three builds
       and then drains. With the held resend refused the phase never
       drained.
   * - ECB-02
     - High
     - The scheduler holds one resend per context, so the resends behind
       it wait in the reader until it is picked, whatever their own gates.
       Meanwhile the heads of their classes are picked ahead of them, and
       they are not sent when their gates next allow.
     - Fixed. The scheduler holds one resend per class, and no frame of a
       class is picked from its queue while a resend of the class is held
       or waits in the reader (Early end at a gate close, reviewed in Class
       order review).
     - ``egr_share`` unit test, phase of resends held per class, and ``make
       top TEST=ends_resend_per_class`` on the three builds.
   * - ECB-03
     - Medium
     - An express frame picked during the drop after a hand-back, while
       its reader still closes the handed-back frame, starts its path to
       the wire behind the close and can start after its P.
     - Fixed. The reader refuses a pick while it owes a close, which it
       makes at most 12 cycles after the end (assertion
       ``close_in_bound``). A pick made before the end is known still has
       the projected end of the handed-back frame in its P.
     - ``egr_share`` unit test (assertion ``close_in_bound``), ``make top
       TEST=gate_handback_resend`` with ``start_by_projection``, and the
       top-level tests of the hand-back written from the specification.
   * - ECB-04
     - Medium
     - The P given for a preemptable resend left out a preemptable frame
       picked behind the ended one.
     - Not a fault of the design, whose P of a preemptable frame always
       includes the end of every preemptable frame picked before it. The
       specification said otherwise and now refers to the rule of
       Preemption contexts. The scheduler's assertion
       ``pre_start_by_projection`` holds every first mPacket's Start to
       its P.
     - The ``pe_*`` top-level tests with the assertion on.
   * - ECB-05
     - Low
     - A soft reset with resends waiting had no stated count or release.
     - Fixed in the specification (Early end at a gate close): they are
       released with the frame being sent, counted as no drop, before
       ``IN_RESET`` reads 1. The reader's flush releases them one a cycle
       and the scheduler offers its held one back as a pick.
     - ``egr_share`` unit test, soft reset phase, which now gives back the
       held resend of each context. No top-level test counts the drops.

FRER lanes review
-----------------

The change splits FRER into a header lane and an outcome lane, takes
messages that change only their own record beside the lanes, keeps two
cut-through commits per context in frame order, holds a kept record's
release only for its own commit, counts a kept record's wait from the
frame's last word and adds the ``ROGUE_AHEAD`` bit. It was reviewed from
the specification and the design note before its RTL. The commit queue,
the release rule, the alternating issue of commits and messages, the side
take of the end of a frame that ended bad and the ``ROGUE_AHEAD`` bit were
built in this release, and so were the lanes, the other side takes and
the record count. The wait from the last word was not (see the known
issues).

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - FLC-01
     - High
     - Three records in flight per context are too few once ends and done
       messages wait up to 96 cycles each. Back-to-back 64-byte frames
       leave frame k in flight until its done message is taken, about 195
       cycles after its last word, when the header of k + 3 arrives, and a
       parked copy given up behind a kept partner keeps the frame behind
       it in flight for about 358 cycles. The fourth header is discarded
       and a number lost on one path only goes missing.
     - The specification sizes the records in flight from the frames the
       writer holds (9 on a port context, 6 on the CPU context, 15 with
       the kept records of an express context), so a header lacks a record
       only when its writer overflows. The RTL has these counts.
     - ``make unit U=frer``, phase with 9 frames of a port context and 6
       of the CPU context in flight, and ``make top TEST=frer_load_pairs``
       on the 8- and 16-port builds.
   * - FLC-02
     - Medium
     - The wait bound counts one message per context, but a context could
       present its done message and its next end at once and wait two
       rounds.
     - No change to the bound. A context presents one message at a time
       (the writer sends the next end only after the done message is
       taken), which the specification now states.
     - None. No test measures the waits, because the lanes were not
       built.
   * - FLC-03
     - High
     - Under the restart rule a stray number 32,767 ahead (history 32)
       restarts the window so far that a late copy of a number of the old
       window, up to L - 1 behind, lies ahead of the new window modulo
       65,536, passes again and restarts the window back. Numbers are
       delivered twice.
     - Fixed. Under the restart rule a number 32,768 - L or more ahead is
       rogue, so the farthest restart leaves every number of the old
       window behind the new one.
     - ``make unit U=frer`` on the three builds, ``case_stray_half``
       (strays 32,767 and 32,768 - L ahead with the other path lagging by
       L - 1, under both rules, and the farthest restart). It fails with
       the old limit.
   * - FLC-04
     - Medium
     - Runts at the shortest gap make a header every 13 cycles a port, so
       on more than 13 ports (or 13 runt ports beside RECOVER traffic)
       headers arrive faster than one a cycle, and the lookup RAMs have no
       cycle left for learning, aging, CPU commands and meter charges.
     - Not fixed in FRER, which takes what the header pipeline issues. The
       specification states the limit, and the header pipeline's rule for
       more than one header a cycle is listed in the known issues.
     - None.
   * - FLC-05
     - Medium
     - The header lane owns the SPLIT numbers and its discard counts, which
       the outcome lane's row write cannot reset, so a header right after
       a row write draws the old number.
     - The row carries a generation that a write flips, and the header
       lane restarts the number and its count when it sees a new one.
     - None for a header in the cycle of the write. ``make top
       TEST=frer_split`` checks numbers from 0 after a row write.
   * - FLC-06
     - Medium
     - A soft reset of the ingress port that cleared its kept records or
       queued commits would drop a good cut-through commit, and the other
       path's copy would then pass a second time.
     - No change in the RTL, which resets neither with a port. The
       specification now states that a port's soft reset leaves FRER's
       records and commits alone.
     - ``make top TEST=frer_ct_reset_aside`` covers one reset time. The
       sweep of reset times from the last word on was not written.

The cases the change note named as risky were also worked with the new
tests of ``make unit U=frer``: two commits of one slot of a context that
wait through a header flood longer than the wait, each with a record kept
(``case_commits_wait_burst``, which loses the first commit with a queue
that replaces), and a kept record whose own commit never comes while
commits of other frames stream through the queue in every cycle
(``case_release_beside_commits``, which fails under the old rule that held
every release while any commit waited, FHH-04).

Class order review
------------------

Two changes that keep the frame order of a class were reviewed from the
interface specification and a change note, without the RTL. In the first,
cut-through permission also refuses a copy while an earlier frame of the
same ingress context and class has a stored copy to the same port that is
not yet enqueued (condition 6 of Permission). In the second, the scheduler
holds one resend per class instead of one per context, and no frame of a
class is picked from its queue while a resend of the class is held or
waits in the reader (Early end at a gate close).

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - CTO-01
     - Medium
     - On the 16-port build a class 6 frame of 1,518 bytes is stored behind
       a busy port, and 64-byte frames of the same context and class follow
       at the shortest gap. Each next decision comes before the frame ahead
       of it is enqueued, so every later copy is stored, although the port
       is idle with its gate open. Cut-through latency then exceeds 1.0 us
       for as long as the burst lasts.
     - Answered in the specification. The hold keeps the order, and a copy
       behind an earlier stored copy of its context and class must leave
       after it, so no design can give it the target. Start time now says
       that the port counts as idle for a copy only when no such stored copy
       is still to be sent, and that the target applies again to the first
       copy decided after the stored copies have left. Listed in the known
       issues as a limit of the target.
     - ``make top TEST=ct_order_after_stored`` on the 8- and 16-port builds:
       a 1,518-byte frame stored behind a busy port, bursts of 64-byte
       frames of its context and class at the shortest gap, and pauses. The
       order holds and the first frame after every pause cuts through within
       1.0 us.
   * - CTO-02
     - Medium
     - A frame whose earlier frame of the same context and class is still
       closing can be stored or cut through depending on a close time that
       the specification only bounds, with no change at the egress port, so
       the reference model cannot tell which outcome is right.
     - Open. The model's free-outcome rule does not cover this case.
       Listed under verification gaps.
     - None.
   * - CTO-03
     - Low
     - A stored copy that is refused at its enqueue (``DropQueueFull``)
       while the frame's other copies are admitted is never enqueued, so the
       wording "until the copy is enqueued" would hold the port for ever.
     - Fixed in the specification: the copy counts until its enqueue is
       answered, admitted or not. The writer already clears it at the
       answer.
     - ``buf_path`` unit test, which checks the writer's held copies
       against its model.
   * - CTO-04
     - Medium
     - If the writer stopped showing a stored copy before the class queue
       showed it queued, a later frame could cut through in the gap.
     - No change. The writer shows the copy until the cycle after its
       enqueue is answered, when the class queue already shows it, and the
       permission adds its own last three decisions. No assertion checks
       the hand-off.
     - ``ct_permit`` unit test, phase that offers the next frame one to
       five cycles after a stored one.
   * - CTO-05
     - Low
     - On a merge-capable port a class c frame on the preemptable context
       is still closing when a class c frame on the express context cuts
       through, so order holds per ingress context, not per ingress port.
     - Open, and so before the change. Listed in the known issues.
     - None.
   * - RPC-01
     - High
     - Two frames of one class are picked, the first is handed back at a
       swap, and the second, checked again at its Start, still fits and is
       sent before the first one's resend.
     - Fixed for both contexts. The scheduler hands an express frame back
       at its Start while a resend of its class is held or a reader shows
       one. A held resend picked again is handed back only while one of its
       class picked again before it waits. A reader shows the class of a
       frame it still closes, and refuses picks in the cycle in which a cut
       end is reported too. The scheduler names the same classes for the
       next preemptable frame to enter the merge sublayer, taking that
       frame's own pick to tell a held resend picked again, and the merge
       sublayer refuses the frame at its first word as one whose gate is
       shut.
     - ``egr_sched`` unit test, phase of a frame whose class has an older
       frame to resend at its Start, which fails with the rule taken out,
       and phase of preemptable frames picked behind an early end of their
       class, which finds 19 first words out of class order with the
       preemptable rule taken out. ``egr_share`` unit test, class order
       check of the phase of resends held per class, which now also flags
       a pick in the cycle of the report. Top-level case
       ``ends_preemptable_order`` on the 8- and 16-port builds, in which
       six of 16 rounds sent the second frame ahead of the first one's
       resend on the 8-port build before the change.
   * - RPC-02
     - High
     - A resend of class 5 is picked again and the class's held place is
       refilled by a younger resend. The older frame is then ended again at
       a second swap and joins the reader behind it, so the younger one
       leaves first.
     - Fixed. A held resend picked again and cut again is offered ahead of
       the resends of its class that were not picked again, and the readers
       show its class to the scheduler while it waits in the reader and
       while the scheduler holds it again. The scheduler hands back at its
       Start a younger resend of the class picked again meanwhile, which
       then joins the reader's resends as an ordinary one. After an ``EXPRESS_MASK`` change the resends of one class in the two
       readers are still taken express first, whatever their age.
     - ``egr_share`` unit test, phase of a resend cut a second time, which
       finds three whole ends out of class order in each context with the
       old reader, and the class order check of the phase of resends held
       per class. Top-level case ``order_resend_ended_twice`` on the 8- and
       16-port builds, which failed while a reader stopped showing the class
       once the older resend was held again.
   * - RPC-03
     - Medium
     - Between a cut end and the frame joining the reader's resends, a
       cut-through decision of the same class could pass condition 6.
     - Fixed. The reader marks the class of a cut frame about to join its
       resends (``resend_classes``), and the scheduler counts that class as
       waiting for cut-through and for its shaper, and picks nothing of it.
     - ``egr_share`` unit test, phase of resends held per class. No
       top-level sweep around the hand-back was written.
   * - RPC-04
     - Medium
     - Six kept resends of classes whose gates stay shut after a swap keep
       the context from picking class 7, which is open.
     - Fixed in the specification and the reader. The resends that the
       scheduler holds no longer count among a reader's six kept frames, so
       a held resend holds back only its own class. A context still picks
       only held resends while its reader keeps six resends, each behind a
       held resend of its class. No drop rule was added.
     - ``egr_share`` unit test, phase in which six resends of a shut class
       1 wait and four class 0 frames must still leave, which none does
       with the old reader. ``make top TEST=ends_resend_per_class``.
   * - RPC-05
     - Low
     - A soft reset must also end the stop of picks of the classes whose
       resends are released.
     - The scheduler gives back every held resend on a soft reset, and the
       reader's flush empties its resends. Not checked separately.
     - ``egr_share`` unit test, soft reset phase.
   * - RPC-06
     - Low
     - "A class whose resend waits in a reader is not read ahead" can be
       read as barring the read-ahead of the held resend itself.
     - Open, wording only. The held resend is read ahead in place of the
       head of its class.
     - ``egr_sched`` unit test, phase of the held express resend against
       the 400 ns lead.

A cut-through copy ended early at a swap holds no cells and cannot be sent
again. The reviewer noted it outside both changes, and it was not worked.

Preemptable start review
------------------------

A change to Preemption contexts was reviewed from the interface
specification and the change alone. No preemptable mPacket, first or
continuation, begins in the merge sublayer while an express frame picked
for the port or a cut-through copy claimed for it has not sent its Start.
An express frame's P counts a preemptable mPacket once it has begun in the
merge sublayer, and every bound of a preemptable Start also waits for P plus
span of each express frame picked before the Start.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - PCR-01
     - High
     - 64-byte express frames every 800 ns, each picked before the express
       frame ahead of it ends. Some express pick always waits for its Start,
       so a picked preemptable frame never begins, although the line is idle
       for 128 ns of every period.
     - Open. The hold is what lets an express frame start by its P, which
       is the fault this change mends. The specification now states that a
       preemptable frame's wait has no bound under express load. Resumes
       had the same property before the change. Listed in the known issues.
     - None.
   * - PCR-02
     - High
     - An express frame handed back before its Start never sends it, so by
       the wording a preemptable frame picked behind it waits until the
       resend.
     - The scheduler already ended the wait at a hand-back and at a soft
       reset. The specification now says so, and that the line-busy time
       after the hand-back takes its place.
     - ``egr_sched`` unit test, phase of the hand-back and soft reset.
   * - PCR-03
     - High
     - A cut-through copy claimed after a preemptable pick holds the
       preemptable start, but the Start bound names only express frames
       picked, so the preemptable frame can start 13 us past its bound.
     - The bound already waited for the express line's projection, which
       holds each claim's end. The specification now counts a claimed copy
       as an express frame picked in its claim cycle, ending at P + W + gap.
     - ``egr_sched`` unit test, phase of a claim between a preemptable
       pick and its Start.
   * - PCR-04
     - High
     - An unsplittable preemptable mPacket begins in cycle t, and a
       cut-through claim decided in cycle t + 1 does not see it, so the copy
       overruns and is stomped.
     - Fixed for claims decided in the four cycles after the begin, which
       are refused, and a claim that has just landed holds preemptable
       starts. Condition 8 of Permission lists what it counts. A claim
       decided in the cycle of the begin itself is still open and listed.
     - ``egr_sched`` unit test, claim phase (fails 5 checks before the
       fix).
   * - PCR-05
     - Medium
     - With ``PREEMPT_EN`` cleared while a frame is suspended, a stream of
       cut-through copies bypasses the limit of three express frames, so
       the frame never resumes.
     - Fixed. Claims count toward the three, and condition 6 also refuses a
       copy of a class that the preemptable context still holds.
     - ``egr_sched`` unit test, claim phase.
   * - PCR-06
     - Medium
     - An express pick 12.5 ns after a preemptable head's pick on an idle
       port makes the head start after 900 ns, which fails the second check
       of Guard band.
     - Specification only. That check now lets an express pick or claim
       made before the head begins move the head's bound.
     - None.
   * - PCR-07
     - Medium
     - Two preemptable mPackets can be on the line at once, so "the
       preemptable mPacket on the line" is ambiguous.
     - Specification only. The text names the last preemptable mPacket
       that has begun in the merge sublayer, which is what the fragment end
       of the merge sublayer transmitter gives.
     - None.
   * - PCR-08
     - Medium
     - After an express frame picked before a preemptable one is ended
       early, its drop can end up to about 80 ns after its projected end, so
       the preemptable bound P + span can be short.
     - Open. The scheduler waits for the projected end, and the drop was not
       shown to end before it. Listed in the known issues.
     - None.
   * - PCR-09
     - Medium
     - A first mPacket that fitted at its pick is held about 950 ns by an
       express pick and no longer fits. Its fate is not stated.
     - Specification only. The frame starts without a new fit check and is
       ended early before its close by the gate rule.
     - ``egr_sched`` unit test, phase of a frame held past its fit (ended
       176 ns before its close on the three builds).
   * - PCR-10
     - Low
     - Wording: "starts or resumes" for the pick lockout, Preemption and
       resume naming only continuations, "these two bounds" and "each of the
       three bounds".
     - Mended in the text.
     - None.

Spare cell review
-----------------

A change to Buffer admission was reviewed from the interface specification
and the change alone. A port context keeps the cell of a frame that ends
bad while it holds only its first cell, and is not charged to a class, as
its spare for its next frame, so such a frame takes no cell grant, no
frame-table row and no release. A shed frame with no cell leaves the
closing queue without entering the end queue. The findings reached the
integration after the RTL was built. SPC-01 and SPC-03 were later checked
against the RTL with the tests named below and found not to be faults,
SPC-05 was mended in the text, SPC-02 and SPC-04 were mended in the
specification and the RTL, and SPC-06 is open.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - SPC-01
     - High
     - A 40-byte runt whose decision comes about 12 cycles after its last
       word holds one uncharged cell at its end, which becomes the spare.
       The decision then charges the cell to its class, and no release
       follows, so the class count drifts up with every such runt.
     - Not a fault. The writer asks for a class charge only while the
       frame is live and has not been seen to end bad, and the capture that
       keeps the cell as the spare also ends the frame's live state, so a
       decision that comes later charges nothing. A frame charged before it
       ended bad does not keep its cell. Buffer admission now says that a
       frame that ended bad before its decision came is not charged.
     - ``buf_path`` unit test, phase of 40-byte runts decided 4 to 16
       cycles after their last word, and the top-level case
       ``buf_runt_class`` (48 runts of one class, after which a reserve of
       4 cells admits exactly four one-cell frames), on the three builds.
       Every phase of ``buf_path`` ends with every class count at zero.
       With a deliberate fault on a copy of the writer that leaves a kept
       runt live, both fail.
   * - SPC-02
     - High
     - On the 16-port build three good frames fill the end queue behind a
       frame whose FRER messages wait their full bounds, and 5-byte runts
       every 13 cycles then fill the closing queue behind the third.
     - Mended. The end queue of a port context now holds every frame that
       carries a decision and ends while the frame at the end stage waits,
       with its FRER messages at their bounds: 1 + floor((C + H) / 26)
       frames, 6, 11 and 20 on the three builds (Buffer admission). A shed
       frame that ends in its first beat while its first-cell request has
       not yet been presented gives the request up and leaves no closing
       end, so runts add at most one closing end and one cell slot while a
       request waits, and a second closing end for one cycle. The records
       that FRER keeps for frames in flight were sized for an end queue of
       3 and are listed in the known issues.
     - ``buf_path`` unit test on the three builds: the phase of 24-byte
       frames that end bad about 27 cycles apart behind FRER frames whose
       end and done messages each wait their full bound held at most 4, 5
       and 10 ended frames, and the phase of 5-byte runts at the shortest
       gap whose first-cell requests wait three rounds of the contexts (21,
       51 and 99 cycles) kept at most one closing end of a runt, two for
       one cycle. On the RTL before the mend the first phase failed
       ``end_queue_room`` on the three builds, and the second kept two
       closing ends of runts for more than a cycle on the 3-port build and
       lost words (``port_never_waits``) on the 16-port build.
   * - SPC-03
     - Medium
     - A runt whose cell request is still waiting when a second runt of
       the context starts leaves two cells that could become spares, and
       the text does not say how the surplus cell is released.
     - Not a fault. No cell can be granted to the second runt before the
       first runt's, and the first runt is captured in the cycle after its
       grant, so its cell becomes the spare and the second runt starts in
       it at once. A context that holds a spare never asks for a first
       cell, so no surplus cell arises. The rule is stated in Buffer
       admission.
     - ``buf_path`` unit test, phase of runs of 5-byte shed runts at the
       shortest gap whose first-cell grants the testbench holds 16 to 26
       cycles (21 on the 3-port build), so that the next runt starts while
       the request waits. Every cycle checks that no context with a spare
       asks for a first cell and that the cell manager counts exactly the
       spares the writers hold, and no cell is missing after the phase.
   * - SPC-04
     - Medium
     - A port that receives one runt and then goes quiet keeps its spare
       until ``rst_n``, and no register shows spares, so a class can be
       refused while ``SW_FREE_CELLS`` is not zero.
     - Mended. ``SW_SPARE_CELLS`` shows the spares, which
       ``SW_FREE_CELLS`` still counts as free, so a request is refused for
       want of a free cell only while ``SW_FREE_CELLS`` is at most
       ``SW_SPARE_CELLS``. A soft reset of the port gives its contexts'
       spares back to the free list before ``IN_RESET`` reads 1, and the
       Resets table no longer lists them among what it keeps.
     - ``buf_path`` unit test on the three builds, phase of a runt as the
       last frame of every port context followed by a soft reset of port 1:
       the spare count equals the spares the writers hold, and the soft
       reset gives back the port's spares, whose cells reach the free list.
       On the RTL before the mend the spares stayed. The ``cell_mgr`` unit
       test gives a spare back by a row of ``SparePort`` and checks the
       spare count and the free list, and the ``regs`` unit test reads
       ``SW_SPARE_CELLS``.
   * - SPC-05
     - Medium
     - Port soft reset keeps spares, but the Resets table does not list
       them among what a soft reset keeps.
     - Mended in the text at first, by listing the spare cells among what a
       soft reset keeps. With SPC-04 a soft reset now gives them back, and
       the Resets table says so.
     - None. Read from the RTL.
   * - SPC-06
     - Low
     - Wording of the grant rule, the order of a spare start against the
       grants of the same cycle, and the frame-table row of a frame that
       starts in the spare.
     - Open, wording.
     - None.

48-bit seconds and FRER commit review
-------------------------------------

Two changes were reviewed from the interface specification and the changes
alone. In the first, the seconds count modulo 2^48, and base and change
times are judged against the time by their 48-bit seconds, up to 2^47 s
either way. In the second, the FRER end message carries the cycles elapsed
since the frame's last word, a kept record's wait is timed from that word,
and a cut-through commit names its frame's stream as well as its context,
slot and number.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - TBW-01
     - Medium
     - A load leaves the time just under 2^47 s from a running list's S0
       with a cycle of 77,777 ns. Ten seconds later a step of 1 ns reads
       the distance as negative and places the list 31,079 ns off its
       phase.
     - Open. Listed in the known issues.
     - None.
   * - TBW-02
     - Medium
     - A commit with base 20 s at 10 s, then a load to 2^47 + 21 s. The
       base now reads as almost 2^47 s ahead, and no register withdraws the
       pending commit.
     - Open. Listed in the known issues.
     - None.
   * - TBW-03
     - Low
     - The extremes of "2^47 s" ahead and behind are off by up to one
       second in the text.
     - Open, wording.
     - None.
   * - TBW-04
     - Low
     - "The low 32 bits of the time" does not say that it means the linear
       nanoseconds, whose low bits run on across the wrap because 2^48 s is
       a multiple of 2^32 ns.
     - Open, wording.
     - None.
   * - TBW-05
     - Low
     - The swap time, the multiple of T and the receive and transmit stamps
       do not say that their seconds carry and borrow modulo 2^48.
     - Open, wording.
     - ``make top TEST=time_seconds_wrap`` checks stamps across the wrap.
   * - TBW-06
     - Low
     - The driver call ``ptp_step`` says that a load is carried out as a
       step by the difference, which TB_STEP cannot hold for far loads.
     - Open, wording.
     - None.
   * - TBW-07
     - Medium
     - An old cycle that starts while a commit with a passed base is still
       being resolved can start less than the extension before the S0 that
       the resolution then gives. Not introduced by the change.
     - Open. Listed in the known issues.
     - None.
   * - FCT-01
     - High
     - Seven 64-byte frames of one express context at an 8-byte gap, each
       ending good but refused, keep seven records together, because six
       frame spacings (307 cycles) are shorter than the kept record's wait
       of 292 cycles plus its release (317 cycles).
     - Fixed. The wait is 192 cycles. A trace of
       ``frer_slot_report_after_done`` with that wait, in Verilator and in
       the simulator, showed that the failure of ``cut_within_wait`` came
       from the assertion: F3's copy reported 66 cycles after its last word
       and found no record because F3's done message had committed it, and
       the assertion matched the report to F1's expired record by number
       alone, although F1 belongs to another stream. The assertion now
       compares stream, slot and number. The path from the last word to the
       commit queue is 92 cycles on every build (delay line 64, egress FIFO
       24, a pushed tag 3, egress register 1), and a commit executes within
       127, 159 and 191 cycles on the 3-, 8- and 16-port builds. A kept
       record is gone within 198, 204 and 220 cycles, and six spacings of
       the shortest good frames take 251.52 cycles. FRER and cut-through
       gives the steps.
     - ``frer`` unit test, phase of seven truncated frames 41.92 cycles
       apart followed by a whole ring of headers (fails on the 292-cycle
       wait).
   * - FCT-02
     - High
     - A parked copy of the same stream and number can share context and
       slot with a kept record that cuts through, so a commit matched on
       the four fields could reach the parked copy.
     - No change. The RTL matches a commit only to a record that is
       accepted and marked as cutting through, which a parked copy never
       is (read in the RTL).
     - None in the suite.
   * - FCT-03
     - Low
     - The rule of Copies and records leaves out that a record whose wait
       has run out is released.
     - Mended in the text.
     - None.
   * - FCT-04
     - Low
     - A frame over its stream's max SDU is kept for its whole wait,
       although no cut-through copy of it can commit.
     - Fixed. The writer sets ``over_sdu`` in the end message, and FRER
       gives such a record no wait, so it is released at its end.
     - ``frer`` unit test, phase of frames over max SDU with a parked copy
       and seven such frames at the shortest spacing (fails before the
       change). Top-level case ``frer_over_sdu_parked``, written from the
       specification, which failed in all four rounds before the change
       and passes after.
   * - FCT-05
     - Medium
     - After a row write, the commit of a record from before it restarts
       the window of the new stream far from its numbers.
     - Fixed. A row write marks the records of its stream as belonging to
       the old stream. They are no partners of later records, their done
       messages and cut-through commits commit nothing, and a good end of
       one is discarded when the new stream has committed its number
       (Copies and records).
     - ``frer`` unit test, phase of commits of copies from before a row
       write, and the take-any phase (both fail before the change).
       Top-level case ``frer_row_write_commit``, written from the
       specification, which failed in every round before the change and
       passes after.
   * - FCT-06
     - Low
     - A truncated end can hold its context's end stage for 401 cycles on
       the 16-port build, and the text does not say what the writer does
       when its queues fill meanwhile.
     - Open, wording.
     - None.

Guard band closes and soft reset drop review
--------------------------------------------

Two changes were reviewed from the interface specification and the
descriptions of the changes alone, after their RTL was built. In the first,
the guard band keeps the next sixteen closes that its walker has passed for
every class it does not track, and a class that opens takes its bound from
them, with a rescan only behind a lost close. In the second, an egress
reader counts every copy it releases in a soft reset as ``DropSoftReset``,
except the frame on the wire and frames already ended whole. The integrator
checked GQC-01 to GQC-04 against the RTL of the guard band and its scanner,
and GQC-05 to GQC-08 were answered from the RTL with the refill of the queues
of closes. SRD-01 to SRD-05 and SRD-08 were run, without reading the RTL, as
top-level sweeps of a port's soft reset over the moment of each finding, 41
steps a cycle apart with one frame set a step. Each step checks that every
frame for the port left whole once and is counted in ``TX_FRAMES``, or was
being sent and is counted nowhere, or is counted once as a drop. SRD-01,
SRD-05 to SRD-08 and the failures of the sweeps were later checked against
the RTL of the readers, the merge sublayer, the MAC, cut-through egress and
the CPU port, and the faults found were mended.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - GQC-01
     - High
     - A step of -151 us, +2^32 ns or +3 s leaves bounds and queued closes
       of the old timeline, so a bound can lie after the true close.
     - No change. At the apply of a step the guard band takes every bound
       from the new timeline and empties every queue of closes (read in
       the RTL).
     - None beyond the existing step cases.
   * - GQC-02
     - High
     - A commit resolved 16.2 to 20.48 us before S0, after the walker has
       passed S0 on the old list, leaves queued closes and bounds of the
       old list beyond S0.
     - No change. An arriving swap cuts every bound back to its change
       time, and the walker's restart in the next cycle empties every
       queue, with no opening judged from the queues in either cycle
       (read in the RTL).
     - None beyond the existing swap cases.
   * - GQC-03
     - High
     - Closes lost while the queue was full, then the queue drains before
       the class opens, so no queued close carries the mark and the
       walker's end would be taken as the bound.
     - No change. The lost state of a class stays set until a close is
       queued again, and while it is set an opening never takes its bound
       from the walker and falls back to the rescan (read in the RTL).
     - None.
   * - GQC-04
     - High
     - A read issued in the cycle a scanner is stopped returns a cycle
       later and could be taken as the first row of the next scan.
     - No change. Every read carries the scanner's epoch, which a stop or
       a load advances, so a row read before the stop is dropped whenever
       it returns (read in the RTL).
     - Assertion ``nothing_after_stop`` of the scanner.
   * - GQC-05
     - Medium
     - Pops of passed closes and the fit compare across the wrap of the
       32-bit list time.
     - No fault. The walker and the rescan read only entries that start
       before the walker's end, at most 20,480 ns ahead, and a close leaves
       its queue in the cycle after the time reaches it. Closes are now kept
       as their low 16 bits and compared with those of the time, which is
       exact within 32,768 ns either way. The last close queued, which the
       refill compares, is forgotten when its queue empties, so it never
       ages to 2^31 ns. An open class's bound lies at most 2^30 ns ahead
       (no list) or an entry of up to 2^29 ns past the walker, within the
       signed compare of the fit (read in the RTL).
     - ``make unit U=gate_engine``, phases across the wrap of the seconds
       and steps of 2^62 ns and more.
   * - GQC-06
     - Medium
     - In the cycle a class opens its ``open_until`` still holds the old
       bound, which after a near swap can lie far ahead.
     - No fault. A closed class keeps as its bound its last close, the
       change time to which an arriving swap cut every later bound, or the
       next event written at a step's apply, all at or before the event at
       which it opens, so no head fits in the opening cycle (read in the
       RTL). Guard band now states the cycle from which the bound holds.
     - ``make unit U=gate_engine`` checks the bound from the cycle after
       each opening.
   * - GQC-07
     - Medium
     - The rescan's handover could clear the lost state, so a later
       opening takes a queued close beyond a lost one.
     - No fault before this release: the handover left the lost state
       alone (read in the RTL). The rescan now refills the queues, and its
       handover clears the lost state only of a class that it served from
       the tracker's next entry to the walker without finding its queue
       full, so every close up to the walker is queued.
     - Busy lists phase of ``make unit U=gate_engine``.
   * - GQC-08
     - Medium
     - No check that the bound is never later than the true close after a
       lost close, a swap, a step or the wrap.
     - Done. ``make unit U=gate_engine`` compares every open class's bound
       with the model's next close in every cycle of every phase, swaps,
       steps and the wraps included, and a new phase checks the exact
       bound from the cycle after each opening on lists whose busy classes
       close 30 to 100 times in the walker's span.
     - ``make unit U=gate_engine`` on the three builds.
   * - GQC-09
     - Low
     - The stream gate engine keeps closes for sixteen gates, which no fit
       rule reads.
     - Open.
     - None.
   * - GQC-10
     - Low
     - The area figures of the known issues use different builds and
       targets.
     - Open, wording.
     - None.
   * - SRD-01
     - Medium
     - A preemptable frame whose first word reached the MAC but whose Start
       never leaves is counted nowhere.
     - Done. Port soft reset now says that the frame being sent is the
       frame whose Start has left, for a preemptable frame the Start of
       its first mPacket. The reader took a preemptable frame as on the
       wire when the MAC took its first word, which the MAC also does when
       it drops the first mPacket of an ended frame, and it missed a frame
       whose SMD-S had left but whose first data word the reset's Error
       word replaced. It now follows the MAC's Start of the first mPacket.
     - ``make top TEST=reset_sweep_pe_start`` (a 64-byte preemptable
       frame alone) and ``reset_sweep_pe_behind`` (the same frame behind a
       64-byte express frame) sweep the reset over the frame's delimiter.
       Both failed in steps 2 to 4 of 41 before the change, where the frame
       whose SMD-S had left was counted as ``DropSoftReset``, and both
       pass after it. A frame whose first word reached the MAC without its
       Start was not seen in these sweeps.
   * - SRD-02
     - Medium
     - A short preemptable frame whose end the merge sublayer reported
       before the MAC started it is counted in ``TX_FRAMES`` though a soft
       reset keeps it off the wire.
     - Open. Not checked against the RTL.
     - The sweeps of SRD-01. ``TX_FRAMES`` moved only for preemptable
       frames that left whole, so the finding was not seen for 64-byte
       frames. The express frame ahead of the preemptable one was counted
       in ``TX_FRAMES`` when the reset's Error word took the place of its
       Terminate, as in SRD-08, and is counted nowhere since that was
       mended.
   * - SRD-03
     - Medium
     - A frame ended early whose cut end has not yet reached its reader is
       taken as the frame being sent, so it is counted neither as sent nor
       as a drop.
     - Open. Not checked against the RTL.
     - ``make top TEST=reset_sweep_gate_end`` passes. A 1,522-byte frame
       ended by a late swap was counted once as ``DropSoftReset`` when the
       gate's Error word came first, and nowhere when the reset's came
       first. The finding was not seen.
   * - SRD-04
     - Medium
     - A preemptable frame suspended by an express frame that is on the
       wire at the reset, so two frames are taken as being sent.
     - Open, wording. The specification names one frame being sent.
     - ``make top TEST=reset_sweep_suspended`` passes. Whenever the
       express frame that split a 1,500-byte preemptable frame was on the
       wire at the reset, both frames were counted nowhere and the queued
       frame once as ``DropSoftReset``, as Ending a frame early states.
   * - SRD-05
     - Medium
     - A cut-through copy claimed but not yet started at the reset.
     - Done. Cut-through egress dropped such a copy wherever it was, from
       its arm queue to the MAC, and counted it nowhere. It now follows
       every copy decided for its port until the copy's Start leaves the
       wire or the MAC withdraws it, and counts each copy left at a soft
       reset as ``DropSoftReset`` at the port, one a cycle. ``IN_RESET``
       waits for those counts. The CPU port has no cut-through egress, and
       a cut-through copy is never held as a resend, because it holds no
       cells, so neither has this path.
     - ``make top TEST=reset_sweep_ct_claim`` failed in 19 of 41 steps
       before the change (a copy whose delimiter was due 2 to 20 cycles
       after the reset's Error word was counted nowhere) and passes after
       it. The phase "soft reset over copies on their way" of ``make unit
       U=ct_egress`` resets 80 times over one or two copies and checks the
       drops against the copies armed and started.
   * - SRD-06
     - Low
     - No bound is given on the flush against a pick in flight or the
       hand-back of held resends.
     - No fault in the counts, open for a time bound. Read in the RTL: the
       scheduler makes no pick in a cycle of the reset, so a pick in flight
       was taken by the reader before it and is released and counted by
       the reader's flush. Held resends are handed back one a cycle and
       released and counted there too, and ``IN_RESET`` waits for them
       through the copies that the port's reader holds. Port soft reset
       now states this order. No bound in cycles is given, because the
       releases share the cell manager's release path with the other
       ports.
     - ``make top TEST=reset_drops_picked`` sweeps the reset over the pick
       on one stimulus a build, and ``reset_sweep_gate_end`` resets over a
       held resend. Both pass.
   * - SRD-07
     - Low
     - A CPU port packet picked but not yet offered on ``m_tvalid``.
     - Done, wording. Read in the RTL: a packet whose first word has not
       been loaded onto ``m_tdata`` when the reset begins is dropped whole
       on its way from the reader and counted once as ``DropSoftReset`` at
       port N, and a packet whose first word was offered is cut with
       ``tlast``. Port soft reset now says so in place of "the frames
       picked ahead of that packet".
     - ``make top TEST=cpu_soft_reset_drops`` passes.
   * - SRD-08
     - Low
     - A frame sent whole whose end reaches the statistics tap two or more
       cycles after the reset is counted neither as sent nor as a drop.
     - No fault found for a frame sent whole. The tap of a port's transmit
       frames empties its queues one cycle after the reset begins, and the
       MAC reports the end of a whole frame in the cycle after its
       Terminate, so the end is paired before that. A frame whose
       Terminate the Error word replaced was reported whole at its last
       data word and counted in ``TX_FRAMES``. The MAC and the merge
       sublayer now report such a frame whole only once its Terminate has
       left, so it is counted nowhere.
     - ``make top TEST=reset_sweep_frame_end`` on all three builds. Every
       200-byte frame whose Terminate left before the reset's Error word
       was counted once in ``TX_FRAMES``. One whose Terminate the Error
       word replaced was counted in ``TX_FRAMES`` in 3 or 4 steps of 41
       before the change, and nowhere after it. The phase "soft reset at a
       continuation's Terminate" of ``make unit U=mms_tx`` checks that no
       end is reported for a preemptable frame cut there.

Guard band refill, read-ahead, FRER wait, end queue and cut-through limit review
--------------------------------------------------------------------------------

Five changes were reviewed from the interface specification as it stands
and its difference from the last release, and nothing else. No RTL or
testbench was read and nothing was run, so every finding is reasoned from
the text with the specification's own figures. The changes are the refill
of the guard band's queues of closes from the rescan, the read-ahead of
the class that opens at the next change of the list together with the
hold of a preemptable frame behind a resend of its class, the kept FRER
record's wait of 192 cycles with the release of a record over max SDU and
the void commits of records from before a row write, the end queue sized
per build with given-up runt requests and ``SW_SPARE_CELLS``, and the
cut-through limit, padding and idle port.
The wording of NCR-17 was mended. NCR-01, NCR-02, NCR-03, NCR-05, NCR-06
and NCR-09 were mended in the specification and the RTL, each with a unit
test that failed before, and NCR-08 is answered in the specification with a
listed miss. The other findings were not checked against the RTL, have no
test and are listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - NCR-01
     - High
     - Copies and records still gives a port context 1 + 5 + 3 = 9
       records in flight, sized on the old end queue of 3 frames. On the
       16-port build G holds the end queue's head for up to H = 337
       cycles while RECOVER frames with an R-tag, good or ended bad after
       their header, keep arriving behind it. Each makes a record at its
       header, so 20 ended frames, 5 closing frames and the open frame
       need 26 records. The tenth header finds none and a new number is
       discarded as ``DropFrerDuplicate`` and counted nowhere, although
       the writer is within its queues. The records in flight need to
       follow the end queue (12, 17 and 26 a port context).
     - Mended. Copies and records sizes a port context's ring as
       1 + 5 + Q, with Q the ended frames held of Buffer admission, and
       the RTL takes Q from the end queue's own depth function. The CPU
       context keeps 6.
     - ``make unit U=frer`` on the three builds: a parked copy held at
       the end stage with 5 + Q new numbers behind it, and the ring depth
       case at 1 + 5 + Q. Both discarded the tenth header before the
       mend.
   * - NCR-02
     - High
     - The end queue is sized on frames that end bad after their header
       at most once in 26 cycles, a figure that Latency budget derives
       with a 12-byte gap. FRER and cut-through now states that Receive
       does not bound the gap. Frames of 25 bytes with a bad FCS, each
       Start in the word after the previous Terminate and words on the
       25-in-64 schedule, take 9 words (23.04 cycles) each, and byte 17 is
       two words before the end, so the header is taken. The end queue
       then needs 1 + floor((C + H) / 23.04) = 7, 12 and 22 frames against
       6, 11 and 20, and fewer cycles still when the words of a frame that
       does not cut through come faster than the schedule. Buffer
       admission also keeps 53.76 cycles between good frames where FRER
       uses 41.92, and Permission speaks of a shortest receive gap of 8
       bytes. The specification needs one rule for the receive gap.
     - Mended. Receive now gives the one rule: words n apart at least
       n x 2.56 / 1.001 - 2 cycles apart, Idle words included, and no gap
       needed. A frame whose header is taken then takes at least 8
       receive words (21 bytes passed on), and the k-th such frame ends at
       least k x 20.46 - 5.56 cycles after any frame of its port. Buffer
       admission sizes the end queue on that, 1 + floor((C + H + 5.56) /
       20.46) = 8, 14 and 25 frames, and ``gft_end_depth`` follows it.
       Latency budget, Lanes and waits, Permission, FRER and cut-through
       and RAM access budget cite the rule.
     - ``make unit U=buf_path``, phase of bad 21-byte frames 8 receive
       words apart behind FRER frames whose end and done messages wait
       their bound, on the three builds: no close into a full end queue,
       every frame counted once, and the depth checked against the sizing
       of Buffer admission. Only the depth check failed on the earlier
       RTL, because the unit test's end stage stays well inside its bound
       (known issue).
   * - NCR-03
     - High
     - Accepted copy A and parked copy B of s = 100, both made before a
       row write. A ends good and passes against the new state, and its
       done message commits nothing. B is then judged again, finds s not
       committed and passes too, so s leaves the switch twice. Before the
       change A's commit made B a duplicate. When the new stream has
       committed a number below 100 between the write and these ends,
       take-any is already clear, and the promise of Recovery state that
       each number passes at most once while take-any is clear is broken.
       A parked partner of an old record that passed needs to be
       discarded.
     - Mended. Copies and records now has the partner of an old copy
       that passed and was admitted lose the number, so it is discarded
       and counted discarded. When no copy was admitted, it takes the
       accepted role and can pass.
     - ``make unit U=frer`` on the three builds, both cases with a lower
       number committed by the new stream first. Before the mend the
       parked copy passed.
   * - NCR-04
     - Medium
     - The stream filter row of S is written from a max SDU of 1,500 to
       200 while a 1,000-byte accepted copy of s = 40 is received on an
       express context. Its cut-through copy took the old limit at its
       decision, is not truncated and leaves with a good FCS. If the end
       check reads the new limit, the writer marks ``over_sdu``, the
       record is released at the end without a wait, the commit reaching
       the queue up to 92 cycles after the last word finds no record, and a parked copy of 40
       passes at its own good end. The number leaves twice and is counted
       passed once. The specification does not say which max SDU the end
       check and the copy's limit read, and the release without a wait is
       safe only when both read the value of the header.
     - Open.
     - None.
   * - NCR-05
     - Medium
     - A soft reset of port 1 mid-burst, with G at the head of the
       express context's end queue waiting for its done message and ten
       ended RECOVER frames behind it. Port soft reset waits only for the
       frame being received, and FRER keeps the records of the port's
       contexts until their commit, end or expiry. If the contexts are
       held in reset before those frames reach their end stage, no end
       message comes, a parked copy on port 2 waits until it is given up,
       and the records stay taken after the release. The specification
       should say whether the end queue drains before ``IN_RESET`` reads
       1 and how its records end. The deeper queue makes the case likely.
     - Mended. Port soft reset now says that the receiver ignores every
       word from the setting write, that every frame that ended before it
       goes through its end stage with its end and done messages and its
       verdict, and that ``IN_RESET`` reads 1 only once the closing and end
       queues have drained, within (D + 5) x H + C cycles besides the
       waits Buffer admission leaves unbounded. A parked copy waiting at
       the reset is given up, so the drain never waits for another port.
       The writers already waited for the drain. The writer now also marks
       every end urgent while its port is in soft reset.
     - ``make unit U=buf_path``, phase of a soft reset with 3, 4 and 8
       ended RECOVER frames queued behind a FRER frame, on the three
       builds: the writers report idle only with the queues empty and
       every frame counted once, and every end in the reset is urgent. The
       urgency check failed on the earlier RTL. No top-level case was
       run.
   * - NCR-06
     - Medium
     - A row write flips one generation bit. Two writes of a SPLIT row
       with no header between leave the header lane's generation equal to
       the row's, so the next header continues the old numbers instead of
       drawing 0, against the SPLIT mode. For RECOVER the specification
       names no other mark of a record from before a write. A parked copy
       waiting on a 1,522-byte accepted copy lives over 1,000 cycles, far
       longer than two table commands take, and if its record holds the
       same bit it counts as current after the second write and its done
       message commits. The mark and its width need to be stated.
     - Mended. A row write sets a restart bit of its stream, so the next
       SPLIT header draws 0 after any number of writes. A record's mark
       is 2 bits that count the writes since its header up to 2, and a
       record at 2 has no partners, a parked one losing its number.
       Copies and records derives the life of over 1,000 cycles and the
       about 300 writes it can hold.
     - ``make unit U=frer`` on the three builds: two writes with no
       header between, on a SPLIT stream and between the headers and done
       messages of a RECOVER pair. Before the mend the SPLIT numbers went
       on and the assertion ``one_partner`` failed.
   * - NCR-07
     - Medium
     - A preemptable 1,500-byte frame of class 2 is picked 13 us before
       its close, an express burst delays its Start until it no longer
       fits and it is ended early. A swap then gives class 2 windows of
       10 us. The resend needs about 12.1 us and never fits, and
       ``MAX_RESIDENCE`` does not apply to it because it is picked without
       a dequeue. Frames of class 2 already picked behind it are now
       refused at their first word, where they used to leave when the gate
       reopened, and the class is held until a soft reset. Express classes
       already behaved this way. The specification should state the limit
       or give the resend a way out.
     - Open.
     - None.
   * - NCR-08
     - Medium
     - Class 3 is open for the next 1 ms on an idle port. A commit whose
       S0 lies 10 s ahead resolves, and 200 ns later a 1,500-byte frame of
       class 3 arrives. It needs a bound about 12.5 us ahead, but Guard
       band lets the bound lie short for up to 20,480 ns after the commit
       (or after a step, which applies only on idle lines), so the frame
       can wait far beyond the 400 ns of the second check of Guard band.
       Either the check excludes that window or the lag is bounded by a
       stated read rate.
     - Answered in the specification. Guard band now gives the walker's
       read rate, with the walker ahead of admin accesses that have waited
       less than seven cycles, and derives the lag from it. It is about
       2.8 us on a list of 100 ns entries and up to about 110 us on cycles
       of 101 ns with two entries while software writes the admin list. The
       second check of Guard band is not required to hold in those 110 us,
       which is written there and listed as a target missed.
     - None. The figures are derived, not measured.
   * - NCR-09
     - Medium
     - The figure of at most 102 closes a class in 20,480 ns is wrong. A
       list with a cycle time of 113 ns, entry 0 opening class 2 for 100 ns
       and entry 1 closing it for 100 ns, truncates entry 1 to 13 ns, which
       always spans a clock edge and is shown (Running a list). Class 2
       then closes every 113 ns, about 181 times in the reach, and the GCL
       line of RAM access budget (0.125 at 100 ns intervals) rises to 0.22
       a cycle each for the engine and the walker. The specification gives
       no rate for the rescan that refills the queues, so the claim that
       the bound is exact however often a class closes has no figure to
       test against. The change's description speaks of sixteen closes a
       queue where the table gives 32.
     - Mended. The true figure is one close in 101 ns, 203 in the
       20,480 ns (a cycle of 101 ns with a last entry truncated to 1 ns),
       which no queue of 32 holds. The queues of closes and the refill
       are gone. Each class keeps the windows of 601 ns or more that the
       walker passed, at most 37, and Guard band gives the walker's read
       rate and the RAM budget of 0.25 a cycle at cycles of 101 ns. The
       bound is exact from the cycle after every opening in a window of
       601 ns or more, and no frame fits a shorter one.
     - ``make unit U=gate_engine``, phase of long windows next to classes
       that change at every entry, on the 8- and 16-port builds.
   * - NCR-10
     - Medium
     - On the 16-port build every port's list alternates 100 ns entries
       that open class 3 and class 2, both with 1,500-byte frames queued
       that fit no window. No class can go, and the class that opens at
       the next change alternates every 8 cycles, so every express reader
       changes its read-ahead every 8 cycles, 2 frame table reads a cycle
       in all. RAM access budget gives that RAM one read port and counts
       only one read per copy sent, and the first beat waits up to a
       32-cycle wheel for the port's read slot, longer than the window. A
       pick's row read delayed behind read-aheads would start the frame
       after its P. The read-ahead needs a bound on its changes and a line
       in RAM access budget.
     - Open.
     - None.
   * - NCR-11
     - Low
     - "Keeps the read-ahead for one more cycle, until the scheduler shows
       it able to go" reads both as one cycle and as until able to go. A
       class opened for 100 ns whose head never fits would keep the
       reader on it under the second reading, after it has closed again.
     - Open, wording.
     - None.
   * - NCR-12
     - Low
     - ``elapsed`` counts from the last word's entry into the delay line,
       which Latency budget puts two receive words and one or two
       registers after the word was taken (6 to 8 cycles). The last
       words of two good frames can then enter 39.92 cycles apart, and so
       can their expiries. On the 16-port build floor(16 / (1 - 16 /
       39.92)) = 26 cycles, one above the 25 of Lanes and waits, and the
       message wait becomes 141 against 137. The spacing should be taken
       at the delay line or the entry delay stated as fixed.
     - Open.
     - Assertions ``expire_wait_bound`` and ``side_wait_bound`` of FRER.
   * - NCR-13
     - Low
     - The first row of the table of findings at a copy's end does not
       leave out frames over max SDU. An accepted 1,900-byte frame with
       cut-through copies, over its stream's max SDU of 1,500, whose later
       cell is refused is truncated and over max SDU. It matches the first
       row and keeps a 192-cycle wait that FRER and cut-through says it
       does not get.
     - Open, wording.
     - None.
   * - NCR-14
     - Low
     - With L = 4 and R = 10, s = 11 is accepted on path A in a 1,522-byte
       frame, path B passes 12 to 16 and 11 counts as lost, and the reset
       timer fires before A's end. A's commit with take-any sets R = 11
       and the lost count stays. B's 17 then has d = 6 and restarts the
       window, counting 12 to 16 as lost a second time. Records from
       before a row write now commit nothing, but records from before the
       timer still pull R back. This needs a reset time shorter than the
       skew of one frame.
     - Open.
     - None.
   * - NCR-15
     - Low
     - The accepted copy A of s is refused and kept aside for 192 cycles,
       and its cut-through copies fail. The parked copy B ended good, but
       at the shortest gap a second frame behind B starts about 84 cycles
       after B's last word, so B is given up, s is lost and B is counted
       discarded. Under a burst on B's path the rules prefer a cut-through
       commit that may not come over a good stored copy in hand.
     - Open.
     - None.
   * - NCR-16
     - Low
     - ``SW_FREE_CELLS`` and ``SW_SPARE_CELLS`` are two reads. During a
       soft reset a spare can reach the free list between them, so
       software cannot check that no request is refused while free cells
       exceed spares. The give-back is also tied to ``SOFT_RESET`` being
       set, and nothing says what happens to a spare still kept when
       software clears it before ``IN_RESET`` reads 1.
     - Open, wording.
     - None.
   * - NCR-17
     - Low
     - The idle port of the cut-through target needs that no earlier
       frame of the context and class has a stored copy to q "that has not
       been sent". A stored copy dropped as ``DropQueueFull`` or
       ``DropResidence`` is never sent, so read literally the port never
       counts as idle again for that context and class. The wording
       should be a copy that is still to be sent.
     - Mended, wording. Start time now says a stored copy that is still
       to be sent.
     - None.

Records, receive rule and guard band windows review
---------------------------------------------------

Three changes of this release were reviewed from the interface
specification and their difference from it, before their RTL: FRER records
in flight that follow the ingress end queue with a two-bit mark of row
writes, one receive rule with the end queue sized on it and drained at a
port soft reset, and the guard band's windows of 601 ns or more in place of
its closes. No RTL or testbench was read and nothing was run by the
review. The designers answered each finding in the specification or the
RTL before their changes were merged.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Id
     - Severity
     - Failing case
     - Answer
     - Test or run
   * - NRV-01
     - High
     - Copies and records fixed the ended frames of a port context's end
       queue at 6, 11 and 20, while Buffer admission now makes them 8, 14
       and 25. On the 16-port build a context can then hold 1 + 5 + 25 =
       31 frames with a header taken against 26 records, and the 27th
       RECOVER header behind a frame that holds the end stage for 337
       cycles finds no record and is discarded.
     - Mended. Copies and records takes the ended frames held from the row
       of Buffer admission by name, so a port context has 14, 20 and 31
       records, and the RTL sizes its ring from the end queue's own depth
       function.
     - ``make unit U=frer`` on the three builds, the ring depth case at
       1 + 5 + Q.
   * - NRV-02
     - Medium
     - E stood both for the ended frames held (Copies and records) and for
       the wait of an end or done message in H = 8N + 2E + 17 (Buffer
       admission). Taking E from Buffer admission would give 102 records a
       16-port context.
     - Mended, wording. Buffer admission keeps E for the message wait, Port
       soft reset names the depth D, and Copies and records names the row
       it takes.
     - None.
   * - NRV-03
     - Medium
     - Recovery state promised that each number passes at most once while
       take-any is clear, which the change keeps only within one stream
       start. An accepted copy A of 100 in flight across a row write, a
       new copy of 50 that commits, and a new copy C of 100 that finds no
       partner: A passes without a commit and C passes too.
     - Answered in the specification. Recovery state now promises at most
       once among the copies judged between the same two writes of the
       row, and says that a copy judged before a write and passed after it
       can bring its number once more to the new stream.
     - None.
   * - NRV-04
     - Medium
     - An old accepted copy that passes counts nothing while its parked
       partner is counted discarded, and the write also resets the latent
       error base, so with P = 2 and ``DIFFERENCE`` 0 a single old pair
       gives one false latent error.
     - Answered in the specification. Latent error detection now says that
       copies from before a row write shift the balance, and that a
       ``DIFFERENCE`` of a few frames avoids the false alarm.
     - None.
   * - NRV-05
     - Medium
     - A header taken in the cycle of a row write is not placed on either
       side of the write. With H1 two cycles before the write and H2 in
       its cycle, a SPLIT stream could send 0, n + 1, 1, 2.
     - Mended, wording. A header belongs to the new stream when the header
       lane judges it in a later cycle than the one in which the outcome
       lane executes the write, and SPLIT numbers follow the same cut.
     - None.
   * - NRV-06
     - Medium
     - It was not stated whether the pass of an old copy after a write
       restarts the reset timer, or whether counter 5 counts a reset while
       take-any is already set.
     - Mended, wording. A row write restarts the timer, an old copy's pass
       commits nothing and does not restart it, and no reset takes place or
       is counted while take-any is set.
     - None.
   * - NRV-07
     - Low
     - Two writes of one row 4 cycles apart does not follow from two
       ``pclk`` cycles at 50 MHz, which are 3.2 cycles of the core clock.
     - Mended, wording. The figure is 3.2 cycles, because the second
       ``TBL_CMD`` write is refused until ``BUSY`` has cleared, and the
       mark does not depend on it.
     - None.
   * - NRV-08
     - High
     - Port soft reset did not say that the receiver stops taking frames
       when ``SOFT_RESET`` is set. With back-to-back frames on p the
       closing and end queues would keep filling and ``IN_RESET`` would
       never read 1.
     - Mended, wording. Port soft reset now says that the receiver ignores
       every word from the write that sets ``SOFT_RESET``. The RTL already
       did so.
     - None.
   * - NRV-09
     - High
     - A parked copy at the head of p's end queue, waiting for a
       1,522-byte accepted copy on q, is given up only when a second frame
       starts behind it, and none starts during the reset. If q's line
       stops mid-frame, ``IN_RESET`` of p never reads 1, and even in the
       normal case p's reset waits on another port's frame.
     - Mended. The writers mark every end urgent while their port is in
       soft reset, so a waiting parked copy is given up at once and the
       drain never waits for another port.
     - ``make unit U=buf_path``, phase of a soft reset with ended RECOVER
       frames queued, whose urgency check failed on the earlier RTL.
   * - NRV-10
     - Medium
     - "Only the frame being received is aborted" leaves out the reassembly
       that Frame preemption also drops with ``RxAbort``, so two frames can
       be in reception at the reset.
     - Mended, wording. The express frame and an open reassembly are
       aborted.
     - None.
   * - NRV-11
     - Medium
     - The inequality n x 2.56 / 1.001 - 1 asks 19.46 cycles for 8 words,
       while its gloss (a word up to one cycle late) allows 19.
     - Mended, wording. Receive gives one rule with a tolerance of 2,
       n x 2.56 / 1.001 - 2 cycles, and the depths stay 8, 14 and 25.
     - None.
   * - NRV-12
     - Medium
     - A frame ended by the next Start ends 7 words after it, so the rule
       k x 20.46 - 2 fails for the frame after F (15.9 cycles against
       18.46).
     - Mended. The k-th frame ends at least k x 20.46 - 5.56 cycles after
       any frame of its port, which keeps the depths.
     - None.
   * - NRV-13
     - Medium
     - Lanes and waits kept 64-byte frames 21 words apart. With no gap
       they come 19 words apart, so the outcome lane is busy 0.78 of the
       cycles on 16 ports (not 0.72), 0.45 on 8 ports, and the header lane
       takes 0.39 headers a cycle.
     - Mended, wording. Lanes and waits and RAM access budget give the
       figures for 19-word frames.
     - None.
   * - NRV-14
     - Medium
     - The drain of the end queue at a soft reset had no bound for software
       to poll ``IN_RESET`` against (25 frames of 337 cycles on 16 ports
       are 8,425 cycles).
     - Mended, wording. Port soft reset bounds the drain at (D + 5) x H + C
       cycles, 1,406, 3,450 and 10,277, besides the waits that Buffer
       admission leaves unbounded.
     - None.
   * - NRV-15
     - Low
     - Frames with a header taken come at most once in 20.46 cycles only
       on average, since two of them can end 18.46 cycles apart.
     - Mended, wording. Lanes and waits and Latency budget say on
       average.
     - None.
   * - NRV-16
     - Medium
     - The change did not say that kept windows are dropped when a commit
       resolves or a step applies, so a window kept from the old list
       could let a frame run past a close of the new list.
     - Mended, wording. A resolving commit or a step drops every kept
       window and the far window. The RTL already did so.
     - None.
   * - NRV-17
     - Medium
     - A window was not defined across S0 or a cycle end, so a class open
       for 5 us before S0 and 10 us after it could be cut at S0 and a
       1,500-byte frame wait about 4 us.
     - Mended, wording. A window lies on the timeline the gates follow and
       is joined across a cycle end and across S0, as the walker already
       read it.
     - None.
   * - NRV-18
     - Medium
     - The walker gave way to every admin access of the list RAM, so with
       one ``GCL_WRITE`` in 3.2 cycles it needed about 109 ns for each
       101 ns of list and never caught up.
     - Mended. The walker now goes ahead of an admin access that has waited
       less than seven cycles, and Guard band gives the lag with admin
       writes, about 110 us at worst after a commit or step.
     - ``make unit U=gate_engine`` on the three builds. No test drives
       admin writes at that rate.
   * - NRV-19
     - Medium
     - The exclusion from the second check of Guard band depended on the
       walker's position, which a testbench cannot see.
     - Mended, wording. The exclusion is a time: 111 us after the end of
       the ``GCL_COMMIT`` access, or 110 us after a step applies. It is
       listed as a target missed.
     - None.
   * - NRV-20
     - Low
     - The parts of the count of 37 windows do not follow: with 601 ns
       windows and a cycle of 602 ns, 35 begin and 33 end within the
       20,480 ns.
     - Mended, wording. 37 is given as an upper bound, with the point at
       which the walker stops issuing reads.
     - None.
   * - NRV-21
     - Low
     - The first paragraph of Guard band still said ``open_until`` is
       exactly the next close within 16,800 ns, which a window shorter than
       601 ns does not give.
     - Mended, wording. The first paragraph states the short-window
       exception.
     - None.
