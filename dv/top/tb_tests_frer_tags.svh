// Top-level tests of FRER commits named by context, slot and number, and of kept records

task automatic run_test_frer_tags(input string name, output bit known);
  known = 1'b1;
  case (name)
    "frer_slot_older_commit": t_frer_slot_older_commit();
    "frer_slot_report_after_done": t_frer_slot_report_after_done();
    "frer_kept_late_end": t_frer_kept_late_end();
    default: known = 1'b0;
  endcase
endtask

// First stream row of these tests, and the port of every stream's other path
localparam int FtStream = 8;
localparam int FtOther = PathA;

// Frames F1, F2 and F3 arrive back to back on CtIn, so F1 and F3 carry the same header slot of
// the context. F1 and F3 belong to two RECOVER streams and carry the same number. Each frame has
// one copy, which cuts through to an idle port with CT_DELAY at 64 and both tags removed, so the
// frame has no stored copy, its record is kept for the commit and the commit of F1 comes as late
// as a copy allows, near the header of F3. In the loaded rounds the other ports end frames of
// their own RECOVER streams with F1 or a little ahead of it, and their copies cut through too, so
// that their commits reach the queue just ahead of F1's. In the busy rounds a stored frame leaves
// CtOut in the cycles around the start of F1's copy, so that the copy starts as late as its
// window allows or is stored, and the last rounds add the load. The other path brings every
// number after the waits. Each number must leave exactly once, and the FRER counters follow the
// model.
task automatic t_frer_slot_older_commit();
  localparam int Rounds = 40;
  int out[3];
  int unsigned load_ports;
  int load_list[$];
  longint dmac[3];
  longint dmac_load[NP];
  longint dmac_busy;
  int shown, bad;
  fl_watch = 1'b1;
  check(NP >= 8, $sformatf("%s needs 8 ports or more", test_name));
  if (NP < 8) return;
  out = '{CtOut, 7, 4};
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));

  // streams SA, SC and SB of F1, F2 and F3, and one stream on each load port to the next one
  for (int k = 0; k < 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_f300 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(FtStream + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  load_ports = ((1 << NP) - 1) & ~((1 << CtIn) | (1 << FtOther) | (1 << out[0]) | (1 << out[1]) | (1 << out[2]));
  for (int p = 0; p < NP; p++) if (load_ports[p]) load_list.push_back(p);
  foreach (load_list[i]) begin
    int p;
    p = load_list[i];
    dmac_load[p] = mac('h0200, 'h0000_f310 + p);
    fdb_add(dmac_load[p], 1, 1 << load_list[(i + 1) % load_list.size()], 1'b1);
    stream_add(FtStream + 8 + i, dmac_load[p], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  dmac_busy = mac('h0200, 'h0000_f3f0);
  fdb_add(dmac_busy, 1, 1 << CtOut, 1'b1);
  vf_ct_delay_64();
  max_cycles = cyc + Rounds * 15000 + 60000;
  shown = 0;
  bad = 0;
  for (int r = 0; r < Rounds; r++) begin
    int ids[3];
    int seq, len_f2, early, ahead, logged;
    bit loaded, busy;
    longint t0, sent0, sent1, rx_sfd_f1;
    seq = 600 + 10 * r;
    len_f2 = 64 + 2 * (r % 2);
    // the load frames end with F1 or up to 56 cycles ahead of it, so that their commits come
    // just ahead of F1's
    loaded = (r >= 2 && r < 16) || r >= 32;
    early = r < 16 ? 8 * (r / 2 - 1) : 16;
    // the busy frame is received 355 to 370 cycles ahead of F1, which puts its end on the wire
    // in the cycles around the start of F1's copy
    busy = r >= 16;
    ahead = r < 32 ? 355 + r % 16 : 355 + 2 * (r % 8);
    ids[0] = fl_frame(FtStream + 0, seq, dmac[0], mac('h0200, 'h0000_f30f), vtag(7, 1), 140);
    ids[1] = fl_frame(FtStream + 1, seq, dmac[1], mac('h0200, 'h0000_f30f), vtag(7, 1), len_f2);
    ids[2] = fl_frame(FtStream + 2, seq, dmac[2], mac('h0200, 'h0000_f30f), vtag(7, 1), 140);
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent0);
    apb_sync();
    t0 = cyc + 500;

    // F1, F2 and F3 at the shortest gap, and the load frames
    logged = tx_log_len[CtOut].size();
    for (int k = 0; k < 3; k++) send(CtIn, ids[k], 0, t0);
    if (loaded)
      foreach (load_list[i])
        send(load_list[i], fl_frame(FtStream + 8 + i, seq, dmac_load[load_list[i]], mac('h0200, 'h0000_f320 + i),
                                    vtag(7, 1), 140), 0, t0 - early);
    if (busy) send(FtOther, frame(dmac_busy, mac('h0200, 'h0000_f3f1), vtag(ends_pcp(NC - 2), 1), -1, 300), 0,
                   t0 - ahead);
    $display("tb_top: %s round %0d: number %0d of streams %0d and %0d in F1 and F3, F2 of %0d bytes%s%s", test_name, r,
             seq, FtStream, FtStream + 2, len_f2, loaded ? $sformatf(
             ", %0d load ports ending %0d cycles ahead of F1", load_list.size(), early) : "",
             busy ? $sformatf(", a stored frame to port %0d received %0d cycles ahead", CtOut, ahead) : "");

    while (cyc < t0 + 20) @(posedge clk);
    rx_sfd_f1 = rx_last_ptp[CtIn];

    // the other path after every wait
    for (int k = 0; k < 3; k++) send(FtOther, ids[k], 0, t0 + 900 + 200 * k);
    drain(6000);
    for (int k = 0; k < 3; k++) bad += fl_expect(FtStream + k, seq, 1 << out[k], 1, shown);
    if (loaded)
      foreach (load_list[i])
        bad += fl_expect(FtStream + 8 + i, seq, 1 << load_list[(i + 1) % load_list.size()], 1, shown);
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent1);
    for (int i = logged; i < tx_log_len[CtOut].size(); i++)
      $display("tb_top: %s round %0d: %0d bytes left port %0d, delimiter %0d ns after F1's", test_name, r,
               tx_log_len[CtOut][i], CtOut, tx_log_sfd[CtOut][i] - rx_sfd_f1);
    $display("tb_top: %s round %0d: F1 %s, %0d counts wrong so far", test_name, r, sent1 > sent0 ? "cut through" :
             "stored", bad);
  end
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  check(fl_stomped == 0, $sformatf("%0d copies of the test's frames left stomped", fl_stomped));
  for (int k = 0; k < 3; k++) fl_frer_counts(FtStream + k, Rounds);
  foreach (load_list[i]) fl_frer_counts(FtStream + 8 + i, 22);
endtask

// Frames F1, F2 and F3 arrive back to back on CtIn, F1 and F3 with the same header slot and the
// same number of two RECOVER streams. F1 is 140 bytes long and its one copy cuts through to
// CtOut, whose queue max SDU of the class is 100 bytes, so the copy leaves stomped, nothing is
// stored and F1's record waits the whole commit wait without a commit. F2 cuts through to its
// own port. F3 has two copies: one is stored because the queue max SDU of the class is 0 on its
// port, and the other cuts through with CT_DELAY at 64 and both tags removed. F3's done message
// therefore commits its number before its cut-through copy reports. The other path brings F1's
// number in a short copy after F1's wait has run out, and it must pass, because nothing good of
// it has left. Every number must leave exactly once, and the FRER counters follow the model.
task automatic t_frer_slot_report_after_done();
  localparam int Rounds = 6;
  localparam int Stored = 5;
  int f3_lens[3] = '{64, 80, 100};
  int out[3];
  int unsigned masks[3];
  longint dmac[3];
  int shown, bad;
  fl_watch = 1'b1;
  check(NP >= 8, $sformatf("%s needs 8 ports or more", test_name));
  if (NP < 8) return;
  out = '{CtOut, 7, 4};
  masks = '{1 << CtOut, 1 << 7, (1 << 4) | (1 << Stored)};
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));
  for (int k = 0; k < 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_f340 + k);
    fdb_add(dmac[k], 1, masks[k], 1'b1);
    stream_add(FtStream + 20 + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  fl_queue_sdu(CtOut, NC - 1, 100);
  fl_queue_sdu(Stored, NC - 1, 0);
  apb_sync();
  vf_ct_delay_64();
  max_cycles = cyc + Rounds * 15000 + 60000;
  shown = 0;
  bad = 0;
  for (int r = 0; r < Rounds; r++) begin
    int ids[3];
    int seq, len_f3;
    longint t0;
    seq = 700 + 10 * r;
    len_f3 = f3_lens[r % 3];
    ids[0] = fl_frame(FtStream + 20, seq, dmac[0], mac('h0200, 'h0000_f34f), vtag(7, 1), 140);
    ids[1] = fl_frame(FtStream + 21, seq, dmac[1], mac('h0200, 'h0000_f34f), vtag(7, 1), 64 + 2 * (r / 3));
    ids[2] = fl_frame(FtStream + 22, seq, dmac[2], mac('h0200, 'h0000_f34f), vtag(7, 1), len_f3);
    apb_sync();
    t0 = cyc + 100;
    for (int k = 0; k < 3; k++) send(CtIn, ids[k], 0, t0);
    $display("tb_top: %s round %0d: number %0d of streams %0d and %0d in F1 and F3, F3 of %0d bytes", test_name, r, seq,
             FtStream + 20, FtStream + 22, len_f3);

    // the other path once F1's wait of 192 cycles from its last word has run out, in 64-byte
    // copies that pass the queue max SDU of CtOut
    for (int k = 0; k < 3; k++)
      send(FtOther, fl_frame(FtStream + 20 + k, seq, dmac[k], mac('h0200, 'h0000_f34e), vtag(7, 1), 64), 0,
           t0 + 900 + 200 * k);
    drain(6000);
    bad += fl_expect(FtStream + 20, seq, 1 << CtOut, 1, shown);
    bad += fl_expect(FtStream + 21, seq, 1 << 7, 1, shown);
    bad += fl_expect(FtStream + 22, seq, masks[2], 1, shown);
    $display("tb_top: %s round %0d: %0d counts wrong so far, %0d stomped copies", test_name, r, bad, fl_stomped);
  end
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  check(fl_stomped == Rounds, $sformatf("%0d copies of the test's frames left stomped, %0d expected", fl_stomped,
                                        Rounds));
  for (int k = 0; k < 3; k++) fl_frer_counts(FtStream + 20 + k, Rounds);
endtask

// ------------------------------------------------------------------
// Kept records whose ends are taken late

// Seven frames of RECOVER streams S0 to S6 come back to back on CtIn, each over its stream's max
// SDU of 40 bytes, so each stored frame is dropped, each cut-through copy leaves stomped and each
// record is kept for the whole commit wait. S0's frame is 136 bytes long, so that its last word
// opens a cell, and the six behind it are 64 bytes long. Every load port ends a 136-byte frame of
// its own RECOVER stream in the same cycles as S0's: every other load port with a cell limit of
// one, so that its frame is truncated, and the others whole behind a burst of 64-byte frames, so
// that FRER takes good ends and done messages from them throughout. S0's end therefore reaches
// FRER late. The wait of a kept record counts from the frame's last word, so six places aside
// are enough and no header of CtIn is discarded: three good frames of streams T0 to T2 follow
// S6 and must pass. Afterwards the max SDU of S0 to S6 is cleared and the other path brings
// their numbers, which must leave once each.
task automatic t_frer_kept_late_end();
  localparam int Kept = 7;
  localparam int Burst = 8;
  localparam int Rounds = 3;
  localparam int Out2 = 7;
  int unsigned load_ports;
  int load_list[$];
  int out[3];
  longint dmac[Kept + 3];
  longint dmac_load[NP];
  int shown, bad;
  fl_watch = 1'b1;
  check(NP >= 8, $sformatf("%s needs 8 ports or more", test_name));
  if (NP < 8) return;
  out = '{CtOut, Out2, 4};
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));

  // streams S0 to S6 and T0 to T2 of CtIn, and a load stream a port in a ring over the load ports
  for (int k = 0; k < Kept + 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_f360 + k);
    fdb_add(dmac[k], 1, 1 << out[k % 3], 1'b1);
    stream_add(FtStream + 30 + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0,
               k < Kept ? 40 : 0);
  end
  load_ports = ((1 << NP) - 1) & ~((1 << CtIn) | (1 << FtOther) | (1 << out[0]) | (1 << out[1]) | (1 << out[2]));
  for (int p = 0; p < NP; p++) if (load_ports[p]) load_list.push_back(p);
  foreach (load_list[i]) begin
    int p;
    p = load_list[i];
    dmac_load[p] = mac('h0200, 'h0000_f370 + p);
    fdb_add(dmac_load[p], 1, 1 << load_list[(i + 1) % load_list.size()], 1'b1);
    stream_add(FtStream + 40 + i, dmac_load[p], 1, NC - 2, GFT_FRER_MODE_RECOVER, CFG.frer_history);
    if (i % 2 == 0) wr(GFT_PORT_BASE(p) + GFT_PORT_CELL_LIMIT, 1);
  end
  apb_sync();
  // a round that fails waits out its drains, and the counters of every stream are read at the end
  max_cycles = cyc + Rounds * 40000 + 80000;
  shown = 0;
  bad = 0;
  for (int r = 0; r < Rounds; r++) begin
    int ids[Kept];
    int seq;
    longint t0, t_end;
    seq = 800 + 10 * r;
    foreach (load_list[i]) tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, FtStream + 40 + i, 1 << 16);
    for (int k = 0; k < Kept; k++) tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, FtStream + 30 + k, 40 | (1 << 16));
    apb_sync();
    t0 = cyc + 200;

    // the burst on the whole load ports, then a 136-byte frame on every load port with S0's
    t_end = t0 + longint'($floor(Burst * FlSlotCycles));
    foreach (load_list[i]) begin
      int p;
      p = load_list[i];
      if (i % 2 == 1)
        for (int k = 0; k < Burst; k++)
          send(p, fl_frame(FtStream + 40 + i, seq + k, dmac_load[p], mac('h0200, 'h0000_f380 + p), vtag(7, 1), 64), 0,
               t0 + longint'($floor(k * FlSlotCycles)));
      send(p, fl_frame(FtStream + 40 + i, seq + Burst, dmac_load[p], mac('h0200, 'h0000_f380 + p), vtag(7, 1), 136), 0,
           t_end);
    end
    for (int k = 0; k < Kept; k++) begin
      ids[k] = fl_frame(FtStream + 30 + k, seq, dmac[k], mac('h0200, 'h0000_f36f), vtag(7, 1), k == 0 ? 136 : 64);
      send(CtIn, ids[k], 0, t_end);
    end
    for (int k = Kept; k < Kept + 3; k++)
      send(CtIn, fl_frame(FtStream + 30 + k, seq, dmac[k], mac('h0200, 'h0000_f36f), vtag(7, 1), 64), 0, t_end);
    $display("tb_top: %s round %0d: %0d load ports end frames with S0's from cycle %0d, %0d kept frames and 3 good ones on port %0d",
             test_name, r, load_list.size(), t_end, Kept, CtIn);
    drain(12000);

    // T0 to T2 pass, and S0 to S6 leave only stomped
    for (int k = 0; k < Kept + 3; k++) bad += fl_expect(FtStream + 30 + k, seq, 1 << out[k % 3], k < Kept ? 0 : 1, shown);
    foreach (load_list[i]) begin
      int dst;
      dst = 1 << load_list[(i + 1) % load_list.size()];
      if (i % 2 == 1) for (int k = 0; k < Burst; k++) bad += fl_expect(FtStream + 40 + i, seq + k, dst, 1, shown);
      bad += fl_expect(FtStream + 40 + i, seq + Burst, dst, i % 2 == 1 ? 1 : 0, shown);
    end
    check(fl_stomped == Kept * (r + 1), $sformatf("round %0d: %0d stomped copies of the kept frames, %0d expected", r,
                                                  fl_stomped, Kept * (r + 1)));

    // the other path of S0 to S6 once every record has been released
    for (int k = 0; k < Kept; k++) tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, FtStream + 30 + k, 1 << 16);
    apb_sync();
    t0 = cyc + 100;
    for (int k = 0; k < Kept; k++) send(FtOther, ids[k], 0, t0 + 200 * k);
    drain(12000);
    for (int k = 0; k < Kept; k++) bad += fl_expect(FtStream + 30 + k, seq, 1 << out[k % 3], 1, shown);
    $display("tb_top: %s round %0d: %0d counts wrong so far", test_name, r, bad);
  end
  check(bad == 0, $sformatf("%0d numbers left a wrong number of times", bad));
  for (int k = 0; k < Kept + 3; k++) fl_frer_counts(FtStream + 30 + k, Rounds);
  foreach (load_list[i]) fl_frer_counts(FtStream + 40 + i, i % 2 == 1 ? Rounds * (Burst + 1) : 0);
endtask
