// Top-level tests of resume fit, resend under soft reset, cut-through on the large build and counters

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_vc(input string name, output bit known);
  known = 1'b1;
  case (name)
    "pe_resume_fit": t_pe_resume_fit(1'b0);
    "pe_reset_resend": t_pe_resume_fit(1'b1);
    "ct_all_headers": t_ct_all_headers();
    "counters_mm_ct": t_counters_mm_ct();
    default: known = 1'b0;
  endcase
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
// Every port sends a cut-through header in the same cycle

localparam int AllStream = 30;

// Read a port statistic as a 64-bit value without comparing it to the model
task automatic stat_raw(input int p, input int k, output longint v);
  int unsigned lo, hi;
  bit err;
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_LO(k), lo, err);
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_LO(k) + 4, hi, err);
  v = {hi, lo};
endtask

// Every port sends an R-tagged frame of its own metered RECOVER stream, which keeps the tag, all
// delimiters in the same cycle, each to the next port, which is idle. A copy cut through when its
// delimiter leaves from S - 1 to S + 21 cycles (S = f + CT_DELAY, no edit), else it was stored and
// starts after its frame has ended. With the reset CT_DELAY, which covers the longest header
// path with every context sending a header at once, every copy must cut through, within the
// 1.0 us target. With CT_DELAY at 2 no decision can reach its port by S, so every copy must be
// stored. CT_SENT and CT_STORED must count the copies seen.
task automatic t_ct_all_headers();
  localparam int Rounds = 3;
  longint dmac[NP];
  longint sent0[NP], stored0[NP];
  int unsigned fwd;
  bit err;
  int reset_delay;
  int lens[Rounds] = '{64, 1522, 1522};
  max_cycles = 300000;
  bring_up();
  basic_setup();
  vlan_write(5, (1 << NP) - 1, 0);
  for (int p = 0; p < NP; p++) begin
    dmac[p] = mac('h0200, 'h0000_e000 + p);
    fdb_add(dmac[p], 5, 1 << ((p + 1) % NP), 1'b1);
    stream_add(AllStream + p, dmac[p], 5, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b1);
    // a meter at 1 Gb/s with a deep bucket, so every frame is green
    psfp_meter(AllStream + p, 1000000, 100000, 0);
  end
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, fwd, err);
  reset_delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  check(reset_delay == CFG.ct_delay, $sformatf("CT_DELAY reads its reset value %0d", reset_delay));
  for (int p = 0; p < NP; p++) begin
    stat_raw(p, GFT_STAT_CT_SENT, sent0[p]);
    stat_raw(p, GFT_STAT_CT_STORED, stored0[p]);
  end

  for (int round = 0; round < Rounds; round++) begin
    int delay, cut, stored;
    int logged[NP];
    longint start;
    delay = round < 2 ? reset_delay : 2;
    if (round == 2) begin
      wr(GFT_SW_FWD, (fwd & ~GFT_SW_FWD_CT_DELAY_MASK) | (delay << GFT_SW_FWD_CT_DELAY_SHIFT));
      apb_sync();
      // a delay line takes the new value after 64 cycles without a word
      idle(200);
    end
    for (int p = 0; p < NP; p++) logged[p] = tx_log_len[p].size();
    start = cyc + 100;
    for (int p = 0; p < NP; p++)
      send(p, frame(dmac[p], mac('h0200, 'h0000_e100 + p), vtag(7, 5), round, lens[round]), 0, start);
    drain(40000);
    idle(400);
    cut = 0;
    stored = 0;
    for (int p = 0; p < NP; p++) begin
      int d;
      longint s, latency;
      d = (p + 1) % NP;
      check(tx_log_len[d].size() == logged[d] + 1, $sformatf("round %0d: one copy from port %0d left port %0d",
                                                             round, p, d));
      if (tx_log_len[d].size() != logged[d] + 1) continue;
      s = rx_data_cyc[p] + (delay > 64 ? 64 : delay);
      latency = tx_log_sfd[d][logged[d]] - rx_last_ptp[p];
      if (tx_sfd_cyc[d] >= s - 1 && tx_sfd_cyc[d] <= s + 21) begin
        cut++;
        $display("tb_top: ct_all_headers round %0d: port %0d to %0d cut through, S + %0d, %0d ns", round, p, d,
                 tx_sfd_cyc[d] - s, latency);
        check(latency <= 1000, $sformatf("round %0d: the copy to port %0d takes %0d ns, at most 1,000 ns", round, d,
                                         latency));
      end else begin
        stored++;
        $display("tb_top: ct_all_headers round %0d: port %0d to %0d stored, S + %0d, %0d ns", round, p, d,
                 tx_sfd_cyc[d] - s, latency);
        check(latency > longint'(lens[round] + 8) * 8, $sformatf(
              "round %0d: the stored copy to port %0d starts after its frame ended", round, d));
      end
    end
    $display("tb_top: ct_all_headers round %0d, %0d-byte frames, CT_DELAY %0d: %0d cut through, %0d stored", round,
             lens[round], delay, cut, stored);
    if (delay == reset_delay)
      check(cut == NP, $sformatf("round %0d: %0d of %0d copies cut through with the reset CT_DELAY", round, cut, NP));
    else check(stored == NP, $sformatf("round %0d: %0d of %0d copies stored with CT_DELAY 2", round, stored, NP));

    // the counts of every port follow what left it
    for (int d = 0; d < NP; d++) begin
      longint sent_now, stored_now;
      int was_cut;
      stat_raw(d, GFT_STAT_CT_SENT, sent_now);
      stat_raw(d, GFT_STAT_CT_STORED, stored_now);
      was_cut = 0;
      if (tx_log_len[d].size() == logged[d] + 1) begin
        longint s;
        int p;
        p = (d + NP - 1) % NP;
        s = rx_data_cyc[p] + (delay > 64 ? 64 : delay);
        was_cut = tx_sfd_cyc[d] >= s - 1 && tx_sfd_cyc[d] <= s + 21;
      end
      check(sent_now == sent0[d] + was_cut && stored_now == stored0[d] + 1 - was_cut, $sformatf(
            "round %0d: port %0d CT_SENT %0d and CT_STORED %0d, %0d and %0d expected", round, d, sent_now - sent0[d],
            stored_now - stored0[d], was_cut, 1 - was_cut));
      sent0[d] = sent_now;
      stored0[d] = stored_now;
    end
  end
endtask

// ------------------------------------------------------------------
// Merge sublayer and cut-through counts against the model

localparam int MmCtCount = 13;
localparam int unsigned MmCtStats[MmCtCount] = '{
    GFT_STAT_MM_TX_FRAGMENTS, GFT_STAT_MM_TX_HOLDS, GFT_STAT_MM_TX_ABANDONED, GFT_STAT_MM_RX_FRAGMENTS,
    GFT_STAT_MM_RX_REASSEMBLED, GFT_STAT_MM_RX_DELIMITER, GFT_STAT_MM_RX_COUNT, GFT_STAT_MM_RX_LOST_END,
    GFT_STAT_MM_RX_BAD_MPACKET, GFT_STAT_CT_SENT, GFT_STAT_CT_STOMPED, GFT_STAT_CT_TRUNCATED, GFT_STAT_CT_STORED
};

// Queue max SDU of the top class on port p, the other class of its register at the reset 1,518
function automatic void top_class_sdu(input int p, input int sdu);
  int c;
  c = NC - 1;
  wr(GFT_PORT_BASE(p) + GFT_PORT_MAX_SDU0 + 4 * (c / 2),
     c % 2 ? (sdu << GFT_PORT_MAX_SDU_ODD_SHIFT) | 1518 : (1518 << GFT_PORT_MAX_SDU_ODD_SHIFT) | sdu);
endfunction

// Read the merge sublayer and cut-through counts of every port as 64-bit values
task automatic read_mm_ct_stats();
  for (int p = 0; p <= NP; p++)
    for (int i = 0; i < MmCtCount; i++) begin
      rdc(GFT_STAT_BASE(p) + GFT_STAT_LO(MmCtStats[i]));
      rdc(GFT_STAT_BASE(p) + GFT_STAT_LO(MmCtStats[i]) + 4);
    end
  apb_sync();
endtask

// Received mPackets with every kind of fault on the port that preempts, preempted frames through
// the loop with a hold in every list cycle, then lone cut-through frames that leave good, stomped
// and truncated, and copies stored because their class is off for cut-through on their port. The
// counts of the merge sublayer and of cut-through are read on every port and compared with the
// model, whose receive counts follow the reassembly rules for each mPacket that a port takes.
task automatic t_counters_mm_ct();
  localparam int Cycle = 50000;
  localparam int HoldAt = 30000;
  localparam int CtStoredOut = NP > 5 ? 5 : 0;
  longint to_tx, to_far, s0, t_read, dmac_rx, dmac_ct, dmac_stored;
  int unsigned ns;
  bit err;
  int f, holds;
  max_cycles = 600000;
  pe_setup(64, to_tx, to_far);
  check(NP > 6 && CFG.merge_mask[PeTx], "the build has the ports of the test");

  // receive faults on the port that preempts
  dmac_rx = mac('h0200, 'h0000_e904);
  fdb_add(dmac_rx, 1, 1 << PeFar, 1'b1);
  f = 0;
  for (int fault = FaultNone; fault <= FaultCode; fault++) begin
    int id, ex, at;
    at = fault == FaultLostStart ? 0 : fault == FaultMissing ? 1 : 2;
    id = frame(dmac_rx, mac('h0200, 'h0000_e910 + fault), vtag(0, 1), -1, 1000);
    ex = frame(dmac_rx, mac('h0200, 'h0000_e920 + fault), vtag(7, 1), -1, 64);
    send_fragments(PeTx, id, f, '{300, 600}, ex, fault, at);
    f = (f + 1) % 4;
    id = frame(dmac_rx, mac('h0200, 'h0000_e930 + fault), vtag(0, 1), -1, 700);
    send_fragments(PeTx, id, f, '{200});
    f = (f + 1) % 4;
    drain(20000);
  end
  // a frame left open by the next first fragment
  begin
    int id;
    id = frame(dmac_rx, mac('h0200, 'h0000_e940), vtag(0, 1), -1, 800);
    send_fragments(PeTx, id, f, '{300, 600}, -1, FaultMissing, 2);
    f = (f + 1) % 4;
    id = frame(dmac_rx, mac('h0200, 'h0000_e941), vtag(0, 1), -1, 600);
    send_fragments(PeTx, id, f, '{200});
    f = (f + 1) % 4;
    drain(20000);
  end
  check(m_vb_stat(PeTx, GFT_STAT_MM_RX_REASSEMBLED) > 0 && m_vb_stat(PeTx, GFT_STAT_MM_RX_LOST_END) > 0,
        "the receive faults reach the model's reassembly");

  // preempted frames through the loop, with a hold in every cycle of the list
  gcl_write(PeTx, 0, 'hff, HoldAt, OpSet);
  gcl_write(PeTx, -1, 'hff, 8000, OpHold);
  gcl_write(PeTx, -1, 'hff, Cycle - HoldAt - 8000, OpRelease);
  apb_sync();
  gcl_commit(PeTx, 3, longint'(ptp_ns) + 10000, Cycle, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  for (int i = 0; i < 8; i++) begin
    send(0, frame(to_tx, mac('h0200, 'h0000_e950), vtag(0, 2), -1, 1522));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_e960), vtag(7, 2), -1, rnd(64, 300)), 0, cyc + 400 + 1300 * i);
  end
  drain(200000);
  check(mm_count(PeTx, 2) > 0, "frames were preempted on the loop");

  // lone cut-through frames: good, bad FCS, over the queue max SDU, and stored
  dmac_ct = mac('h0200, 'h0000_e976);
  dmac_stored = mac('h0200, 'h0000_e975);
  fdb_add(dmac_ct, 1, 1 << CtOut, 1'b1);
  fdb_add(dmac_stored, 1, 1 << CtStoredOut, 1'b1);
  top_class_sdu(CtOut, 300);
  top_class_sdu(CtStoredOut, 0);
  ct_enable(1 << (NC - 1));
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(dmac_ct, mac('h0200, 'h0000_e980), vtag(7, 1), -1, 200 + 20 * i));
    drain(10000);
    idle(400);
  end
  begin
    int bad;
    bad = frame(dmac_ct, mac('h0200, 'h0000_e981), vtag(7, 1), -1, 250);
    m_frame_set_byte(bad, m_frame_len(bad) - 1, m_frame_byte(bad, m_frame_len(bad) - 1) ^ 'h5a);
    send(CtIn, bad);
    drain(10000);
    idle(400);
  end
  for (int i = 0; i < 2; i++) begin
    send(CtIn, frame(dmac_ct, mac('h0200, 'h0000_e982), vtag(7, 1), -1, 600 + 100 * i));
    drain(10000);
    idle(400);
  end
  for (int i = 0; i < 3; i++) begin
    send(CtIn, frame(dmac_stored, mac('h0200, 'h0000_e983), vtag(7, 1), -1, 300));
    drain(10000);
    idle(400);
  end
  check(m_vb_stat(CtOut, GFT_STAT_CT_SENT) == 4 && m_vb_stat(CtOut, GFT_STAT_CT_STOMPED) == 3 &&
        m_vb_stat(CtOut, GFT_STAT_CT_TRUNCATED) == 2 && m_vb_stat(CtStoredOut, GFT_STAT_CT_STORED) == 3,
        "the model counts every lone cut-through case of the test");

  // holds: one each time the hold entry starts; preemption goes off well away from a start, so
  // the count stays fixed while it is read
  while ((longint'(ptp_ns) - s0) % Cycle < HoldAt + 5000 || (longint'(ptp_ns) - s0) % Cycle > HoldAt + 15000)
    @(posedge clk);
  wr(GFT_PORT_BASE(PeTx) + GFT_PORT_PREEMPT, 1 << (NC - 1));
  apb_sync();
  t_read = longint'(ptp_ns);
  holds = int'((t_read - s0 - HoldAt) / Cycle) + 1;
  m_vb_stat_add(PeTx, GFT_STAT_MM_TX_HOLDS, holds);
  $display("tb_top: counters_mm_ct: %0d holds set by %0d ns", holds, t_read);
  read_mm_ct_stats();
endtask
