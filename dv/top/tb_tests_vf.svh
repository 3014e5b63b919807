// Top-level tests of late closes on the merge sublayer, kept FRER records, aging and runts

import "DPI-C" function int m_fdb_bucket_of(input longint mac, input int vid, input int buckets);

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_vf(input string name, output bit known);
  known = 1'b1;
  case (name)
    "pe_close_entered": t_pe_close_entered();
    "pe_close_first_pick": t_pe_close_first_pick();
    "pe_swap_behind_express": t_pe_swap_behind_express();
    "pe_ahead_express_open": t_pe_ahead_express_open();
    "pe_preempt_off_ahead": t_pe_preempt_off_ahead();
    "gate_handback_resend": t_gate_handback_resend();
    "frer_ct_three_kept": t_frer_ct_three_kept();
    "frer_ct_wait_end": t_frer_ct_wait_end();
    "frer_ct_bad_aside": t_frer_ct_bad_aside();
    "ct_latency_all_ports": t_ct_latency_all_ports();
    "ct_delay_change_edge": t_ct_delay_change_edge();
    "fdb_age_ct_headers": t_fdb_age_ct_headers();
    "rx_runt_behind": t_rx_runt_behind();
    "pe_rx_orphan_after_error": t_pe_rx_orphan_after_error();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Late closes on the merge sublayer

// A 1,522-byte preemptable frame is split by a 300-byte express frame, and a swap closes class 0
// from 200 ns before the express frame's last byte to 250 ns after it, in 25 ns steps. Over that
// span the continuation has been read into the merge sublayer and the MAC but has not begun on
// the wire, or has just begun. No preemptable word may leave after the close, and both frames
// must reach the far port once.
task automatic t_pe_close_entered();
  localparam int Closed = 5000;
  localparam int Steps = 19;
  longint to_tx, to_far;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  far = 0;
  for (int r = 0; r < Steps; r++) begin
    longint t_express, express_end, close;
    int waited, ended0;
    ve_all_open(PeTx);
    ended0 = tx_early_ends[PeTx];

    // the preemptable frame, then the express frame that splits it
    send(0, frame(to_tx, mac('h0200, 'h0000_fa20 + r), vtag(0, 2), -1, 1522));
    wait_on_wire(PeTx);
    idle(60);
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fa40 + r), vtag(7, 2), -1, 300));
    far += 2;
    waited = 0;
    while (!(tx_in_frame[PeTx] && tx_smd[PeTx] == 8'hd5) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "the express frame started");
    t_express = tx_sfd_ptp[PeTx];
    express_end = t_express + 296 * 8;

    // commit 4 us ahead of the close, while the express frame is on the wire
    ve_close_list(PeTx, Closed);
    close = express_end - 200 + 25 * r;
    wait_ptp(close - 4000);
    gcl_commit(PeTx, 2, close, Closed + 20000, 0);
    gcl_wait_swap(PeTx);
    drain(40000);
    $display("tb_top: pe_close_entered round %0d: express frame ends at %0d ns, class 0 closes %0d ns after, %0d mPackets ended early, %0d late words so far",
             r, express_end, close - express_end, tx_early_ends[PeTx] - ended0, ve_late_words);
  end
  check(ve_late_words == 0, $sformatf("%0d preemptable words left after the close, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// A lone 1,522-byte preemptable frame on an idle port. The first round measures the delay from
// its reception to its Start word. In the later rounds a commit written 450 to 750 ns ahead
// closes class 0 from 200 ns before that predicted Start to 300 ns after it, so the frame can
// be picked against the old list and its first mPacket be on its way when the swap resolves.
// No preemptable word may leave under the closed gate, and every frame must reach the far
// port once.
task automatic t_pe_close_first_pick();
  localparam int Closed = 5000;
  int leads[3] = '{450, 600, 750};
  int ahead[6] = '{200, 100, 40, 0, -100, -300};
  longint to_tx, to_far, delay;
  int far, round;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ends_rules_on();
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  ve_all_open(PeTx);

  // delay from the end of reception to the Start word
  send(0, frame(to_tx, mac('h0200, 'h0000_fa60), vtag(0, 2), -1, 1522));
  wait_log(PeTx, 0, 1518, delay);
  delay = delay - 8 * 8 - rx_end_ptp[0];
  $display("tb_top: pe_close_first_pick: Start word %0d ns after the end of reception", delay);
  drain(20000);
  far = 1;
  round = 0;
  foreach (leads[l])
    foreach (ahead[b]) begin
      longint sfd_in, start, close;
      int unsigned e;
      int ended0;
      ve_all_open(PeTx);
      ve_close_list(PeTx, Closed);
      ended0 = tx_early_ends[PeTx];
      send(0, frame(to_tx, mac('h0200, 'h0000_fa61 + round), vtag(0, 2), -1, 1522));
      far++;
      sfd_in = rx_last_ptp[0];
      while (rx_last_ptp[0] == sfd_in) @(posedge clk);
      start = rx_last_ptp[0] + 1522 * 8 + delay;
      close = start - ahead[b];

      // every commit register but the commit itself now, the commit just ahead of the change time
      e = GFT_GATE_BASE(PeTx);
      wr(e + GFT_GCL_LEN, 2);
      wr(e + GFT_GCL_BASE_SEC_LO, 0);
      wr(e + GFT_GCL_BASE_SEC_HI, 0);
      wr(e + GFT_GCL_BASE_NS, close);
      wr(e + GFT_GCL_CYCLE, Closed + 20000);
      wr(e + GFT_GCL_EXT, 0);
      apb_sync();
      wait_ptp(close - leads[l]);
      wr(e + GFT_GCL_COMMIT, 1);
      gcl_wait_swap(PeTx);
      drain(40000);
      $display("tb_top: pe_close_first_pick round %0d: Start expected at %0d ns, close %0d ns ahead of it, commit %0d ns before the close, %0d mPackets ended early, %0d late words so far",
               round, start, ahead[b], leads[l], tx_early_ends[PeTx] - ended0, ve_late_words);
      round++;
    end
  check(ve_late_words == 0, $sformatf("%0d preemptable words left under a closed gate, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
  ends_report();
endtask

// A 1,522-byte express frame is on the wire and a 300-byte preemptable frame is picked behind
// it, so its first mPacket waits in the merge sublayer. A commit 0.7 to 4 us ahead closes class 0
// for 5 us from 300 ns before the express frame's last byte to 500 ns after it. No word of the
// preemptable frame may leave under the closed gate, and it must reach the far port whole once,
// after class 0 opens, with the frame number after the last one sent.
task automatic t_pe_swap_behind_express();
  localparam int Closed = 5000;
  // GCL_COMMIT written this long before the change time, which falls this long after the express
  // frame's last byte; a write takes about 500 ns to land, and the frame is picked up to 675 ns
  // ahead of its Start
  int leads[19] = '{4000, 4000, 4000, 1600, 700, 700, 700, 1050, 1050, 1050, 1000, 1000, 1000, 950, 950, 950, 900,
                    900, 900};
  int offsets[19] = '{-300, 0, 500, 100, 0, 100, 250, 0, 100, 200, 0, 100, 200, 0, 100, 200, 0, 100, 200};
  longint to_tx, to_far;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  far = 0;
  foreach (leads[r]) begin
    longint express_end, close, opens;
    int logged, ended0, waited, received;
    int unsigned e, ns;
    bit err;
    ve_all_open(PeTx);
    received = rx_frames[PeSrc];
    logged = tx_log_len[PeTx].size();
    ended0 = tx_early_ends[PeTx];

    // the express frame, then the preemptable frame behind it
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fb20 + r), vtag(7, 2), -1, 1522));
    waited = 0;
    while (!(rx_frames[PeSrc] > received && !rx_busy[PeSrc] && tx_in_frame[PeTx] && tx_smd[PeTx] == 8'hd5 &&
             tx_sfd_ptp[PeTx] > rx_end_ptp[PeSrc]) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 40000, "the express frame is on the wire");
    express_end = tx_sfd_ptp[PeTx] + 1518 * 8;
    send(0, frame(to_tx, mac('h0200, 'h0000_fb40 + r), vtag(0, 2), -1, 300));
    far += 2;
    ve_close_list(PeTx, Closed);
    close = express_end + offsets[r];

    // every commit register but the commit itself now
    e = GFT_GATE_BASE(PeTx);
    wr(e + GFT_GCL_LEN, 2);
    wr(e + GFT_GCL_BASE_SEC_LO, 0);
    wr(e + GFT_GCL_BASE_SEC_HI, 0);
    wr(e + GFT_GCL_BASE_NS, close);
    wr(e + GFT_GCL_CYCLE, Closed + 20000);
    wr(e + GFT_GCL_EXT, 0);
    apb_sync();
    wait_ptp(close - leads[r]);
    wr(e + GFT_GCL_COMMIT, 1);
    gcl_wait_swap(PeTx);
    rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
    opens = longint'(ns) + Closed;
    if (longint'(ns) - close >= 13) $display("tb_top: pe_swap_behind_express round %0d: swap at %0d ns, a later cycle", r, ns);
    drain(40000);
    for (int i = logged; i < tx_log_len[PeTx].size(); i++)
      if (tx_log_len[PeTx][i] == 296) begin
        $display("tb_top: pe_swap_behind_express round %0d: preemptable frame at %0d ns, class 0 open again at %0d ns",
                 r, tx_log_sfd[PeTx][i], opens);
        check(tx_log_sfd[PeTx][i] > opens && tx_log_sfd[PeTx][i] - 64 <= opens + 425 + 13, $sformatf(
              "round %0d: the preemptable frame starts %0d ns after class 0 opens, within 400 ns", r,
              tx_log_sfd[PeTx][i] - 64 - opens));
      end
    $display("tb_top: pe_swap_behind_express round %0d: class 0 closes %0d ns after the express frame, commit %0d ns ahead, %0d mPackets ended early, %0d late words so far",
             r, offsets[r], leads[r], tx_early_ends[PeTx] - ended0, ve_late_words);
  end
  check(ve_late_words == 0, $sformatf("%0d preemptable words left under a closed gate, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// A 1,500-byte preemptable class 0 frame waits behind its closed gate while a 200-byte express
// frame waits for its own gate, which opens at T. The port sends nothing else, so the express
// frame is the head of the highest class with a frame on an idle port and must start within
// 400 ns of T (plus the 25 ns margin). T moves by 7 ns a round over the clock phase.
task automatic t_pe_ahead_express_open();
  localparam int Rounds = 8;
  localparam int Shut = 14000;
  longint to_tx, to_far, worst;
  int unsigned mask, top;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  mask = (1 << NC) - 1;
  top = 1 << (NC - 1);
  far = 0;
  worst = 0;
  for (int r = 0; r < Rounds; r++) begin
    longint t_open, t_sfd;
    int unsigned e, ns;
    bit err;
    int logged;
    ve_all_open(PeTx);
    logged = tx_log_len[PeTx].size();

    // both classes shut, then the express class open, then every class
    gcl_write(PeTx, 0, mask & ~1 & ~top, Shut + 7 * r, OpSet);
    gcl_write(PeTx, -1, mask & ~1, 20000, OpSet);
    gcl_write(PeTx, -1, mask, 20000, OpSet);
    apb_sync();
    gcl_commit(PeTx, 3, longint'(ptp_ns) + 3000, Shut + 7 * r + 40000, 0);
    gcl_wait_swap(PeTx);
    e = GFT_GATE_BASE(PeTx);
    rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
    t_open = longint'(ns) + Shut + 7 * r;
    send(0, frame(to_tx, mac('h0200, 'h0000_fc20 + r), vtag(0, 2), -1, 1500));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fc40 + r), vtag(7, 2), -1, 200));
    far += 2;
    drain(60000);
    wait_log(PeTx, logged, 196, t_sfd);
    if (t_sfd - 64 - t_open > worst) worst = t_sfd - 64 - t_open;
    $display("tb_top: pe_ahead_express_open round %0d: express gate opens at %0d ns, Start %0d ns later", r, t_open,
             t_sfd - 64 - t_open);
    check(t_sfd - 64 >= t_open && t_sfd - 64 <= t_open + 425 + 13, $sformatf(
          "round %0d: the express frame starts %0d ns after its gate opens, within 400 ns", r, t_sfd - 64 - t_open));
  end
  $display("tb_top: pe_ahead_express_open: latest Start %0d ns after the express gate opened", worst);
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// A 1,500-byte class 0 frame waits behind its closed gate on the preempting port, so the
// preemptable context can hold its head, and PREEMPT_EN is cleared from 3 us to 100 ns before
// class 0 opens. A frame picked after the write is an express frame. Every frame must leave
// whole once, within its gate, and reach the far port, and frames split by an express frame
// must pass again once PREEMPT_EN is set back.
task automatic t_pe_preempt_off_ahead();
  localparam int Shut = 24000;
  int ahead_of_open[4] = '{3000, 1000, 300, 100};
  longint to_tx, to_far;
  int unsigned mask, e, ns;
  bit err;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  mask = (1 << NC) - 1;
  far = 0;
  foreach (ahead_of_open[r]) begin
    longint t_open;
    int logged;
    ve_all_open(PeTx);
    logged = tx_log_len[PeTx].size();

    // class 0 shut, then every class open
    gcl_write(PeTx, 0, mask & ~1, Shut, OpSet);
    gcl_write(PeTx, -1, mask, 20000, OpSet);
    apb_sync();
    gcl_commit(PeTx, 2, longint'(ptp_ns) + 3000, Shut + 20000, 0);
    gcl_wait_swap(PeTx);
    e = GFT_GATE_BASE(PeTx);
    rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
    t_open = longint'(ns) + Shut;
    send(0, frame(to_tx, mac('h0200, 'h0000_fc60 + r), vtag(0, 2), -1, 1500));
    far++;

    // preemption off shortly before class 0 opens
    wait_ptp(t_open - ahead_of_open[r]);
    wr(GFT_PORT_BASE(PeTx) + GFT_PORT_PREEMPT, 1 << (NC - 1));
    apb_sync();
    drain(60000);
    for (int i = logged; i < tx_log_len[PeTx].size(); i++)
      $display("tb_top: pe_preempt_off_ahead round %0d: %0d bytes at %0d ns, class 0 opened at %0d ns", r,
               tx_log_len[PeTx][i], tx_log_sfd[PeTx][i], t_open);

    // preemption back on, and a frame split by an express frame
    preempt_cfg(PeTx, 1 << (NC - 1), 64);
    apb_sync();
    send(0, frame(to_tx, mac('h0200, 'h0000_fc80 + r), vtag(0, 2), -1, 1522));
    wait_on_wire(PeTx);
    idle(60);
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fca0 + r), vtag(7, 2), -1, 100));
    far += 2;
    drain(40000);
  end
  $display("tb_top: pe_preempt_off_ahead: %0d frames preempted", mm_count(PeTx, 2));
  check(ve_late_words == 0, $sformatf("%0d preemptable words under a closed gate", ve_late_words));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_count(PeTx, 2) >= 1, "a frame was preempted after PREEMPT_EN was set back");
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// A handed-back express frame

// A 1,522-byte class 0 frame is on the wire and a 400-byte class 0 frame is picked behind it. A
// commit written 560 to 800 ns before its change time closes class 0 for 4 us from just after the
// long frame's end, so the frame behind no longer fits and is handed back at its Start, or
// is not picked. A second 400-byte class 0 frame waits behind it, and class 7 frames come
// during the close. The held frame must be read again and sent whole once, ahead of the other
// class 0 frame, as soon as class 0 opens and the port is free, and no word may leave under a
// closed gate.
task automatic t_gate_handback_resend();
  localparam int Closed = 4000;
  int leads[4] = '{560, 620, 700, 800};
  int offsets[4] = '{0, 40, 150, 400};
  int sent, round, late;
  gate_setup();
  m_strict_gates(1);
  sent = 0;
  late = 0;
  round = 0;
  foreach (leads[l])
    foreach (offsets[o]) begin
      longint t_sfd, close, opens;
      int logged;
      int unsigned e, ns;
      bit err;
      ve_all_open(Eg);
      logged = tx_log_len[Eg].size();
      send(0, long_class0_frame());
      send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), -1, -1, 400));
      send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), -1, -1, 404));
      sent += 3;

      // the long frame is on the wire and the first 400-byte frame waits behind it
      wait_on_wire(Eg);
      while (tx_sfd_ptp[Eg] < longint'(ptp_ns) - 200) @(posedge clk);
      t_sfd = tx_sfd_ptp[Eg];
      ve_close_list(Eg, Closed);
      close = t_sfd + 1522 * 8 + 96 + offsets[o];
      opens = close + Closed;

      // every commit register but the commit itself now, the commit just ahead of the change time
      e = GFT_GATE_BASE(Eg);
      wr(e + GFT_GCL_LEN, 2);
      wr(e + GFT_GCL_BASE_SEC_LO, 0);
      wr(e + GFT_GCL_BASE_SEC_HI, 0);
      wr(e + GFT_GCL_BASE_NS, close);
      wr(e + GFT_GCL_CYCLE, Closed + 20000);
      wr(e + GFT_GCL_EXT, 0);
      apb_sync();
      wait_ptp(close - leads[l]);
      wr(e + GFT_GCL_COMMIT, 1);
      gcl_wait_swap(Eg);
      rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
      if (longint'(ns) - close >= 13) $display("tb_top: gate_handback_resend round %0d: swap at %0d ns, a later cycle", round, ns);

      // class 7 frames while class 0 is closed
      send(1, frame(gate_dmac, mac('h0200, 'h0000_0101), vtag(7, 1), -1, 200));
      send(1, frame(gate_dmac, mac('h0200, 'h0000_0101), vtag(7, 1), -1, 120));
      sent += 2;
      drain(40000);
      for (int i = logged; i < tx_log_len[Eg].size(); i++) begin
        $display("tb_top: gate_handback_resend round %0d: %0d bytes, delimiter at %0d ns", round, tx_log_len[Eg][i],
                 tx_log_sfd[Eg][i]);
        if (tx_log_len[Eg][i] == 400 && tx_log_sfd[Eg][i] > opens) begin
          longint free_at;
          // the port is free when class 0 opens or when the frame ahead has ended with its gap
          free_at = tx_log_sfd[Eg][i-1] + tx_log_len[Eg][i-1] * 8 + 96;
          if (free_at < opens) free_at = opens;
          late++;
          check(tx_log_sfd[Eg][i] - 64 <= free_at + 425 + 13, $sformatf(
                "round %0d: the held 400-byte frame starts %0d ns after the port is free for class 0, within 400 ns",
                round, tx_log_sfd[Eg][i] - 64 - free_at));
        end
      end
      $display("tb_top: gate_handback_resend round %0d: close %0d ns after the long frame, commit %0d ns ahead, %0d early ends so far",
               round, offsets[o], leads[l], tx_aborts[Eg]);
      round++;
    end
  $display("tb_top: gate_handback_resend: the first 400-byte frame waited for class 0 to open in %0d of %0d rounds",
           late, round);
  check(late > 0, "the frame behind the long one waited for the reopening in some round");
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d frames left whole", tx_frames[Eg], sent));
endtask

// ------------------------------------------------------------------
// Kept FRER records

// Set CT_DELAY to its largest, so that cut-through commits come as late as one copy allows
task automatic vf_ct_delay_64();
  int unsigned fwd;
  bit err;
  rd_raw(GFT_SW_FWD, fwd, err);
  wr(GFT_SW_FWD, (fwd & ~GFT_SW_FWD_CT_DELAY_MASK) | (64 << GFT_SW_FWD_CT_DELAY_SHIFT));
  rdc(GFT_SW_FWD);
  apb_sync();
  // the delay lines take the new value after 64 idle cycles
  idle(200);
endtask

// Three 140-byte frames of three RECOVER streams arrive back to back on CtIn, each to its own
// idle port, so their stored ends fall within 205 cycles, less than the commit wait of 289. Each
// stored frame is truncated by a one-cell port limit while its cut-through copy leaves good.
// Three 64-byte frames of the streams follow on CtIn, right behind in even rounds and 8 us later
// in odd rounds. The other path brings every number too, while the records wait in rounds 0 to
// 3 and later in rounds 4 and 5. Every number must leave exactly once.
task automatic t_frer_ct_three_kept();
  localparam int PathOther = 1;
  localparam int Rounds = 6;
  int stream[3] = '{29, 30, 31};
  int out[3];
  longint dmac[3];
  longint truncated, refused;
  longint counters[7];
  int numbers[3];
  out = '{CtOut, NP > 4 ? 4 : 2, NP > 5 ? 5 : 2};
  bring_up();
  basic_setup();
  for (int k = 0; k < 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_d830 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(stream[k], dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 1);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  numbers = '{0, 0, 0};
  for (int round = 0; round < Rounds; round++) begin
    int ids[6];
    int first, other_at;
    longint t0;
    first = 400 + 10 * round;
    for (int k = 0; k < 6; k++)
      ids[k] = frame(dmac[k % 3], mac('h0200, 'h0000_d83f), vtag(7, 1), first + k / 3, k < 3 ? 140 : 64);
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < 3; k++) send(CtIn, ids[k], 0, t0);
    for (int k = 3; k < 6; k++) send(CtIn, ids[k], 0, round % 2 ? t0 + 640 : t0);
    other_at = round < 4 ? 60 + 40 * round : 1500;
    for (int k = 0; k < 6; k++) send(PathOther, ids[k], 0, t0 + other_at);
    for (int k = 0; k < 3; k++) numbers[k] += 2;
    drain(30000);
    for (int k = 0; k < 6; k++)
      check(m_frer_delivered(stream[k % 3], first + k / 3) == 1, $sformatf(
            "the model delivers %0d of stream %0d %0d times, once expected", first + k / 3, stream[k % 3],
            m_frer_delivered(stream[k % 3], first + k / 3)));
    $display("tb_top: frer_ct_three_kept round %0d: other path %0d cycles behind, %0d, %0d and %0d numbers left",
             round, other_at, tx_frames[out[0]], tx_frames[out[1]], tx_frames[out[2]]);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS), refused);
  $display("tb_top: frer_ct_three_kept: %0d stored frames truncated and %0d refused on port %0d, model %0d and %0d",
           truncated, refused, CtIn, m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED)),
           m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS)));
  // a long frame is refused at its first cell instead when the cells of the frame ahead are not
  // yet free, and a short one behind it can be refused too; the records wait either way
  check(truncated + refused >= 3 * Rounds, $sformatf(
        "%0d stored frames truncated or refused by the port cell limit, at least %0d expected", truncated + refused,
        3 * Rounds));
  for (int k = 0; k < 3; k++) begin
    check(tx_frames[out[k]] == numbers[k], $sformatf("%0d of %0d numbers of stream %0d left, each once",
                                                     tx_frames[out[k]], numbers[k], stream[k]));
    frer_stats(stream[k], counters);
  end
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A RECOVER stream cuts through from CtIn to the idle CtOut. Three, then six, 64-byte frames of
// it with a bad FCS come back to back on CtIn, so each cut-through copy is stomped, no commit
// comes and each record is released at its end. Four good frames follow at the minimum gap,
// within a commit wait, and the other path brings every number after such a wait.
// The good numbers must leave once, from CtIn, and the bad ones once from the other path.
task automatic t_frer_ct_bad_aside();
  localparam int Stream = 28;
  localparam int PathOther = 1;
  int bad_runs[2] = '{3, 6};
  longint dmac;
  longint counters[7];
  int first, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d850);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  first = 600;
  sent = 0;
  foreach (bad_runs[r]) begin
    int ids[$];
    longint t0;
    ids.delete();
    for (int k = 0; k < bad_runs[r] + 4; k++)
      ids.push_back(frame(dmac, mac('h0200, 'h0000_d85f), vtag(7, 1), first + k, 64));
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < bad_runs[r] + 4; k++) begin
      if (k < bad_runs[r]) begin
        int bad;
        bad = m_frame_copy(ids[k]);
        m_frame_bad_fcs(bad);
        send(CtIn, bad, 0, t0);
      end else send(CtIn, ids[k], 0, t0);
    end
    for (int k = 0; k < bad_runs[r] + 4; k++) send(PathOther, ids[k], 0, t0 + 1500);
    drain(30000);
    for (int k = 0; k < bad_runs[r] + 4; k++)
      check(m_frer_delivered(Stream, first + k) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                                first + k, m_frer_delivered(Stream, first + k)));
    sent += bad_runs[r] + 4;
    $display("tb_top: frer_ct_bad_aside: %0d bad frames and 4 good ones, %0d frames in all left port %0d",
             bad_runs[r], tx_frames[CtOut], CtOut);
    first += 20;
  end
  frer_stats(Stream, counters);
  check(counters[0] == sent, $sformatf("FRER passed %0d of %0d numbers", counters[0], sent));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// Every port sends a 1,000-byte frame of its own RECOVER stream in the same cycle to the next
// port, with CT_DELAY at 64 and both tags removed, and every stored frame is truncated by a
// port limit of 3 cells while its cut-through copy leaves good. The 16 commits then queue
// together behind the headers of the frames that follow. Behind its long frame and two short
// ones, port p + N/2 sends the other path's 64-byte copy of port p's number, which is parked if
// it comes while the record waits, and three more short frames follow. FRER serves the headers
// of the short frames ahead of the commits. A cut-through commit after the wait would pass the
// parked copy too. Every number must leave exactly once.
task automatic t_frer_ct_wait_end();
  localparam int Rounds = 3;
  // receive cycles of the 1,000-byte frame with its preamble, at 25 words in 64 cycles
  localparam int LongWords = (1008 / 4) * 64 / 25;
  longint dmac[NP], sink;
  longint counters[7];
  longint truncated;
  int first_stream;
  max_cycles = 200000;
  first_stream = CFG.num_streams > 2 * NP ? CFG.num_streams - NP : 0;
  bring_up();
  basic_setup();
  // a static entry with no port, so the short frames are dropped at their headers and hold no cells
  sink = mac('h0200, 'h0000_d980);
  fdb_add(sink, 1, 0, 1'b1);
  for (int p = 0; p < NP; p++) begin
    dmac[p] = mac('h0200, 'h0000_d900 + p);
    fdb_add(dmac[p], 1, 1 << ((p + 1) % NP), 1'b1);
    stream_add(first_stream + p, dmac[p], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
    wr(GFT_PORT_BASE(p) + GFT_PORT_CELL_LIMIT, 3);
  end
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int round = 0; round < Rounds; round++) begin
    longint start;
    int logged[NP];
    for (int p = 0; p < NP; p++) logged[p] = tx_log_len[p].size();
    start = cyc + 100 + 16 * round;
    for (int p = 0; p < NP; p++) begin
      int q;
      q = (p + NP / 2) % NP;
      send(p, frame(dmac[p], mac('h0200, 'h0000_d9f0 + p), vtag(7, 1), 700 + round, 1000), 0, start);
      // headers of every port through the wait, which FRER serves ahead of the commits
      for (int k = 0; k < 2; k++) send(p, frame(sink, mac('h0300, 'h0000_d9e0 + p), -1, -1, 64), 0, start);
      // The other path of stream q starts at least 118 cycles after port p's own long frame ends.
      // Until the writer has closed that truncated frame, within the ingress close bound of 103
      // cycles, the port holds its limit of cells, and the copy could be refused at its first cell.
      send(p, frame(dmac[q], mac('h0200, 'h0000_d9f0 + q), vtag(7, 1), 700 + round, 64), 0, start + LongWords + 118);
      for (int k = 0; k < 3; k++) send(p, frame(sink, mac('h0300, 'h0000_d9e0 + p), -1, -1, 64), 0, start);
    end
    drain(40000);
    for (int p = 0; p < NP; p++) begin
      int d;
      d = (p + 1) % NP;
      check(m_frer_delivered(first_stream + p, 700 + round) == 1, $sformatf(
            "round %0d: the model delivers stream %0d's number %0d times, once expected", round, first_stream + p,
            m_frer_delivered(first_stream + p, 700 + round)));
      check(tx_log_len[d].size() == logged[d] + 1, $sformatf("round %0d: %0d copies of port %0d's number left port %0d, one expected",
                                                            round, tx_log_len[d].size() - logged[d], p, d));
    end
    begin
      longint latest;
      latest = 0;
      // the long frame ended six 64-byte frames with their gaps before the port's last end
      for (int p = 0; p < NP; p++) begin
        longint after_end;
        after_end = (tx_last_ptp[(p + 1) % NP] - (rx_end_ptp[p] - 6 * (64 + 20) * 8)) * 10 / 125;
        if (after_end > latest) latest = after_end;
      end
      $display("tb_top: frer_ct_wait_end round %0d: the last good copy ended %0d cycles after its stored frame, wait 289",
               round, latest);
    end
  end
  for (int p = 0; p < NP; p++) begin
    read_raw_counter(p, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
    check(truncated == Rounds, $sformatf("port %0d truncated %0d of %0d stored frames", p, truncated, Rounds));
  end
  frer_stats(first_stream, counters);
  frer_stats(first_stream + NP - 1, counters);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Cut-through latency with every header at once

// Every port sends a frame with a VLAN tag and an R-tag of its own RECOVER stream in the same
// cycle to the next port, which is idle, and every copy leaves with both tags removed. With the
// reset CT_DELAY each copy must cut through, its delimiter word leaving from S to S + 20 cycles
// (S = f + CT_DELAY + 7, one cycle either way for where the testbench samples), and at most
// 962.5 ns after its receive delimiter word, the bound that Start time gives.
task automatic t_ct_latency_all_ports();
  localparam int Rounds = 4;
  localparam int Removed = 7;
  longint dmac[NP];
  int unsigned fwd;
  bit err;
  int delay, first_stream;
  longint worst;
  int lens[Rounds] = '{64, 1522, 64, 700};
  max_cycles = 200000;
  first_stream = CFG.num_streams > 2 * NP ? CFG.num_streams - 2 * NP : 0;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) begin
    dmac[p] = mac('h0200, 'h0000_da00 + p);
    fdb_add(dmac[p], 1, 1 << ((p + 1) % NP), 1'b1);
    stream_add(first_stream + p, dmac[p], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, fwd, err);
  delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  check(delay == CFG.ct_delay, $sformatf("CT_DELAY reads its reset value %0d", delay));
  worst = 0;
  for (int round = 0; round < Rounds; round++) begin
    int logged[NP];
    int cut;
    longint start;
    for (int p = 0; p < NP; p++) logged[p] = tx_log_len[p].size();
    start = cyc + 100 + 17 * round;
    for (int p = 0; p < NP; p++)
      send(p, frame(dmac[p], mac('h0200, 'h0000_da80 + p), vtag(7, 1), 900 + round, lens[round]), 0, start);
    drain(40000);
    idle(400);
    cut = 0;
    for (int p = 0; p < NP; p++) begin
      int d;
      longint s, latency;
      d = (p + 1) % NP;
      check(tx_log_len[d].size() == logged[d] + 1, $sformatf("round %0d: one copy from port %0d left port %0d",
                                                             round, p, d));
      if (tx_log_len[d].size() != logged[d] + 1) continue;
      // a copy shorter than 64 bytes is padded
      check(tx_log_len[d][logged[d]] == (lens[round] - 10 < 64 ? 64 : lens[round] - 10), $sformatf(
            "round %0d: the copy to port %0d has %0d bytes, both tags removed", round, d, tx_log_len[d][logged[d]]));
      s = rx_data_cyc[p] + delay + Removed;
      latency = tx_log_sfd[d][logged[d]] - rx_last_ptp[p];
      if (latency > worst) worst = latency;
      $display("tb_top: ct_latency_all_ports round %0d: port %0d to %0d, delimiter out at S + %0d, %0d ns", round, p,
               d, tx_sfd_cyc[d] - s, latency);
      check(tx_sfd_cyc[d] >= s - 1 && tx_sfd_cyc[d] <= s + 21, $sformatf(
            "round %0d: the copy to port %0d leaves its delimiter word at S + %0d, S to S + 20 expected", round, d,
            tx_sfd_cyc[d] - s));
      check(latency <= 963, $sformatf("round %0d: the copy to port %0d takes %0d ns, at most 962.5 ns", round, d,
                                      latency));
      cut += tx_sfd_cyc[d] >= s - 1 && tx_sfd_cyc[d] <= s + 21;
    end
    $display("tb_top: ct_latency_all_ports round %0d, %0d-byte frames: %0d of %0d copies cut through", round,
             lens[round], cut, NP);
  end
  $display("tb_top: ct_latency_all_ports: worst %0d ns from delimiter in to delimiter out on the %0d-port build",
           worst, NP);
endtask

// A copy of port p's latest frame left port d either by cut-through, its delimiter word from S - 1
// to S + 21 cycles for S = f + D + A with D the old or the new delay, or stored after its frame
// ended. Returns 1 for a cut-through copy.
function automatic bit vf_ct_either(input string what, input int p, input int d, input int len, input int removed,
                                    input int old_delay, input int new_delay);
  longint s_old, s_new, latency;
  bit in_old, in_new;
  s_old = rx_data_cyc[p] + old_delay + removed;
  s_new = rx_data_cyc[p] + new_delay + removed;
  in_old = tx_sfd_cyc[d] >= s_old - 1 && tx_sfd_cyc[d] <= s_old + 21;
  in_new = tx_sfd_cyc[d] >= s_new - 1 && tx_sfd_cyc[d] <= s_new + 21;
  latency = tx_sfd_ptp[d] - rx_last_ptp[p];
  check(in_old || in_new || latency > longint'(len + 8) * 8, $sformatf(
        "%s: delimiter out at S + %0d for the old delay %0d and S + %0d for the new %0d, and not stored", what,
        tx_sfd_cyc[d] - s_old, old_delay, tx_sfd_cyc[d] - s_new, new_delay));
  return in_old || in_new;
endfunction

// CT_DELAY is written alternately to 64 and 2 while port 1 receives a 300-byte frame of a
// RECOVER stream that cuts through, and port 0 starts a 200-byte cut-through frame 48 to 71
// cycles after port 1's frame has ended, so that the new delay is taken before, in or after the
// cycle of port 0's first word. Each copy must leave once and whole, cut through with the old or
// the new delay or stored, and no Error word may leave a port.
task automatic t_ct_delay_change_edge();
  localparam int Rounds = 48;
  localparam int Stream = 31;
  localparam int OtherOut = NP > 4 ? 4 : 2;
  longint dmac_recover, dmac_plain;
  longint counters[7];
  int unsigned fwd;
  bit err;
  int old_delay, cut;
  bring_up();
  basic_setup();
  dmac_recover = mac('h0200, 'h0000_de01);
  dmac_plain = mac('h0200, 'h0000_de02);
  fdb_add(dmac_recover, 1, 1 << OtherOut, 1'b1);
  fdb_add(dmac_plain, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac_recover, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, fwd, err);
  old_delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  cut = 0;
  rx_past_writes = 1'b1;
  for (int r = 0; r < Rounds; r++) begin
    int new_delay, logged_a, logged_b;
    longint t_end;
    new_delay = r % 2 ? 2 : 64;
    logged_a = tx_log_len[OtherOut].size();
    logged_b = tx_log_len[CtOut].size();
    send(1, frame(dmac_recover, mac('h0200, 'h0000_de11), vtag(7, 1), 1000 + r, 300));
    while (!rx_busy[1]) @(posedge clk);
    idle(40);
    wr(GFT_SW_FWD, (fwd & ~GFT_SW_FWD_CT_DELAY_MASK) | (new_delay << GFT_SW_FWD_CT_DELAY_SHIFT));
    while (rx_busy[1]) @(posedge clk);
    t_end = cyc;
    send(0, frame(dmac_plain, mac('h0200, 'h0000_de12), vtag(7, 1), -1, 200), 0, t_end + 48 + r / 2);
    drain(20000);
    idle(200);
    check(tx_log_len[OtherOut].size() == logged_a + 1 && tx_log_len[CtOut].size() == logged_b + 1, $sformatf(
          "round %0d: one copy of each frame left", r));
    if (tx_log_len[OtherOut].size() == logged_a + 1)
      cut += vf_ct_either($sformatf("round %0d, port 1 to %0d", r, OtherOut), 1, OtherOut, 300, 7, old_delay,
                          new_delay);
    if (tx_log_len[CtOut].size() == logged_b + 1)
      cut += vf_ct_either($sformatf("round %0d, port 0 to %0d", r, CtOut), 0, CtOut, 200, 3, old_delay, new_delay);
    $display("tb_top: ct_delay_change_edge round %0d: delay %0d to %0d, port 0 starts %0d cycles after port 1's frame",
             r, old_delay, new_delay, 48 + r / 2);
    old_delay = new_delay;
  end
  rx_past_writes = 1'b0;
  rdc(GFT_SW_FWD);
  $display("tb_top: ct_delay_change_edge: %0d of %0d copies cut through", cut, 2 * Rounds);
  for (int p = 0; p < NP; p++)
    check(tx_aborts[p] == 0, $sformatf("port %0d ended %0d frames with Error words", p, tx_aborts[p]));
  frer_stats(Stream, counters);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Aging against cut-through headers

// Aging at its fastest setting, a visit every 32 cycles, while every port sends a cut-through
// frame every 203 cycles with the ports 4 cycles apart, so that their headers and learning
// requests fall over 32 cycles and drift against the visits. Sixteen addresses learned at the
// start are never refreshed. Probes to them must go unicast half a sweep later and must flood
// two sweeps later. The probes' buckets share no bucket with the frames' own addresses.
task automatic t_fdb_age_ct_headers();
  localparam int Probes = 16;
  localparam int Period = 203;
  localparam int Buckets = CFG.fdb_entries / CFG.fdb_ways;
  localparam longint Sweep = 32 * Buckets;
  longint dst[NP], src[NP], probe[Probes];
  bit used[Buckets];
  longint t_learn, t_end, base;
  longint probe_at[2];
  int rounds, found;
  max_cycles = 200000;
  bring_up();
  basic_setup();
  for (int b = 0; b < Buckets; b++) used[b] = 1'b0;
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_db00 + p);
    src[p] = mac('h0200, 'h0000_db40 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
    used[m_fdb_bucket_of(dst[p], 1, Buckets)] = 1'b1;
    used[m_fdb_bucket_of(src[p], 1, Buckets)] = 1'b1;
  end
  found = 0;
  for (int i = 0; found < Probes && i < 4096; i++) begin
    longint m;
    int b;
    m = mac('h0200, 'h0010_0000 + 97 * i);
    b = m_fdb_bucket_of(m, 1, Buckets);
    if (used[b]) continue;
    used[b] = 1'b1;
    probe[found++] = m;
  end
  check(found == Probes, $sformatf("%0d addresses in buckets of their own", found));
  ct_enable(1 << (NC - 1));
  wr(GFT_SW_TICK, (1 << 16) | 1);
  apb_sync();

  // learn the probe addresses, one frame each
  for (int k = 0; k < Probes; k++) send(k % NP, frame(dst[(k + 1) % NP], probe[k], -1, -1, 64), 0, cyc + 20 + 60 * (k / NP));
  t_learn = cyc;
  drain(2000);

  // cut-through frames from every port until two sweeps and a margin have passed, with the
  // probes queued in time order among them, half a sweep on and after two sweeps
  base = cyc + 50;
  t_end = t_learn + 2 * Sweep + 1000;
  rounds = int'((t_end - base) / Period);
  probe_at[0] = t_learn + Sweep / 2;
  probe_at[1] = t_learn + 2 * Sweep + 400;
  for (int p = 0; p < NP; p++) begin
    int next;
    next = 0;
    for (int k = 0; k < rounds; k++) begin
      longint at;
      at = base + k * Period + 4 * p;
      while (next < 2 && probe_at[next] <= at) begin
        for (int j = 0; j < Probes; j++)
          if ((j + 5) % NP == p) send(p, frame(probe[j], src[p], -1, -1, 64), 0, probe_at[next]);
        next++;
      end
      send(p, frame(dst[(p + 1) % NP], src[p], vtag(7, 1), -1, 64), 0, at);
    end
  end
  $display("tb_top: fdb_age_ct_headers: %0d cut-through frames per port, sweep %0d cycles, learned at cycle %0d",
           rounds, Sweep, t_learn);
  while (cyc < t_end) @(posedge clk);
  drain(40000);
  $display("tb_top: fdb_age_ct_headers: probes sent %0d and %0d cycles after learning", Sweep / 2, 2 * Sweep + 400);
  rdc(GFT_SW_LEARN_DROPS);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Runts and short orphans behind other frames

// Good frames of 64 to 67, 100, 300, 1,000 and 1,522 bytes, each followed at the minimum gap by
// a runt of 63 down to 5 bytes and then by another good frame. Every good frame must leave, and
// each runt counts once in RX_RUNT and DropRxError.
task automatic t_rx_runt_behind();
  int goods[8] = '{64, 65, 66, 67, 100, 300, 1000, 1522};
  int runts[6] = '{63, 60, 44, 24, 12, 5};
  longint dmac, runt_count, drops, runt0, drops0;
  int n, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc01);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  read_raw_counter(0, GFT_CNT_RX_RUNT, runt0);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops0);
  n = 0;
  sent = 0;
  foreach (goods[g])
    foreach (runts[r]) begin
      send(0, frame(dmac, mac('h0200, 'h0000_dc10 + g), -1, -1, goods[g]));
      send(0, frame(dmac, mac('h0200, 'h0000_dc20 + r), -1, -1, runts[r]));
      send(0, frame(dmac, mac('h0200, 'h0000_dc30 + r), -1, -1, goods[(g + r) % 5]));
      n++;
      sent += 2;
    end
  drain(40000);
  read_raw_counter(0, GFT_CNT_RX_RUNT, runt_count);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops);
  $display("tb_top: rx_runt_behind: %0d runts, RX_RUNT %0d, DropRxError %0d, %0d of %0d good frames left", n,
           runt_count - runt0, drops - drops0, tx_frames[Eg], sent);
  check(runt_count - runt0 == n, $sformatf("RX_RUNT counted %0d of %0d runts", runt_count - runt0, n));
  check(drops - drops0 == n, $sformatf("DropRxError counted %0d of %0d runts", drops - drops0, n));
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d good frames left", tx_frames[Eg], sent));
  read_counters(0);
  apb_sync();
  check_cells("after the runts");
endtask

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
