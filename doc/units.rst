Unit interfaces
===============

This chapter fixes the boundaries between the units of ``gft_switch``. The
types named here are in the package ``gft_pkg``. Every unit takes the build
configuration as ``parameter gft_cfg_t CFG = GftCfgBuild`` and the structs
it exchanges as type parameters whose defaults are the package types. Every
unit runs on ``clk`` with the active-low asynchronous reset ``rst_n``.

Indexing
--------

A build has N ports (``CFG.num_ports``). The CPU port is port index N and
mask bit N of every port mask. Contexts are numbered as follows.

=====================  =========================  ======================
Context                Index                      Exists when
=====================  =========================  ======================
Express or whole MAC   p (0 to N-1)               always
Preemptable MAC        N + p                      ``merge_mask[p]``
CPU injection          2N                         always
=====================  =========================  ======================

Arrays of per-context signals are sized ``gft_num_ctx(CFG)`` (2N + 1), and
the entries of contexts that do not exist are tied off in the port slice.
Arrays of per-port signals are sized N + 1 where the CPU port takes part,
else N.

Port slice
----------

The top, ``gft_switch``, holds the units that the ports share: the header
pipeline (``u_fwd_pipe``), stream filter (``u_psfp``), FRER (``u_frer``,
``u_ct_frer``), cell manager, queue manager and packet memory, the counters
and registers, the CPU port with its parser, writer, scheduler and reader,
the time base, the stream gate engine (``u_stream_gate``) with the gate list
commit, and the cut-through delay lines (``g_ct_line``). Each Ethernet port p
is one ``gft_port_slice`` at ``g_port[p].u_slice``, which contains the units
below.

============================  ===============================================
Instance in the slice         Unit
============================  ===============================================
``u_mac_rx``                  Receive MAC
``g_merge_rx.u_mms_rx``       Merge sublayer receiver, on a merge-capable port
``g_ctx[k].g_on.u_parser``    Parser of context k
``g_ctx[k].g_on.u_writer``    Ingress writer of context k
``u_sched``                   Egress scheduler
``g_two.g_ctx[k].u_reader``   Egress readers and their read share
and ``g_two.u_share``         (``g_one.u_reader`` on a port without merge)
``u_ct_egress``               Cut-through egress
``u_editor``, ``u_source``    Express frame editor and the source of each
                              frame it sends
``g_merge_tx.u_pre_editor``   Preemptable frame editor and merge sublayer
and ``g_merge_tx.u_mms_tx``   transmitter
``u_mac_tx``                  Transmit MAC
``u_engine``                  Gate engine of the port
``u_rx_fifo``, ``u_tx_fifo``  Timestamp FIFOs
============================  ===============================================

The slice gives the signals of its two contexts as two-entry arrays, index 0
for the express context p and index 1 for the preemptable context N + p, and
the top joins them to the per-context arrays. A slice ties off its
preemptable context when ``merge_mask[p]`` is clear. The slice takes
``port_cfg[p]`` and its own entries of the per-port arrays, and every delay
line, because the cut-through egress of a port can take a copy from any of
them.

Broadcasts
----------

==================  =====================  ====================================
Signal              Type                   Meaning
==================  =====================  ====================================
``now``             ``gft_now_t``          Time of this cycle (PTP, linear ns,
                                           coarse tick and its one-cycle pulse)
``step``            ``gft_step_t``         Two-phase step of the time base
``sw_cfg``          ``gft_sw_cfg_t``       Switch-wide configuration
``port_cfg[p]``     ``gft_port_cfg_t``     Configuration of port p
``dec_valid, dec``  ``gft_decision_t``     One decision, for context ``dec.ctx``
``enq_rsp_valid``   ``gft_enq_rsp_t``      Admission result for ``ctx``
==================  =====================  ====================================

Word streams
------------

A word stream carries ``gft_word_t``. Lane 0 (bits 7:0) holds the first
byte. ``keep`` is contiguous from lane 0 and is all ones except on the last
word. A word carries the bytes of the lanes up to its highest kept lane
(``gft_keep_bytes``), so an empty ``keep`` carries none, and a value that
is not contiguous counts as if every lane below its highest kept lane were
kept. ``bad`` and ``err`` are meaningful on the last word (``eof``). A
receive-side stream has ``valid`` only, because the ports cannot be stopped,
and its consumer takes every word. A transmit-side stream has ``valid`` and
``ready``. A receive stream comes with ``stamp`` (``gft_ptp_time_t``), valid
with the first word, the PTP time of the delimiter word corrected by the
port's receive latency.

Handshakes
----------

``valid``/``ready`` pairs follow the usual rule: a transfer happens in a
cycle where both are high, and a raised ``valid`` stays high with stable
data until the transfer. A ``valid`` without ``ready`` is a pulse that the
receiver must take. A request with a fixed-latency answer (``PsfpLatency``,
``FrerLatency``) returns its answer exactly that many cycles after the
request cycle.

Receive path
------------

``gft_mac_rx`` (one per port, parameter ``MergeCapable``)
  Inputs ``rx_data``, ``rx_ctrl``, ``rx_valid``, ``now``, ``port_cfg``.
  Outputs ``out_valid``, ``out`` (``gft_mac_word_t``) and ``out_stamp``.
  The FCS is checked and removed, and a frame that ends without a
  Terminate keeps its last four bytes. A frame that ends with no byte to
  pass on, also on its Start or preamble word, is one empty word (``keep``
  0), with the SFD as its delimiter when it had none. On a merge-capable port every delimiter of
  the fragment format is passed on in ``delim`` and ``mcrc`` tells that the
  last four bytes matched the mCRC. On any other port a delimiter other than
  the SFD ends the frame with ``RxCode``. While ``port_cfg.soft_reset`` is
  high, a frame in flight ends at once with ``RxAbort``, after every word it
  had received, and nothing more is passed on.

``gft_mms_rx`` (merge-capable ports)
  Inputs: the ``gft_mac_rx`` stream and the port's ``soft_reset``. Outputs:
  an express stream and a preemptable stream of ``gft_word_t``, each with
  ``valid`` and ``stamp``. A reassembly error ends the reassembled frame with
  ``RxFragment``, and a lost start is passed on at the last word of its
  continuation as a frame of one empty word (``keep`` 0) with
  ``RxFragment``, so that it is counted. A soft reset ends
  an open reassembly with ``RxAbort``. ``stat_ev`` pulses, one cycle after
  the word that decides it, for a continuation appended at its last word
  (bit 0), a frame of two or more mPackets delivered good (bit 1) and a
  reassembly error of kind Delimiter, Fragment count, Lost end and Bad
  mPacket (bits 2 to 5). An mPacket aborted by the soft reset is no
  reassembly error.

``gft_parser`` (one per context, parameter ``Ctx``)
  Inputs: the context's stream (``in_valid``, ``in``, ``in_stamp``), and for
  the CPU context ``in_meta`` (``gft_cpu_meta_t``, valid with the first
  word). Outputs ``hdr_valid``, ``hdr`` with input ``hdr_ready`` (at least
  two headers are buffered), and ``ts_valid``, ``ts`` (``gft_ts_entry_t``)
  for each gPTP event message, also behind an R-tag. The header's
  ``ethertype`` is the one after the VLAN tag and the R-tag, and ``rtag``
  tells that an R-tag was passed. One header event leaves for every first
  word, with ``slot`` toggling from frame to frame of the context, starting
  at 0 after reset, unless the frame ends bad before its header is taken.
  Such a header is withdrawn, and ``hdr_shed`` is high with the last word.
  The open frame's header is held apart from the queue of headers of frames
  that ended good, which is offered first.

``gft_cpu_port``
  AXI-Stream slave ``s_tdata``, ``s_tkeep``, ``s_tlast``, ``s_tvalid``,
  ``s_tready`` and master ``m_*``, and the CPU port's ``port_cfg``.
  Injection produces the CPU context's receive stream and ``inj_meta``.
  Extraction takes the CPU egress stream (``gft_word_t`` and
  ``gft_edit_t``, ``valid``/``ready``). ``m_*`` is registered. In soft
  reset an injected frame ends with ``RxAbort``, and every extracted frame
  is taken and dropped once the packet on ``m_*`` has ended. Each frame
  dropped before its first metadata word reached ``m_*`` is reported once on
  ``drop_ev_valid``, ``drop_ev`` as ``DropSoftReset`` at port N, and the cut
  packet is not reported. ``sent_valid``, ``sent`` and ``sent_tc`` report
  the frame words that leave on ``m_*``, for the transmit counters.

Header pipeline
---------------

``gft_fwd_pipe``
  Inputs ``hdr_valid[ctx]``, ``hdr[ctx]``, outputs ``hdr_ready[ctx]``. It
  takes at most one header a cycle. While ``CT_MASK`` is not 0, headers of
  express-capable contexts go first and are taken in any cycle. The others
  are taken only in every second cycle. The tables serve their commands,
  learning and aging in the cycles without a lookup. It
  produces ``dec_valid``, ``dec`` for every header it takes. It contains the
  classifier, the FDB and the VLAN table, and talks to the stream filter and
  to FRER through the request ports below. It has one table command port
  (``tbl_*``) each for the FDB, the VLAN table and the stream table. Its
  last two stages are ``gft_ct_permit``, which sets ``dec.ct_mask``.

``gft_psfp``
  ``req_valid``, ``req`` (``gft_psfp_req_t``) answered by ``rsp``
  (``gft_psfp_rsp_t``) ``PsfpLatency`` (4) cycles later, also for requests
  in consecutive cycles. Input ``sg_open``
  is the stream gate states. Meter charges per context:
  ``charge_valid[ctx]``, ``charge_ready[ctx]``, ``charge[ctx]``
  (``gft_meter_charge_t``), served round-robin at most one per cycle in the
  cycles without a request. One table command port. The meters
  (``gft_psfp_meter``) keep their state in a two-port RAM of one row per
  stream, updated by a five-stage read-modify-write pipeline that takes a
  charge only while no update of its row is in flight, and a
  refresh sweep visits one row every 64 cycles (all 256 rows in about
  205 us), well inside the 2,048 us that the 12-bit stored time allows.

``gft_frer``
  Header side: ``req_valid``, ``req`` (``gft_frer_req_t``) answered by
  ``rsp`` (``gft_frer_rsp_t``) ``FrerLatency`` cycles later. End side, per
  context: ``end_valid[ctx]``, ``end_ready[ctx]``, ``end_msg[ctx]``
  (``gft_frer_end_t``) answered by the broadcast ``verdict_valid``,
  ``verdict`` (``gft_frer_verdict_t``), and ``done_valid[ctx]``,
  ``done_ready[ctx]``, ``done_msg[ctx]`` (``gft_frer_done_t``), and
  ``end_urgent[ctx]``, which gives up a parked copy's end so that it asks
  for the outcome lane like any other. It reads the decision broadcast
  (``dec_valid``, ``dec``) to mark the accepted copies that cut through,
  and takes the good cut-through copies on ``cut_valid``, ``cut_ready``,
  ``cut_msg`` (``gft_ct_frer_t``). The commit queue shows every commit
  still to come per context, with its slot, number and stream, on
  ``cut_waiting_valid`` and ``cut_waiting``. Output ``latent_error`` pulses for one cycle when a
  latent error test fails. One table command port.

  FRER runs two pipelines of the same four stages (issue, row read, read
  data, execute), followed by a write stage. The header lane
  (``h_a_op`` to ``h_d_op``) takes every header. It reads a copy of the
  leading part of each stream row (``u_head_rows``: configuration,
  recovery number, history and take-any), which is written together with
  the row RAM (``u_rows``), and the SPLIT numbers (``u_split``), which only
  the header lane writes. The outcome lane (``a_op`` to ``d_op``) takes
  one operation a cycle: the forced sweep,
  then the messages (good ends, ends of discarded copies that did not end
  bad, committing done messages and the table port, round robin over
  ``NumCtx`` + 1 members) and the commits, each class going first in
  alternate cycles, and otherwise a sweep visit. A third pipeline of the
  same depth (``side_b_op`` to ``side_d_op``) takes one message beside
  the lanes a cycle: a kept record whose wait ran out first, then the
  other ends and done messages, round robin over the contexts. A
  commit with nothing left to commit is dropped from the queue in the
  cycle it is presented.

  The header's row read is bypassed from the outcome lane's write stage
  and the two rows written before it (``h_from_e``, ``h_from_w1``,
  ``h_from_w2``), with the selects registered a cycle early, as
  for the outcome lane's own read. It therefore sees every operation
  that executed before its own execute cycle and none of the one that
  executes with it. The SPLIT numbers have the same bypass from the
  header lane's own writes (``s_from_e``, ``s_from_w1``,
  ``s_from_w2``), so two headers of one stream in consecutive cycles draw
  consecutive numbers. A row write sets its stream's bit of
  ``split_restart``, one flop a stream, and the next header that draws a
  number for the stream draws 0 and clears the bit. The write is applied
  after the header of its own cycle, so that header still draws from the
  old numbers. The reset sweep clears the SPLIT numbers with the rows.

  The end of a copy that is not good and did not end bad, and that was
  not discarded at its header, gets a verdict that does not pass from
  ``verdict_owed`` in the first cycle in which the outcome lane sends no
  verdict, because the ingress writer waits for a verdict of every such
  end. A message beside the lanes whose record has a commit in the
  outcome lane, issued in the same cycle or on its way, waits until that
  commit has executed, so that the two never name one record in one
  cycle. A done message waits for such a commit in the same way and is
  then sorted again.

  The assertions ``end_wait_bound`` and ``done_wait_bound`` fail when a
  message waits more than 16 x ceil((``NumCtx`` + 1) / 6) cycles for the
  outcome lane, counted while it asks for the lane, and
  ``commit_wait_bound`` when an express context has a commit waiting for
  more than 16 x ceil(N / 6) cycles without one of its commits being
  taken or dropped. ``verdict_owed_bound`` fails when an owed verdict
  waits longer than the message bound.

``gft_frer_records`` (inside ``gft_frer``)
  Holds the pending records of every context, a ring of
  ``gft_frer_rec_per_ctx(CFG)`` on a port context (1 + 5 + the depth of
  the writer's end queue, ``gft_end_depth``) and 6 on the CPU context with
  6 places aside on each express context, the wait timers of the records kept for a cut-through commit,
  and each context's next header, end and done record. To the issue stage it names the record of a context's next
  end (``end_rec``, ``end_hold`` while that end is a parked copy's that must
  wait, ``end_discarded`` for a copy discarded at its header), of its last
  end (``done_rec``, ``done_committed``), of a cut-through commit that
  still has a number to commit (``cut_hit``, ``cut_rec``) and of a wait
  that ran out (``expire_any``, ``expire_rec``), with the frame of each
  context's next and last end (``end_frame``, ``done_frame``), from which the
  issue stage takes the stream and number of a granted message. It gives the header lane's execute
  stage the header's record (``h_busy``) and its matches
  (``h_match_any``, ``h_match_multi``, ``h_partner_lost``), the outcome
  lane's execute stage the operation's own record (``self_rec``), and
  applies the three execute stages to the records in one cycle, in the
  order of Lanes and waits: the message beside the lanes, then the header,
  then the outcome lane.

  A header's record is chosen a stage ahead (``h_c_rec``), from the
  context's next record and one more when the header at execute takes one
  of the same context. The header at execute is judged against the
  records as they stand at the start of the cycle, less the record that
  the message beside the lanes releases in the same cycle. Each record's
  stream and number are compared with the header a stage ahead
  (``h_c_key``), as the record will stand after the header and the move
  aside of that cycle, so that only registered matches enter the execute
  stage. The matches are counted up to three by a tree (``count_to_three``)
  that carries whether one, two or three are set, before that record is
  taken off, because the release is known late in the cycle. The record
  of the message beside the lanes is likewise decoded a stage ahead
  (``side_d_at``), one select flop next to every record. A record that
  message moves aside still counts, and the place it leaves in the ring is
  free for the header. The second of two headers of one stream in
  consecutive cycles sees the first one's record, which is written at the
  end of the first one's execute cycle. A header of a number that the
  outcome lane commits or releases in the same cycle is judged without
  that outcome, so it is parked against the committing copy's record. The
  outcome lane then applies its partner update to the header's new record
  as well (``h_join``): a commit makes it lost, so its good end is
  discarded, and a release makes it accepted. The lost count that a
  commit notes on the pending records of numbers leaving the window is
  noted on the header's new record in the same way (``h_leaving``).

  A row write sets ``stale`` on every record of its stream, and ``orphan``
  as well on one that was stale already. The two bits are the mark of the
  interface specification (Copies and records). Partners must have equal
  ``stale``, and neither may be orphan. A parked record orphaned by the write is made lost in the same
  cycle, and so is the partner of a stale record whose done message beside
  the lanes carries ``admitted`` (``side_lose``). The write also marks a
  record that the message beside the lanes moves aside in its cycle, as
  that record stood before the move.

  The records are flops, and their number grows with the end queue. With
  rings of 1 + 5 + ``gft_end_depth`` in place of 9, ``make synth-one
  SYNTH_TOP=gft_frer_records`` gave the cells below.

  =============  ========================  ========================
  Build          Rings of 9                Rings of 1 + 5 + E
  =============  ========================  ========================
  8 ports        186,414 (8,757 flops)     305,473 (13,680 flops)
  16 ports       370,901 (17,208 flops)    850,109 (38,820 flops)
  =============  ========================  ========================

  On the 16-port build that is 934 records, and the unit's estimated
  period misses the 12.5 ns clock by 0.18 ns (by 2.48 ns with rings of 9,
  before the matches were counted by a tree). Keeping the records in a
  RAM would need the header's search over every record to be done
  another way.

  The record of a copy discarded at its header keeps the counter that its
  end goes to and matches no other copy. A message beside the lanes moves
  a record that starts its wait for a cut-through commit to a free place
  aside, and a commit a stage before execute looks its record up again,
  by the stream found at issue, in case that move came after its issue.

  Frames of different streams on one context can carry the same slot and
  number, so a cut-through commit can match more than one record. The
  commit names the newest frame among the accepted, uncommitted records
  whose decision showed cut-through copies: the newest in the ring, counted
  back from the context's next header, or else the place aside kept last.
  A kept frame whose cut-through copies were all stomped, as when its
  stored frame is over max SDU, then does not take the commit of a later
  frame. Because the message carries no stream, two cases are still
  resolved wrongly. A commit of an older frame that comes while a newer
  frame of the same slot and number is pending is taken by the newer
  frame. A commit of a frame whose done message has already committed its
  number is taken by an older kept frame of the same slot and number, if
  one waits.

A copy with role ``FrerAccepted``, ``FrerParked`` or ``FrerDiscarded`` (a
copy that FRER dropped at its header) sends one end message when its frame
ends, good or bad. The message carries ``over_sdu`` when the frame is
longer than its stream's max SDU, and FRER then keeps no record of it for
a cut-through commit. A frame that ended bad gets no verdict, and its writer
moves on once the end is taken. FRER counts a ``FrerDiscarded`` copy when
its end was not bad and answers it with a verdict that does not pass.
After the verdict, a passed copy is enqueued and then sends one done
message with ``admitted``. A copy that is not passed sends no done message.
The end and done messages of a context come in the order of its headers,
and FRER finds each one's record by that order. A cut-through message names
the context, slot and number of its frame and can come before or after the
frame's end message.

Buffer
------

``gft_ing_writer`` (one per context)
  Takes the context's stream, the decision broadcast and ``port_cfg``. It
  allocates cells (``alloc_*``), writes beats (``wr_*`` to the packet
  memory), writes the frame table row (``ft_*``), enqueues (``enq_*``), drops
  its own reference (``ref_dec_*``) and runs the FRER end protocol. It takes
  the decisions of its context in the order they come, which must be the
  order of the context's frames, and holds a frame's end until that frame's
  decision has arrived. A frame whose last word came with ``in_shed`` gets
  no decision and is dropped at its end without one. The writer numbers the
  frames that get a decision and finds each frame's decision by that
  number. The ``slot`` of a decision is only checked against the frame's
  own. Its output ``end_urgent`` is high while its end message
  waits and at least two frames have started behind it, or while its port
  is in soft reset. It asks for the
  class charge on the allocation port as soon as the decision of the frame
  being received is in, or at the frame's end when the decision came later.
  At the end of a frame whose decision has ``metered`` set and does not drop
  it, it sends one meter charge with the stream, the color and the length
  without FCS. Output ``idle`` is high while it holds no frame, open,
  ending or waiting to be counted. Output ``held_copies[c]`` (registered)
  has bit q set while a decision it holds, or the frame at its end stage up
  to the enqueue's answer, names a stored copy to port q in class c and
  does not drop the frame. It keeps the only cell of a frame that ended bad
  uncharged as its spare (``spare_keep``, ``spare_take``, ``spare_ok``).
  While ``port_cfg.soft_reset`` is set it gives the spare back with a frame
  table row of one cell whose ``src_port`` is ``SparePort`` and a release,
  and ``idle`` stays low until then.

``gft_ing_order`` (inside ``gft_ing_writer``)
  Holds the writer's frames that have ended and are still closing, and its
  decisions, both in frame order. A frame's end is pushed at its last word
  (``close_*``), marked written when its last beat leaves (``beat_last``)
  and completed with its cells at the capture (``capture``,
  ``capture_data``), and the oldest is taken once all three are done
  (``head_*``, ``close_pop``). Decisions are pushed as they come
  (``dec_push``) and taken at each frame's start (``dec_pop``,
  ``dec_head``), and the decision of the frame being allocated is found by
  its frame number (``alloc_num``, ``alloc_dec``). Every decision it holds
  is shown on ``dec_list`` and ``dec_live``. The record and entry
  types are parameters of the unit. Its assertions check that neither
  queue overflows, that each beat, capture and pop belongs to a closing
  frame, and the close bound of a port context.

``gft_cell_mgr``
  Allocation (``alloc_valid[ctx]``, ``alloc_req[ctx]``, ``alloc_ready[ctx]``,
  ``alloc_rsp``), frame table writes and reads, next-pointer reads for the
  readers, reference count increments (``ref_add``) and decrements
  (``ref_dec_*``), and the free-cell count. It keeps the cells held per
  ingress port and per class, and reads ``CLASS_RESERVE`` and
  ``SHARED_LIMIT`` from ``sw_cfg`` and ``PORT_CELL_LIMIT`` of ports 0 to N
  from ``port_cfg``. An allocation request with ``charge``
  set takes no cell and charges ``held`` cells to class ``tc``, and a cell
  request with ``charged`` set is charged to ``tc`` and must pass the class
  rule. ``alloc_rsp.port_full`` tells that the port limit refused the
  request. The frame table write carries ``charged`` and ``tc``, so that the
  free returns the class cells. Output ``releasing`` is high while frames
  are on their way back to the free list. Output ``spare_count`` gives the
  spares that the writers keep, which ``free_cells`` counts as free. A
  frame whose row has ``src_port`` ``SparePort`` is a spare given back, so
  its free takes it off the spares and off no port.

``gft_cell_refs``
  The reference count of every frame, inside ``gft_cell_mgr``. The first
  cell of a frame sets its count to one (``set_valid``, ``set_frame``), and
  ``ref_add`` and the two decrement arbiters, one for the ingress contexts
  and one for the readers and the queue manager, change it in the same
  cycle. A frame whose count reaches zero is pushed to free queue 0 or 1
  (``zero_valid``, ``zero_frame``), and a decrement waits while its queue is
  full (``zero_ready``).

``gft_queue_mgr``
  Enqueue (``enq_valid[ctx]``, ``enq_ready[ctx]``, ``enq_req[ctx]``) with the
  broadcast ``enq_rsp``; heads ``qhead[port][class]`` (``gft_qhead_t``);
  dequeue ``deq_valid[port]``, ``deq_tc[port]``. The request carries the
  decision's tag state, untag mask, R-tag operation and trap, from which
  each copy's entry gets ``edit_len``, its length after the edits of its
  egress port (FCS excluded, padded to 60 bytes) as the frame editor makes
  them. It takes ``port_cfg`` of ports 0 to N. While a port is in soft
  reset, the CPU port included, its heads are dropped and new copies for it
  are refused, each counted as ``DropSoftReset`` at that port. Output
  ``port_busy[port]`` is high while a copy for the port is in admission,
  queued or being dropped.

``gft_pkt_mem``
  Write requests per context and read requests per egress context, served
  on the access wheel, with registered read data.

``gft_egr_reader`` (one per egress context)
  Takes a pick (``pick_valid``, ``pick_ready``, ``pick``), reads the frame
  table row and the cells, and produces a transmit stream (``gft_word_t``)
  with ``gft_edit_t`` on its first word, whose ``tc`` is the pick's class.
  It drops its reference at the end.
  While it holds no frame, it reads ahead the row and first beat of the
  frame named on ``ahead_valid``, ``ahead_frame`` and raises ``ahead_ready``
  while it holds both for the frame still named. A pick of that frame then
  starts its output in the next cycle. A pick of another frame, a change of
  the name or a soft reset ends the read-ahead, and a beat still on its way
  is dropped when it arrives. ``rd_lead`` marks a beat request among the
  first 32 bytes of its frame, which the frame editor needs to start.
  With ``KeepToEnd`` set it keeps each frame that has left it until the
  transmit path reports the frame's end on the wire, in order, with
  ``done_valid`` and ``done_cut``. A frame that ended whole is released. A
  frame cut short keeps its cells and moves to a queue of resends, so that
  whole frames behind a resend that waits still settle at their ends. The
  queue offers on ``resend_valid``, ``resend_ready``, ``resend``
  (``gft_pick_t``) the oldest resend whose class is set in ``resend_free``
  (no resend of the class held by the scheduler) and not already given by
  this reader, so a resend that waits for its class never holds up those of
  other classes. An entry taken from the middle closes the gap behind it.
  ``resend_classes`` marks the classes of the resends in the queue and of
  a cut frame about to join it, and the scheduler picks no head of those
  classes. ``again_classes`` marks the classes of a held resend picked again
  and cut again, while it waits in the queue, while the scheduler holds it
  and while it is about to join the queue. A frame picked again and cut
  while its class is marked joins the queue as an ordinary resend. ``pick_ready`` stays low from the cycle after a cut end is
  reported until that frame has joined the queue. The reader counts the
  resends it has given until they come back as picks, and a pick of a class
  it has given is that resend. A class slot that becomes free without such
  a pick (the other context picked the resend) also ends the count. The
  frames being read, those waiting for their end, the resends in the queue
  and those given together never exceed six (``KeepDepth``), because
  ``pick_ready`` stays low while six are kept, except for a given resend.
  The room is judged one cycle late, from registered counts. The sent queue
  and the end queue therefore never fill, no last word waits for room and
  no end is lost. A soft reset releases every kept frame and every resend
  not yet taken.
  While it flushes after a soft reset, the reader still takes a pick, which
  is then a resend handed back by the scheduler, and releases it without a
  read.
  Each frame that the flush releases is reported once on ``drop_ev_valid``,
  ``drop_ev`` as ``DropSoftReset`` at its port, one cycle after its release.
  Frames ended whole that still wait to settle are not reported, and
  neither is the frame being sent. A pulse on ``start_valid`` marks the
  oldest frame not yet ended as being sent until its end is reported. The
  port slice gives the express reader the MAC's Start of a stored frame,
  and the preemptable reader the MAC's Start of a frame's first mPacket
  (``tx_pre_start``). Without ``KeepToEnd`` the frame
  whose first word has left the reader is the one being sent. The CPU
  port's reader never flushes, because ``gft_cpu_port`` counts that port's
  drops.
  With ``EndEarly`` also set, a cut end reported while the frame is still
  being sent closes the frame at its next word with a bad last word of
  zeros (``eof`` with ``keep`` all ones and ``bad`` set). Ends come in frame
  order, so the reader knows such an end by its end queue holding one end
  more than it has frames waiting, whatever those frames still wait for.
  The reader stops reading the frame, drops its beats still in the ring or
  on their way, and keeps it for a resend as above. The MAC and the merge
  sublayer report such an end only while they drop the rest of the frame,
  at a hand-back, an abort, a refusal or an underrun, so the word never
  reaches the wire and the drop ends with the words already past the
  reader. Both readers of a merge-capable port and the reader of any other
  port set ``EndEarly``. The assertion ``close_in_bound`` holds the close
  to 12 cycles after the end is reported.

``gft_egr_share`` (merge-capable ports)
  Places the express and the preemptable reader of a port on the port's one
  set of frame table, chain, beat and release ports (``ctx_*``, index 0
  express). The express context wins each cycle, except that a chain or
  release request already waiting for its grant keeps it, and that a beat
  request for the bank that reads in this cycle goes ahead of one for the
  other bank. While ``pre_sending`` is high (the fragmenter takes a
  preemptable mPacket) the preemptable chain and beat requests go first,
  because an express frame read meanwhile cannot start before that mPacket
  ends. A beat that the express reader marks with ``rd_lead`` still goes
  first, so that the delay of an express pick to the wire is kept. A
  preemptable row request that waits gives way to an express one, so that a
  read-ahead of the preemptable head never holds up an express pick. The unit counts the access wheel from reset as the packet
  memory does. Answers return in request order and are routed back by a
  queue of context bits.

Transmit path
-------------

``gft_egr_sched`` (one per port and one for the CPU port)
  Inputs ``qhead[class]``, ``gate`` (``gft_gate_status_t``), ``now``,
  ``step``, ``port_cfg`` and the line state below. Outputs the dequeue and
  one pick per context. It picks nothing while its port is in soft reset,
  the CPU port included. It contains ``gft_egr_shaper``, which keeps the
  credit of every class.

  ======================  =========  =======================================================
  Signal                  Direction  Meaning
  ======================  =========  =======================================================
  ``deq_valid, deq_tc``   out        Dequeue the head of class ``deq_tc``, at most one a cycle
  ``pick_valid, pick``    out        Express (or whole-frame) pick, ``gft_pick_t``, offered
                                     only while ``pick_ready`` is high
  ``ahead_valid,``        out        Head for the express reader to read ahead, a held
  ``ahead_frame``                    resend standing for the head of its class, never on the
                                     CPU port or while a preemptable frame is picked or in
                                     progress
  ``ahead_ready``         in         The named head's row and first beat are held, so its
                                     pick is projected with the shorter delay
  ``pre_ahead_valid,``    out        Head for the preemptable reader to read ahead, only
  ``pre_ahead_frame``                with ``PREEMPT_EN`` set and while no preemptable frame
                                     is picked or in progress
  ``pre_ahead_ready``     in         As ``ahead_ready``, for the preemptable head
  ``pre_pick_valid,``     out        Preemptable pick, offered only while ``pre_pick_ready``
  ``pre_pick``                       is high, never on the CPU port or with ``PREEMPT_EN``
                                     clear
  ``tx_start``            in         One pulse per express frame Start
  ``withhold``            out        The next express frame no longer fits when started now,
                                     so the MAC hands it back at its Start slot
  ``tx_withheld``         in         One pulse per express frame handed back. The line is
                                     taken as busy for 26 cycles and 64 ns after it, while
                                     the MAC drops the frame's words already past the reader
  ``tx_free_valid,``      in         The express frame's end is known, and the time the line
  ``tx_free_ns``                     is free (low 32 bits of linear ns)
  ``pre_active``          in         A preemptable frame is on the wire or suspended, low for
                                     at least one cycle between two such frames
  ``pre_start``           in         One pulse per Start of a preemptable frame's first
                                     mPacket. The projected end of the only preemptable
                                     frame is taken from it while no express frame is
                                     picked or on the wire
  ``pre_frag_end_ns``     in         End of the preemptable mPacket on the wire at the
                                     allowed boundary that an express frame picked now
                                     reaches, or at its frame's end when none is left by
                                     then, the line's free time when there is none
  ``pre_begin``           in         A preemptable mPacket starts or resumes in this cycle.
                                     No express frame is picked then or in the three
                                     cycles after, until its fragment end is ranked
  ``exp_due``             out        An express pick or a cut-through claim, from the
                                     cycle it lands, has not started, so no preemptable
                                     frame starts or resumes
  ``pre_fin_ns``          in         Latest last byte of the preemptable mPackets on their
                                     way, the words inside the merge sublayer included, up
                                     to the next allowed boundary while an express frame
                                     waits and to the frame's end otherwise, the time now
                                     when there is none. The mPacket is ended when its gate
                                     closes before it and less than 200 ns from now
  ``abort``               out        One-cycle pulse, bit 0 ends the express frame on the
                                     wire, bit 1 the preemptable frame
  ``pre_until_ns``        out        Time up to which the gate of the preemptable frame in
                                     progress stays open (low 32 bits of linear ns)
  ``resend_valid,``       in         A frame ended early or abandoned comes back
  ``resend``                         (``resend.pre`` names its context, ``resend.pick`` the
                                     frame) and is held ahead of its class queue, one a class
  ``resend_ready``        out        Low while a resend of the offered class is held. In soft
                                     reset each held resend is offered once more on its
                                     context's pick, one a cycle, without a dequeue, so that
                                     its reader releases it
  ``resend_room``         out        Bit c is high while no resend of class c is held. Each
                                     reader offers only resends of such classes, and the port
                                     offers the express reader's first
  ``resend_wait``         in         Bit c is high while a reader holds a resend of class c.
                                     The head of class c is then neither picked nor read
                                     ahead, and the class counts as waiting for its shaper
  ``ct_state``            out        ``gft_ct_sched_t``: the line's free time, far ahead
                                     while no express frame may be picked, classes with an
                                     empty queue, no resend and no preemptable frame,
                                     classes with a frame waiting, an open gate and a
                                     credit not below 0
  ``ct_hold``             in         No new express pick while high
  ``ct_claim_valid,``     in         A cut-through copy owns the express context up to
  ``ct_claim``                       ``end_ns``, its class is charged ``wire_bytes`` + 12
  ``ct_release``          in         The copy's last word has left the cut-through mux, so
                                     its claim gives way to the transmitter's own state
  ``step_ready``          out        The port has no picked frame left and its line is idle,
                                     so a pending step can apply
  ======================  =========  =======================================================

  While ``PREEMPT_EN`` is clear and a preemptable frame is picked or in
  progress, at most three express frames are picked or claimed, and then
  none until that frame has left. No class is picked for the express
  context, or claimed, while the preemptable context holds a frame of it.

  The shaper registers reach it through ``port_cfg.cbs_slope`` and
  ``port_cfg.cbs_hi_credit``. The MAC's line state is registered at the
  input, because it comes from the MAC's encoder state.

``gft_egr_proj`` (inside ``gft_egr_sched``)
  Keeps up to three express picks that have not started, the projected
  free time of the express line, the express frame on the wire and the
  cut-through claim of the express context. It takes each express pick
  (``take`` with its first byte, span, wire time and class), the MAC's line
  state and the claims, and gives the scheduler ``proj_free``,
  ``pend_count``, ``ct_due`` (a claimed copy has not started),
  ``cur_armed``, the early end of the frame on the wire
  (``abort_now``) and the hand-back (``withhold``). The projection takes
  three cycles, and a pick writes its own tail into every stage at once, so
  it is exact from the cycle after the pick. Between picks it lags the
  line by three cycles, which leaves it later than the line, because
  outside a cut-through claim the line's end never moves later between
  picks. A released copy ends at the
  earlier of its claimed end and the release tail, and while the MAC is
  free a pick not yet started counts from its own first byte rather than
  from the MAC's Start slack. Its checks
  compare the projection with a walk of the picks in order, hold every
  Start to its projection, with the preemptable mPacket on the line, and
  bound the MAC's drop after a hand-back. The scheduler's own check
  ``pre_start_by_projection`` holds the Start of every preemptable frame's
  first mPacket to the later of the projected first byte of its pick and
  the delay from pick to wire, behind the express line, after a hold or
  after the preemptable frame before it leaves. Each express pick before
  that Start moves both by its span, and the allowance is never earlier
  than the projected end of the express line before the Start.

  When a preemptable resend comes back while its ended frame still drains
  in the merge sublayer, the preemptable line is taken as free when that
  drain ends (``pre_active`` falls), not at the projected end of the first
  attempt. When the last picked preemptable frame leaves the merge
  sublayer, its projected end is taken from ``pre_frag_end_ns``. The
  fragment end is moved by 25 ns, the two cycles it ages in the scheduler's
  registers.

``gft_frame_editor``
  Transmit streams with ``valid``/``ready``. The output carries the frame
  length after the edits, FCS excluded, as ``out_len`` with the first word.
  A stored frame is decided once its bytes 16 and 17 are in. A frame with
  ``in_cut`` set on its first word is decided at that word from its edits
  alone, where ``pop`` says that it arrived VLAN-tagged and an R-tag strip
  says that it carries an R-tag.

``gft_mms_tx`` (merge-capable ports)
  Takes the express stream (``exp_*``) and the preemptable stream
  (``pre_*``, with ``pre_len`` on the first word) and gives the MAC one
  stream of mPackets with their FCS or check value appended and the kind of
  delimiter in ``out_delim`` (SMD-E, SMD-S0 or SMD-C0), into which the MAC
  puts the frame number. Further inputs are ``gate`` and ``hold`` (the gate
  engine's status and hold), ``abort`` (bit 0 express, bit 1 preemptable, one-cycle
  pulses), ``line_free_ns`` (the MAC's ``tx_free_ns``) and
  ``pre_until_ns`` and ``exp_due`` (from the scheduler) and ``tx_slot`` (the
  MAC's ``tx_valid``). It drives ``mac_abort`` to the MAC, the line state
  ``pre_active``, ``pre_frag_end_ns``, ``pre_fin_ns`` and ``pre_begin`` for
  the scheduler, ``pre_sending`` for the read share, and one-cycle events ``cut`` (per context, a frame ended
  early), ``abandon`` (a frame whose first mPacket left whole ended without
  its final mPacket) and ``hold_start``. An abort of the preemptable
  context ends its mPacket in the fragmenter with an empty last word
  (``eof`` with ``keep`` 0 and ``bad`` set), or drops a suspended
  remainder. It also holds ``mac_abort`` for the preemptable context until
  every word of the frame already past the fragmenter has been taken by the
  MAC, which cuts an mPacket on the wire and drops every other one before
  its Start. A frame ended after its last word has left the fragmenter is
  reported cut when the MAC takes that word. An abort is ignored while its
  context has no frame started. A preemptable mPacket that runs dry on the
  wire (no word in a MAC slot after its first data word) ends its frame as
  an abort does, so the frame is reported cut and no continuation follows.
  A frame keeps the ``min_frag`` it started with. The fragmenter
  (``gft_mms_frag``) offers each start or resume on ``pre_begin`` before
  its first word can leave, and finds the boundary of ``pre_frag_end_ns``
  one pick-to-wire delay of bytes ahead (36, 52 and 76 bytes on the 3-, 8-
  and 16-port builds). A new frame starts only while no express frame is
  due (``exp_due``). A suspended frame
  resumes once no express frame waits or is due (``exp_due``), hold is clear
  and the continuation of all its remaining bytes, started 400 ns after the
  check, ends 25 ns or more before ``pre_until_ns``. A remainder that never fits waits for
  the scheduler's abort at the close. A frame whose class (``pre_edit.tc``)
  has its gate shut, or closing less than 250 ns after the cycle in which
  the fragmenter takes its first word, is refused. The refusal acts in the
  next cycle as a preemptable abort, while the first word is still in the
  fragmenter, so the MAC drops the frame before its Start and the frame is
  reported cut. The scheduler's own abort cannot reach the MAC sooner than
  four cycles after that take. A frame whose last word is full is
  reported whole on ``pre_end_valid`` only after the MAC's ``term_sent``
  for its Terminate, and not at all when a soft reset comes first. An end
  of the next frame reported meanwhile waits behind it.

``gft_mac_tx``
  Drives ``tx_data``, ``tx_ctrl``, ``tx_valid``, reports transmit
  timestamps and the line state (``tx_start``, ``tx_free_valid``,
  ``tx_free_ns``). ``tx_pre_start`` pulses at the Start of each preemptable
  frame's first mPacket, for the scheduler's check. ``abort`` ends the frame on the wire at its next word
  slot with an Error word and drops its other words. Between frames it
  drops a preemptable mPacket at the input before its Start, in any cycle,
  and it is ignored for an express frame that has not started. The MAC
  numbers the preemptable frames: an SMD-S delimiter at the input is sent
  with the count of SMD-S delimiters sent so far, and an SMD-C delimiter
  with the number of the last one. A continuation mPacket is never
  stamped. ``exp_end_valid`` pulses once for each express frame when its
  Terminate is sent, or with ``exp_end_cut`` when an Error word ends it,
  outside soft reset. A Terminate that shares the last data word counts as
  sent with that word. The express reader of the port takes these as its
  ``done`` inputs. ``term_sent`` is high in the slot of every Terminate
  sent, for the merge sublayer, and ``cont_sent`` pulses once for each
  continuation mPacket whose Terminate is sent.

Cut-through
-----------

A free-running cycle count (``CtCycleW`` bits) is broadcast to the units
below as ``cycle``.

``gft_ct_delay`` (one per express-capable context p, 0 to N-1)
  Takes the context's receive stream (``in_valid``, ``in``) and
  ``sw_cfg.ct_delay``. Every word leaves on ``out_valid``, ``out`` exactly
  ``line_delay`` cycles after it entered, with ``out_slot`` (the frame's slot,
  numbered as the parser numbers them). ``sof_cycle[slot]`` holds the entry
  cycle of the first word of the last frame of each slot. The delayed streams
  of all lines are broadcast to every port.

  The line is a 64-row RAM of two 64 x 32 two-port SRAM macros, of which
  44 bits are used (valid, slot and the context word), written at one row
  every cycle whether a word arrived or not. The row written
  ``line_delay - 2`` cycles earlier is read into an output register. At
  ``line_delay`` = 2 that row is the one being written, so the register
  takes the registered write data instead and the RAM is not read. The
  line reports no word until every row has been written once after reset.

``gft_ct_permit`` (inside ``gft_fwd_pipe``)
  Judges each copy of a decision in two cycles against ``ct_state[q]``
  (``gft_ct_sched_t``), ``gate[q]``, ``port_cfg[q]`` and the line's
  ``sof_cycle`` and ``line_delay``. It raises ``ct_hold[q]`` from the cycle
  the decision enters until the claim cycle, and in the cycle of
  ``dec_valid`` it drives ``ct_claim_valid[q]`` and ``ct_claim[q]``
  (``gft_ct_claim_t``) for every copy in ``dec.ct_mask``, and ``ct_stored[q]``
  for every copy that met the ingress conditions and is stored. Input
  ``held_copies[p][c]`` has bit q set while an earlier frame of context p in
  class c has a stored copy to q not yet enqueued. The writers show a
  decision there from the second cycle after its ``dec_valid``, and the
  permission samples them a cycle ahead of its judgement, so it adds the
  stored copies of its own last three decisions itself. A ``ct_release[q]``
  ends the port's claim at the earlier of its claimed end and 384 ns on.

``gft_ct_egress`` (one per port)
  Arms on a decision with its port in ``dec.ct_mask``, takes the copy's words
  from its delay line into an eight-word elastic FIFO, truncates it at the
  queue or stream max SDU, and merges it with the reader's stream
  (``st_*``) ahead of the frame editor (``out_*``, with ``out_cut`` set on
  the words of a copy). A frame in progress keeps
  the output, and a copy goes ahead of a stored frame that has not started.
  It pulses ``ct_good``, ``ct_stomp`` and ``ct_truncated`` as each copy
  leaves, and ``frer_valid``, ``frer`` (``gft_ct_frer_t``) for a good copy of
  an accepted FRER frame. It follows every copy armed for its port until
  ``copy_gone``, which the port slice raises at the MAC's Start of a copy
  or its withdrawal. At a soft reset it reports each copy left, wherever
  it is, on ``drop_ev_valid``, ``drop_ev`` as ``DropSoftReset`` at the
  port, one a cycle from two cycles after the reset begins, and holds
  ``drops_owed`` until the last one, which ``IN_RESET`` waits for.

``gft_ct_frer``
  Collects the good-copy reports of every port, with the number each copy
  carries, and sends them on ``ct_frer_valid``, ``ct_frer_ready``,
  ``ct_frer`` (``gft_ct_frer_t``) towards FRER. Each express context keeps
  two commits in frame order, and a report never replaces one. Reports of
  one frame that meet while the frame waits are merged, and FRER ignores
  any further report of a number already committed. The contexts are
  served round robin. Output ``waiting`` has bit 2c + s set while a commit
  of context c and slot s waits, in the queue or at its output, and FRER
  holds the release of a kept record of that context and slot meanwhile.
  The assertion ``one_number_waits`` fails when a report finds two commits
  of its context waiting.

Counter events
--------------

The transmit path and cut-through report their statistics events for port
p in ``cnt_ev[p]`` (``gft_cnt_ev_t``), one bit per event and at most one of
each per cycle. Each bit is a one-cycle pulse. ``gft_rmon`` takes the array
for ports 0 to N.

====================  ===================================================
Field                 Pulse when
====================  ===================================================
``mm_fragment``       A continuation mPacket was sent to its Terminate
``mm_hold``           Hold went from clear to set with ``PREEMPT_EN`` set
``mm_abandon``        A suspended frame was abandoned at its gate's close
``ct_sent``           A cut-through copy left with a good FCS
``ct_stomped``        A cut-through copy left with a stomped FCS
``ct_truncated``      A cut-through copy was truncated at a max SDU
``ct_stored``         A copy that met conditions 1 to 3 of cut-through
                      permission was stored
====================  ===================================================

Time and gates
--------------

``gft_timebase``
  Input ``ctl`` (``gft_tb_ctl_t``) and ``step_ready`` from every gate engine.
  Outputs ``now``, ``step`` and ``pps``. The linear count ``now.lin`` is the
  PTP time in ns modulo 2^64, and ``step.delta_ns`` moves it modulo 2^64. A
  load moves the PTP seconds and nanoseconds by their own exact difference,
  because a PTP time of 2^63 ns or more has no place in a signed 64-bit
  difference.

``gft_gate_engine`` (one per port, one for stream gates)
  Inputs ``now``, ``step``, the admin write port (``gcl_wr_valid``,
  ``gcl_wr_ready``, ``gcl_wr`` of ``gft_gcl_write_t``) and the commit from
  ``gft_gcl_commit``. Outputs ``gate`` (``gft_gate_status_t``), ``status``
  (``gft_commit_status_t``) and ``step_ready``. The admin read port takes a
  one-cycle ``gcl_rd_valid`` with ``gcl_rd_idx`` and answers with
  ``gcl_rd_rsp_valid`` and ``gcl_rd_entry`` (``gft_gcl_entry_t``) from the
  admin bank, which after a swap holds the list that the swap replaced.
  Send the next request after the answer. ``status`` changes in the same
  cycle as the gates at a swap. After reset the engine writes zero to both
  banks of the list RAM, one row per cycle, and holds ``gcl_wr_ready`` low
  and admin reads back until the last row is written. The commit must not
  arrive before then, and ``gft_regs_gcl`` holds a ``GCL_COMMIT`` until it
  has seen ``gcl_wr_ready`` high once since reset.
  Inside, one tracker (``gft_gcl_tracker``) follows the list on the time
  and a second one on the stepped time while a step is pending, placed
  there by ``gft_gcl_step``. The guard band (``gft_gcl_guard``) keeps the
  bound of each class with a walker (``gft_gcl_scan``), which shares the
  list RAM with the trackers, the admin port and the fetch of the pending
  list's entry 0. It reads in every cycle that the trackers and the fetch
  leave free, ahead of the admin port, except that an admin access that
  has waited seven cycles for it goes first, which also lowers
  ``gcl_wr_ready`` while the walker reads. The
  walker runs up to 20,480 ns ahead of the time and extends the bound of
  every class that is open through it. For every other class it queues
  each window of 601 ns or more that it passes, up to 37 a class, as the
  low 16 bits of its start and of its close. A class that opens takes its
  bound from the queued window that holds the time, or from the walker's
  end when its stretch at the walker began at or before the time, so
  ``open_until`` holds the true close from the cycle after the gate opens.
  A class that opens in a shorter window keeps the end of the entry it
  opened in. A window start more than 32,767 ns before its close is queued
  as that distance, so that both times stay within the 16-bit compare. A
  window that closes more than 30,000 ns ahead, which only the rows in
  flight after a long entry can pass, waits with its full times in a
  register of its class until it comes that near, and a class that opens
  in it takes its close from there.

``gft_ts_fifo``
  ``push_valid``, ``push`` (``gft_ts_entry_t``), ``pop``, ``head``,
  ``count``. While ``clear`` is high (the port's ``IN_RESET``) the FIFO is
  empty and pushes are dropped without an overflow.

Registers
---------

``gft_apb_bridge`` carries each APB access into the core as ``req_valid``,
``req`` (``gft_reg_req_t``) and returns ``rsp_valid``, ``rsp``
(``gft_reg_rsp_t``). ``gft_regs`` decodes the register map and drives the
configuration broadcasts, the table command ports (``gft_tbl_req_t`` and
``gft_tbl_rsp_t`` with ``valid``/``ready`` on the request), the GCL admin
writes, the commits and the time base control. ``gft_irq_ctrl`` collects the
interrupt sources. ``gft_regs_table`` runs one table command at a time: it
takes the command and data registers from ``gft_regs``, raises the request
of the selected table until its ``ready``, keeps BUSY set from reset until
every table has raised ``ready`` once, and returns the data and error of
the answer.

``gft_rmon`` keeps the 32 basic counters and the 64 statistics counters of
every port as 64-bit rows of one two-port RAM. Each counter has an
accumulator in flops (14 bits for the basic set, 10 bits for the
statistics) that takes the increments of every cycle, and a sweep flushes
one row per cycle into the RAM, so the accumulator never wraps. A read
(``rd_valid``, ``rd_port``, ``rd_counter``, 0 to 31 basic and 32 to 95
statistics) is answered three cycles later with the RAM row plus the
accumulator, and it takes the place of that cycle's flush. Its inputs are
the frame ends of the receive and transmit taps (``gft_rmon_tap``, which
also classifies the destination address), the length errors by FCS of each
``gft_mac_rx`` (``size_ev``), the merge sublayer receive events, the counter
events ``cnt_ev`` and the drop events.

The transmit tap of a port context sits at its frame editor's output and
takes the class from ``tc`` of ``gft_edit_t``. With ``WaitSent`` set it
holds up to ``SentDepth`` frame summaries and as many wire ends, and
reports each frame when both are in: the express context pairs with the
MAC's ``exp_end_valid`` and ``exp_end_cut``, and the preemptable context
with ``pre_end_valid`` and ``pre_end_cut`` of ``gft_mms_tx``. A wire end
can come first, when a frame is cut on the wire while its last words still
pass the editor. A frame reported with its end cut is not good. The port's
soft reset empties both a cycle late, so that a wire end in its first
cycle still counts its frame. The CPU context's tap reports at the last
word.

Shared rules
------------

The rules below are used by more than one unit and by the specification.

* ``gft_crc32`` folds the kept bytes of one word into a running CRC-32
  (IEEE 802.3, reflected, as zlib's ``crc32``). A frame's FCS is the
  complement of the CRC over all its bytes, sent least significant byte
  first. A stomped FCS is the correct FCS with every bit inverted.
* The receive stamp is the PTP time of the cycle in which the delimiter word
  is received, less ``rx_latency_ns``. The transmit stamp is the PTP time of
  the cycle in which the delimiter word is sent, plus ``tx_latency_ns``.
* A hash key for the FDB and the stream table is eight bytes: the MAC
  address in wire order followed by the VID as two bytes, most significant
  first (upper four bits zero). The FDB bucket and bank 0 of the stream
  table use the low bits of CRC-32 of the key (zlib ``crc32``). Bank 1 of the
  stream table uses the low bits of CRC-16/CCITT-FALSE of the key
  (polynomial 0x1021, initial value 0xFFFF, as ``binascii.crc_hqx(key,
  0xFFFF)``). The FDB has ``fdb_entries / fdb_ways`` buckets, and each
  stream table bank has ``num_streams / 2`` buckets of four ways.
* An R-tag is six bytes: EtherType 0xF1C1, two reserved zero bytes and the
  sequence number, most significant byte first. It follows the VLAN tag when
  there is one, else the source address.

CPU port metadata
-----------------

Each injected packet starts with one metadata word ahead of the frame
bytes. Frames are injected and extracted without FCS, and ``tdata[7:0]``
carries the first byte of each word.

=========  ========================================================
Bits       Injection metadata word
=========  ========================================================
31         Directed: send to the mask below, else forward normally
24         Capture the transmit timestamp
22:20      Traffic class of a directed frame
16:0       Destination port mask of a directed frame
=========  ========================================================

Each extracted packet starts with three metadata words.

=====  ===========================================================
Word   Extraction metadata
=====  ===========================================================
0      Bits 10:0 frame length, 20:16 source port, 25:24 trap reason
1      Receive stamp, seconds, bits 31:0
2      Receive stamp, nanoseconds
=====  ===========================================================

Table command formats
---------------------

Each table command port takes ``gft_tbl_req_t`` and answers with one
``gft_tbl_rsp_t``. Field positions are bit ranges of ``data``. Unused bits
are written as zero and read as zero.

FDB (``gft_fwd_pipe``, FDB port):

=============  ===========  ================================================
Operation      ``index``    ``data``
=============  ===========  ================================================
``TblAdd``     unused       47:0 MAC, 59:48 VID, 76:60 port mask, 77 static.
                            An existing entry of the key is replaced. ``err``
                            when the bucket has no free way.
``TblDelete``  unused       47:0 MAC, 59:48 VID. ``err`` when absent.
``TblRead``    bucket x     As for ``TblAdd``, plus 78 valid and 79 age.
               ways + way
``TblFlush``   unused       0 set: static entries too, else dynamic only.
=============  ===========  ================================================

VLAN table (``gft_fwd_pipe``, VLAN port): ``TblWrite`` and ``TblRead`` at
``index`` = VID, with 16:0 member mask and 33:17 untagged mask.

Stream table (``gft_fwd_pipe``, stream port):

=============  ==============  =============================================
Operation      ``index``       ``data``
=============  ==============  =============================================
``TblAdd``     unused          47:0 DMAC, 59:48 VID, 67:60 stream, 70:68
                               class, 71 class valid. An existing entry of
                               the key is replaced. ``err`` when both
                               buckets and the stash are full.
``TblDelete``  unused          47:0 DMAC, 59:48 VID. ``err`` when absent.
``TblRead``    slot            As for ``TblAdd``, plus 72 valid. Bank b,
                               bucket k, way w is slot b x 4096 + k x 4 + w.
                               Stash entry i is slot 0x4000 + i.
``TblWrite``   0x8000 + rule   Masked rule: 47:0 DMAC, 59:48 VID, 62:60 PCP,
                               67:63 port, 115:68 DMAC mask, 127:116 VID
                               mask, 130:128 PCP mask, 131 match the port,
                               139:132 stream, 142:140 class, 143 class
                               valid, 144 valid. A rule matches when every
                               masked field is equal, and the lowest
                               matching rule wins. Hash entries are looked
                               up first.
``TblRead``    0x8000 + rule   As written.
=============  ==============  =============================================

Stream filter (``gft_psfp``): ``TblWrite`` and ``TblRead`` at ``index`` =
stream, with 10:0 max SDU in bytes without FCS (0 for none), 14:11 stream
gate, 15 gate used, 16 valid, 48:17 CIR in kbit/s, 72:49 CBS in bytes,
96:73 EIR in kbit/s, 120:97 EBS in bytes, 121 meter used.

FRER (``gft_frer``):

=============  ====================  ========================================
Operation      ``index``             ``data``
=============  ====================  ========================================
``TblWrite``   stream                1:0 mode (0 off, 1 PASS, 2 SPLIT, 3
                                     RECOVER), 18:2 split port mask, 25:19
                                     history length (2 to the build's
                                     history), 41:26 reset time in ticks (0
                                     for none), 42 keep the R-tag on egress,
                                     43 latent test enable, 46:44 paths,
                                     62:47 difference, 78:63 period and
                                     94:79 reset period in units of 1,024
                                     ticks, 95 ``ROGUE_AHEAD`` (a number L
                                     or more ahead is rogue, as in IEEE
                                     802.1CB). Writing a row resets its
                                     recovery state to take-any, its
                                     sequence generator to 0 and its latent
                                     test base and periods.
``TblRead``    stream                As written.
``TblRead``    0x8000 + stream x 8   63:0 counter c: 0 passed, 1 discarded,
               + c                   2 out of order, 3 rogue, 4 lost, 5
                                     resets, 6 latent errors.
``TblWrite``   0x8000 + stream x 8   Clears counter c.
               + c
=============  ====================  ========================================
