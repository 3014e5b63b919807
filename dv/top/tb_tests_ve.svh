// Top-level tests of late swaps, kept FRER records and reset corners

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_ve(input string name, output bit known);
  known = 1'b1;
  case (name)
    "gate_late_pick": t_gate_late_pick();
    "gate_late_pick_idle": t_gate_late_pick_idle();
    "pe_late_continuation": t_pe_late_continuation();
    "pe_close_fast_rate": t_pe_close_rate(1000000);
    "pe_close_slow_rate": t_pe_close_rate(-1000000);
    "gate_ext_below_cycle": t_gate_ext(1);
    "gate_ext_at_cycle": t_gate_ext_at_cycle();
    "frer_ct_two_kept": t_frer_ct_two_kept();
    "frer_ct_longest": t_frer_ct_longest();
    "cpu_short_once": t_cpu_short_once();
    "reset_from_zero": t_reset_from_zero();
    "cov_reset_idle": t_cov_reset_idle();
    "pe_close_idle_late": t_pe_close_idle_late();
    "frer_ct_seven_aside": t_frer_ct_seven_aside();
    "frer_ct_runts_wait": t_frer_ct_runts_wait();
    "frer_ct_reset_aside": t_frer_ct_reset_aside();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Preemptable words against their gate

// Port and class watched, and the words of preemptable mPackets seen while that class's gate
// was closed. The Start word is judged with its delimiter word, which follows it at once.
int ve_watch_port = -1;
int ve_watch_class = 0;
int ve_watch_state = 0;
int ve_late_words = 0;
longint ve_late_first = -1;

always @(posedge clk) begin
  if (rst_n && ve_watch_port >= 0 && tx_valid[ve_watch_port] === 1'b1) begin
    logic [31:0] d;
    logic [3:0] c;
    bit preemptable;
    bit open;
    d = tx_data[ve_watch_port];
    c = tx_ctrl[ve_watch_port];
    preemptable = 1'b0;
    case (ve_watch_state)
      0: if (c == 4'h1 && d == 32'h5555_55fb) ve_watch_state = 1;
      1: begin
        ve_watch_state = d[31:24] == 8'hd5 ? 2 : 3;
        preemptable = ve_watch_state == 3;
      end
      default: begin
        preemptable = ve_watch_state == 3;
        // a Terminate or an Error word ends the mPacket
        if (c != 4'h0) ve_watch_state = 0;
      end
    endcase
    open = (m_gate_now(ve_watch_port, longint'(ptp_ns)) >> ve_watch_class) & 1;
    if (preemptable && !open) begin
      ve_late_words++;
      if (ve_late_first < 0) ve_late_first = longint'(ptp_ns);
      if (ve_late_words <= 3)
        $display("tb_top: preemptable word %08h ctrl %01h on port %0d at %0d ns under a closed gate", d, c,
                 ve_watch_port, longint'(ptp_ns));
    end
  end
end

// Swap engine e to a one-entry list with every class open
task automatic ve_all_open(input int e);
  gcl_write(e, 0, (1 << NC) - 1, 50000, OpSet);
  apb_sync();
  gcl_commit(e, 1, longint'(ptp_ns) + 4000, 50000, 0);
  gcl_wait_swap(e);
endtask

// Write the list that closes class 0 for `closed` ns and then opens every class for 20 us
task automatic ve_close_list(input int e, input int closed);
  gcl_write(e, 0, ((1 << NC) - 1) & ~1, closed, OpSet);
  gcl_write(e, -1, (1 << NC) - 1, 20000, OpSet);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Late swaps

// Back-to-back 1,522-byte class 0 frames, so that the next frame is picked while one is on the
// wire. A swap resolved 2.5 to 12 us ahead closes class 0 near the end of the frame on the wire,
// so the frame picked behind it may have been judged against the old list. No word may leave
// after the close, and every frame must leave whole once in a later window.
task automatic t_gate_late_pick();
  localparam int Closed = 20000;
  int offsets[3] = '{-100, 0, 120};
  int leads[4] = '{2500, 6000, 10000, 12000};
  int sent, round;
  gate_setup();
  m_strict_gates(1);
  sent = 0;
  round = 0;
  foreach (leads[l])
    foreach (offsets[o]) begin
      longint t_sfd, close;
      int done;
      ve_all_open(Eg);
      done = tx_frames[Eg];
      for (int i = 0; i < 3; i++) send(0, long_class0_frame());
      sent += 3;

      // the second frame is on the wire and the third waits behind it
      wait_sent(Eg, done + 1);
      wait_on_wire(Eg);
      while (tx_sfd_ptp[Eg] < longint'(ptp_ns) - 200) @(posedge clk);
      t_sfd = tx_sfd_ptp[Eg];
      ve_close_list(Eg, Closed);
      close = t_sfd + 1522 * 8 + 96 + offsets[o];
      wait_ptp(close - leads[l]);
      gcl_commit(Eg, 2, close, 40000, 0);
      $display("tb_top: gate_late_pick round %0d: frame from %0d ns ends near %0d ns, commit %0d ns ahead of the close at %0d ns",
               round, t_sfd, t_sfd + 1522 * 8, leads[l], close);
      gcl_wait_swap(Eg);
      drain(60000);
      $display("tb_top: gate_late_pick round %0d: %0d of %0d frames left, %0d ended early", round, tx_frames[Eg], sent,
               tx_aborts[Eg]);
      round++;
    end
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d frames left whole", tx_frames[Eg], sent));
endtask

// A lone 1,522-byte class 0 frame on an idle port is picked up to 400 ns before its first word.
// The first round measures the delay from its reception to its Start word. In the later rounds
// the commit is written 450 to 750 ns before a change time that falls just ahead of the
// predicted Start word, so that the swap can resolve after the pick. The frame must not start
// under the closed gate, and must leave whole in the next window.
task automatic t_gate_late_pick_idle();
  localparam int Closed = 20000;
  int leads[6] = '{450, 500, 525, 550, 600, 750};
  int ahead[5] = '{200, 150, 100, 60, 20};
  longint delay;
  int sent, round;
  gate_setup();
  m_strict_gates(1);
  ve_all_open(Eg);

  // delay from the end of reception to the Start word
  send(0, long_class0_frame());
  wait_sent(Eg, 1);
  delay = tx_log_sfd[Eg][0] - 8 * 8 - rx_end_ptp[0];
  $display("tb_top: gate_late_pick_idle: Start word %0d ns after the end of reception", delay);
  sent = 1;
  round = 0;
  foreach (leads[l])
    foreach (ahead[b]) begin
      longint sfd_in, start, close;
      int unsigned e;
      ve_all_open(Eg);
      ve_close_list(Eg, Closed);
      send(0, long_class0_frame());
      sent++;
      sfd_in = rx_last_ptp[0];
      while (rx_last_ptp[0] == sfd_in) @(posedge clk);
      start = rx_last_ptp[0] + 1522 * 8 + delay;
      close = start - ahead[b];

      // every commit register but the commit itself now, the commit just ahead of the change time
      e = GFT_GATE_BASE(Eg);
      wr(e + GFT_GCL_LEN, 2);
      wr(e + GFT_GCL_BASE_SEC_LO, 0);
      wr(e + GFT_GCL_BASE_SEC_HI, 0);
      wr(e + GFT_GCL_BASE_NS, close);
      wr(e + GFT_GCL_CYCLE, 40000);
      wr(e + GFT_GCL_EXT, 0);
      apb_sync();
      wait_ptp(close - leads[l]);
      wr(e + GFT_GCL_COMMIT, 1);
      $display("tb_top: gate_late_pick_idle round %0d: Start word expected at %0d ns, close at %0d ns, commit %0d ns ahead",
               round, start, close, leads[l]);
      gcl_wait_swap(Eg);
      begin
        int unsigned ns;
        bit err;
        rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
        $display("tb_top: gate_late_pick_idle round %0d: swap at %0d ns%s", round, ns,
                 longint'(ns) - close < 13 ? ", the change time as written" : ", a later cycle");
      end
      drain(60000);
      $display("tb_top: gate_late_pick_idle round %0d: %0d of %0d frames left, the last at %0d ns", round,
               tx_frames[Eg], sent, tx_log_sfd[Eg][tx_log_sfd[Eg].size()-1]);
      round++;
    end
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d frames left whole", tx_frames[Eg], sent));
endtask

// A 1,522-byte preemptable frame is split by a 1,200-byte express frame, and a swap closes class 0
// while the continuation waits, or just after the express frame ends. No Start, delimiter, data
// or Error word of the preemptable frame may leave after the close, and both frames must reach
// the far port once.
task automatic t_pe_late_continuation();
  localparam int Closed = 20000;
  int offsets[6] = '{-3000, -600, -100, 0, 100, 300};
  longint to_tx, to_far;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  far = 0;
  for (int r = 0; r < 6; r++) begin
    longint t_express, express_end, close;
    int waited;
    ve_all_open(PeTx);

    // the preemptable frame, then the express frame that splits it
    send(0, frame(to_tx, mac('h0200, 'h0000_fe20 + r), vtag(0, 2), -1, 1522));
    wait_on_wire(PeTx);
    idle(60);
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fe30 + r), vtag(7, 2), -1, 1200));
    far += 2;
    waited = 0;
    while (!(tx_in_frame[PeTx] && tx_smd[PeTx] == 8'hd5) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "the express frame started");
    t_express = tx_sfd_ptp[PeTx];
    express_end = t_express + 1196 * 8;
    ve_close_list(PeTx, Closed);
    close = express_end + offsets[r];
    wait_ptp(close - 4000);
    gcl_commit(PeTx, 2, close, 40000, 0);
    $display("tb_top: pe_late_continuation round %0d: express frame %0d to %0d ns, class 0 closes at %0d ns", r,
             t_express, express_end, close);
    gcl_wait_swap(PeTx);
    drain(60000);
    $display("tb_top: pe_late_continuation round %0d: %0d preemptable words under a closed gate so far", r,
             ve_late_words);
  end
  check(ve_late_words == 0, $sformatf("%0d preemptable words left after the close, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// The time base runs 1,000 ppm fast or slow, the largest rate change for which the early end rules
// hold. Each
// window of class 0 takes one 1,518-byte preemptable frame, split in its middle by a 300-byte
// express frame, and the windows are cut in 25 ns steps so that the remainder's mPacket ends
// from a few hundred ns before its close to past it. No preemptable word may leave after a
// close, and every frame must reach the far port once.
task automatic t_pe_close_rate(input int ppb);
  localparam int Rounds = 16;
  localparam int Wire = (1518 + 8) * 8;
  localparam int Express = (296 + 8 + 12) * 8 + (8 + 1 + 4 + 12) * 8;
  localparam int Between = 6000;
  longint to_tx, to_far, s0, cycle_ns, at;
  longint window[Rounds];
  int unsigned ns;
  bit err;
  int far;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  ptp_adjust(ppb);
  $display("tb_top: %s: time base %0d ppb off", test_name, ppb);

  // one window a round, then class 0 closed
  cycle_ns = 0;
  for (int r = 0; r < Rounds; r++) begin
    window[r] = Wire + 270 + Express + 200 + 25 * r;
    gcl_write(PeTx, r == 0 ? 0 : -1, (1 << NC) - 1, window[r], OpSet);
    gcl_write(PeTx, -1, ((1 << NC) - 1) & ~1, Between, OpSet);
    cycle_ns += window[r] + Between;
  end
  apb_sync();
  gcl_commit(PeTx, 2 * Rounds, longint'(ptp_ns) + 20000, cycle_ns, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;

  // a preemptable frame for every window, and an express frame in the middle of each
  far = 0;
  at = s0;
  for (int r = 0; r < Rounds; r++) begin
    longint target;
    send(0, frame(to_tx, mac('h0200, 'h0000_fe40 + r), vtag(0, 2), -1, 1522));
    target = at + 400 + Wire / 2 - 2400;
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_fe60 + r), vtag(7, 2), -1, 300), 0,
         cyc + (target - longint'(ptp_ns)) * 10 / 125);
    far += 2;
    at += window[r] + Between;
  end
  drain(300000);
  at = s0;
  for (int r = 0; r < Rounds; r++) begin
    $display("tb_top: %s: window %0d of class 0 from %0d to %0d ns", test_name, r, at, at + window[r]);
    at += window[r] + Between;
  end
  for (int i = 0; i < mm_log_count(PeTx); i++)
    $display("tb_top: %s: mPacket from %0d to %0d ns", test_name, mm_log_start(PeTx, i), mm_log_end(PeTx, i));
  $display("tb_top: %s: %0d frames reached the far port, %0d mPackets ended early", test_name, tx_frames[PeFar],
           tx_early_ends[PeTx]);
  check(ve_late_words == 0, $sformatf("%0d preemptable words left after a close, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// An extension just below the new list's cycle time of 6 us: the change time falls 2.5 us into
// an old cycle, so that cycle never starts and the closed end of the previous one is held until
// the change time. The gate state, strict gates and every frame follow the model.
task automatic t_gate_ext(input bit below);
  localparam longint Cycle = 10000;
  longint s0, change, ext;
  int unsigned ns;
  int unsigned mask;
  int good;
  bit err;
  longint read_from[$], read_to[$];
  int unsigned read_value[$];
  gate_setup();
  m_strict_gates(1);
  mask = (1 << NC) - 1;
  ext = below ? 6000 - 1 : Cycle;

  // old list: every class for 5 us, then all but class 0
  gcl_write(Eg, 0, mask, 5000, OpSet);
  gcl_write(Eg, -1, mask & ~1, 5000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  apb_sync();
  gate_traffic(40, 300, 64, 300);

  // new list: class 0 closed for 3 us, then every class for 3 us
  gcl_write(Eg, 0, mask & ~1, 3000, OpSet);
  gcl_write(Eg, -1, mask, 3000, OpSet);
  apb_sync();
  change = s0 + ((longint'(ptp_ns) - s0) / Cycle + 2) * Cycle + 2500;
  wait_ptp(change - 6000);
  gcl_commit(Eg, 2, change, 6000, int'(ext));
  $display("tb_top: gate_ext: extension %0d ns, change time %0d ns, 2,500 ns into an old cycle", ext, change);

  // poll the gate state across the held stretch, and judge the reads once the model has the swap
  // time. The swap is awaited from just before the change time, because the strict gate check
  // needs the new list in the model before any word is sent under it.
  while (longint'(ptp_ns) < change - 400) begin
    int unsigned v;
    longint t0;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    read_from.push_back(t0);
    read_to.push_back(longint'(ptp_ns));
    read_value.push_back(err ? 32'hffff_ffff : v);
  end
  gcl_wait_swap(Eg);
  good = 0;
  foreach (read_value[i]) begin
    int a, b;
    a = m_gate_now(Eg, read_from[i] - 13) & mask;
    b = m_gate_now(Eg, read_to[i] + 13) & mask;
    if (read_value[i] != 32'hffff_ffff && ((read_value[i] & mask) == a || (read_value[i] & mask) == b)) good++;
    else
      check(1'b0, $sformatf("GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", read_value[i],
                            read_from[i], read_to[i], a, b));
  end
  check(good == read_value.size(), $sformatf("gate state agreed on %0d of %0d reads", good, read_value.size()));

  // the new list after the swap
  for (int i = 0; i < 40; i++) begin
    int unsigned v;
    longint t0;
    int a, b;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    a = m_gate_now(Eg, t0 - 13) & mask;
    b = m_gate_now(Eg, longint'(ptp_ns) + 13) & mask;
    check(!err && ((v & mask) == a || (v & mask) == b), $sformatf(
          "GATE_STATE %04h after the swap between %0d and %0d ns, model %04h to %04h", v, t0, longint'(ptp_ns), a, b));
  end
  drain(60000);
  check(tx_frames[Eg] == 80, $sformatf("%0d of 80 frames left", tx_frames[Eg]));
endtask

// A commit whose extension equals or exceeds its cycle time is refused with PSLVERR, nothing is
// pending, and the running list goes on under traffic
task automatic t_gate_ext_at_cycle();
  localparam longint Cycle = 10000;
  int unsigned mask, v;
  bit err;
  gate_setup();
  m_strict_gates(1);
  mask = (1 << NC) - 1;
  gcl_write(Eg, 0, mask, 5000, OpSet);
  gcl_write(Eg, -1, mask & ~1, 5000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  gate_traffic(30, 300, 64, 300);

  // extensions of the cycle time and 1 ns more
  for (int extra = 0; extra < 2; extra++) begin
    gcl_write(Eg, 0, mask & ~1, 3000, OpSet);
    gcl_write(Eg, -1, mask, 3000, OpSet);
    apb_sync();
    gcl_commit(Eg, 2, longint'(ptp_ns) + 8000, 6000, 6000 + extra);
    apb_sync();
    check(apb_err, $sformatf("a commit with an extension of %0d ns and a cycle of 6,000 ns ends with PSLVERR",
                             6000 + extra));
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_STATUS, v, err);
    check(!err && !(v & GFT_GCL_STATUS_PENDING), $sformatf("GCL_STATUS %0h shows no commit pending", v));
    $display("tb_top: gate_ext_at_cycle: extension %0d ns refused, status %0h", 6000 + extra, v);
  end

  // the old list still runs
  for (int i = 0; i < 60; i++) begin
    longint t0;
    int a, b;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    a = m_gate_now(Eg, t0 - 13) & mask;
    b = m_gate_now(Eg, longint'(ptp_ns) + 13) & mask;
    check(!err && ((v & mask) == a || (v & mask) == b), $sformatf(
          "GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", v, t0, longint'(ptp_ns), a, b));
  end
  drain(60000);
  check(tx_frames[Eg] == 60, $sformatf("%0d of 60 frames left", tx_frames[Eg]));
endtask

// ------------------------------------------------------------------
// Kept FRER records

// Two 200-byte frames of two RECOVER streams end within 192 cycles of each other on one port, and
// each stored frame is truncated by a one-cell port limit while its cut-through copy leaves good
// on its own idle port, with CT_DELAY at its largest and both tags removed. Three short frames of the streams follow on the same port, and the other
// path's copies of all five numbers come later, during the kept time in even rounds and after it
// in odd rounds. Every number must leave exactly once.
task automatic t_frer_ct_two_kept();
  localparam int PathOther = 1;
  localparam int OtherOut = NP > 4 ? 4 : 2;
  int stream[2] = '{26, 28};
  int out[2];
  longint dmac[2];
  longint truncated;
  longint counters[7];
  int numbers[2];
  int unsigned fwd;
  bit err;
  bring_up();
  basic_setup();
  out = '{CtOut, OtherOut};
  for (int k = 0; k < 2; k++) begin
    dmac[k] = mac('h0200, 'h0000_d810 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(stream[k], dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 1);
  ct_enable(1 << (NC - 1));

  // the longest delay line, so that the cut-through commits come as late as they can
  rd_raw(GFT_SW_FWD, fwd, err);
  wr(GFT_SW_FWD, (fwd & ~32'h0000_ff00) | (64 << 8));
  rdc(GFT_SW_FWD);
  apb_sync();
  idle(200);
  numbers = '{0, 0};
  for (int round = 0; round < 6; round++) begin
    int ids[5], which[5], seq[5];
    int first;
    first = 200 + 10 * round;

    // long frames of each stream, then short ones of both
    which = '{0, 1, 0, 1, 0};
    seq = '{first, first, first + 1, first + 1, first + 2};
    for (int k = 0; k < 5; k++)
      ids[k] = frame(dmac[which[k]], mac('h0200, 'h0000_d81f), vtag(7, 1), seq[k], k < 2 ? 200 : 64);
    apb_sync();
    for (int k = 0; k < 5; k++) send(CtIn, ids[k]);
    for (int k = 0; k < 5; k++) send(PathOther, ids[k], 0, cyc + (round % 2 ? 1500 : 250));
    numbers[0] += 3;
    numbers[1] += 2;
    drain(30000);
    for (int k = 0; k < 5; k++)
      check(m_frer_delivered(stream[which[k]], seq[k]) == 1, $sformatf(
            "the model delivers %0d of stream %0d %0d times, once expected", seq[k], stream[which[k]],
            m_frer_delivered(stream[which[k]], seq[k])));
    $display("tb_top: frer_ct_two_kept round %0d: %0d and %0d numbers left ports %0d and %0d", round, tx_frames[CtOut],
             tx_frames[OtherOut], CtOut, OtherOut);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: frer_ct_two_kept: %0d stored frames truncated on port %0d", truncated, CtIn);
  for (int k = 0; k < 2; k++) begin
    check(tx_frames[out[k]] == numbers[k], $sformatf("%0d of %0d numbers of stream %0d left, each once",
                                                     tx_frames[out[k]], numbers[k], stream[k]));
    frer_stats(stream[k], counters);
  end
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// The longest cut-through path: CT_DELAY at its largest, and a VLAN tag and an R-tag removed. The
// stored 1,000-byte frame is truncated by the port cell limit while its cut-through copy leaves
// good, and the other path's copy comes during the kept time or after it. Every number must
// leave exactly once.
task automatic t_frer_ct_longest();
  localparam int Stream = 27;
  localparam int PathOther = 1;
  longint dmac, truncated;
  longint counters[7];
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d820);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, v, err);
  wr(GFT_SW_FWD, (v & ~32'h0000_ff00) | (64 << 8));
  rdc(GFT_SW_FWD);
  apb_sync();
  // the delay lines take the new value after 64 idle cycles
  idle(200);
  for (int seq = 0; seq < 6; seq++) begin
    int id;
    id = frame(dmac, mac('h0200, 'h0000_d821), vtag(7, 1), 300 + seq, 1000);
    apb_sync();
    send(CtIn, id);
    send(PathOther, id, 0, cyc + (seq % 2 ? 1400 : 700));
    drain(30000);
    check(m_frer_delivered(Stream, 300 + seq) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                              300 + seq, m_frer_delivered(Stream, 300 + seq)));
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: frer_ct_longest: %0d stored frames truncated on port %0d", truncated, CtIn);
  check(truncated == 6, $sformatf("%0d of 6 stored frames truncated by the port cell limit", truncated));
  check(tx_frames[CtOut] == 6, $sformatf("%0d of 6 numbers left, each once", tx_frames[CtOut]));
  frer_stats(Stream, counters);
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// CPU port and reset corners

// Short injected frames, directed and forwarded, are dropped and counted once each, in DropShort
// of the CPU port, and in no receive error counter
task automatic t_cpu_short_once();
  longint dmac, src, short_drops, error_drops, runts;
  int sent;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_c9b1);
  src = mac('h0200, 'h0000_c9b0);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  sent = tx_frames[Eg];

  // 59 and 56 bytes injected, then one of 60 that passes
  cpu_inject(frame(dmac, src, -1, -1, 63), GFT_INJ_DIRECTED | (1 << Eg));
  cpu_inject(frame(dmac, src + 1, -1, -1, 60), 0);
  cpu_inject(frame(dmac, src + 2, -1, -1, 64), 0);
  drain(20000);

  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT), short_drops);
  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_RX_ERROR), error_drops);
  read_raw_counter(CPU, GFT_CNT_RX_RUNT, runts);
  $display("tb_top: cpu_short_once: DropShort %0d, DropRxError %0d, RX_RUNT %0d", short_drops, error_drops, runts);
  check(short_drops == 2, $sformatf("DropShort of the CPU port is %0d, 2 expected", short_drops));
  check(error_drops == 0, $sformatf("DropRxError of the CPU port is %0d, 0 expected", error_drops));
  check(runts == 0, $sformatf("RX_RUNT of the CPU port is %0d, 0 expected", runts));
  check(m_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT)) == 2, "the model counts 2 short injections");
  check(tx_frames[Eg] == sent + 1, $sformatf("%0d of 1 long injected frame left", tx_frames[Eg] - sent));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SHORT)));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_RX_RUNT));
  apb_sync();
endtask

// Both resets are low from time zero with the clocks running, so they never fall. Each is
// released on an edge of its own clock, and a table is used as soon as the bridge allows.
task automatic t_reset_from_zero();
  int unsigned v;
  bit err;
  longint release_cyc;
  check(rst_n === 1'b0 && presetn === 1'b0, "both resets low from time zero");
  repeat (10) @(posedge clk);
  check(s_tready === 1'b0, "s_tready low during rst_n");
  @(posedge pclk);
  presetn = 1'b1;
  @(posedge clk);
  rst_n = 1'b1;
  m_reset_core(cyc);
  release_cyc = cyc;
  $display("tb_top: reset_from_zero: both resets released at cycle %0d", release_cyc);

  // the bridge leaves reset within eight cycles of each clock
  repeat (8) @(posedge pclk);
  repeat (8) @(posedge clk);
  rd_raw(GFT_TBL_STATUS, v, err);
  check(!err, "the first table access after the bridge's eight cycles completes");
  check(!err && v[0], $sformatf("TBL_STATUS %08h reads BUSY while the tables clear", v));
  $display("tb_top: reset_from_zero: TBL_STATUS %08h at cycle %0d, %0d after the release", v, cyc, cyc - release_cyc);

  // a command while the tables clear ends with PSLVERR
  wr(GFT_TBL_CMD, GFT_TBL_CMD_VALUE(GFT_TBL_VLAN, GFT_OP_WRITE, 5));
  apb_sync();
  check(apb_err, "a table command while BUSY is set ends with PSLVERR");

  // the tables come up, and a VLAN written at once forwards a frame
  bring_up();
  basic_setup();
  fdb_add(mac('h0200, 'h0000_c9c1), 1, 1 << Eg, 1'b1);
  apb_sync();
  send(0, frame(mac('h0200, 'h0000_c9c1), mac('h0200, 'h0000_c9c0), -1, -1, 100));
  drain(20000);
  check(tx_frames[Eg] == 1, $sformatf("%0d of 1 frame left port %0d", tx_frames[Eg], Eg));
endtask

// presetn and then rst_n asserted alone with no frame moving, and a frame through after each
task automatic t_cov_reset_idle();
  longint dmac;
  bit moving;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_c9d1);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);

  // presetn alone
  moving = 1'b0;
  for (int p = 0; p < NP; p++) moving |= rx_busy[p] || tx_in_frame[p];
  check(!moving, "no frame moving at presetn");
  @(posedge pclk);
  presetn = 1'b0;
  repeat (12) @(posedge pclk);
  presetn = 1'b1;
  first_access_after_reset("presetn");
  rdc(GFT_SW_FWD);
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);
  check(tx_frames[Eg] == 2, $sformatf("%0d of 2 frames left port %0d across presetn", tx_frames[Eg], Eg));

  // rst_n alone, just after an edge as in the other reset tests
  moving = 1'b0;
  for (int p = 0; p < NP; p++) moving |= rx_busy[p] || tx_in_frame[p];
  check(!moving, "no frame moving at rst_n");
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  rst_n = 1'b1;
  m_reset_core(cyc);
  @(posedge pclk);
  first_access_after_reset("rst_n");

  // the switch comes back empty and forwards again
  bring_up();
  basic_setup();
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);
  check(tx_frames[Eg] == 3, $sformatf("%0d of 3 frames left port %0d", tx_frames[Eg], Eg));
endtask

// ------------------------------------------------------------------
// Late closes of an idle port and records held aside

// A lone 300-byte preemptable frame on an idle port. The first round measures the delay from its
// reception to its Start word. In the later rounds a commit written 525 to 650 ns ahead pulls the
// close of class 0 to 10 to 60 ns after that predicted Start, so the frame can be picked against
// the old list and reach the merge sublayer just before the close. The ports cannot show that a
// round reached that case, only that no word left after the close. No word of the frame (Start,
// preamble, data or Error) may leave under the closed gate, and every frame must reach the far
// port whole once, with the frame numbers running on at the receiver.
task automatic t_pe_close_idle_late();
  localparam int Closed = 5000;
  localparam int Length = 300;
  // GCL_COMMIT takes about 500 ns to land, so these leads resolve the swap from about the pick to
  // just before the frame's first word
  int leads[6] = '{525, 550, 575, 600, 625, 650};
  int after[4] = '{10, 25, 40, 60};
  longint to_tx, to_far, delay;
  int far, round, as_written;
  pe_setup(64, to_tx, to_far);
  m_strict_gates(1);
  ve_watch_port = PeTx;
  ve_watch_class = 0;
  ve_all_open(PeTx);
  as_written = 0;

  // measure the delay from the end of reception to the Start word
  send(0, frame(to_tx, mac('h0200, 'h0000_fb60), vtag(0, 2), -1, Length));
  wait_log(PeTx, 0, Length - 4, delay);
  delay = delay - 8 * 8 - rx_end_ptp[0];
  $display("tb_top: pe_close_idle_late: Start word %0d ns after the end of reception", delay);
  drain(20000);
  far = 1;
  round = 0;
  foreach (leads[l])
    foreach (after[a]) begin
      longint sfd_in, start, close;
      int unsigned e;
      int ended0;
      ve_all_open(PeTx);
      ve_close_list(PeTx, Closed);
      ended0 = tx_early_ends[PeTx];
      send(0, frame(to_tx, mac('h0200, 'h0000_fb61 + round), vtag(0, 2), -1, Length));
      far++;
      sfd_in = rx_last_ptp[0];
      while (rx_last_ptp[0] == sfd_in) @(posedge clk);
      start = rx_last_ptp[0] + Length * 8 + delay;
      close = start + after[a];

      // write every commit register but the commit itself now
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

      // a swap resolved too late for the change time as written runs from a later cycle
      begin
        int unsigned ns;
        bit err;
        rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
        if (longint'(ns) - close < 13) as_written++;
      end
      drain(40000);
      $display("tb_top: pe_close_idle_late round %0d: Start expected at %0d ns, close %0d ns after it, commit %0d ns before the close, %0d mPackets ended early, %0d late words so far",
               round, start, after[a], leads[l], tx_early_ends[PeTx] - ended0, ve_late_words);
      round++;
    end
  $display("tb_top: pe_close_idle_late: %0d of %0d swaps at the close as written", as_written, round);
  check(as_written > 0, "no swap took the close as written, so no round tested a pulled-in close");
  check(ve_late_words == 0, $sformatf("%0d preemptable words left under a closed gate, the first at %0d ns",
                                      ve_late_words, ve_late_first));
  check(tx_frames[PeFar] == far, $sformatf("%0d of %0d frames reached the far port", tx_frames[PeFar], far));
  check(mm_errors() == 0, "mPacket checks");
endtask

// A RECOVER stream cuts through from CtIn to the idle CtOut. Six, then seven, 32-byte runts of it
// come back to back on CtIn, so each cut-through copy is stomped. A frame that ends bad releases
// its record at its end and never holds a place aside, so seven such ends within 200 cycles
// leave the ring free. Three good 64-byte frames follow at the minimum gap, and the other path
// brings every number later. Each number must leave once, and the FRER counters must match the
// model.
task automatic t_frer_ct_seven_aside();
  localparam int Stream = 29;
  localparam int PathOther = 1;
  localparam int Good = 3;
  int runs[2] = '{6, 7};
  longint dmac;
  longint counters[7];
  int first, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc50);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  apb_sync();
  first = 900;
  sent = 0;
  foreach (runs[r]) begin
    int ids[$];
    longint t0;
    ids.delete();
    for (int k = 0; k < runs[r] + Good; k++)
      ids.push_back(frame(dmac, mac('h0200, 'h0000_dc5f), vtag(7, 1), first + k, k < runs[r] ? 32 : 64));
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < runs[r] + Good; k++) send(CtIn, ids[k], 0, t0);

    // the other path: good copies of every number, after the waits
    for (int k = 0; k < runs[r] + Good; k++) begin
      int id;
      id = k < runs[r] ? frame(dmac, mac('h0200, 'h0000_dc5f), vtag(7, 1), first + k, 64) : ids[k];
      send(PathOther, id, 0, t0 + 1500);
    end
    drain(30000);
    for (int k = 0; k < runs[r] + Good; k++)
      check(m_frer_delivered(Stream, first + k) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                                first + k, m_frer_delivered(Stream, first + k)));
    sent += runs[r] + Good;
    $display("tb_top: frer_ct_seven_aside: %0d runts and %0d good frames, %0d frames in all left port %0d", runs[r],
             Good, tx_frames[CtOut], CtOut);
    first += 20;
  end
  frer_stats(Stream, counters);
  check(counters[0] == sent, $sformatf("FRER passed %0d of %0d numbers", counters[0], sent));
  for (int c = 0; c < 2; c++)
    check(counters[c] == m_frer_counter(Stream, c), $sformatf("FRER counter %0d is %0d, model %0d", c, counters[c],
                                                               m_frer_counter(Stream, c)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A 1,000-byte frame of a RECOVER stream on CtIn cuts through to the idle CtOut with CT_DELAY at
// 64, while runts of 16 to 40 bytes arrive at the minimum gap on every port but CtIn, CtOut and
// the other path, from 300 cycles before its end to 1,600 cycles after it. In even rounds the
// stored frame is truncated by a limit of 3 cells and its copy leaves good, so the commit must
// come within the wait and the other path's copy, 130 cycles behind the end, is discarded. In
// odd rounds the frame has a bad FCS, its copy is stomped, its record is released at its end,
// and the other path's copy passes at its own end. Each number must leave once.
task automatic t_frer_ct_runts_wait();
  localparam int Stream = 30;
  localparam int PathOther = 1;
  localparam int Rounds = 4;
  localparam int Long = 1000;
  localparam int LongCycles = ((Long + 8) / 4) * 64 / 25;
  longint dmac, sink;
  longint counters[7];
  int runts;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc60);
  sink = mac('h0200, 'h0000_dc6f);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(sink, 1, 0, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  runts = 0;
  for (int round = 0; round < Rounds; round++) begin
    int id, other, logged;
    longint t0, t_end;
    id = frame(dmac, mac('h0200, 'h0000_dc61), vtag(7, 1), 1000 + round, Long);
    other = m_frame_copy(id);
    if (round % 2) m_frame_bad_fcs(id);
    apb_sync();
    logged = tx_frames[CtOut];
    t0 = cyc + 100;
    t_end = t0 + LongCycles;

    // runts through the whole wait on every other port
    for (int p = 0; p < NP; p++) begin
      if (p == CtIn || p == CtOut || p == PathOther) continue;
      for (longint t = t_end - 300; t < t_end + 1600; t += 30) begin
        send(p, frame(sink, mac('h0300, 'h0000_dc70 + p), -1, -1, rnd(16, 40)), 0, t_end - 300);
        runts++;
      end
    end
    send(CtIn, id, 0, t0);
    send(PathOther, other, 0, t_end + 130);
    drain(40000);
    check(m_frer_delivered(Stream, 1000 + round) == 1, $sformatf(
          "round %0d: the model delivers the number %0d times, once expected", round,
          m_frer_delivered(Stream, 1000 + round)));
    // the stomped copy of a bad frame is a frame on the wire too
    check(tx_frames[CtOut] == logged + 1 + round % 2, $sformatf("round %0d: %0d frames left port %0d, %0d expected",
                                                               round, tx_frames[CtOut] - logged, CtOut, 1 + round % 2));
    $display("tb_top: frer_ct_runts_wait round %0d: %s stored frame, %0d runts so far", round,
             round % 2 ? "bad" : "truncated", runts);
  end
  frer_stats(Stream, counters);
  check(counters[0] == Rounds, $sformatf("FRER passed %0d of %0d numbers", counters[0], Rounds));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A 1,000-byte frame of a RECOVER stream on CtIn cuts through to the idle CtOut with CT_DELAY at
// 64, and CtIn is put in soft reset 400 to 600 cycles into it. The frame ends aborted, its copy
// is stomped and commits nothing, and its record is released at its end. The other path's copy
// of the number comes 60 to 160 cycles after the reset and must pass exactly once.
task automatic t_frer_ct_reset_aside();
  localparam int Stream = 31;
  localparam int PathOther = 1;
  localparam int Rounds = 4;
  longint dmac;
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  m_abort_on_reset(1);
  dmac = mac('h0200, 'h0000_dc80);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int round = 0; round < Rounds; round++) begin
    int id, other, logged, whole, waited;
    longint t0, t_reset, t_write, t_pass;
    id = frame(dmac, mac('h0200, 'h0000_dc81), vtag(7, 1), 1100 + round, 1000);
    other = frame(dmac, mac('h0200, 'h0000_dc81), vtag(7, 1), 1100 + round, 64);
    apb_sync();
    logged = tx_log_len[CtOut].size();
    t0 = cyc + 50;
    send(CtIn, id, 0, t0);
    while (cyc < t0 + 400 + 50 * round) @(posedge clk);

    // reset the ingress port in the middle of the frame
    tx_reset_window[CtIn] = 1'b1;
    tx_reset_window[CtOut] = 1'b1;
    t_write = longint'(ptp_ns);
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    t_reset = cyc;
    send(PathOther, other, 0, t_reset + 60 + 25 * round);

    // wait for the port to settle in reset, then release it
    waited = 0;
    do begin
      rd_raw(GFT_PORT_BASE(CtIn) + GFT_PORT_STATUS, v, err);
      waited++;
    end while (!(v & GFT_PORT_STATUS_IN_RESET) && waited < 200);
    check(waited < 200, $sformatf("round %0d: port %0d reads IN_RESET", round, CtIn));
    idle(1500);
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    drain(40000);
    tx_reset_window[CtIn] = 1'b0;
    tx_reset_window[CtOut] = 1'b0;

    // count the whole copies
    whole = 0;
    t_pass = -1;
    for (int i = logged; i < tx_log_len[CtOut].size(); i++) begin
      if (tx_log_len[CtOut][i] == 1000) whole++;
      if (tx_log_len[CtOut][i] == 64) begin
        whole++;
        t_pass = tx_log_sfd[CtOut][i];
      end
    end
    check(whole == 1, $sformatf("round %0d: %0d whole copies of the number left port %0d, one expected", round, whole,
                                CtOut));
    $display("tb_top: frer_ct_reset_aside round %0d: reset written from %0d ns, the other path's copy left %0d ns later",
             round, t_write, t_pass - t_write);
  end
endtask
