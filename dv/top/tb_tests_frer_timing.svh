// FRER meetings timed at the receive ports

task automatic run_test_frer_timing(input string name, output bit known);
  known = 1'b1;
  case (name)
    "frer_meet_ct_end": t_frer_meet_ct_end(1'b0);
    "frer_meet_ct_done": t_frer_meet_ct_end(1'b1);
    "frer_meet_contexts": t_frer_meet_contexts();
    "frer_meet_expiry": t_frer_meet_expiry();
    "frer_meet_line_rate": t_frer_meet_line_rate();
    default: known = 1'b0;
  endcase
endtask

// First stream row of these tests, and the port of the stored copies
localparam int MtStream = 4;
localparam int MtStored = NP > 3 ? 3 : PathA;
localparam int MtSOut = NP > 4 ? 4 : PathA;

// ------------------------------------------------------------------
// Receive slots

// With no jitter, port p takes a word in cycle c when its count of 25 in 64 passes a multiple of
// 64. The count of each port starts at (23 p) mod 64 at time 0, and c is the value of cyc that
// the driver reads in that cycle.
function automatic bit mt_slot(input int p, input longint c);
  longint first;
  first = (p * 23) % 64;
  return (first + 25 * (c + 1)) / 64 != (first + 25 * c) / 64;
endfunction

// First slot of port p at or after cycle c
function automatic longint mt_slot_from(input int p, input longint c);
  while (!mt_slot(p, c)) c++;
  return c;
endfunction

// Last slot of port p at or before cycle c
function automatic longint mt_slot_to(input int p, input longint c);
  while (!mt_slot(p, c)) c--;
  return c;
endfunction

// Words of a frame on the receive lane: Start, delimiter word, data and Terminate
function automatic int mt_words(input int len);
  return 3 + len / 4;
endfunction

// Slot of the last word of a frame whose Start takes slot c
function automatic longint mt_last(input int p, input longint c, input int len);
  int n;
  n = mt_words(len) - 1;
  while (n > 0) begin
    c++;
    if (mt_slot(p, c)) n--;
  end
  return c;
endfunction

// Slot of the Start of a frame whose last word takes slot c of port p
function automatic longint mt_first_for(input int p, input longint c, input int len);
  int n;
  n = mt_words(len) - 1;
  while (n > 0) begin
    c--;
    if (mt_slot(p, c)) n--;
  end
  return c;
endfunction

// Slots of port p from a to b, both counted
function automatic int mt_slots(input int p, input longint a, input longint b);
  int n;
  n = 0;
  for (longint c = a; c <= b; c++) n += mt_slot(p, c);
  return n;
endfunction

// Cycle of every Terminate word that each port receives, as the driver's cycle of that word
longint mt_term[NP][$];

for (genvar gp = 0; gp < NP; gp++) begin : g_frer_timing_term
  always @(posedge clk) begin
    if (rx_valid[gp] === 1'b1)
      for (int k = 0; k < 4; k++)
        if (rx_ctrl[gp][k] && rx_data[gp][8*k+:8] == 8'hfd) mt_term[gp].push_back(cyc - 1);
  end
end

// Check that port p received a Terminate word in cycle c, so that the round met as planned
function automatic bit mt_ended_at(input int p, input longint c);
  for (int i = 0; i < mt_term[p].size(); i++) if (mt_term[p][i] == c) return 1'b1;
  return 1'b0;
endfunction

// ------------------------------------------------------------------
// Cut-through commit against the end and done message of its own frame

// A parked copy P of stream S waits on CtIn for its accepted copy A, which is still arriving on
// PathA or port 2, and frame F of stream T follows P on CtIn. F cuts through to the idle CtOut, so
// its commit comes from the copy while F's end is held behind P. A's last word is placed from 0
// to 27 cycles after F's last word with the reset CT_DELAY, and from 28 to 55 cycles after it
// with CT_DELAY 64, one cycle a round, so F's end message, verdict and done message reach
// FRER in the cycles around the commit. With stored_copy set, F also has a stored copy to
// MtStored, whose queue max SDU of the class is 0, so its done message commits too. The other
// path's copy of F comes during F's wait in every third round and 260 cycles after F's last word
// otherwise, and it must be discarded. The numbers of T cross zero in the first pass. Every number
// must leave exactly once, and the FRER counters follow the model.
task automatic t_frer_meet_ct_end(input bit stored_copy);
  localparam int Span = 28;
  localparam int Rounds = 2 * Span;
  int k_first[2] = '{0, 28};
  int streams[3];
  longint dmac[3];
  longint counters[7];
  int unsigned t_mask;
  int missed, shown, bad, round;
  int a_ports[2];
  int seq_s[3];
  longint sum_passed, sum_discarded;
  streams = '{MtStream, MtStream + 1, MtStream + 2};
  bring_up();
  basic_setup();
  fl_watch_start();
  dmac[0] = mac('h0200, 'h0000_e100);
  dmac[1] = mac('h0200, 'h0000_e101);
  dmac[2] = mac('h0200, 'h0000_e102);
  a_ports = '{PathA, 2};
  t_mask = (1 << CtOut) | (stored_copy ? 1 << MtStored : 0);
  fdb_add(dmac[0], 1, 1 << MtSOut, 1'b1);
  fdb_add(dmac[1], 1, t_mask, 1'b1);
  fdb_add(dmac[2], 1, 1 << CtOut, 1'b1);
  stream_add(streams[0], dmac[0], 1, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  stream_add(streams[1], dmac[1], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  stream_add(streams[2], dmac[2], 1, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  if (stored_copy) fl_queue_sdu(MtStored, NC - 1, 0);
  ct_enable(1 << (NC - 1));
  rx_gap_words[CtIn] = 1;
  foreach (a_ports[i]) rx_gap_words[a_ports[i]] = 1;
  max_cycles = cyc + Rounds * 900 + 80000;
  missed = 0;
  shown = 0;
  bad = 0;
  round = 0;
  seq_s = '{0, 0, 0};
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) vf_ct_delay_64();
    for (int k = k_first[pass]; k < k_first[pass] + Span; k++) begin
      int ids[4];
      int seq_t, len_f, len_a, words_a, late, port_a, s;
      longint pf, pl, ff, fl, al, af, other;
      seq_t = (65536 - Rounds / 2 + round) & 'hffff;
      len_f = rnd(64, 100);
      apb_sync();

      // place P and F on CtIn so that A's last word can take a slot of its port k cycles after
      // F's. The slots of two ports keep fixed phases, so some distances need the other port.
      pf = mt_slot_from(CtIn, cyc + 100);
      port_a = -1;
      for (int tries = 0; tries < 128 && port_a < 0; tries++) begin
        pf = mt_slot_from(CtIn, pf + 1);
        pl = mt_last(CtIn, pf, 64);
        ff = mt_slot_from(CtIn, pl + 8);
        fl = mt_last(CtIn, ff, len_f);
        foreach (a_ports[i]) if (port_a < 0 && mt_slot(a_ports[i], fl + k)) port_a = a_ports[i];
      end
      check(port_a >= 0, $sformatf("round %0d: no slot for A %0d cycles after F", round, k));
      if (port_a < 0) continue;
      al = fl + k;

      // A starts 48 cycles or more ahead of P, so its header clearly comes first
      af = mt_slot_to(port_a, pf - 48);
      words_a = mt_slots(port_a, af, al);
      while (words_a < mt_words(64)) begin
        af = mt_slot_to(port_a, af - 1);
        words_a++;
      end
      len_a = 4 * (words_a - 3) + rnd(0, 3);
      check(mt_last(port_a, af, len_a) == al, $sformatf("round %0d: A planned to end in cycle %0d", round, al));

      // S goes to MtSOut, or on three ports to CtOut when A comes from MtSOut
      s = port_a == MtSOut ? 2 : 0;
      ids[0] = frame(dmac[s], mac('h0200, 'h0000_e10f), vtag(7, 1), seq_s[s], len_a);
      ids[1] = frame(dmac[s], mac('h0200, 'h0000_e10f), vtag(7, 1), seq_s[s], 64);
      seq_s[s]++;
      ids[2] = fl_frame(streams[1], seq_t, dmac[1], mac('h0200, 'h0000_e10f), vtag(7, 1), len_f);
      send(port_a, ids[0], 0, af);
      send(CtIn, ids[1], 0, pf);
      send(CtIn, ids[2], 0, ff);

      // the other path's copy of F, during F's wait or after it
      late = round % 3 == 0 ? 0 : 1;
      other = late ? fl + 260 : (al + 12 > fl + 120 ? al + 12 : fl + 120);
      send(PathA, ids[2], 0, other);
      while (cyc < fl + 380) @(posedge clk);

      if (!mt_ended_at(CtIn, fl) || !mt_ended_at(port_a, al)) begin
        missed++;
        if (missed <= 4)
          $display("tb_top: %s round %0d: F or A did not end in its planned cycle (%0d, %0d)", test_name, round, fl,
                   al);
      end
      bad += fl_expect(streams[1], seq_t, t_mask, 1, shown);
      if (round % 16 == 0 || k == 0)
        $display("tb_top: %s pass %0d round %0d: A ends %0d cycles after F, F of %0d bytes, number %0d, other copy %s",
                 test_name, pass, round, k, len_f, seq_t, late ? "after the wait" : "during the wait");
      mt_term[CtIn].delete();
      foreach (a_ports[i]) mt_term[a_ports[i]].delete();
      round++;
      fl_stop_early();
    end
  end
  drain(20000);
  check(missed == 0, $sformatf("%0d rounds did not meet as planned", missed));
  check(bad == 0, $sformatf("%0d numbers of stream %0d did not leave exactly once", bad, streams[1]));
  check(fl_stomped == 0, $sformatf("%0d copies of the test's frames left stomped", fl_stomped));
  sum_passed = 0;
  sum_discarded = 0;
  foreach (streams[s]) begin
    frer_stats(streams[s], counters);
    if (s == 1) begin
      check(counters[0] == round, $sformatf("stream %0d passed %0d numbers, %0d expected", streams[s], counters[0],
                                            round));
      check(counters[1] == round, $sformatf("stream %0d discarded %0d copies, %0d expected", streams[s],
                                            counters[1], round));
    end else begin
      sum_passed += counters[0];
      sum_discarded += counters[1];
    end
  end
  check(sum_passed == round && sum_discarded == round, $sformatf(
        "the parked streams passed %0d numbers and discarded %0d copies, %0d each expected", sum_passed,
        sum_discarded, round));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathA) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Ends of one number on several contexts in one cycle

// Two or three ports receive copies of one number of a RECOVER stream whose last words fall in
// the same cycle, or within two cycles of it in three rounds of four. The copies differ in length
// by 130 bytes or more, so the longest is accepted at its header and cuts through to the idle
// CtOut, the next is parked and the third is discarded at its header, and all of them end
// together. In one round of four the accepted copy ends bad, so its cut-through copy is stomped
// and its record is released as the parked copy ends, and in another the parked copy ends bad.
// The numbers cross zero halfway. Every number must leave CtOut exactly once, and the FRER
// counters and the FRER drop counters of the ports follow the model.
task automatic t_frer_meet_contexts();
  localparam int Rounds = 32;
  longint dmac;
  longint counters[7];
  int senders[$];
  int shown, bad, missed, stomped;
  bring_up();
  basic_setup();
  fl_watch_start();
  dmac = mac('h0200, 'h0000_e200);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(MtStream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  ct_enable(1 << (NC - 1));
  for (int p = 0; p < NP; p++) begin
    if (p == CtOut) continue;
    senders.push_back(p);
    rx_gap_words[p] = 1;
  end
  max_cycles = cyc + Rounds * 1500 + 60000;
  shown = 0;
  bad = 0;
  missed = 0;
  stomped = 0;
  for (int r = 0; r < Rounds; r++) begin
    int ports[$], lens[$], offsets[$], ids[$];
    int seq, mode, n;
    longint base, t_end;
    seq = (65536 - Rounds / 2 + r) & 'hffff;
    mode = r % 4;
    apb_sync();
    base = cyc + 40;

    // pick the ports, their order of length and their offsets from the common cycle
    ports = senders;
    for (int i = ports.size() - 1; i > 0; i--) begin
      int j, keep;
      j = rnd(0, i);
      keep = ports[i];
      ports[i] = ports[j];
      ports[j] = keep;
    end
    n = ports.size() > 2 && rnd(0, 2) > 0 ? 3 : 2;
    while (ports.size() > n) void'(ports.pop_back());
    t_end = -1;
    while (t_end < 0) begin
      offsets.delete();
      foreach (ports[i]) offsets.push_back(mode == 0 ? 0 : rnd(-2, 2));
      for (longint c = base + 400; c < base + 400 + 256 && t_end < 0; c++) begin
        bit all;
        all = 1'b1;
        foreach (ports[i]) all &= mt_slot(ports[i], c + offsets[i]);
        if (all) t_end = c;
      end
      // some pairs of ports never take a word in the same cycle
      if (t_end < 0 && ports.size() > 2) void'(ports.pop_back());
      else if (t_end < 0)
        do ports[1] = senders[rnd(0, senders.size() - 1)]; while (ports[1] == ports[0]);
    end
    lens.delete();
    for (int i = 0; i < ports.size(); i++) lens.push_front(i == 0 ? rnd(64, 120) : 0);
    for (int i = ports.size() - 2; i >= 0; i--) lens[i] = lens[i+1] + rnd(130, 200);

    // the copies, longest first
    ids.delete();
    foreach (ports[i]) begin
      int id;
      id = fl_frame(MtStream, seq, dmac, mac('h0200, 'h0000_e20f), vtag(7, 1), lens[i]);
      if ((mode == 1 && i == 0) || (mode == 3 && i == 1)) m_frame_bad_fcs(id);
      ids.push_back(id);
      send(ports[i], id, 0, mt_first_for(ports[i], t_end + offsets[i], lens[i]));
    end
    if (mode == 1) stomped++;
    while (cyc < t_end + 360) @(posedge clk);

    foreach (ports[i])
      if (!mt_ended_at(ports[i], t_end + offsets[i])) begin
        missed++;
        if (missed <= 4)
          $display("tb_top: %s round %0d: port %0d did not end in cycle %0d", test_name, r, ports[i],
                   t_end + offsets[i]);
      end
    bad += fl_expect(MtStream, seq, 1 << CtOut, 1, shown);
    if (r < 8 || r % 8 == 0) begin
      string what;
      what = "";
      foreach (ports[i]) what = {what, $sformatf(" port %0d %0d bytes at %0d", ports[i], lens[i], offsets[i])};
      $display("tb_top: %s round %0d, number %0d%s%s:%s", test_name, r, seq, mode == 1 ? ", accepted copy bad" : "",
               mode == 3 ? ", parked copy bad" : "", what);
    end
    foreach (ports[i]) mt_term[ports[i]].delete();
    while (cyc < t_end + 420) @(posedge clk);
    fl_stop_early();
  end
  drain(20000);
  check(missed == 0, $sformatf("%0d copies did not end in their planned cycle", missed));
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  check(fl_stomped == stomped, $sformatf("%0d copies left stomped, %0d expected", fl_stomped, stomped));
  frer_stats(MtStream, counters);
  check(counters[0] == Rounds, $sformatf("%0d of %0d numbers passed", counters[0], Rounds));
  foreach (senders[i]) begin
    rdc(GFT_PORT_BASE(senders[i]) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
    rdc(GFT_PORT_BASE(senders[i]) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  end
  apb_sync();
endtask

// ------------------------------------------------------------------
// Kept record running out against a header and the messages of its context

// Frame F of RECOVER stream T, 300 bytes, cuts through from CtIn to the idle CtOut, whose queue
// max SDU of the class is 200 bytes, so the copy leaves stomped, nothing is stored and F's record
// is kept until its wait runs out 192 cycles after F's last word. The other path's copy F2 of
// F's number starts from 141 to 189 cycles after that last word, one cycle a round, so its header
// reaches FRER in every cycle around the release, and it must pass once whether it was parked
// against the kept record or found none. Frame G of stream U follows F on CtIn and ends 174 to
// 198 cycles after F, so its end and done message meet the release too. Every number must leave
// exactly once, and the FRER counters follow the model.
task automatic t_frer_meet_expiry();
  localparam int First = 141;
  localparam int Rounds = 49;
  longint dmac[2];
  longint counters[7];
  int a_ports[2];
  int shown, bad, missed;
  a_ports = '{PathA, 2};
  bring_up();
  basic_setup();
  fl_watch_start();
  dmac[0] = mac('h0200, 'h0000_e300);
  dmac[1] = mac('h0200, 'h0000_e301);
  fdb_add(dmac[0], 1, 1 << CtOut, 1'b1);
  fdb_add(dmac[1], 1, 1 << MtSOut, 1'b1);
  stream_add(MtStream, dmac[0], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  stream_add(MtStream + 1, dmac[1], 1, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  fl_queue_sdu(CtOut, NC - 1, 200);
  ct_enable(1 << (NC - 1));
  rx_gap_words[CtIn] = 1;
  foreach (a_ports[i]) rx_gap_words[a_ports[i]] = 1;
  max_cycles = cyc + Rounds * 1200 + 60000;
  shown = 0;
  bad = 0;
  missed = 0;
  for (int r = 0; r < Rounds; r++) begin
    int ids[3];
    int off, port_b, len_g, words_g;
    longint ff, fl, bf, gf, gl;
    off = First + r;
    apb_sync();

    // place F so that F2 can start in a slot of its port exactly off cycles after F's last word
    ff = mt_slot_from(CtIn, cyc + 40);
    port_b = -1;
    for (int tries = 0; tries < 128 && port_b < 0; tries++) begin
      ff = mt_slot_from(CtIn, ff + 1);
      fl = mt_last(CtIn, ff, 300);
      foreach (a_ports[i]) if (port_b < 0 && mt_slot(a_ports[i], fl + off)) port_b = a_ports[i];
    end
    check(port_b >= 0, $sformatf("round %0d: no slot for F2 %0d cycles after F", r, off));
    if (port_b < 0) continue;
    bf = fl + off;

    // G right behind F, ending 174 to 198 cycles after it
    gf = mt_slot_from(CtIn, fl + 8);
    gl = mt_slot_to(CtIn, fl + 174 + rnd(0, 24));
    words_g = mt_slots(CtIn, gf, gl);
    len_g = 4 * (words_g - 3) + rnd(0, 3);
    check(mt_last(CtIn, gf, len_g) == gl, $sformatf("round %0d: G planned to end in cycle %0d", r, gl));

    ids[0] = fl_frame(MtStream, r, dmac[0], mac('h0200, 'h0000_e30f), vtag(7, 1), 300);
    ids[1] = fl_frame(MtStream, r, dmac[0], mac('h0200, 'h0000_e30f), vtag(7, 1), rnd(64, 120));
    ids[2] = fl_frame(MtStream + 1, r, dmac[1], mac('h0200, 'h0000_e30f), vtag(7, 1), len_g);
    send(CtIn, ids[0], 0, ff);
    send(CtIn, ids[2], 0, gf);
    send(port_b, ids[1], 0, bf);
    while (cyc < fl + 450) @(posedge clk);

    if (!mt_ended_at(CtIn, fl) || !mt_ended_at(CtIn, gl)) begin
      missed++;
      if (missed <= 4) $display("tb_top: %s round %0d: F or G did not end in its planned cycle", test_name, r);
    end
    bad += fl_expect(MtStream, r, 1 << CtOut, 1, shown);
    bad += fl_expect(MtStream + 1, r, 1 << MtSOut, 1, shown);
    if (r % 10 == 0)
      $display("tb_top: %s round %0d: F2 starts %0d cycles after F's last word on port %0d, G ends %0d after it",
               test_name, r, off, port_b, gl - fl);
    mt_term[CtIn].delete();
    fl_stop_early();
  end
  drain(20000);
  check(missed == 0, $sformatf("%0d rounds did not meet as planned", missed));
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  check(fl_stomped == Rounds, $sformatf("%0d copies left stomped, %0d expected", fl_stomped, Rounds));
  for (int s = 0; s < 2; s++) begin
    frer_stats(MtStream + s, counters);
    check(counters[0] == Rounds, $sformatf("stream %0d passed %0d of %0d numbers", MtStream + s, counters[0],
                                           Rounds));
  end
  foreach (a_ports[i]) rdc(GFT_PORT_BASE(a_ports[i]) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Both paths at line rate across the wrap

// Both paths of a RECOVER stream, CtIn and PathA, carry every number back to back at the
// shortest gap, in copies of 64 to 160 bytes drawn by the seed, to CtOut with cut-through on, so
// the accepted copy of a number cuts through whenever CtOut is free for it. The numbers run from
// 65,456 across zero. In each of four segments one path leads the other by 0 to 48 cycles, and
// each path loses 8% of its copies and sends 4% with a bad FCS, so parked copies, released
// records and kept records meet the commits of the copies ahead of them. Every number with a good
// copy must leave exactly once, and the FRER counters other than out of order follow the model,
// because the order of commits of neighbouring numbers is free.
task automatic t_frer_meet_line_rate();
  localparam int Segments = 4;
  localparam int PerSegment = 40;
  longint dmac;
  int paths[2];
  int delivered, bad, shown, seq;
  longint next_free[2];
  paths = '{CtIn, PathA};
  bring_up();
  basic_setup();
  fl_watch_start();
  dmac = mac('h0200, 'h0000_e400);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(MtStream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  ct_enable(1 << (NC - 1));
  foreach (paths[i]) rx_gap_words[paths[i]] = 1;
  max_cycles = cyc + Segments * PerSegment * 200 + 80000;
  delivered = 0;
  bad = 0;
  shown = 0;
  seq = 65536 - Segments * PerSegment / 2;
  for (int g = 0; g < Segments; g++) begin
    int lead, skew;
    int seqs[$], good[$];
    longint lead_last;
    lead = rnd(0, 1);
    skew = rnd(0, 48);
    apb_sync();
    next_free[0] = cyc + 40;
    next_free[1] = cyc + 40;
    lead_last = -1;
    $display("tb_top: %s segment %0d: path on port %0d leads by %0d cycles, numbers from %0d", test_name, g,
             paths[lead], skew, seq & 'hffff);
    for (int i = 0; i < PerSegment; i++) begin
      int id, len, any;
      longint start[2];
      len = rnd(64, 160);
      id = fl_frame(MtStream, seq, dmac, mac('h0200, 'h0000_e40f), vtag(7, 1), len);

      // the lead path back to back, the other path the skew behind it
      start[lead] = mt_slot_from(paths[lead], next_free[lead]);
      start[1 - lead] = mt_slot_from(paths[1 - lead], start[lead] + skew);
      if (start[1 - lead] < next_free[1 - lead]) start[1 - lead] = mt_slot_from(paths[1 - lead], next_free[1 - lead]);
      any = 0;
      for (int k = 0; k < 2; k++) begin
        longint last;
        last = mt_last(paths[k], start[k], len);
        next_free[k] = mt_slot_from(paths[k], mt_slot_from(paths[k], last + 1) + 1);
        if (rnd(0, 99) < 8) continue;
        if (rnd(0, 99) < 4) begin
          int copy;
          copy = m_frame_copy(id);
          m_frame_bad_fcs(copy);
          send(paths[k], copy, 0, start[k]);
        end else begin
          send(paths[k], id, 0, start[k]);
          any = 1;
        end
      end
      seqs.push_back(seq & 'hffff);
      good.push_back(any);
      delivered += any;
      seq++;
    end
    drain(20000);
    foreach (seqs[i]) bad += fl_expect(MtStream, seqs[i], 1 << CtOut, good[i], shown);
    $display("tb_top: %s segment %0d: %0d numbers delivered so far, %0d counts wrong", test_name, g, delivered, bad);
    fl_stop_early();
  end
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  fl_frer_counts(MtStream, delivered);
endtask
