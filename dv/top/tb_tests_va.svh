// Cut-through, preemption, back-to-back and short gate entry tests

task automatic run_test_va(input string name, output bit found);
  found = 1'b1;
  case (name)
    "line_rate_b2b": t_line_rate_b2b();
    "loopback_mms": t_loopback_mms();
    "gate_entry_short": t_gate_entry_short(1'b1);
    "gate_remainder": t_gate_entry_short(1'b0);
    "ct_latency": t_ct_latency_edits();
    "ct_busy": t_ct_busy();
    "ct_bad_fcs": t_ct_bad_fcs();
    "ct_max_sdu": t_ct_max_sdu();
    "ct_cpu_gaps": t_ct_cpu_gaps();
    "ct_multicast": t_ct_multicast();
    "ct_line_rate": t_ct_line_rate();
    "ct_reset_port": t_ct_reset_port();
    "ct_frer_recover": t_ct_frer_recover();
    "ct_gate_close": t_ct_gate_close();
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
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Back to back at line rate

// Each port first multicasts to the next two ports and then sends to the next one only, so every
// egress queue builds a backlog of Burst frames and keeps it while input and output run at the
// same rate. From its second frame on every port must send at exactly the minimum gap.
task automatic t_line_rate_b2b();
  localparam int Burst = 3;
  int n;
  int lens[$];
  longint group;
  bring_up();
  basic_setup();
  group = mac('h0300, 'h0000_5100);
  for (int p = 0; p < NP; p++) begin
    fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
    fdb_add(group + p, 1, (1 << ((p + 1) % NP)) | (1 << ((p + 2) % NP)), 1'b1);
  end
  n = 40;
  // a long frame first, so that the short ones behind it arrive before the queue runs dry
  for (int i = 0; i < n; i++) lens.push_back(i % 4 == 0 ? 1522 : i % 4 == 1 ? 64 : rnd(64, 1522));
  apb_sync();

  // send the same lengths from every port at the same time
  for (int i = 0; i < n; i++)
    for (int p = 0; p < NP; p++) begin
      longint d;
      d = i < Burst ? group + p : mac('h0200, 'h0000_5000 + (p + 1) % NP);
      send(p, frame(d, mac('h0200, 'h0000_6000 + p), -1, -1, lens[i]), 0, cyc + 50);
    end
  drain(150000);
  read_drop_counters();

  // check the gaps and the rate of every port
  for (int p = 0; p < NP; p++) begin
    real rate;
    rate = 8.0 * tx_wire_bytes[p] / real'(tx_last_ptp[p] - tx_first_ptp[p] + 12 * 8);
    $display("tb_top: line_rate_b2b port %0d sent %0d frames, %0d at the minimum gap, %0.2f Mb/s", p, tx_frames[p],
             tx_backtoback[p], 1000.0 * rate);
    check(tx_frames[p] == n + Burst, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n + Burst));
    for (int i = 1; i < tx_gap_extra[p].size(); i++)
      if (tx_gap_extra[p][i] != 0) $display("tb_top: port %0d frame %0d after a gap %0d bytes over the minimum", p, i,
                                            tx_gap_extra[p][i]);
    check(tx_backtoback[p] == tx_frames[p] - 1, $sformatf(
          "port %0d sent %0d of %0d frames after the first at the minimum gap", p, tx_backtoback[p], tx_frames[p] - 1));
    check(rate > 0.9995 && rate < 1.0005, $sformatf("port %0d sent at %0.2f Mb/s, not 1,000", p, 1000.0 * rate));
  end
endtask

// ------------------------------------------------------------------
// Gate entries shorter than 100 ns

// A list with entries of 40 to 90 ns (or of 100 to 150 ns when short is clear), long entries,
// and a last entry that the cycle boundary cuts to 53 ns. Each GATE_STATE read is sampled at a
// point of the access that depends on the phase of pclk against clk. For each phase the test
// finds the offset into the access that explains the most reads, allowing one cycle for the
// clock crossing and one for the change, and every read must agree with the model's timeline
// there. A change late by three cycles shows as a read that no offset explains, one late by
// less than two cycles may not.
task automatic t_gate_entry_short(input bit short);
  localparam int Span = 320;
  localparam int Jitter = 25;
  localparam int Reads = 600;
  // not a multiple of 100 ns, so that reads of each clock phase drift through the cycle
  localparam int Cycle = 4013;
  localparam int Phases = 5;
  int late_short, late_long, agreed;
  int classes[Reads];
  longint t0s[Reads];
  int unsigned vals[Reads];
  bit ok[Reads][Span];
  int longest;
  int unsigned swap_ns;
  bit err;
  longint s0;
  int intervals[9];
  int starts[10];
  int unsigned gates[9] = '{'hff, 'h7f, 'h80, 'hfe, 'h01, 'h0f, 'hf0, 'h33, 'h55};
  gate_setup();
  m_strict_gates(1);
  // the first eight entries end at 3,960 ns, so the cycle cuts the last one to 53 ns
  if (short) intervals = '{40, 60, 70, 90, 1700, 600, 600, 800, 80};
  else intervals = '{100, 100, 120, 150, 1700, 600, 600, 590, 80};
  starts[0] = 0;
  for (int i = 0; i < 9; i++) begin
    gcl_write(Eg, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
    starts[i+1] = starts[i] + intervals[i];
  end
  apb_sync();
  gcl_commit(Eg, 9, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, swap_ns, err);
  s0 = swap_ns;

  // class 0 frames that fit only the 1,700 ns entry, with strict gates
  late_short = 0;
  late_long = 0;
  agreed = 0;
  for (int i = 0; i < 6; i++) send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), vtag(0, 1), -1, 64), 0, cyc + i * 300);

  // sample the gates
  longest = 0;
  for (int r = 0; r < Reads; r++) begin
    int unsigned v;
    longint t0, t1;
    idle(rnd(0, 7));
    // rd_raw starts on a rising edge of pclk, which comes back to the same core clock phase
    // every 100 ns
    classes[r] = (int'($realtime) % 100) / 20;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    t1 = longint'(ptp_ns);
    check(!err, "GATE_STATE read");
    t0s[r] = t0;
    vals[r] = v & 'hffff;
    if (t1 - t0 > longest) longest = int'(t1 - t0);
    for (int d = 0; d < Span; d++) ok[r][d] = (m_gate_now(Eg, t0 - 13 + d) & 'hffff) == vals[r];
  end
  check(longest + 26 < Span, $sformatf("reads of up to %0d ns fit the span searched", longest));

  // Each phase of the APB clock against the core clock has its own fixed sampling point, so
  // find for each phase the offset into the access that explains the most of its reads.
  for (int k = 0; k < Phases; k++) begin
    int count, best, best_offset;
    count = 0;
    for (int r = 0; r < Reads; r++) count += int'(classes[r] == k);
    best = -1;
    best_offset = 0;
    for (int offset = 0; offset + Jitter < Span; offset++) begin
      int agree;
      agree = 0;
      for (int r = 0; r < Reads; r++)
        if (classes[r] == k) begin
          bit any;
          any = 1'b0;
          for (int j = 0; j <= Jitter; j++) any |= ok[r][offset+j];
          agree += int'(any);
        end
      if (agree > best) begin
        best = agree;
        best_offset = offset - 13;
      end
    end
    $display("tb_top: %s: phase %0d: %0d of %0d reads agree with the model sampled %0d to %0d ns into the access",
             test_name, k, best, count, best_offset, best_offset + Jitter);
    agreed += best;
    // show the reads that disagree, and count them by the length of the entry before the change
    for (int r = 0; r < Reads; r++)
      if (classes[r] == k) begin
        bit any;
        longint t, phase;
        int i, previous;
        any = 1'b0;
        for (int j = 0; j <= Jitter; j++) any |= ok[r][best_offset+13+j];
        if (any) continue;
        t = t0s[r] + best_offset;
        phase = (t - s0) % Cycle;
        $display("tb_top: read at %0d ns (%0d ns into the cycle) shows %04h, model %04h to %04h", t, phase, vals[r],
                 m_gate_now(Eg, t), m_gate_now(Eg, t + Jitter));
        i = 0;
        while (i < 8 && starts[i+1] <= phase + Jitter) i++;
        previous = i == 0 ? Cycle - starts[8] : intervals[i-1];
        if (previous < 100) late_short++;
        else late_long++;
      end
  end
  $display("tb_top: %s: %0d reads disagree near a change after an entry under 100 ns, %0d near one after a longer entry",
           test_name, late_short, late_long);
  check(agreed == Reads, $sformatf("%0d of %0d reads agree with the model's changes within one cycle", agreed, Reads));
  drain(20000);
  check(tx_frames[Eg] == 6, $sformatf("%0d of 6 frames left in the 1,700 ns entry", tx_frames[Eg]));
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
// Cut-through

localparam int CtIn = 0;
localparam int CtOut = Eg;

// Write CT_MASK and keep the build's CT_DELAY
task automatic ct_enable(input int unsigned classes);
  int unsigned v;
  bit err;
  rd_raw(GFT_SW_FWD, v, err);
  check(!err, "SW_FWD read");
  wr(GFT_SW_FWD, (v & ~GFT_SW_FWD_CT_MASK_MASK) | (classes << GFT_SW_FWD_CT_MASK_SHIFT));
  rdc(GFT_SW_FWD);
  apb_sync();
endtask

// Send one frame on port p, wait until port d has sent it and return the time from delimiter
// in to delimiter out
task automatic ct_one(input int p, input int d, input int id, output longint latency);
  int sent;
  longint t_in;
  sent = tx_frames[d];
  apb_sync();
  send(p, id);
  while (!rx_busy[p]) @(posedge clk);
  wait_sent(d, sent + 1);
  // rx_last_ptp holds the delimiter time of the port's latest frame
  t_in = rx_last_ptp[p];
  latency = tx_sfd_ptp[d] - t_in;
  drain(10000);
endtask

// Latency from delimiter in to delimiter out of lone express frames, 64 and 1,522 bytes, with
// no edit, a VLAN tag removed, a VLAN tag pushed, an R-tag inserted and an R-tag removed. The
// delimiter must also leave between the start cycle S = f + CT_DELAY + A and S + 20, one cycle
// either way for where the testbench samples the ports.
task automatic t_ct_latency_edits();
  longint dmac_plain, dmac_split, dmac_recover, lat, worst;
  int unsigned fwd;
  bit err;
  int delay;
  int adds[5] = '{0, 3, 0, 0, 4};
  int lens[2] = '{64, 1522};
  string edits[5] = '{"no edit", "VLAN tag removed", "VLAN tag pushed", "R-tag inserted", "R-tag removed"};
  bring_up();
  basic_setup();
  dmac_plain = mac('h0200, 'h0000_d006);
  dmac_split = mac('h0200, 'h0000_d016);
  dmac_recover = mac('h0200, 'h0000_d026);
  // VLAN 5 is tagged everywhere, VLAN 1 untagged
  vlan_write(5, (1 << NP) - 1, 0);
  fdb_add(dmac_plain, 1, 1 << CtOut, 1'b1);
  fdb_add(dmac_plain, 5, 1 << CtOut, 1'b1);
  stream_add(21, dmac_split, 5, NC - 1, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, 1 << CtOut);
  fdb_add(dmac_recover, 5, 1 << CtOut, 1'b1);
  stream_add(25, dmac_recover, 5, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, fwd, err);
  delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  if (delay > 64) delay = 64;
  worst = 0;
  for (int e = 0; e < 5; e++)
    for (int k = 0; k < 2; k++) begin
      int id;
      case (e)
        0: id = frame(dmac_plain, mac('h0200, 'h0000_d100), vtag(7, 5), -1, lens[k]);
        1: id = frame(dmac_plain, mac('h0200, 'h0000_d100), vtag(7, 1), -1, lens[k]);
        2: begin
          // untagged in with port default PCP 7 and PVID 5
          wr(GFT_PORT_BASE(CtIn) + GFT_PORT_VLAN, 5 | (7 << 12));
          id = frame(dmac_plain, mac('h0200, 'h0000_d100), -1, -1, lens[k]);
        end
        3: id = frame(dmac_split, mac('h0200, 'h0000_d100), vtag(7, 5), -1, lens[k]);
        default: id = frame(dmac_recover, mac('h0200, 'h0000_d100), vtag(7, 5), 200 + k, lens[k]);
      endcase
      ct_one(CtIn, CtOut, id, lat);
      if (e == 2) wr(GFT_PORT_BASE(CtIn) + GFT_PORT_VLAN, 1);
      $display("tb_top: ct_latency %0d ports: %0d-byte frame, %s: %0d ns from delimiter in to delimiter out", NP,
               lens[k], edits[e], lat);
      check(lat <= 1000, $sformatf("%0d-byte frame with %s: latency %0d ns, at most 1,000 ns", lens[k], edits[e], lat));
      begin
        longint s;
        s = rx_data_cyc[CtIn] + delay + adds[e];
        $display("tb_top: ct_latency: delimiter out in cycle S + %0d (CT_DELAY %0d)", tx_sfd_cyc[CtOut] - s, delay);
        check(tx_sfd_cyc[CtOut] >= s - 1 && tx_sfd_cyc[CtOut] <= s + 21, $sformatf(
              "%0d-byte frame with %s: delimiter out %0d cycles after S", lens[k], edits[e], tx_sfd_cyc[CtOut] - s));
      end
      if (lat > worst) worst = lat;
    end
  $display("tb_top: ct_latency worst %0d ns on the %0d-port build", worst, NP);
endtask

// Egress busy or a lower class queued: copies are stored and order per class is kept
task automatic t_ct_busy();
  longint dmac, lat;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d206);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  // a lone express frame cuts through
  ct_one(CtIn, CtOut, frame(dmac, mac('h0200, 'h0000_d200), vtag(7, 1), -1, 200), lat);
  check(lat <= 1000, $sformatf("lone express frame latency %0d ns", lat));
  // long best-effort frames from two ports keep the egress busy and a lower class queued
  for (int i = 0; i < 6; i++) begin
    send(1, frame(dmac, mac('h0200, 'h0000_d210), vtag(0, 1), -1, 1522));
    send(2, frame(dmac, mac('h0200, 'h0000_d220), vtag(0, 1), -1, 1522));
  end
  // express frames behind them from two ports, some while the wire is busy
  for (int i = 0; i < 12; i++) begin
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d230), vtag(7, 1), -1, rnd(64, 400)), 0, cyc + 300 + i * 900);
    send(3, frame(dmac, mac('h0200, 'h0000_d240), vtag(7, 1), -1, rnd(64, 400)), 0, cyc + 700 + i * 1100);
  end
  drain(100000);
  check(tx_frames[CtOut] == 37, $sformatf("%0d of 37 frames left", tx_frames[CtOut]));
endtask

// Bad FCS at ingress: every copy that cut through leaves with a stomped FCS
task automatic t_ct_bad_fcs();
  longint dmac, group;
  int id;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d306);
  group = mac('h0300, 'h0000_d3ff);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(group, 1, (1 << CtOut) | (1 << 1) | (1 << 2), 1'b1);
  ct_enable(1 << (NC - 1));
  apb_sync();
  for (int i = 0; i < 4; i++) begin
    id = frame(i % 2 ? group : dmac, mac('h0200, 'h0000_d300), vtag(7, 1), -1, i < 2 ? 300 : 1522);
    m_frame_bad_fcs(id);
    send(CtIn, id);
    drain(20000);
    // a good one behind it
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d300), vtag(7, 1), -1, 200));
    drain(20000);
  end
  check(m_counter(CtIn, GFT_CNT_RX_FCS) == 4, "four frames ended with a bad FCS");
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_RX_FCS));
  apb_sync();
endtask

// Over max SDU: a cut-through copy over its stream's max SDU, or over the queue max SDU of its
// port, is truncated and stomped. A frame over the queue max SDU of one port only is stored
// to its other ports as usual.
task automatic t_ct_max_sdu();
  longint dmac, group;
  int c, reg_index;
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d406);
  group = mac('h0300, 'h0000_d4ff);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(group, 1, (1 << CtOut) | (1 << 1), 1'b1);
  stream_add(22, dmac, 1, NC - 1, GFT_FRER_MODE_OFF, CFG.frer_history, 0, 0, 1'b0, 500);
  // queue max SDU of 300 bytes for the top class on the cut-through port only
  c = NC - 1;
  reg_index = c / 2;
  rd_raw(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index, v, err);
  v = c % 2 ? (v & 'h0000_ffff) | (300 << 16) : (v & 'hffff_0000) | 300;
  wr(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index, v);
  rdc(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index);
  ct_enable(1 << c);
  apb_sync();
  // the stream's max SDU of 500
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d400), vtag(7, 1), -1, i % 2 ? 1200 : 280));
    drain(20000);
  end
  check(m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_MAX_SDU)) == 2, "two frames over the stream's max SDU");
  // the queue max SDU of 300 on one of two destinations
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(group, mac('h0200, 'h0000_d410), vtag(7, 1), -1, i % 2 ? 800 : 200));
    drain(20000);
  end
  check(tx_frames[1] == 4, $sformatf("%0d of 4 multicast copies left whole on port 1", tx_frames[1]));
endtask

// CPU injection in a cut-through class with long tvalid gaps: never cut through, never underrun
task automatic t_ct_cpu_gaps();
  longint dmac;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d506);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable('hff);
  apb_sync();
  inject_pause_cycles = 160;
  inject_pause_every = 40;
  for (int i = 0; i < 6; i++) begin
    longint t_last;
    int sent;
    sent = tx_frames[CtOut];
    cpu_inject(frame(dmac, mac('h0200, 'h0000_d500), vtag(7, 1), -1, i % 2 ? 1500 : 200), 0);
    t_last = longint'(ptp_ns);
    wait_sent(CtOut, sent + 1);
    $display("tb_top: ct_cpu_gaps: injected frame %0d took its last word at %0d ns, delimiter out at %0d ns", i,
             t_last, tx_sfd_ptp[CtOut]);
    check(tx_sfd_ptp[CtOut] > t_last, "an injected frame starts only after its last word was taken");
  end
  drain(20000);
endtask

// Multicast with some destinations busy: each destination decides on its own
task automatic t_ct_multicast();
  longint group, busy;
  int d1, d2;
  bring_up();
  basic_setup();
  d1 = 1;
  d2 = NP > 3 ? 3 : 2;
  group = mac('h0300, 'h0000_d6ff);
  busy = mac('h0200, 'h0000_d606);
  fdb_add(group, 1, (1 << CtOut) | (1 << d1) | (1 << d2), 1'b1);
  fdb_add(busy, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  apb_sync();
  for (int i = 0; i < 8; i++) begin
    longint t0;
    // keep CtOut busy with a long best-effort frame from another port
    send(d1, frame(busy, mac('h0200, 'h0000_d610), vtag(0, 1), -1, 1522));
    wait_on_wire(CtOut);
    t0 = longint'(ptp_ns);
    send(CtIn, frame(group, mac('h0200, 'h0000_d600), vtag(7, 1), -1, rnd(64, 600)));
    while (rx_busy[CtIn]) @(posedge clk);
    drain(30000);
    // the idle destinations cut through
    check(tx_sfd_ptp[d2] - rx_last_ptp[CtIn] <= 1000, $sformatf("idle destination latency %0d ns",
                                                               tx_sfd_ptp[d2] - rx_last_ptp[CtIn]));
  end
endtask

// Line rate on every port with a cut-through class mixed into uniform traffic. Strict priority
// lets a stored frame wait behind later frames of higher classes, so the model checks instead
// that no port idles while a frame is queued, every gate being open.
task automatic t_ct_line_rate();
  int n;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
  ct_enable(1 << (NC - 1));
  m_work_conserving(1);
  n = 40;
  apb_sync();
  // every port sends the round's length to a destination rotated by the round, so no egress
  // takes more than one frame a round
  for (int i = 0; i < n; i++) begin
    int len;
    len = i % 3 == 0 ? 1522 : rnd(64, 1522);
    for (int p = 0; p < NP; p++) begin
      int d;
      d = (p + 1 + i % (NP - 1)) % NP;
      send(p, frame(mac('h0200, 'h0000_5000 + d), mac('h0200, 'h0000_6000 + p), vtag((i + p) % 4 == 1 ? 7 : 0, 1), -1,
                    len), 0, cyc + 50);
    end
  end
  drain(300000);
  for (int p = 0; p < NP; p++) check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
  check(m_work_judged() > 0, "the model judged no idle time against a queued frame");
  $display("tb_top: ct_line_rate: %0d idle times judged against queued frames, the longest %0d ns past its due start",
           m_work_judged(), m_work_idle_max());
endtask

// Soft reset of the ingress port while its frame cuts through to an idle port and is stored
// for a busy one. Nothing of the frame may leave whole, the cut-through copy ends stomped, and
// every cell comes back.
task automatic t_ct_reset_port();
  longint group, busy;
  int unsigned free0, v;
  bit err;
  int d2, logged, logged2, full;
  bring_up();
  basic_setup();
  d2 = NP > 3 ? 3 : 2;
  group = mac('h0300, 'h0000_d7ff);
  busy = mac('h0200, 'h0000_d703);
  fdb_add(group, 1, (1 << CtOut) | (1 << d2), 1'b1);
  fdb_add(busy, 1, 1 << d2, 1'b1);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FREE_CELLS, free0, err);
  for (int round = 0; round < 3; round++) begin
    int received;
    // the second destination is busy with a long best-effort frame
    send(1, frame(busy, mac('h0200, 'h0000_d710), vtag(0, 1), -1, 1522));
    wait_on_wire(d2);
    logged = tx_log_len[CtOut].size();
    logged2 = tx_log_len[d2].size();
    received = rx_frames[CtIn];
    full = 1400 - 200 * round;
    send(CtIn, frame(group, mac('h0200, 'h0000_d700), vtag(7, 1), -1, full + 4));
    while (rx_frames[CtIn] == received) @(posedge clk);
    idle(300 + 100 * round);
    tx_reset_window[CtIn] = 1'b1;
    tx_reset_window[CtOut] = 1'b1;
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    idle(2000);
    m_inflight_optional();
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    drain(40000);
    tx_reset_window[CtIn] = 1'b0;
    tx_reset_window[CtOut] = 1'b0;
    // the copy that cut through was cut short, and no copy left whole
    begin
      int cut, whole;
      cut = 0;
      whole = 0;
      for (int i = logged; i < tx_log_len[CtOut].size(); i++) begin
        if (tx_log_len[CtOut][i] < full) cut++;
        if (tx_log_len[CtOut][i] == full) whole++;
      end
      for (int i = logged2; i < tx_log_len[d2].size(); i++) if (tx_log_len[d2][i] == full) whole++;
      check(cut == 1, $sformatf("round %0d: %0d cut copies on port %0d, one expected", round, cut, CtOut));
      check(whole == 0, $sformatf("round %0d: %0d whole copies of the reset frame left", round, whole));
    end
  end
  // every cell is free again
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && v == free0, $sformatf("%0d free cells after the drain, %0d before the test", v, free0));
  for (int p = 0; p < NP; p++) begin
    rd_raw(GFT_PORT_BASE(p) + GFT_PORT_CELLS_USED, v, err);
    check(!err && (v & GFT_PORT_CELLS_MASK) == 0, $sformatf("port %0d holds %0d cells after the drain", p, v));
  end
endtask

// A RECOVER stream whose cut-through copy leaves good while its stored frame is truncated by
// the port cell limit: the number is committed, so the second path's copy is discarded
task automatic t_ct_frer_recover();
  longint dmac;
  longint counters[7];
  longint truncated;
  int path_b;
  bring_up();
  basic_setup();
  path_b = 1;
  dmac = mac('h0200, 'h0000_d806);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(23, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  for (int seq = 0; seq < 4; seq++) begin
    int id;
    id = frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), seq, 1000);
    send(CtIn, id);
    // the second path's copy arrives after the first has ended
    send(path_b, id, 0, cyc + 1200);
    drain(30000);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: ct_frer_recover: %0d stored frames truncated on port %0d", truncated, CtIn);
  check(truncated == 4, $sformatf("%0d of 4 stored frames truncated by the port cell limit", truncated));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_TRUNCATED)));
  check(tx_frames[CtOut] == 4, $sformatf("%0d of 4 numbers delivered", tx_frames[CtOut]));
  frer_stats(23, counters);
  rdc(GFT_PORT_BASE(path_b) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A gate that closes before the class's max SDU would end from the cut-through start: the copy
// is stored and sent in the next window
task automatic t_ct_gate_close();
  longint dmac, s0, close;
  int unsigned ns;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d906);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  // every class open for 14 us, then only class 0 for 6 us
  gcl_write(CtOut, 0, 'hff, 14000, OpSet);
  gcl_write(CtOut, -1, 'h01, 6000, OpSet);
  apb_sync();
  gcl_commit(CtOut, 2, longint'(ptp_ns) + 10000, 20000, 0);
  gcl_wait_swap(CtOut);
  rd_raw(GFT_GATE_BASE(CtOut) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  for (int i = 0; i < 4; i++) begin
    int sent;
    // a 600-byte frame whose delimiter arrives 5.5 us before the close
    close = s0 + ((longint'(ptp_ns) - s0) / 20000 + 1) * 20000 + 14000;
    wait_ptp(close - 5500 - 200);
    sent = tx_frames[CtOut];
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d900), vtag(7, 1), -1, 600));
    wait_sent(CtOut, sent + 1);
    $display("tb_top: ct_gate_close: gate closed at %0d ns, frame out at %0d ns", close, tx_sfd_ptp[CtOut]);
    check(tx_sfd_ptp[CtOut] >= close + 6000, $sformatf("the copy waited for the next window (out at %0d ns)",
                                                      tx_sfd_ptp[CtOut]));
    drain(10000);
  end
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
