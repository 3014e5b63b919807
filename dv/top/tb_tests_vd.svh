// Top-level tests of the guard band on an idle port and of crowded FRER contexts

import "DPI-C" function void m_lone_tolerance(input longint ns);
import "DPI-C" function longint m_lone_checked();
import "DPI-C" function longint m_lone_missed();
import "DPI-C" function longint m_lone_delay_max();
import "DPI-C" function longint m_lone_in_window_max();
import "DPI-C" function void m_lone_report();

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_vd(input string name, output bit known);
  known = 1'b1;
  case (name)
    "guard_tight": t_guard_tight();
    "frer_given_up": t_frer_given_up();
    "frer_ct_ring": t_frer_ct_ring();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Lone frames in windows cut to the guard band

// Entries per frame: gap, short window, gap, tight window, gap, fallback window
localparam int GuardEntries = 6;
localparam int GuardPerList = CFG.gcl_depth / GuardEntries > 4 ? 4 : CFG.gcl_depth / GuardEntries;
localparam int GuardFrames = NP > 8 ? 16 : NP > 3 ? 24 : 48;
localparam int GuardLead = 400;
localparam int GuardMargin = 25;
localparam int GuardFallbackSlack = 600;

// One frame slot of a list: class and length, whether the tight window comes first, the closed gaps
// ahead of its windows, how much shorter its short window is and the slack of its tight window
typedef struct {
  int cls;
  int len;
  bit tight_first;
  longint gap;
  longint closed[2];
  int cut;
  int slack;
} guard_slot_t;

// One frame sent: its port and length and its short, tight and fallback windows
typedef struct {
  int port;
  int len;
  bit tight_first;
  longint open[3];
  longint close[3];
} guard_frame_t;

guard_frame_t guard_sent[$];

function automatic longint guard_dmac(input int q);
  return mac('h0200, 'h0000_0700 + q);
endfunction

// Classes sent express on a merge-capable port: the upper half
function automatic int guard_express_mask();
  int mask;
  mask = 0;
  for (int c = NC / 2; c < NC; c++) mask |= 1 << c;
  return mask;
endfunction

// First cycle time at or after t, for the reset increment of 12.5 ns
function automatic longint guard_cycle_time(input longint t);
  longint k;
  k = (2 * t + 24) / 25;
  return (25 * k) / 2;
endfunction

function automatic longint guard_wire(input int len);
  return longint'(8 + len) * 8;
endfunction

// Length of window k of a slot
function automatic longint guard_window(input guard_slot_t f, input int k);
  longint fit;
  fit = guard_wire(f.len) + GuardLead + GuardMargin;
  return k == 0 ? fit - f.cut : k == 1 ? fit + f.slack : fit + GuardFallbackSlack;
endfunction

// Kind of the k-th window of a slot in time order: 0 short, 1 tight, 2 fallback
function automatic int guard_kind(input guard_slot_t f, input int k);
  return k == 2 ? 2 : f.tight_first ? 1 - k : k;
endfunction

// Draw a slot; the first two of every port are the shortest and the longest frame
function automatic guard_slot_t guard_draw(input int i);
  guard_slot_t f;
  f.cls = rnd(0, NC - 1);
  f.len = i == 0 ? 64 : i == 1 ? 1522 : rnd(64, 1522);
  f.tight_first = rnd(0, 1) == 1;
  // long enough to receive the frame and let it settle in its queue
  f.gap = 200 + guard_wire(f.len + 4) + 5000 + rnd(300, 1500);
  f.closed[0] = rnd(100, 400);
  f.closed[1] = rnd(100, 400);
  f.cut = rnd(1, 12);
  f.slack = rnd(0, 300);
  return f;
endfunction

function automatic longint guard_slot_span(input guard_slot_t f);
  longint t;
  t = f.gap + f.closed[0] + f.closed[1];
  for (int k = 0; k < 3; k++) t += guard_window(f, k);
  return t;
endfunction

// Write the list of port q, with its first gap padded to make it span ns long
function automatic void guard_list(input int q, input guard_slot_t slots[$], input longint span);
  longint pad;
  pad = span;
  foreach (slots[i]) pad -= guard_slot_span(slots[i]);
  foreach (slots[i]) begin
    gcl_write(q, i == 0 ? 0 : -1, 0, slots[i].gap + (i == 0 ? pad : 0), OpSet);
    for (int k = 0; k < 3; k++) begin
      if (k > 0) gcl_write(q, -1, 0, slots[i].closed[k-1], OpSet);
      gcl_write(q, -1, 1 << slots[i].cls, guard_window(slots[i], guard_kind(slots[i], k)), OpSet);
    end
  end
endfunction

// Queue the frames of port q for one cycle of its list starting at t; each enters one port up, after
// the previous frame's last window, and the first after the pad that opens the cycle
task automatic guard_sends(input int q, input guard_slot_t slots[$], input longint span, input longint t);
  longint pad;
  pad = span;
  foreach (slots[i]) pad -= guard_slot_span(slots[i]);
  foreach (slots[i]) begin
    guard_frame_t f;
    longint send_at;
    if (i == 0) t += pad;
    send_at = t + 200;
    t += slots[i].gap;
    f.port = q;
    f.len = slots[i].len;
    f.tight_first = slots[i].tight_first;
    for (int k = 0; k < 3; k++) begin
      int kind;
      kind = guard_kind(slots[i], k);
      if (k > 0) t += slots[i].closed[k-1];
      f.open[kind] = t;
      f.close[kind] = t + guard_window(slots[i], kind);
      t = f.close[kind];
    end
    guard_sent.push_back(f);
    send((q + NP - 1) % NP, frame(guard_dmac(q), mac('h0200, 'h0000_0800 + q), vtag(slots[i].cls * 8 / NC, 1), -1,
                                  slots[i].len + 4), 0, cyc + (2 * (send_at - longint'(ptp_ns)) + 24) / 25);
  end
endtask

// Every port sends lone frames through its own gate list. Each frame is received while its gate is
// closed and then meets three windows of its class: one a few ns shorter than its wire time plus
// 425 ns and one longer by a slack of 0 to 300 ns, in either order, and then one that always fits.
// Each list runs for at least two cycles whose length is not a multiple of the clock period, so the
// windows open at many phases of the clock. The model checks that no byte leaves a closed gate and
// that each frame starts within 400 ns of the first cycle in which it fits, with no tolerance.
task automatic t_guard_tight();
  guard_slot_t slots[NP][$];
  longint base, span, write_ns, t0, swap_lead;
  int lists, per_port, writes, repeats;
  int short_sent, tight_sent, fallback_sent, tight_fit, other_sent;
  bring_up();
  basic_setup();
  m_strict_gates(1);
  m_lone_tolerance(0);
  for (int q = 0; q < NP; q++) begin
    fdb_add(guard_dmac(q), 1, 1 << q, 1'b1);
    if (CFG.merge_mask[q]) preempt_cfg(q, guard_express_mask(), 64);
  end
  apb_sync();
  // the list writes below change nothing that a frame depends on until their swap
  rx_past_writes = 1'b1;

  // one list per port for every group of frames, all with one base and cycle time
  write_ns = 300;
  writes = NP * GuardPerList * GuardEntries * 3;
  // four reads a port at write_ns each, with one read to spare
  swap_lead = NP * 5 * write_ns;
  base = longint'(ptp_ns) + 20000 + writes * write_ns;
  per_port = 0;
  lists = 0;
  while (per_port < GuardFrames) begin
    span = 0;
    for (int q = 0; q < NP; q++) begin
      longint need;
      slots[q].delete();
      need = 0;
      for (int i = 0; i < GuardPerList; i++) begin
        slots[q].push_back(guard_draw(lists == 0 ? i : 2 + i));
        need += guard_slot_span(slots[q][i]);
      end
      if (need > span) span = need;
    end
    // Leave every port a pad of swap_lead at the start of the cycle, which holds back its first
    // frame. The model runs a new list only once its swap time has been read back, and the ports
    // are read one after the other, so a frame that ended before then was judged against the old list.
    span += swap_lead;

    // a cycle time 7 ns past a multiple of 25 ns moves every window by 7 ns of the clock phase
    span += (25 + 7 - span % 25) % 25;
    t0 = longint'(ptp_ns);
    for (int q = 0; q < NP; q++) guard_list(q, slots[q], span);
    apb_sync();
    if ((longint'(ptp_ns) - t0) * 3 / (2 * writes) > write_ns) write_ns = (longint'(ptp_ns) - t0) * 3 / (2 * writes);
    check(longint'(ptp_ns) + 2000 < base, $sformatf("list %0d written %0d ns ahead of its base", lists,
                                                     base - longint'(ptp_ns)));
    for (int q = 0; q < NP; q++) gcl_commit(q, GuardPerList * GuardEntries, base, int'(span), 0);
    apb_sync();

    // enough cycles of the list to write the next one
    repeats = int'((writes * write_ns + 5000 + span - 1) / span);
    if (repeats < 2) repeats = 2;
    for (int r = 0; r < repeats; r++) for (int q = 0; q < NP; q++) guard_sends(q, slots[q], span, base + r * span);
    max_cycles = cyc + (base - longint'(ptp_ns) + repeats * span) * 2 / 25 + 200000;
    wait_ptp(base);
    for (int q = 0; q < NP; q++) gcl_wait_swap(q);
    check(longint'(ptp_ns) < base + swap_lead, $sformatf("swaps of list %0d read back %0d ns after it started, %s",
                                                         lists, longint'(ptp_ns) - base,
                                                         $sformatf("before its first frame enters at %0d ns",
                                                                   swap_lead)));
    $display("tb_top: guard_tight list %0d from %0d ns, %0d cycles of %0d ns", lists, base, repeats, span);
    base += repeats * span;
    per_port += repeats * GuardPerList;
    lists++;
  end
  wait_ptp(base);
  drain(100000);

  // the window each frame started in
  short_sent = 0;
  tight_sent = 0;
  fallback_sent = 0;
  other_sent = 0;
  tight_fit = 0;
  foreach (guard_sent[i]) begin
    guard_frame_t f;
    int hits;
    f = guard_sent[i];
    if (guard_cycle_time(f.open[1]) + GuardLead + GuardMargin + guard_wire(f.len) < f.close[1]) tight_fit++;
    hits = 0;
    for (int j = 0; j < tx_log_sfd[f.port].size(); j++) begin
      longint sfd;
      sfd = tx_log_sfd[f.port][j];
      if (tx_log_len[f.port][j] != f.len) continue;
      if (sfd >= f.open[0] && sfd < f.close[0]) short_sent++;
      else if (sfd >= f.open[1] && sfd < f.close[1]) tight_sent++;
      else if (sfd >= f.open[2] && sfd < f.close[2]) fallback_sent++;
      else continue;
      hits++;
    end
    if (hits != 1) begin
      other_sent++;
      $display("tb_top: port %0d frame of %0d bytes in %0d windows: short %0d to %0d, tight %0d to %0d, %s",
               f.port, f.len, hits, f.open[0], f.close[0], f.open[1], f.close[1],
               $sformatf("fallback %0d to %0d ns", f.open[2], f.close[2]));
      for (int j = 0; j < tx_log_sfd[f.port].size(); j++)
        if (tx_log_sfd[f.port][j] > f.open[0] - 20000 && tx_log_sfd[f.port][j] < f.close[2] + 20000)
          $display("tb_top:   port %0d sent %0d bytes with its delimiter at %0d ns", f.port, tx_log_len[f.port][j],
                   tx_log_sfd[f.port][j]);
    end
  end
  for (int q = 0; q < NP; q++)
    check(tx_frames[q] == per_port, $sformatf("port %0d sent %0d of %0d frames", q, tx_frames[q], per_port));
  check(other_sent == 0, $sformatf("%0d frames not sent once in one of their windows", other_sent));
  check(m_lone_checked() == longint'(guard_sent.size()), $sformatf("idle-port start judged for %0d of %0d frames",
                                                                   m_lone_checked(), guard_sent.size()));
  m_lone_report();
  $display("tb_top: guard_tight %0d ports: %0d frames, %0d sent in a window a few ns short, %0d in the tight window",
           NP, guard_sent.size(), short_sent, tight_sent);
  $display("tb_top: guard_tight %0d ports: %0d tight windows fit by the clock phase, %0d frames in the fallback %s",
           NP, tight_fit, fallback_sent, "window");
  $display("tb_top: guard_tight %0d ports: largest delay from fit to start %0d ns (%0d ns in the window it fit), %s",
           NP, m_lone_delay_max(), m_lone_in_window_max(), $sformatf("%0d frames missed that window",
                                                                      m_lone_missed()));
  check(m_lone_delay_max() <= GuardLead, $sformatf("largest delay from fit to start %0d ns, at most %0d ns",
                                                    m_lone_delay_max(), GuardLead));
endtask

// ------------------------------------------------------------------
// FRER: parked copies and records of crowded contexts

// A parked copy of s waits for a long accepted copy of s on the other path while four frames start
// behind it on its own path. When the second of them starts, the parked copy is given up, and the
// frames behind are decided without waiting. The accepted copy passes s in the first round and ends
// bad in the second, so s is lost there.
task automatic t_frer_given_up();
  int history;
  history = 8;
  recover_setup(history);
  rec_alone(PathA, 40);
  for (int round = 0; round < 2; round++) begin
    int first, accepted;
    longint t0;
    first = 41 + 10 * round;
    apb_sync();
    t0 = cyc + 50;
    accepted = rec_frame(first, 1500);
    if (round == 1) m_frame_bad_fcs(accepted);
    send(PathA, accepted, 0, t0);
    for (int k = 0; k < 4; k++) send(PathB, rec_frame(first + k, 64), 0, t0 + 60);
    drain(20000);
    check(m_frer_delivered(RecStream, first) == (round == 0 ? 1 : 0), $sformatf(
          "the model delivers %0d %0d times", first, m_frer_delivered(RecStream, first)));
    for (int k = 1; k < 4; k++)
      check(m_frer_delivered(RecStream, first + k) == 1, $sformatf("the model delivers %0d once", first + k));
    rec_counters();
  end

  // the window moves past the number lost in the second round
  for (int s = 55; s <= 52 + history + 1; s++) rec_alone(PathA, s);
  drain(20000);
  rec_counters();
  check(tx_frames[Eg] == 8 + history - 1, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], 8 + history - 1));
endtask

// A stored frame of a RECOVER stream is truncated by its port's cell limit while its copy cuts
// through, so its record waits for the cut-through copy's commit. Three short frames of the stream
// follow at once on the same port, and each must find a record and pass. In the later rounds the
// queue max SDU stomps the cut-through copy, so the record waits its full 192 cycles without a
// commit while the three headers come.
task automatic t_frer_ct_ring();
  longint dmac, truncated;
  longint counters[7];
  int unsigned v;
  bit err;
  int index;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d807);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(24, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  for (int round = 0; round < 8; round++) begin
    int first;
    first = 60 + 10 * round;

    // queue max SDU of 600 bytes for the top class from the fifth round
    if (round == 4) begin
      index = (NC - 1) / 2;
      rd_raw(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * index, v, err);
      v = (NC - 1) % 2 ? (v & 'h0000_ffff) | (600 << 16) : (v & 'hffff_0000) | 600;
      wr(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * index, v);
    end
    apb_sync();
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), first, 1000));
    for (int k = 1; k < 4; k++) send(CtIn, frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), first + k, 64));
    drain(30000);
    check(m_frer_delivered(24, first) == (round < 4 ? 1 : 0), $sformatf("the model delivers %0d %0d times", first,
                                                                       m_frer_delivered(24, first)));
    for (int k = 1; k < 4; k++)
      check(m_frer_delivered(24, first + k) == 1, $sformatf("the model delivers %0d once", first + k));
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  check(truncated == 8, $sformatf("%0d of 8 long stored frames truncated by the port cell limit", truncated));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_TRUNCATED)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  frer_stats(24, counters);
  apb_sync();
endtask
