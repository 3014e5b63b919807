// Preemption and merge sublayer tests

task automatic run_test_preemption(input string name, output bit found);
  found = 1'b1;
  case (name)
    "loopback_mms": t_loopback_mms();
    "pe_rx_fragments": t_pe_rx_fragments();
    "pe_express": t_pe_express(64);
    "pe_min_frag_64": t_pe_express(64, 1);
    "pe_min_frag_256": t_pe_express(256, 1);
    "pe_line_rate": t_pe_line_rate();
    "pe_hold_release": t_pe_hold_release();
    "pe_starvation": t_pe_starvation();
    "pe_soft_reset_tx": t_pe_soft_reset(1'b1);
    "pe_soft_reset_rx": t_pe_soft_reset(1'b0);
    "pe_frer": t_pe_frer();
    "pe_swap_on_wire": t_pe_swap_on_wire(1'b0);
    "pe_swap_suspended": t_pe_swap_on_wire(1'b1);
    "pe_resume_fit": t_pe_resume_fit(1'b0);
    "pe_reset_resend": t_pe_resume_fit(1'b1);
    "pe_rx_orphan_after_error": t_pe_rx_orphan_after_error();
    "pe_rx_short_orphan": t_pe_rx_short_orphan();
    "pe_underrun_read_ahead": t_pe_underrun_read_ahead();
    "pe_disable_suspended": t_pe_disable_suspended();
    "pe_write_resume_ahead": t_pe_write_resume_ahead();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Merge sublayer in the transmit monitor

// Frames looped while this is set may or may not be taken by the looped port
bit loop_optional = 1'b0;

// Preempted frames of each port already handed to the looped port at their first fragment
bit loop_early[NP];
int loop_early_id[NP];

// Receive of every port looped from port p takes the frame that p just sent
function automatic void loop_frame(input int p, input bit preemptable, input longint c_start, input longint t_sfd);
  for (int q = 0; q < NP; q++)
    if (rx_loop[q] == p && preemptable && loop_early[p]) m_rx_end_at(q, loop_early_id[p], cyc + 1);
    else if (rx_loop[q] == p)
      m_rx_frame(q, preemptable ? mm_out_frame(p) : mm_pkt_frame(p), (preemptable ? 8 : 0) | (loop_optional ? 2 : 0),
                 c_start + 3, t_sfd + 12);
  if (preemptable) loop_early[p] = 1'b0;
endfunction

// The first fragment of a preempted frame ended on port p: hand the looped port the expected copy
// that it starts, dated at its delimiter, so that the model judges its header (for FRER) in order
function automatic void loop_first_fragment(input int p, input longint c_start, input longint t_sfd);
  int id;
  bit looped;
  looped = 1'b0;
  for (int q = 0; q < NP; q++) looped |= rx_loop[q] == p;
  if (!looped) return;
  id = m_expected_by_prefix(p, mm_pkt_frame(p), mm_pkt_len(p) - 4);
  check(id >= 0, $sformatf("port %0d first fragment at %0d ns starts an expected copy", p, t_sfd));
  if (id < 0) return;
  loop_early[p] = 1'b1;
  loop_early_id[p] = id;
  // the frame ends when its last mPacket does
  for (int q = 0; q < NP; q++)
    if (rx_loop[q] == p) begin
      m_rx_frame(q, id, 8 | (loop_optional ? 2 : 0), c_start + 3, t_sfd + 12);
      m_rx_end_later(q, id);
    end
endfunction

// Frames and mPackets ended early outside a soft reset, per port, and their start times
int tx_early_ends[NP];
longint tx_early_starts[NP][$];

// A frame or mPacket that port p ended early with Error words outside a soft reset, as the gate
// rule of Egress scheduling does. An mPacket closes its frame's reassembly, and a frame must be
// the start of an expected copy, which stays expected.
function automatic void early_end(input int p, input longint t_start);
  tx_early_ends[p]++;
  tx_early_starts[p].push_back(t_start);
  if (tx_smd[p] != 8'hd5) begin
    int f, kind;
    longint abandoned;
    kind = mm_smd_kind(tx_smd[p], f);
    // the looped port sees a bad mPacket, and the frame counts as abandoned when its first
    // mPacket was sent whole
    for (int q = 0; q < NP; q++) if (rx_loop[q] == p) m_mm_rx(q, kind, f, mm_pkt_frag(p), 2);
    abandoned = mm_count(p, 3);
    check(mm_tx_abort(p) == 0, $sformatf("port %0d mPacket ended early at %0d ns", p, t_start));
    m_vb_stat_add(p, GFT_STAT_MM_TX_ABANDONED, mm_count(p, 3) - abandoned);
    loop_abandoned(p);
  end else check(m_tx_early_end(p, t_start) == 0, $sformatf("port %0d frame ended early at %0d ns", p, t_start));
endfunction

// Error words in place of the delimiter on port p: no byte left and no frame number was used
function automatic void early_end_at_delimiter(input int p, input longint t_start);
  tx_early_ends[p]++;
  tx_early_starts[p].push_back(t_start);
endfunction

// A preempted frame handed to the looped port at its first fragment was abandoned, so the looped
// port discards its reassembly and delivers nothing of it
function automatic void loop_abandoned(input int p);
  if (!loop_early[p]) return;
  loop_early[p] = 1'b0;
  for (int q = 0; q < NP; q++) if (rx_loop[q] == p) m_rx_end_reassembly(q, loop_early_id[p], cyc + 1);
endfunction

// An mPacket other than an express frame ended on port p
function automatic void mpacket_end(input int p, input longint t_start, input longint t_end, input longint c_end);
  int r, len, f;
  longint abandoned;
  abandoned = mm_count(p, 3);
  r = mm_tx_end(p, t_end);
  if (mm_count(p, 3) != abandoned) loop_abandoned(p);
  // merge sublayer counts of the sender and of every port looped from it
  m_vb_stat_add(p, GFT_STAT_MM_TX_ABANDONED, mm_count(p, 3) - abandoned);
  if (mm_smd_kind(tx_smd[p], f) == 3) m_vb_stat_add(p, GFT_STAT_MM_TX_FRAGMENTS, 1);
  for (int q = 0; q < NP; q++)
    if (rx_loop[q] == p) m_mm_rx(q, mm_smd_kind(tx_smd[p], f), f, mm_pkt_frag(p), mm_pkt_check(p));
  if (r < 0) check(1'b0, $sformatf("port %0d mPacket at %0d ns is well formed", p, t_start));
  // the first fragment of a frame that goes on in continuations
  if (r == 0 && mm_smd_kind(tx_smd[p], f) == 2) loop_first_fragment(p, mm_c_start[p], tx_sfd_ptp[p]);
  if (r != 1) return;
  len = mm_out_len(p);
  m_obs_clear(p);
  for (int i = 0; i < len; i += 4) m_obs_word(p, mm_out_word(p, i), len - i < 4 ? len - i : 4);
  if (tx_frames[p] == 0) tx_first_ptp[p] = mm_out_start(p);
  tx_frames[p]++;
  tx_bytes[p] += len;
  tx_last_ptp[p] = t_end;
  tx_log_sfd[p].push_back(mm_out_sfd(p));
  tx_log_len[p].push_back(len);
  check(m_tx_frame(p, mm_out_start(p), t_end, mm_c_start[p], c_end, mm_out_sfd(p)) == 0, $sformatf(
        "port %0d preemptable frame of %0d bytes in %0d mPackets matches the model", p, len, mm_out_frags(p)));
  loop_frame(p, 1'b1, mm_c_start[p], mm_out_sfd(p));
endfunction

// ------------------------------------------------------------------
// mPackets from the receive model

localparam int FaultNone = 0;
localparam int FaultBadCheck = 1;
localparam int FaultMissing = 2;
localparam int FaultCount = 3;
localparam int FaultLostStart = 4;
localparam int FaultCode = 5;

// Send frame id on port p as mPackets cut at the given offsets of the frame, with an express
// frame after the first mPacket when express is not -1. A fault hits mPacket fault_at.
task automatic send_fragments(input int p, input int id, input int f, input int cuts[$], input int express = -1,
                              input int fault = FaultNone, input int fault_at = 1);
  int body, off, n;
  body = m_frame_len(id) - 4;
  off = 0;
  n = cuts.size() + 1;
  for (int k = 0; k < n; k++) begin
    int stop, pkt, frag;
    bit final_pkt;
    stop = k < cuts.size() ? cuts[k] : body;
    final_pkt = k == n - 1;
    frag = k == 0 ? -1 : k - 1;
    if (fault == FaultCount && k == fault_at) frag = frag + 1;
    pkt = mm_build(id, frag, off, stop - off, final_pkt, fault == FaultBadCheck && k == fault_at);
    if (!((fault == FaultMissing || fault == FaultLostStart) && k == fault_at)) begin
      send(p, pkt, fault == FaultNone && final_pkt ? 8 : 0, 0, fault == FaultCode && k == fault_at ? 5 : -1,
           k == 0 ? mm_smd_s(f) : mm_smd_c(f), fault == FaultNone && final_pkt ? id : -1);
      m_mm_rx(p, k == 0 ? 2 : 3, f, frag, (fault == FaultBadCheck || fault == FaultCode) && k == fault_at ? 2 :
              final_pkt ? 0 : 1);
    end
    if (k == 0 && express >= 0) send(p, express);
    off = stop;
  end
endtask

task automatic read_raw_counter(input int p, input int k, output longint v);
  int unsigned lo, hi;
  bit err;
  rd_raw(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k), lo, err);
  rd_raw(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k), hi, err);
  v = {hi, lo};
endtask

// Reassembly on receive: good preempted frames with express frames between their fragments,
// then every kind of corrupted fragment, each followed by a good frame
task automatic t_pe_rx_fragments();
  localparam int Rx = 1;
  localparam int Out = 4;
  longint dmac, count_prev, after;
  int f;
  string names[6] = '{"none", "bad check value", "missing fragment", "wrong fragment count", "lost start",
                      "code error"};
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_e004);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  apb_sync();
  check(CFG.merge_mask[Rx], "the receiving port is merge capable");
  f = 0;
  read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, count_prev);
  for (int fault = FaultNone; fault <= FaultCode; fault++) begin
    int id, ex, at;
    longint now_count;
    at = fault == FaultLostStart ? 0 : fault == FaultMissing ? 1 : 2;
    id = frame(dmac, mac('h0200, 'h0000_e100 + fault), vtag(0, 1), -1, 1000);
    ex = frame(dmac, mac('h0200, 'h0000_e200 + fault), vtag(7, 1), -1, 64);
    $display("tb_top: pe_rx_fragments: frame %0d, fault %s", f, names[fault]);
    send_fragments(Rx, id, f, '{300, 600}, ex, fault, at);
    f = (f + 1) % 4;
    // a good frame behind it, which must be delivered
    id = frame(dmac, mac('h0200, 'h0000_e300 + fault), vtag(0, 1), -1, 700);
    send_fragments(Rx, id, f, '{200});
    f = (f + 1) % 4;
    drain(20000);
    read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, now_count);
    $display("tb_top: pe_rx_fragments: RX_FRAGMENT %0d after fault %s", now_count, names[fault]);
    for (int k = GFT_CNT_RX_FCS; k <= GFT_CNT_RX_ABORT; k++) begin
      longint v;
      read_raw_counter(Rx, k, v);
      if (v != 0) $display("tb_top: pe_rx_fragments: port %0d counter %0d reads %0d", Rx, k, v);
    end
    if (fault == FaultNone) check(now_count == count_prev, "no reassembly discarded without a fault");
    else check(now_count > count_prev, $sformatf("a reassembly discarded and counted for a %s", names[fault]));
    count_prev = now_count;
  end
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Preemption on transmit

localparam int PeTx = 1;
localparam int PeRx = NP > 3 ? 2 : 0;
localparam int PeFar = NP > 4 ? 4 : NP - 1;
localparam int PeSrc = NP > 3 ? 3 : 2;

// Port PeTx preempts class 0 with class 7 express, and its transmit is looped into PeRx. Frames
// come in on VLAN 2 and leave PeTx untagged, so that PeRx takes them into VLAN 3 and sends them
// on to PeFar instead of back to PeTx.
task automatic pe_setup(input int min_frag, output longint to_tx, output longint to_far);
  bring_up();
  basic_setup();
  to_tx = mac('h0200, 'h0000_f001);
  to_far = to_tx;
  vlan_write(2, (1 << 0) | (1 << PeSrc) | (1 << PeTx), 1 << PeTx);
  vlan_write(3, (1 << PeRx) | (1 << PeFar), 1 << PeFar);
  wr(GFT_PORT_BASE(PeRx) + GFT_PORT_VLAN, 3);
  fdb_add(to_tx, 2, 1 << PeTx, 1'b1);
  fdb_add(to_tx, 3, 1 << PeFar, 1'b1);
  preempt_cfg(PeTx, 1 << (NC - 1), min_frag);
  preempt_cfg(PeRx, 1 << (NC - 1), min_frag);
  mm_set_min_frag(PeTx, min_frag);
  rx_loop[PeRx] = PeTx;
  apb_sync();
endtask

// An express frame arrives while a 1,522-byte preemptable frame is on the wire. It may wait for
// MIN_FRAG + 3 bytes of the mPacket and the gap behind it, so it must start within that time
// and 40 ns of pacing of its start on an idle port, and the preempted frame must arrive whole
// at the far port.
task automatic t_pe_express(input int min_frag, input bit sweep = 1'b0);
  longint to_tx, to_far, idle_latency, t_ready, t_sfd, bound;
  int rounds;
  pe_setup(min_frag, to_tx, to_far);
  check(CFG.merge_mask[PeTx] && CFG.merge_mask[PeRx], "both ports of the loop are merge capable");

  // express latency on an idle port
  send(PeSrc, frame(to_tx, mac('h0200, 'h0000_f200), vtag(7, 2), -1, 64));
  wait_sent(PeTx, 1);
  idle_latency = tx_sfd_ptp[PeTx] - rx_end_ptp[PeSrc];
  $display("tb_top: express frame alone: %0d ns from the end of its reception to its delimiter", idle_latency);
  drain(20000);

  rounds = sweep ? 6 : 2;
  for (int i = 0; i < rounds; i++) begin
    int sent, received;
    send(0, frame(to_tx, mac('h0200, 'h0000_f300 + i), vtag(0, 2), -1, 1522));
    wait_on_wire(PeTx);
    // the express frame arrives at a different point of the long frame each round
    idle(100 + i * 97);
    sent = tx_log_len[PeTx].size();
    received = rx_frames[PeSrc];
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_f400 + i), vtag(7, 2), -1, 68 + 8 * i));
    while (rx_frames[PeSrc] == received || rx_busy[PeSrc]) @(posedge clk);
    t_ready = rx_end_ptp[PeSrc];
    // the express frame leaves untagged
    wait_log(PeTx, sent, 64 + 8 * i, t_sfd);
    bound = idle_latency + 8 * (min_frag + 3 + 12) + 40;
    for (int j = sent > 0 ? sent - 1 : 0; j < tx_log_len[PeTx].size(); j++)
      $display("tb_top: port %0d frame of %0d bytes, delimiter at %0d ns", PeTx, tx_log_len[PeTx][j],
               tx_log_sfd[PeTx][j]);
    $display("tb_top: express frame received by %0d ns", t_ready);
    $display("tb_top: round %0d: express delimiter %0d ns after its reception, bound %0d ns", i, t_sfd - t_ready,
             bound);
    check(t_sfd >= 0 && t_sfd - t_ready <= bound, $sformatf("express frame started %0d ns after its reception, bound %0d ns",
                                              t_sfd - t_ready, bound));
    drain(40000);
  end
  check(mm_count(PeTx, 2) >= 1, $sformatf("%0d frames were preempted", mm_count(PeTx, 2)));
  check(mm_errors() == 0, "mPacket checks");
endtask

// Wait for a frame of len bytes on port p after the first n in its log, and return its delimiter time
task automatic wait_log(input int p, input int n, input int len, output longint t_sfd);
  int waited;
  t_sfd = -1;
  waited = 0;
  while (t_sfd < 0 && waited < 60000) begin
    for (int i = n; i < tx_log_len[p].size(); i++) if (tx_log_len[p][i] == len && t_sfd < 0) t_sfd = tx_log_sfd[p][i];
    @(posedge clk);
    waited++;
  end
  check(t_sfd >= 0, $sformatf("port %0d sent a frame of %0d bytes", p, len));
endtask

// Wait until port p has sent n frames
task automatic wait_sent(input int p, input int n);
  int waited;
  waited = 0;
  while (tx_frames[p] < n && waited < 60000) begin
    @(posedge clk);
    waited++;
  end
  check(tx_frames[p] >= n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
endtask

// Express and preemptable traffic together at line rate through the looped port. One source
// sends both, so the port is loaded to line rate and each preemption adds one mPacket overhead.
task automatic t_pe_line_rate();
  longint to_tx, to_far;
  int n;
  pe_setup(64, to_tx, to_far);
  m_set_latency_bound(5000 + 8 * 2 * (8 + 1522) + 8000);
  n = 60;
  for (int i = 0; i < n; i++) begin
    int pcp, len;
    pcp = i % 3 == 2 ? 7 : 0;
    len = pcp == 7 ? rnd(64, 300) : i % 3 == 0 ? 1522 : rnd(200, 1522);
    send(0, frame(to_tx, mac('h0200, 'h0000_f500), vtag(pcp, 2), -1, len), 0, cyc + 50);
  end
  drain(300000);
  $display("tb_top: pe_line_rate: %0d frames left the looped port, %0d preempted, %0d reached the far port",
           tx_frames[PeTx], mm_count(PeTx, 2), tx_frames[PeFar]);
  check(tx_frames[PeFar] == n, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], n));
  check(mm_count(PeTx, 2) >= 1, "some frames were preempted");
  check(mm_errors() == 0, "mPacket checks");
endtask

// Count the preemptable mPackets of port p with a byte on the wire between t0 and t1
function automatic int mpackets_within(input int p, input longint t0, input longint t1);
  int n;
  n = 0;
  for (int i = 0; i < mm_log_count(p); i++) if (mm_log_end(p, i) > t0 && mm_log_start(p, i) < t1) n++;
  return n;
endfunction

// SET_AND_HOLD and SET_AND_RELEASE on the preempting port with a backlog of long preemptable
// frames. After 12 us with every gate open come four short holds of 600 to 624 ns, released
// while the mPacket may still be running to its boundary, then four long holds of 2,000 to
// 2,024 ns, each followed by a release of 2,400 ns. The releases fall at every phase of the
// fragments they resume. From (2 x MIN_FRAG + 32) x 8 ns after a long hold is set until its
// release no preemptable byte may be on the wire, and every frame must arrive whole.
task automatic t_pe_hold_release();
  localparam int Cycle = 48000;
  localparam int Holds = 4;
  localparam int MinFrag = 64;
  longint to_tx, to_far, s0;
  int unsigned ns;
  bit err;
  int n, on_wire;
  pe_setup(MinFrag, to_tx, to_far);
  gcl_write(PeTx, 0, 'hff, 12000, OpSet);
  for (int j = 0; j < 2 * Holds; j++) begin
    gcl_write(PeTx, -1, 'hff, (j < Holds ? 600 : 2000) + 8 * (j % Holds), OpHold);
    gcl_write(PeTx, -1, 'hff, 2400, OpRelease);
  end
  apb_sync();
  gcl_commit(PeTx, 1 + 4 * Holds, longint'(ptp_ns) + 10000, Cycle, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  n = 0;
  on_wire = 0;
  for (int k = 0; k < 4; k++) begin
    longint c0, t;
    c0 = s0 + ((longint'(ptp_ns) - s0) / Cycle + 1) * Cycle;
    // a backlog of long preemptable frames through the holds, and a few express frames
    wait_ptp(c0);
    for (int i = 0; i < 4; i++) begin
      send(0, frame(to_tx, mac('h0200, 'h0000_fa00), vtag(0, 2), -1, 1522 - 4 * k));
      n++;
    end
    for (int i = 0; i < 3; i++) begin
      send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fa10), vtag(7, 2), -1, 200), 0, cyc + 1500 + 900 * i);
      n++;
    end
    wait_ptp(c0 + Cycle);
    t = c0 + 12000;
    for (int j = 0; j < 2 * Holds; j++) begin
      int hold_len, held;
      hold_len = (j < Holds ? 600 : 2000) + 8 * (j % Holds);
      if (j >= Holds) begin
        held = mpackets_within(PeTx, t + (2 * MinFrag + 32) * 8, t + hold_len);
        if (held != 0) $display("tb_top: pe_hold_release: %0d mPackets on the wire in the hold from %0d ns", held, t);
        on_wire += held;
      end
      t += hold_len + 2400;
    end
  end
  drain(60000);
  check(on_wire == 0, $sformatf("%0d preemptable mPackets on the wire while hold was set", on_wire));
  check(mm_count(PeTx, 0) > 0, "preemptable frames were split");
  check(tx_frames[PeFar] == n, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], n));
  check(mm_errors() == 0, "mPacket checks");
endtask

// Two preemptable classes with alternating windows, a backlog of 1,522-byte frames in each and
// express frames throughout. Both classes must complete a frame in every window of their own.
task automatic t_pe_starvation();
  localparam int Cycle = 60000;
  longint to_tx, to_far, s0;
  int unsigned ns;
  bit err;
  int c1;
  pe_setup(64, to_tx, to_far);
  c1 = NC > 2 ? 1 : 0;
  check(NC > 2, "the build has two preemptable classes");
  // the top class is express and always open, classes 0 and 1 take turns
  gcl_write(PeTx, 0, (1 << (NC - 1)) | 'h1, 30000, OpSet);
  gcl_write(PeTx, -1, (1 << (NC - 1)) | (1 << c1), 30000, OpSet);
  apb_sync();
  gcl_commit(PeTx, 2, longint'(ptp_ns) + 10000, Cycle, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  // class 0 frames are 1,522 bytes and class 1 frames 1,510, so they can be told apart
  for (int i = 0; i < 12; i++) begin
    send(0, frame(to_tx, mac('h0200, 'h0000_fb00), vtag(0, 2), -1, 1522));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fb10), vtag((c1 * 8 + NC - 1) / NC, 2), -1, 1510));
  end
  for (int i = 0; i < 60; i++)
    send(5, frame(to_tx, mac('h0200, 'h0000_fb20), vtag(7, 2), -1, rnd(64, 200)), 0, cyc + 200 + i * 500);
  wait_ptp(s0 + ((longint'(ptp_ns) - s0) / Cycle + 4) * Cycle);
  drain(100000);
  // every window of each class that had a backlog
  for (int w = 0; w < 6; w++) begin
    longint w0;
    int cls_len, seen;
    w0 = s0 + w * 30000;
    cls_len = w % 2 == 0 ? 1518 : 1506;
    seen = 0;
    for (int i = 0; i < tx_log_len[PeTx].size(); i++)
      if (tx_log_len[PeTx][i] == cls_len && tx_log_sfd[PeTx][i] >= w0 && tx_log_sfd[PeTx][i] < w0 + 30000) seen++;
    $display("tb_top: pe_starvation window %0d (class %0d): %0d frames", w, w % 2 ? c1 : 0, seen);
    check(seen > 0, $sformatf("class %0d sent in its window from %0d ns", w % 2 ? c1 : 0, w0));
  end
  $display("tb_top: pe_starvation: %0d remainders abandoned", mm_count(PeTx, 3));
  // the list never changes, so no mPacket may be cut at a close by Error words
  check(tx_early_ends[PeTx] == 0, $sformatf("%0d mPackets ended early with Error words", tx_early_ends[PeTx]));
  check(mm_errors() == 0, "mPacket checks");
endtask

// Soft reset of the preempting port (tx) or of the looped port (rx) in the middle of a fragment
task automatic t_pe_soft_reset(input bit tx_side);
  longint to_tx, to_far;
  int victim, before_frames;
  pe_setup(64, to_tx, to_far);
  victim = tx_side ? PeTx : PeRx;
  for (int round = 0; round < 3; round++) begin
    int sent;
    send(0, frame(to_tx, mac('h0200, 'h0000_fc00), vtag(0, 2), -1, 1522));
    wait_on_wire(PeTx);
    // preempt it, then reset while the continuation is on the wire
    sent = tx_log_len[PeTx].size();
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fc10), vtag(7, 2), -1, 100));
    // wait for the continuation after the express frame, then reset a little way into it
    begin
      int f, waited;
      waited = 0;
      while (!(tx_in_frame[PeTx] && mm_smd_kind(tx_smd[PeTx], f) == 3) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    idle(40 + 60 * round);
    check(tx_in_frame[PeTx] && tx_smd[PeTx] != 8'hd5, $sformatf(
          "round %0d: a preemptable mPacket is on the wire of port %0d at the reset", round, PeTx));
    loop_optional = 1'b1;
    tx_reset_window[victim] = 1'b1;
    m_port_optional(PeFar);
    wr(GFT_PORT_BASE(victim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    idle(2000);
    // the frame on the wire at the reset is dropped, so the looped port discards its reassembly
    if (tx_side) begin
      mm_port_restart(PeTx);
      loop_abandoned(PeTx);
    end
    m_inflight_optional();
    wr(GFT_PORT_BASE(victim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    idle(3000);
    loop_optional = 1'b0;
    tx_reset_window[victim] = 1'b0;
    drain(40000);
    // the path works again after the reset
    before_frames = tx_frames[PeFar];
    send(0, frame(to_tx, mac('h0200, 'h0000_fc20), vtag(0, 2), -1, 1000));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fc30), vtag(7, 2), -1, 100), 0, cyc + 1500);
    drain(40000);
    check(tx_frames[PeFar] == before_frames + 2, $sformatf("round %0d: %0d of 2 frames through the loop after the reset",
                                                           round, tx_frames[PeFar] - before_frames));
  end
  check(mm_errors() == 0, "mPacket checks");
endtask

// A late swap closes class 0 about 4 us ahead while a 1,522-byte preemptable frame is on the
// wire as one mPacket that would pass the close by about 7 us. The mPacket must end with its
// Error word before the close, and the frame must be sent again whole once, when class 0 opens
// again 20 us later, within the idle-port lead of its fit. With suspended set, an express frame
// first splits the frame and the swap comes while its continuation is on the wire.
task automatic t_pe_swap_on_wire(input bit suspended);
  localparam int Closed = 20000;
  localparam int Lead = 400;
  localparam int SfdBytes = 8;
  longint to_tx, to_far, t_wire, close, t_cut, t_open;
  int aborts0, resent, frames0;
  pe_setup(64, to_tx, to_far);

  // old list: every gate open
  gcl_write(PeTx, 0, 'hff, 50000, OpSet);
  apb_sync();
  gcl_commit(PeTx, 1, longint'(ptp_ns) + 8000, 50000, 0);
  gcl_wait_swap(PeTx);

  // new list: class 0 closed for 20 us, then every gate open for 20 us
  gcl_write(PeTx, 0, 'hfe, Closed, OpSet);
  gcl_write(PeTx, -1, 'hff, 20000, OpSet);
  apb_sync();
  send(0, frame(to_tx, mac('h0200, 'h0000_fe00), vtag(0, 2), -1, 1522));
  wait_on_wire(PeTx);
  t_wire = longint'(ptp_ns);
  aborts0 = tx_aborts[PeTx];
  frames0 = tx_frames[PeTx];
  if (suspended) begin
    int waited;

    // split the frame with an express frame and wait for its continuation
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fe10), vtag(7, 2), -1, 200));
    waited = 0;
    while (tx_frames[PeTx] == frames0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    idle(60);
    check(tx_frames[PeTx] == frames0 + 1 && tx_in_frame[PeTx] && tx_aborts[PeTx] == aborts0,
          "the express frame left and the continuation is on the wire");
  end else idle(80);
  close = longint'(ptp_ns) + 4000;
  gcl_commit(PeTx, 2, close, 40000, 0);
  $display("tb_top: pe_swap_on_wire: mPacket on the wire from %0d ns, class 0 closes at %0d ns", t_wire, close);

  // watch for the Error word up to 2 us past the close
  t_cut = -1;
  while (tx_aborts[PeTx] == aborts0 && longint'(ptp_ns) < close + 2000) @(posedge clk);
  if (tx_aborts[PeTx] != aborts0) t_cut = longint'(ptp_ns);
  $display("tb_top: pe_swap_on_wire: Error word at %0d ns", t_cut);
  check(t_cut >= 0, "the mPacket on the wire was ended early");
  check(t_cut >= 0 && t_cut <= close, $sformatf("the Error word at %0d ns is on the wire by the close at %0d ns",
                                                t_cut, close));
  gcl_wait_swap(PeTx);
  drain(60000);

  // the resend, whole and once, when class 0 opens again
  t_open = close + Closed;
  resent = 0;
  for (int i = 0; i < tx_log_len[PeTx].size(); i++)
    if (tx_log_len[PeTx][i] == 1518 && tx_log_sfd[PeTx][i] > t_wire) begin
      resent++;
      $display("tb_top: pe_swap_on_wire: resent at %0d ns, %0d ns after class 0 opens", tx_log_sfd[PeTx][i],
               tx_log_sfd[PeTx][i] - t_open);
      check(tx_log_sfd[PeTx][i] >= t_open && tx_log_sfd[PeTx][i] <= t_open + Lead + 25 + SfdBytes * 8 + 13,
            $sformatf("resend delimiter at %0d ns within %0d ns of class 0 opening at %0d ns", tx_log_sfd[PeTx][i],
                      Lead, t_open));
    end
  check(resent == 1, $sformatf("the frame was sent whole %0d times after the cut, once expected", resent));
  check(tx_early_ends[PeTx] == 1, $sformatf("%0d mPackets ended early, 1 expected", tx_early_ends[PeTx]));
  check(tx_frames[PeFar] == 1 + int'(suspended), $sformatf("%0d frames reached the far port, %0d expected",
                                                           tx_frames[PeFar], 1 + int'(suspended)));
  check(mm_errors() == 0, "mPacket checks");
endtask

// A RECOVER stream in a preemptable class on two paths: path A through the preempting port,
// where express frames suspend its 1,200-byte copies, and path B straight into the looped
// port's VLAN with 800-byte copies that start 2.5 to 5.9 us after A's and end good while A's
// copy is still suspended or arriving. A is accepted, so each B copy must wait and be discarded.
task automatic t_pe_frer();
  localparam int PathDirect = 5;
  longint to_tx, to_far;
  longint counters[7];
  pe_setup(64, to_tx, to_far);
  vlan_write(3, (1 << PeRx) | (1 << PeFar) | (1 << PathDirect), 1 << PeFar);
  stream_add(24, to_tx, 3, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  apb_sync();
  for (int seq = 0; seq < 12; seq++) begin
    int id_a, id_b;
    id_a = frame(to_tx, mac('h0200, 'h0000_fd00), vtag(0, 2), seq, 1200);
    id_b = frame(to_tx, mac('h0200, 'h0000_fd00), vtag(0, 3), seq, 800);
    send(0, id_a);
    wait_on_wire(PeTx);
    // an express frame suspends the copy of path A
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fd10), vtag(7, 2), -1, 68));
    // path B's header comes clearly after path A's, and B ends while A is still suspended or
    // arriving
    send(PathDirect, id_b, 0, cyc + 200 + 25 * seq);
    drain(40000);
  end
  $display("tb_top: pe_frer: %0d numbers delivered, %0d frames preempted", tx_frames[PeFar] - 12, mm_count(PeTx, 2));
  frer_stats(24, counters);
  check(mm_count(PeTx, 2) > 0, "copies of path A were preempted");
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// mPackets of the receive models looped into the transmit monitors

task automatic t_loopback_mms();
  int ports[$];
  int bad, errors, f[NP];
  for (int p = 0; p < NP; p++) if (CFG.merge_mask[p]) ports.push_back(p);
  check(ports.size() > 0, "the build has merge-capable ports");
  for (int i = 0; i < 12; i++)
    foreach (ports[k]) begin
      int p, id, ex, len;
      int cuts[$];
      p = ports[k];
      len = rnd(200, 1522);
      id = frame(mac('h0200, i), mac('h0200, 'h100 + p), -1, -1, len);
      ex = frame(mac('h0200, i), mac('h0200, 'h200 + p), -1, -1, rnd(64, 200));
      // boundaries after multiples of four bytes, with a minimum fragment on each side
      for (int c = (64 + rnd(0, 60)) & ~3; c < len - 64 && cuts.size() < 3; c += (64 + rnd(0, 400)) & ~3)
        cuts.push_back(c);
      m_expect_raw(p, id, cyc);
      m_expect_raw(p, ex, cyc);
      apb_sync();
      send_fragments(p, id, f[p], cuts, ex);
      f[p] = (f[p] + 1) % 4;
    end
  drain(200000);
  foreach (ports[k]) begin
    check(tx_frames[ports[k]] == 24, $sformatf("port %0d looped %0d of 24 frames", ports[k], tx_frames[ports[k]]));
    check(mm_count(ports[k], 2) > 0, $sformatf("port %0d reassembled %0d preempted frames", ports[k], mm_count(
          ports[k], 2)));
  end
  check(mm_errors() == 0, "mPacket checks");
  errors = mm_errors();

  // the checks refuse a continuation with a bad check value
  bad = mm_build(frame(mac('h0200, 1), mac('h0200, 2), -1, -1, 300), 0, 0, 100, 1'b0, 1'b1);
  mm_tx_start(NP, mm_smd_c(0), 0, 0);
  for (int i = 0; i < m_frame_len(bad); i += 4)
    mm_tx_word(NP, m_frame_word(bad, i), m_frame_len(bad) - i < 4 ? m_frame_len(bad) - i : 4);
  check(mm_tx_end(NP, 0) < 0 && mm_errors() == errors + 1, "a bad check value is found");
endtask

// ------------------------------------------------------------------
// Resume fit of a suspended preemptable frame

localparam int FitCycle = 80000;
localparam int FitWindow = 40000;
localparam int FitExpressSrc = NP > 5 ? 5 : 0;
localparam int FitExpressLen = 500;
localparam int FitExpressCount = 4;
localparam int FitLongLen = 1522;
localparam int FitShortLen = 1000;

// Length of a frame of the test as it leaves the preempting port, which sends VLAN 2 untagged
function automatic int fit_out_len(input int len);
  return len - 4;
endfunction

// End of the last express frame on port p that started in [t0, t1)
function automatic longint fit_express_end(input int p, input longint t0, input longint t1);
  longint t_end;
  t_end = t0;
  for (int i = 0; i < tx_log_len[p].size(); i++)
    if (tx_log_len[p][i] == fit_out_len(FitExpressLen) && tx_log_sfd[p][i] >= t0 && tx_log_sfd[p][i] < t1 &&
        tx_log_sfd[p][i] + tx_log_len[p][i] * 8 > t_end)
      t_end = tx_log_sfd[p][i] + tx_log_len[p][i] * 8;
  return t_end;
endfunction

// A 1,522-byte frame of class 0 starts as its window opens and is suspended at once by a backlog
// of express frames from two ports, which ends several microseconds before the window closes.
// Its remainder no longer fits, so it must not resume: no mPacket may start between the last
// express frame and the close, the frame is abandoned at the close and sent again whole first
// in the next window, ahead of a 1,000-byte frame of its class. With reset set, the port is put
// in soft reset while the scheduler holds the abandoned frame for its resend: IN_RESET must read
// 1 with every cell free, neither frame may leave afterwards, and the path must work again.
task automatic t_pe_resume_fit(input bit reset);
  longint to_tx, to_far, s0, c0, w1, t_free, first_start, first_end, rem_ns;
  int unsigned ns, v, free0;
  bit err;
  int sent, first, cut, held, logged_far, logged_tx;
  max_cycles = 600000;
  pe_setup(64, to_tx, to_far);
  check(NP > 5 && NC > 2, "the build has an express source besides the looped ports");
  vlan_write(2, (1 << 0) | (1 << PeSrc) | (1 << FitExpressSrc) | (1 << PeTx), 1 << PeTx);
  // the express class always open, class 0 open in the first half of every cycle
  gcl_write(PeTx, 0, (1 << (NC - 1)) | 'h1, FitWindow, OpSet);
  gcl_write(PeTx, -1, 1 << (NC - 1), FitCycle - FitWindow, OpSet);
  apb_sync();
  gcl_commit(PeTx, 2, longint'(ptp_ns) + 10000, FitCycle, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  rd_raw(GFT_SW_FREE_CELLS, free0, err);

  // queue both class 0 frames while their gate is closed
  c0 = s0 + ((longint'(ptp_ns) - s0) / FitCycle + 1) * FitCycle;
  w1 = c0 + FitCycle;
  wait_ptp(c0 + FitWindow + 1000);
  send(0, frame(to_tx, mac('h0200, 'h0000_fe00), vtag(0, 2), -1, FitLongLen));
  send(0, frame(to_tx, mac('h0200, 'h0000_fe01), vtag(0, 2), -1, FitShortLen));

  // express frames from two ports, ready from just after the window opens, twice the line rate
  wait_ptp(w1 - 3400);
  for (int i = 0; i < FitExpressCount; i++)
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fe10), vtag(7, 2), -1, FitExpressLen));
  wait_ptp(w1 - 1000);
  for (int i = 0; i < FitExpressCount; i++)
    send(FitExpressSrc, frame(to_tx, mac('h0200, 'h0000_fe20), vtag(7, 2), -1, FitExpressLen));
  wait_ptp(w1 + FitWindow + 2000);

  // the long frame's first mPacket opened the window
  first = -1;
  for (int i = 0; i < mm_log_count(PeTx); i++)
    if (first < 0 && mm_log_start(PeTx, i) >= w1) first = i;
  check(first >= 0, "a preemptable mPacket started in the window");
  if (first < 0) return;
  first_start = mm_log_start(PeTx, first);
  first_end = mm_log_end(PeTx, first);
  sent = int'((first_end - first_start) / 8) - 8 - 4;
  rem_ns = longint'(fit_out_len(FitLongLen) - sent + 1 + 8) * 8;
  t_free = fit_express_end(PeTx, w1, w1 + FitWindow);
  $display("tb_top: %s: first mPacket %0d to %0d ns (%0d frame bytes), express until %0d ns, close at %0d ns",
           test_name, first_start, first_end, sent, t_free, w1 + FitWindow);
  $display("tb_top: %s: %0d ns left after the express frames, the remainder needs %0d ns", test_name,
           w1 + FitWindow - t_free, rem_ns);
  check(first_start < w1 + 2000 && sent < 400, "the long frame started as its window opened and was suspended early");
  check(t_free > first_end && t_free + 2000 < w1 + FitWindow, "express frames ended at least 2 us before the close");
  check(rem_ns > w1 + FitWindow - t_free + 400, "the remainder does not fit between the express frames and the close");

  // the remainder stays suspended, and no mPacket is cut at the close
  cut = 0;
  for (int i = 0; i < tx_early_starts[PeTx].size(); i++) cut += int'(tx_early_starts[PeTx][i] >= t_free);
  check(mpackets_within(PeTx, t_free, w1 + FitWindow) + cut == 0, $sformatf(
        "no preemptable mPacket on the wire between %0d ns and the close at %0d ns (%0d whole, %0d ended early)",
        t_free, w1 + FitWindow, mpackets_within(PeTx, t_free, w1 + FitWindow), cut));
  check(tx_early_ends[PeTx] == 0, $sformatf("%0d mPackets ended early with Error words", tx_early_ends[PeTx]));

  if (reset) begin
    int polls;
    longint t_reset;
    logged_tx = tx_log_len[PeTx].size();
    // soft reset while the abandoned frame waits for its resend
    t_reset = longint'(ptp_ns);
    tx_reset_window[PeTx] = 1'b1;
    wr(GFT_PORT_BASE(PeTx) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    polls = 0;
    do begin
      rd_raw(GFT_PORT_BASE(PeTx) + GFT_PORT_STATUS, v, err);
      polls++;
    end while ((err || !(v & GFT_PORT_STATUS_IN_RESET)) && polls < 400);
    check(!err && (v & GFT_PORT_STATUS_IN_RESET), $sformatf(
          "IN_RESET of port %0d reads 1 within %0d reads of the soft reset at %0d ns", PeTx, polls, t_reset));
    // a reassembly still open at the looped port holds its cells, because IN_RESET waits only for
    // the frames of the port in reset
    held = mm_open(PeTx) ? (mm_open_len(PeTx) + 127) / 128 : 0;
    rd_raw(GFT_SW_FREE_CELLS, v, err);
    check(!err && v == free0 - held, $sformatf(
          "%0d free cells when IN_RESET reads 1, %0d before the test less %0d held by the looped port's reassembly", v,
          free0, held));
    // the sender drops the suspended frame and restarts its frame numbers
    mm_port_restart(PeTx);
    loop_abandoned(PeTx);
    wr(GFT_PORT_BASE(PeTx) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    idle(1000);
    tx_reset_window[PeTx] = 1'b0;
    // the path works again, for a preemptable and an express frame
    logged_far = tx_frames[PeFar];
    wait_ptp(s0 + ((longint'(ptp_ns) - s0) / FitCycle + 1) * FitCycle);
    send(0, frame(to_tx, mac('h0200, 'h0000_fe30), vtag(0, 2), -1, 800));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fe40), vtag(7, 2), -1, 100), 0, cyc + 400);
    drain(60000);
    check(tx_frames[PeFar] == logged_far + 2, $sformatf("%0d of 2 frames through the loop after the reset",
                                                         tx_frames[PeFar] - logged_far));
    for (int i = logged_tx; i < tx_log_len[PeTx].size(); i++)
      check(tx_log_len[PeTx][i] != fit_out_len(FitLongLen) && tx_log_len[PeTx][i] != fit_out_len(FitShortLen),
            $sformatf("no frame queued before the reset leaves port %0d after it (%0d bytes at %0d ns)", PeTx,
                      tx_log_len[PeTx][i], tx_log_sfd[PeTx][i]));
    rd_raw(GFT_SW_FREE_CELLS, v, err);
    check(!err && v == free0, $sformatf("%0d free cells after the drain, %0d before the test", v, free0));
  end else begin
    longint t_long, t_short;
    drain(80000);
    check(mm_count(PeTx, 3) == 1, $sformatf("%0d frames abandoned on port %0d, one expected", mm_count(PeTx, 3), PeTx));
    // both class 0 frames reach the far port whole, the long one first in the next window
    t_long = -1;
    t_short = -1;
    for (int i = 0; i < tx_log_len[PeTx].size(); i++) begin
      if (tx_log_len[PeTx][i] == fit_out_len(FitLongLen) && t_long < 0) t_long = tx_log_sfd[PeTx][i];
      if (tx_log_len[PeTx][i] == fit_out_len(FitShortLen) && t_short < 0) t_short = tx_log_sfd[PeTx][i];
    end
    check(t_long >= w1 + FitCycle && t_long < w1 + FitCycle + FitWindow, $sformatf(
          "the abandoned frame is sent whole in the next window (at %0d ns)", t_long));
    check(t_short > t_long, $sformatf("the other class 0 frame follows it (at %0d ns)", t_short));
    check(tx_frames[PeFar] == 2 + 2 * FitExpressCount, $sformatf("%0d of %0d frames reached the far port",
                                                                 tx_frames[PeFar], 2 + 2 * FitExpressCount));
    rd_raw(GFT_STAT_BASE(PeTx) + GFT_STAT_LO(GFT_STAT_MM_TX_ABANDONED), v, err);
    check(!err && v == 1, $sformatf("MM_TX_ABANDONED of port %0d reads %0d, one expected", PeTx, v));
  end
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Runts and short orphans behind other frames

// A continuation of 1 to 56 bytes with no reassembly open arrives right behind a frame that
// closed on an error: an express frame with an Error code, an express frame with a bad FCS, or
// a preempted frame whose continuation ends with an Error code. Each orphan counts once in
// RX_FRAGMENT and DropRxError, with the frame before it, and a good frame behind is delivered.
task automatic t_pe_rx_orphan_after_error();
  longint dmac, fragments, drops, codes, fcs, fragments0, drops0, codes0, fcs0;
  int f, rx, out, orphans, reassemblies, code_frames, fcs_frames, good;
  int whole[$];
  rx = 0;
  while (rx < NP - 1 && !CFG.merge_mask[rx]) rx++;
  out = (rx + 1) % NP;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dd04);
  fdb_add(dmac, 1, 1 << out, 1'b1);
  apb_sync();
  check(CFG.merge_mask[rx], "the receiving port is merge capable");
  read_raw_counter(rx, GFT_CNT_RX_FRAGMENT, fragments0);
  read_raw_counter(rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops0);
  read_raw_counter(rx, GFT_CNT_RX_CODE, codes0);
  read_raw_counter(rx, GFT_CNT_RX_FCS, fcs0);
  f = 0;
  orphans = 0;
  reassemblies = 0;
  code_frames = 0;
  fcs_frames = 0;
  good = 0;
  for (int n = 1; n <= 56; n += 11)
    for (int kind = 0; kind < 3; kind++) begin
      int id, orphan, bad, cut[$];
      id = frame(dmac, mac('h0200, 'h0000_dd10 + n), vtag(0, 1), -1, 400);
      case (kind)
        0: begin
          send(rx, id, RxfCode, 0, 30);
          code_frames++;
        end
        1: begin
          bad = m_frame_copy(id);
          m_frame_bad_fcs(bad);
          send(rx, bad);
          fcs_frames++;
        end
        default: begin
          cut = '{200};
          send_fragments(rx, id, f, cut, -1, FaultCode, 1);
          reassemblies++;
        end
      endcase

      // the orphan right behind, with the frame number of the closed frame or the next one
      orphan = mm_build(id, n % 2, 200, n, n % 3 == 0, 0);
      send(rx, orphan, 0, 0, -1, mm_smd_c(kind == 2 && n % 2 ? f : (f + 1) % 4));
      m_mm_rx(rx, 3, kind == 2 && n % 2 ? f : (f + 1) % 4, n % 2, n % 3 == 0 ? 0 : 1);
      orphans++;
      if (kind == 2) f = (f + 1) % 4;

      // a good frame behind them
      send(rx, frame(dmac, mac('h0200, 'h0000_dd80 + n), vtag(0, 1), -1, 100));
      good++;
    end
  drain(30000);
  read_raw_counter(rx, GFT_CNT_RX_FRAGMENT, fragments);
  read_raw_counter(rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops);
  read_raw_counter(rx, GFT_CNT_RX_CODE, codes);
  read_raw_counter(rx, GFT_CNT_RX_FCS, fcs);
  $display("tb_top: pe_rx_orphan_after_error: %0d orphans, RX_FRAGMENT %0d, DropRxError %0d, RX_CODE %0d, RX_FCS %0d",
           orphans, fragments - fragments0, drops - drops0, codes - codes0, fcs - fcs0);
  check(fragments - fragments0 == orphans + reassemblies, $sformatf("RX_FRAGMENT counted %0d, %0d expected",
                                                                    fragments - fragments0, orphans + reassemblies));
  check(drops - drops0 == orphans + reassemblies + code_frames + fcs_frames, $sformatf(
        "DropRxError counted %0d, %0d expected", drops - drops0, orphans + reassemblies + code_frames + fcs_frames));
  check(codes - codes0 == code_frames, $sformatf("RX_CODE counted %0d of %0d", codes - codes0, code_frames));
  check(fcs - fcs0 == fcs_frames, $sformatf("RX_FCS counted %0d of %0d", fcs - fcs0, fcs_frames));
  check(tx_frames[out] == good, $sformatf("%0d of %0d good frames left port %0d", tx_frames[out], good, out));
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// A continuation with no reassembly open, shorter than a minimum frame, right behind a start
// mPacket that ends bad. Both discarded reassemblies are counted, and a good frame behind
// them is delivered.

task automatic t_pe_rx_short_orphan();
  longint dmac, fragments, drops, fragments_before, drops_before;
  int f, rounds, Rx, Out;
  int whole[$];
  // the first merge-capable port receives, and the next port sends the good frames on
  Rx = 0;
  while (Rx < NP - 1 && !CFG.merge_mask[Rx]) Rx++;
  Out = (Rx + 1) % NP;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_e804);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  apb_sync();
  check(CFG.merge_mask[Rx], "the receiving port is merge capable");
  read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments_before);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops_before);
  f = 0;
  rounds = 0;

  // continuations of 1 to 56 bytes after the fragment count, each behind a bad start of its
  // own length
  for (int n = 1; n <= 56; n += 5) begin
    int id, start, orphan;
    for (int k = 0; k < 2; k++) begin
      int len;
      len = k == 0 ? 300 : 60;
      id = frame(dmac, mac('h0200, 'h0000_e900 + n), vtag(0, 1), -1, len + 200);
      start = mm_build(id, -1, 0, len, 0, 1);
      orphan = mm_build(id, 0, len, n, 0, 0);
      send(Rx, start, 0, 0, -1, mm_smd_s(f));
      m_mm_rx(Rx, 2, f, -1, 2);
      send(Rx, orphan, 0, 0, -1, mm_smd_c((f + 1) % 4));
      m_mm_rx(Rx, 3, (f + 1) % 4, 0, 1);
      f = (f + 2) % 4;
      rounds++;
      // the second one is followed at once by a good preemptable frame in one mPacket
      if (k == 1) begin
        send_fragments(Rx, frame(dmac, mac('h0200, 'h0000_eb00 + n), vtag(0, 1), -1, 80), f, whole);
        f = (f + 1) % 4;
      end
    end
    // a good frame behind them
    send(Rx, frame(dmac, mac('h0200, 'h0000_ea00 + n), vtag(0, 1), -1, 100));
    drain(20000);
  end
  $display("tb_top: pe_rx_short_orphan: %0d bad starts, each followed by a short continuation", rounds);

  read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops);
  $display("tb_top: pe_rx_short_orphan: RX_FRAGMENT %0d, DropRxError %0d", fragments - fragments_before,
           drops - drops_before);
  check(fragments - fragments_before == 2 * rounds, $sformatf(
        "RX_FRAGMENT counted %0d reassemblies discarded, %0d sent", fragments - fragments_before, 2 * rounds));
  check(drops - drops_before == 2 * rounds, $sformatf("DropRxError counted %0d frames, %0d sent",
                                                      drops - drops_before, 2 * rounds));
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Egress of the merge sublayer under express traffic and PORT_PREEMPT writes

// Lowest PCP that the reset PCP map gives class c
function automatic int class_pcp(input int c);
  return (c * 8 + NC - 1) / NC;
endfunction

// Wire log of one port: every frame or mPacket with its Start, its end (Terminate or Error word)
// and its delimiter kind (1 express, 2 SMD-S, 3 SMD-C), and whether the port's reassembly was
// closed after it
int wl_port = -1;
longint wl_start[$];
longint wl_end[$];
int wl_kind[$];
bit wl_closed[$];
bit wl_in = 1'b0;
longint wl_t0 = 0;

// Sample after the monitors have taken the rising edge
always @(negedge clk) begin
  if (wl_port >= 0) begin
    bit now_in;
    now_in = tx_in_frame[wl_port];
    if (now_in && !wl_in) wl_t0 = longint'(ptp_ns) - 12;
    if (!now_in && wl_in) begin
      int f;
      wl_start.push_back(wl_t0);
      wl_end.push_back(longint'(ptp_ns) - 12);
      wl_kind.push_back(mm_smd_kind(tx_smd[wl_port], f));
      wl_closed.push_back(!mm_open(wl_port));
    end
    wl_in = now_in;
  end
end

// Preemptable frames of 300 to 1,500 bytes at the line rate with zero to three short express
// frames between them, each 50 to 400 cycles after the last, on a port whose express mask is 0x1D
// with MIN_FRAG 192, then preemptable frames one at a time with an express frame close behind.
// The line is clean and no list is written, so no mPacket may end with Error words, every
// mPacket must meet MIN_FRAG and every frame must leave whole.
task automatic t_pe_underrun_read_ahead();
  localparam int Frames = 120;
  int tx, pre_src, ex_src, express_mask, sent, express, pre_classes[$], ex_classes[$];
  longint dmac, t_pre, t_ex;
  tx = NP > 6 ? 4 : 0;
  pre_src = NP > 6 ? 5 : 1;
  ex_src = NP > 6 ? 6 : 2;
  seed = seed_start(4100);
  bring_up();
  basic_setup();
  m_strict_gates(1);
  ends_rules_on();
  check(CFG.merge_mask[tx], $sformatf("port %0d is merge capable", tx));
  express_mask = 'h1d & ((1 << NC) - 1);
  for (int c = 0; c < NC; c++)
    if ((express_mask >> c) & 1) ex_classes.push_back(c);
    else pre_classes.push_back(c);
  check(pre_classes.size() > 0 && ex_classes.size() > 0, "the build has express and preemptable classes");
  dmac = mac('h0200, 'h0000_c104);
  fdb_add(dmac, 1, 1 << tx, 1'b1);
  preempt_cfg(tx, express_mask, 192);
  mm_set_min_frag(tx, 192);
  apb_sync();
  $display("tb_top: pe_underrun_read_ahead: port %0d, express mask %0h, MIN_FRAG 192", tx, express_mask);

  // queue the whole stimulus, timed from now
  sent = 0;
  express = 0;
  t_pre = cyc + 100;
  for (int i = 0; i < Frames; i++) begin
    int len, k;
    len = rnd(300, 1500);
    send(pre_src, frame(dmac, mac('h0200, 'h0000_c110), vtag(class_pcp(pre_classes[rnd(0, pre_classes.size() - 1)]),
                                                           1), -1, len), 0, t_pre);
    sent++;
    t_ex = t_pre;
    k = rnd(0, 3);
    for (int j = 0; j < k; j++) begin
      t_ex += rnd(50, 400);
      send(ex_src, frame(dmac, mac('h0200, 'h0000_c120), vtag(class_pcp(ex_classes[rnd(0, ex_classes.size() - 1)]), 1),
                         -1, rnd(64, 200)), 0, t_ex);
      sent++;
      express++;
    end
    t_pre += (len + 20) * 8 * 10 / 125;
  end
  max_cycles = t_pre + 200000;
  drain(200000);
  $display("tb_top: pe_underrun_read_ahead: %0d frames at the line rate sent, %0d left port %0d", sent, tx_frames[tx],
           tx);

  // Then each preemptable frame alone, with an express frame whose reception ends from 600 ns
  // before to 3 us after the preemptable frame's, so that it is read as that frame starts.
  t_pre = cyc + 100;
  for (int i = 0; i < Frames; i++) begin
    int len, ex_len;
    len = rnd(300, 1500);
    ex_len = rnd(64, 200);
    send(pre_src, frame(dmac, mac('h0200, 'h0000_c130), vtag(class_pcp(pre_classes[rnd(0, pre_classes.size() - 1)]),
                                                           1), -1, len), 0, t_pre);
    t_ex = t_pre + (len - ex_len) * 8 * 10 / 125 + rnd(-50, 250);
    send(ex_src, frame(dmac, mac('h0200, 'h0000_c140), vtag(class_pcp(ex_classes[rnd(0, ex_classes.size() - 1)]), 1),
                       -1, ex_len), 0, t_ex);
    sent += 2;
    express++;
    t_pre += (len + ex_len + 40) * 8 * 10 / 125 + rnd(300, 600);
  end
  max_cycles = t_pre + 200000;
  drain(200000);
  $display("tb_top: pe_underrun_read_ahead: %0d frames (%0d express), %0d left port %0d, %0d preempted, %0d ended early",
           sent, express, tx_frames[tx], tx, mm_count(tx, 2), tx_early_ends[tx]);
  ends_report();
  check(tx_early_ends[tx] == 0, $sformatf("%0d frames or mPackets ended with Error words on a clean line, the first at %0d ns",
                                          tx_early_ends[tx], tx_early_ends[tx] ? tx_early_starts[tx][0] : 0));
  check(tx_frames[tx] == sent, $sformatf("%0d of %0d frames left port %0d whole", tx_frames[tx], sent, tx));
  check(mm_count(tx, 2) > 0, "express frames preempted some frames");
  check(mm_errors() == 0, "mPacket checks");
endtask

// A class 0 frame of 470, 1,000 or 1,500 bytes is suspended by class 1 frames, and PORT_PREEMPT is
// written with PREEMPT_EN clear while it waits. Class 0 and class 1 traffic then goes on with
// class 1 frames spaced apart, so the port has idle express time. The suspended frame must be
// finished in its own context before any class 0 frame received after the write leaves, and
// while PREEMPT_EN stays clear.
task automatic t_pe_disable_suspended();
  int lengths[3] = '{470, 1000, 1500};
  int tx, src, ex_src, far_sent, express_pcp;
  longint dmac;
  tx = 0;
  src = 1;
  ex_src = 2;
  seed = seed_start(4200);
  bring_up();
  basic_setup();
  ends_rules_on();
  check(CFG.merge_mask[tx] && NC >= 2, $sformatf("port %0d is merge capable and the build has two classes", tx));
  dmac = mac('h0200, 'h0000_c204);
  fdb_add(dmac, 1, 1 << tx, 1'b1);
  express_pcp = class_pcp(1);
  foreach (lengths[r]) begin
    int logged, waited, overtaken, done_at, n0;
    longint t_write, t_on, t_done;
    bit suspended;
    preempt_cfg(tx, 1 << 1, 64);
    mm_set_min_frag(tx, 64);
    apb_sync();
    drain(20000);
    logged = tx_log_len[tx].size();

    // the class 0 frame, then class 1 frames that suspend it
    send(src, frame(dmac, mac('h0200, 'h0000_c210 + r), vtag(0, 1), -1, lengths[r]));
    wait_on_wire(tx);
    send(ex_src, frame(dmac, mac('h0200, 'h0000_c220), vtag(express_pcp, 1), -1, 64));
    for (int i = 0; i < 5; i++) send(ex_src, frame(dmac, mac('h0200, 'h0000_c220), vtag(express_pcp, 1), -1, 200));
    waited = 0;
    suspended = 1'b0;
    while (!suspended && waited < 20000) begin
      @(negedge clk);
      suspended = mm_open(tx) && tx_in_frame[tx] && tx_smd[tx] == 8'hd5;
      waited++;
    end
    check(suspended, $sformatf("round %0d: the %0d-byte frame is suspended behind an express frame", r, lengths[r]));

    // preemption off while it waits
    wr(GFT_PORT_BASE(tx) + GFT_PORT_PREEMPT, 1 << 1);
    apb_sync();
    t_write = longint'(ptp_ns);
    n0 = tx_log_len[tx].size();
    $display("tb_top: pe_disable_suspended round %0d: %0d-byte frame suspended, PREEMPT_EN cleared at %0d ns", r,
             lengths[r], t_write);

    // class 0 frames have odd lengths and class 1 frames even ones, so the log tells them apart
    for (int i = 0; i < 8; i++) begin
      int len;
      len = rnd(150, 750) * 2;
      send(src, frame(dmac, mac('h0200, 'h0000_c230), vtag(i % 2 ? express_pcp : 0, 1), -1, i % 2 ? len : len + 1));
    end
    for (int i = 0; i < 12; i++)
      send(ex_src, frame(dmac, mac('h0200, 'h0000_c240), vtag(express_pcp, 1), -1, rnd(32, 100) * 2), 0,
           cyc + i * 400 + rnd(0, 150));
    drain(40000);

    // the suspended frame, and the class 0 frames that left ahead of it
    t_done = -1;
    done_at = -1;
    for (int i = logged; i < tx_log_len[tx].size(); i++)
      if (tx_log_len[tx][i] == lengths[r] - 4 && done_at < 0) done_at = i;
    overtaken = 0;
    for (int i = n0; i < (done_at < 0 ? tx_log_len[tx].size() : done_at); i++) overtaken += tx_log_len[tx][i] % 2;
    if (done_at >= 0) t_done = tx_log_sfd[tx][done_at];
    $display("tb_top: pe_disable_suspended round %0d: frame done %s, %0d class 0 frames left ahead of it", r,
             done_at >= 0 ? "yes" : "no", overtaken);
    check(done_at >= 0, $sformatf("round %0d: the suspended frame was finished while PREEMPT_EN stayed clear", r));
    check(overtaken == 0, $sformatf("round %0d: %0d class 0 frames received after the write left before the frame", r,
                                    overtaken));

    // preemption back on, so that a stuck frame can leave before the next round
    preempt_cfg(tx, 1 << 1, 64);
    apb_sync();
    drain(40000);
  end
  check(mm_errors() == 0, "mPacket checks");
endtask

// Queue a 1,522-byte class 0 frame that ends its reception 6 us before t_open, and class c_long
// frames of long_len and 100 bytes and a 100-byte class c_short frame ahead of it
task automatic wra_round_frames(input int r, input longint dmac, input int long_len, input int c_long,
                                input int c_short, input longint t_open);
  send(2, frame(dmac, mac('h0200, 'h0000_c320 + r), vtag(class_pcp(c_long), 1), -1, long_len));
  send(2, frame(dmac, mac('h0200, 'h0000_c330 + r), vtag(class_pcp(c_short), 1), -1, 100));
  send(1, frame(dmac, mac('h0200, 'h0000_c310 + r), vtag(0, 1), -1, 1522), 0,
       cyc + (t_open - 6000 - (1522 + 20) * 8 - longint'(ptp_ns)) * 10 / 125);
endtask

// The two express frames of a round in the wire log from entry n0 on, and what left between them
task automatic wra_pair(input string part, input int r, input int n0, output int e1, output int e2);
  e1 = -1;
  e2 = -1;
  for (int i = n0; i < wl_kind.size(); i++) begin
    $display("tb_top: pe_write_resume_ahead %s round %0d: kind %0d from %0d to %0d ns%s", part, r, wl_kind[i],
             wl_start[i], wl_end[i], wl_closed[i] ? "" : ", frame open");
    if (wl_kind[i] == 1 && e1 >= 0 && e2 < 0) e2 = i;
    if (wl_kind[i] == 1 && e1 < 0) e1 = i;
  end
  check(e1 >= 0 && e2 > e1, $sformatf("%s round %0d: both express frames left", part, r));
endtask

// Bound of the end of a preemptable mPacket that an express frame preempts. The express frame is
// ready at the merge sublayer by its pick plus the worst delay from pick to wire (400 ns), the
// merge sublayer decides a boundary up to 200 ns ahead of the wire, and the express frame then
// waits for at most MIN_FRAG + 3 bytes of the mPacket, here with the MIN_FRAG of 64 that the
// class 0 frame started with. An mPacket is never shorter than MIN_FRAG.
function automatic longint wra_cut_bound(input longint t_pick, input longint mpacket_start);
  longint bound;
  bound = t_pick + 400 + 200 + (64 + 3) * 8;
  if (bound < mpacket_start + (8 + 64) * 8) bound = mpacket_start + (8 + 64) * 8;
  return bound;
endfunction

// Next allowed end of the continuation i, which had begun in the merge sublayer before the short
// express frame's pick. It is at least MIN_FRAG bytes long, so with MIN_FRAG 64 it ends after at
// most 67 bytes unless no boundary is left and it runs to the end of its frame.
function automatic longint wra_next_end(input int i);
  return wl_closed[i] ? wl_end[i] : wl_start[i] + (8 + 64 + 3) * 8;
endfunction

// Latest Start on the wire of a continuation that resumed in the merge sublayer before a pick in
// the gate change at t. A pick waits out the cycle of a resume and the three after it (50 ns),
// and the merge sublayer runs at most 200 ns ahead of the wire.
function automatic longint wra_resumed_by(input longint t);
  return t + 50 + 200;
endfunction

// The long express frame e1 was picked as its gate opened at t_open, with the class 0 frame's first
// mPacket on the wire, so that mPacket ends by the bound above and e1 follows it at the gap.
// Returns 1 when it started later.
function automatic bit wra_long_late(input string part, input int r, input int e1, input longint t_open);
  longint bound;
  if (e1 < 1 || wl_kind[e1-1] != 2 || wl_start[e1-1] > t_open) begin
    check(1'b0, $sformatf("%s round %0d: the class 0 frame's first mPacket was on the wire as the gate opened", part,
                          r));
    return 1'b1;
  end
  bound = wra_cut_bound(t_open, wl_start[e1-1]) + 128;
  check(wl_start[e1] <= bound + 45, $sformatf(
        "%s round %0d: the long express frame starts at %0d ns, %0d ns after the bound %0d ns", part, r, wl_start[e1],
        wl_start[e1] - bound, bound));
  return wl_start[e1] > bound + 45;
endfunction

// A 1,522-byte class 0 frame is on the wire when the gate of a queued long express frame opens at
// T1, so that frame suspends it. PORT_PREEMPT is then written with PREEMPT_EN clear and MIN_FRAG
// 256 while the class 0 frame waits. The write applies to frames picked after it, and the class 0
// frame keeps its own context.
//
// In part A a 100-byte express frame of the same class was queued with the long one, so it was
// picked while the long one was on the wire and must follow it at the minimum gap. The write
// lands from 1.8 us before the long frame's end to 300 ns after it, or near T1. In both parts the
// long frame must start by its own projected first byte, with the class 0 frame's first mPacket
// ending at a boundary of its own MIN_FRAG.
//
// In part B (builds with three classes) the short frame is of a second express class whose gate
// opens at T2, 0 to 500 ns before the end of the long frame, and the write lands near T2. It is
// picked at T2, so it must start by its projected first byte, the latest of T2 + 400 ns, the
// end of the long frame plus the gap and, when a continuation of the class 0 frame had resumed
// in the merge sublayer before the pick, that continuation's next allowed end plus the gap. Such
// a continuation can reach the wire after T2, and every continuation that starts by
// wra_resumed_by(T2) is taken as one. A continuation in front of it must end at a boundary of
// MIN_FRAG 64. The long frame's length is set from the delay to its Start
// seen in part A.
task automatic t_pe_write_resume_ahead();
  localparam int Shut = 20000;
  localparam int Open = 20000;
  localparam int Gap = 128;
  localparam int Slack = 45;
  localparam int ToT2 = 10000;
  int offsets[12] = '{-2000, -1000, -600, -400, -300, -200, -150, -100, 0, 100, 200, 300};
  int at_open[4] = '{-200, 0, 200, 400};
  int before_end[5] = '{500, 300, 200, 100, 0};
  int leads[3] = '{350, 200, 50};
  int tx, c_long, c_short, late, rounds;
  int unsigned mask, all;
  longint dmac, s0, start_delay;
  int unsigned ns;
  bit err;
  tx = 0;
  bring_up();
  basic_setup();
  m_strict_gates(1);
  ends_rules_on();
  check(CFG.merge_mask[tx] && NC >= 2, $sformatf("port %0d is merge capable and the build has two classes", tx));
  dmac = mac('h0200, 'h0000_c304);
  fdb_add(dmac, 1, 1 << tx, 1'b1);
  c_long = NC - 1;
  c_short = NC >= 3 ? NC - 2 : NC - 1;
  mask = (1 << c_long) | (1 << c_short);
  all = (1 << NC) - 1;

  // express gates shut until T1, then the short frame's class until T2
  if (c_short != c_long) begin
    gcl_write(tx, 0, all & ~mask, Shut, OpSet);
    gcl_write(tx, -1, all & ~(1 << c_short), ToT2, OpSet);
    gcl_write(tx, -1, all, Open - ToT2, OpSet);
  end else begin
    gcl_write(tx, 0, all & ~mask, Shut, OpSet);
    gcl_write(tx, -1, all, Open, OpSet);
  end
  apb_sync();
  gcl_commit(tx, c_short != c_long ? 3 : 2, longint'(ptp_ns) + 10000, Shut + Open, 0);
  gcl_wait_swap(tx);
  rd_raw(GFT_GATE_BASE(tx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wl_port = tx;
  late = 0;
  rounds = 0;
  start_delay = -1;

  // part A
  for (int r = 0; r < $size(offsets) + $size(at_open); r++) begin
    longint c0, t_open, e1_sfd, gap;
    int n0, waited, e1, e2;
    preempt_cfg(tx, mask, 64);
    mm_set_min_frag(tx, 64);
    apb_sync();
    drain(20000);
    c0 = s0 + ((longint'(ptp_ns) - s0) / (Shut + Open) + 1) * (Shut + Open);
    t_open = c0 + Shut;
    wait_ptp(c0 + 500);
    wra_round_frames(r, dmac, 1200, c_long, c_long, t_open);
    n0 = wl_kind.size();
    if (r >= $size(offsets)) begin
      wait_ptp(t_open + at_open[r-$size(offsets)] - 200);
      wr(GFT_PORT_BASE(tx) + GFT_PORT_PREEMPT, mask | (3 << 9));
      apb_sync();
    end

    // the long express frame on the wire after T1
    waited = 0;
    while (!(tx_in_frame[tx] && tx_smd[tx] == 8'hd5 && longint'(ptp_ns) > t_open) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 40000, $sformatf("part A round %0d: the long express frame started after its gate opened", r));
    e1_sfd = tx_sfd_ptp[tx];
    if (r < $size(offsets)) begin
      wait_ptp(e1_sfd + 1196 * 8 + offsets[r] - 200);
      wr(GFT_PORT_BASE(tx) + GFT_PORT_PREEMPT, mask | (3 << 9));
      apb_sync();
    end
    $display("tb_top: pe_write_resume_ahead part A round %0d: long express frame from %0d ns, %s %0d ns", r, e1_sfd,
             "PORT_PREEMPT written by", longint'(ptp_ns));
    drain(40000);
    wra_pair("part A", r, n0, e1, e2);
    if (e1 < 0 || e2 <= e1) continue;
    if (start_delay < 0) start_delay = wl_start[e1] - t_open;
    gap = wl_start[e2] - wl_end[e1];
    rounds++;
    if (wra_long_late("part A", r, e1, t_open) || e2 != e1 + 1 || gap > Gap + Slack) late++;
    check(e2 == e1 + 1 && gap <= Gap + Slack, $sformatf(
          "part A round %0d: the short express frame starts %0d ns after the long one, behind %0d mPackets", r, gap,
          e2 - e1 - 1));
  end

  // part B
  if (c_short != c_long && start_delay >= 0)
    foreach (before_end[x])
      foreach (leads[w]) begin
        longint c0, t_open, t2, bound;
        int n0, e1, e2, long_len;
        preempt_cfg(tx, mask, 64);
        mm_set_min_frag(tx, 64);
        apb_sync();
        drain(20000);
        c0 = s0 + ((longint'(ptp_ns) - s0) / (Shut + Open) + 1) * (Shut + Open);
        t_open = c0 + Shut;
        t2 = t_open + ToT2;
        long_len = int'((ToT2 + before_end[x] - start_delay) / 8) - 8 + 4;
        wait_ptp(c0 + 500);
        wra_round_frames(100 + rounds, dmac, long_len, c_long, c_short, t_open);
        n0 = wl_kind.size();
        wait_ptp(t2 - leads[w]);
        wr(GFT_PORT_BASE(tx) + GFT_PORT_PREEMPT, mask | (3 << 9));
        apb_sync();
        $display("tb_top: pe_write_resume_ahead part B: %0d-byte express frame, second class opens at %0d ns, %s %0d ns",
                 long_len, t2, "PORT_PREEMPT written by", longint'(ptp_ns));
        drain(40000);
        wra_pair("part B", x * $size(leads) + w, n0, e1, e2);
        if (e1 < 0 || e2 <= e1) continue;
        bound = t2 + 400 > wl_end[e1] + Gap ? t2 + 400 : wl_end[e1] + Gap;
        for (int i = e1 + 1; i < e2; i++)
          if (wl_start[i] <= wra_resumed_by(t2) && wra_next_end(i) + Gap > bound) bound = wra_next_end(i) + Gap;
        for (int i = e1 + 1; i < e2; i++)
          check(wl_end[i] <= wra_cut_bound(t2, wl_start[i]) + Slack, $sformatf(
                "part B: the continuation from %0d ns in front of the short express frame ends at %0d ns, %0d ns %s",
                wl_start[i], wl_end[i], wl_end[i] - wra_cut_bound(t2, wl_start[i]), "after its bound for MIN_FRAG 64"));
        rounds++;
        if (wra_long_late("part B", x * $size(leads) + w, e1, t_open) || wl_start[e2] > bound + Slack) late++;
        check(wl_start[e2] <= bound + Slack, $sformatf(
              "part B: the short express frame picked at %0d ns starts at %0d ns, %0d ns after its projection %0d ns",
              t2, wl_start[e2], wl_start[e2] - bound, bound));
      end
  $display("tb_top: pe_write_resume_ahead: %0d of %0d rounds with the short express frame late", late, rounds);
  preempt_cfg(tx, mask, 64);
  apb_sync();
  check(mm_errors() == 0, "mPacket checks");
endtask
