// Top-level tests of frames ended early or handed back while earlier ones wait

import "DPI-C" function int m_ends_cut(input int p, input longint t_start, input int kind);
import "DPI-C" function int m_ends_start(input int p, input longint t_start);
import "DPI-C" function void m_ends_rules(input int on, input longint close_ns, input longint busy_ns);
import "DPI-C" function longint m_ends_starts();
import "DPI-C" function longint m_ends_judged();
import "DPI-C" function longint m_ends_slack_min();
import "DPI-C" function longint m_ends_seen(input int p);
import "DPI-C" function int m_ends_cut_copies(input int p);
import "DPI-C" function int m_ends_cut_resent(input int p);
import "DPI-C" function int m_ends_cut_class(input int p, input int k);
import "DPI-C" function int m_ends_handed_back(input int p, input int len);

// Close bound of an ended frame, and the time after a hand-back at which the scheduler projects
// the line free (Early end at a gate close)
localparam longint EndsCloseNs = 325;
localparam longint EndsBusyNs = 389;

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_egress_ends(input string name, output bit known);
  known = 1'b1;
  case (name)
    "ends_held_express": t_ends_held_express();
    "ends_pick_behind_drop": t_ends_pick_behind_drop();
    "ends_resend_per_class": t_ends_resend_per_class();
    "ends_preemptable_order": t_ends_preemptable_order();
    default: known = 1'b0;
  endcase
endtask

// Hooks of the transmit monitors
function automatic void ends_cut(input int p, input longint t_start, input int kind);
  if (m_ends_cut(p, t_start, kind) != 0) check(1'b0, $sformatf("port %0d end at %0d ns follows the gate rules", p,
                                                                 longint'(ptp_ns)));
endfunction

function automatic void ends_start(input int p, input longint t_start);
  if (m_ends_start(p, t_start) != 0) check(1'b0, $sformatf("port %0d Start at %0d ns within the bound after an end", p,
                                                             t_start));
endfunction

// Judge every early end and the Start after it from now on
function automatic void ends_rules_on();
  m_ends_rules(1, EndsCloseNs, EndsBusyNs);
endfunction

task automatic ends_report();
  $display("tb_top: %s: %0d Starts after an end, %0d of them after a queued frame could have started, %s", test_name,
           m_ends_starts(), m_ends_judged(), m_ends_judged() > 0 ? $sformatf(
           "smallest margin to the bound %0d ns", m_ends_slack_min()) : "none late");
endtask

// ------------------------------------------------------------------
// Rounds of late swaps on one express context

// One frame of a round: class, length and source port
typedef struct {
  int cls;
  int len;
  int src;
} ends_frame_t;

function automatic int ends_pcp(input int cls);
  return cls * 8 / NC;
endfunction

function automatic int unsigned ends_all();
  return (1 << NC) - 1;
endfunction

// Write the admin list of engine e
task automatic ends_write_list(input int e, input int unsigned gates[$], input longint intervals[$]);
  foreach (gates[i]) gcl_write(e, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
  apb_sync();
endtask

// Commit the admin list of engine e with change time base, the commit itself written lead ns ahead
task automatic ends_commit(input int e, input int len, input longint base, input longint cycle_ns, input int lead);
  int unsigned g;
  g = GFT_GATE_BASE(e);
  // the seconds and the extension stay 0 from the round's first commit
  wr(g + GFT_GCL_LEN, len);
  wr(g + GFT_GCL_BASE_NS, base);
  wr(g + GFT_GCL_CYCLE, cycle_ns);
  apb_sync();
  check(longint'(ptp_ns) < base - lead, $sformatf("the commit for %0d ns is ready %0d ns ahead", base,
                                                  base - longint'(ptp_ns)));
  wait_ptp(base - lead);
  wr(g + GFT_GCL_COMMIT, 1);
  gcl_wait_swap(e);
  begin
    int unsigned ns;
    bit err;
    rd_raw(g + GFT_GCL_SWAP_NS, ns, err);
    check(longint'(ns) >= base && longint'(ns) < base + 13, $sformatf(
          "the commit written %0d ns ahead swaps at its change time %0d ns, read %0d ns", lead, base, ns));
  end
endtask

// Wait up to limit cycles for a Start on port p whose delimiter comes after t, and return the
// delimiter time
task automatic ends_wait_start(input int p, input longint t, input int limit, output longint t_sfd);
  int waited;
  waited = 0;
  while (!(tx_in_frame[p] && tx_sfd_ptp[p] > t) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(waited < limit, $sformatf("a frame started on port %0d after %0d ns", p, t));
  t_sfd = waited < limit ? tx_sfd_ptp[p] : -1;
endtask

// Delimiter time of the first frame of len bytes in the log of port p from entry n, or -1
function automatic longint ends_logged(input int p, input int n, input int len);
  for (int i = n; i < tx_log_len[p].size(); i++) if (tx_log_len[p][i] == len) return tx_log_sfd[p][i];
  return -1;
endfunction

// One round on port Eg. Every gate is shut while the frames are queued, then every gate opens,
// so they are picked in class order with frames[2j] on the wire when the commit of pair j lands
// and frames[2j + 1] picked behind it. Commit j closes the classes of pair j, and keeps the
// earlier pairs closed, ahead[j] ns before the last byte of frames[2j], so that frame is ended
// early and the one behind it is handed back at its Start. The classes stay closed until hold ns
// after the first change time, so the scheduler holds frames[0] for its resend while the later
// pairs end. The tail frame, of a lower class, is picked behind the last hand-back, and its class
// is open for tail_window ns from the last change time and then from the end of the hold, or
// throughout when tail_window is 0. Returns the end of the hold.
task automatic ends_round(input int round, input ends_frame_t frames[$], input int pairs, input longint ahead[$],
                          input int lead, input longint hold, input bit with_tail, input ends_frame_t tail,
                          input longint tail_window, output longint t_open);
  localparam longint Queue = 40000;
  localparam longint After = 300000;
  int unsigned closed;
  int unsigned gates[$];
  longint intervals[$];
  longint s0, change, t_change[$];
  int logged, cuts0, copies0;
  logged = tx_log_len[Eg].size();
  cuts0 = int'(m_ends_seen(Eg));
  copies0 = m_ends_cut_copies(Eg);

  // every gate shut while the frames are queued, then every gate open
  ends_write_list(Eg, '{0, ends_all()}, '{Queue, After});
  gcl_commit(Eg, 2, longint'(ptp_ns) + 3000, Queue + After, 0);
  gcl_wait_swap(Eg);
  begin
    int unsigned ns;
    bit err;
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
    s0 = ns;
  end
  foreach (frames[i])
    send(frames[i].src, frame(gate_dmac, mac('h0200, 'h0000_0e10 + i), vtag(ends_pcp(frames[i].cls), 1), -1,
                              frames[i].len));
  if (with_tail)
    send(tail.src, frame(gate_dmac, mac('h0200, 'h0000_0e1f), vtag(ends_pcp(tail.cls), 1), -1, tail.len));

  // each pair closes while its first frame is on the wire
  closed = 0;
  t_open = longint'(ptp_ns);
  for (int j = 0; j < pairs; j++) begin
    longint t_sfd;
    for (int k = 0; k < 2; k++) closed |= 1 << frames[2*j+k].cls;
    ends_wait_start(Eg, j == 0 ? s0 + Queue - 100 : t_change[j-1] - 400, j == 0 ? 8000 : 4000, t_sfd);
    if (t_sfd < 0) break;
    // the frame leaves untagged, 4 bytes shorter
    change = t_sfd + 8 * (frames[2*j].len - 4) - ahead[j];
    if (j == 0) t_open = change + hold;
    gates.delete();
    intervals.delete();
    if (with_tail && tail_window > 0 && j == pairs - 1) begin
      gates.push_back(ends_all() & ~closed);
      intervals.push_back(tail_window);
      gates.push_back(ends_all() & ~closed & ~(1 << tail.cls));
      intervals.push_back(t_open - change - tail_window);
    end else begin
      gates.push_back(ends_all() & ~closed);
      intervals.push_back(t_open - change);
    end
    gates.push_back(ends_all());
    intervals.push_back(After);
    ends_write_list(Eg, gates, intervals);
    $display("tb_top: %s round %0d: frame on the wire from %0d ns, pair %0d closes %0d ns before its end, classes open again at %0d ns",
             test_name, round, t_sfd, j, ahead[j], t_open);
    ends_commit(Eg, gates.size(), change, t_open - change + After, lead);
    t_change.push_back(change);
    check(m_ends_handed_back(Eg, frames[2*j+1].len - 4) == 0, $sformatf(
          "round %0d: the frame behind pair %0d's cut is still queued for the model", round, j));
  end

  // the resends once every class is open again
  wait_ptp(t_open);
  drain(60000);
  for (int i = logged; i < tx_log_len[Eg].size(); i++)
    $display("tb_top: %s round %0d: %0d bytes, delimiter at %0d ns", test_name, round, tx_log_len[Eg][i],
             tx_log_sfd[Eg][i]);
  $display("tb_top: %s round %0d: %0d ends and hand-backs seen, %0d copies cut, %0d of them resent whole", test_name,
           round, int'(m_ends_seen(Eg)) - cuts0, m_ends_cut_copies(Eg) - copies0,
           m_ends_cut_resent(Eg) - copies0);

  // each commit cut the frame on the wire
  check(m_ends_cut_copies(Eg) - copies0 >= pairs, $sformatf("round %0d: %0d copies cut by %0d late swaps", round,
                                                            m_ends_cut_copies(Eg) - copies0, pairs));
  for (int j = 0; j < pairs && copies0 + j < m_ends_cut_copies(Eg); j++)
    check(m_ends_cut_class(Eg, copies0 + j) == frames[2*j].cls, $sformatf(
          "round %0d: cut %0d is of class %0d, expected the frame of class %0d on the wire", round, j,
          m_ends_cut_class(Eg, copies0 + j), frames[2*j].cls));
  check(m_ends_cut_resent(Eg) == m_ends_cut_copies(Eg), $sformatf("round %0d: %0d of %0d copies cut were resent whole",
                                                                  round, m_ends_cut_resent(Eg), m_ends_cut_copies(Eg)));

  // the held resend goes first, within the lead of an idle port, once its class opens
  begin
    longint t_resend;
    t_resend = ends_logged(Eg, logged, frames[0].len - 4);
    check(t_resend > t_open && t_resend - 64 <= t_open + 425 + 13, $sformatf(
          "round %0d: the held resend starts %0d ns after its class opens, within 400 ns", round,
          t_resend - 64 - t_open));
  end

  // no frame of a closed pair left before the end of the hold, and the resends left in the order
  // their frames ended
  foreach (frames[i]) begin
    longint t_sent, t_before;
    t_sent = ends_logged(Eg, logged, frames[i].len - 4);
    check(t_sent > t_open, $sformatf("round %0d: the %0d-byte frame of class %0d left whole at %0d ns, after the hold",
                                     round, frames[i].len, frames[i].cls, t_sent));
    if (i == 0) continue;
    t_before = ends_logged(Eg, logged, frames[i-1].len - 4);
    check(t_sent > t_before, $sformatf("round %0d: the resend of class %0d at %0d ns follows that of class %0d at %0d ns",
                                       round, frames[i].cls, t_sent, frames[i-1].cls, t_before));
  end
  if (with_tail) begin
    longint t_tail;
    t_tail = ends_logged(Eg, logged, tail.len - 4);
    $display("tb_top: %s round %0d: tail frame at %0d ns, %0d ns after the last change time", test_name, round, t_tail,
             t_tail - change);
  end
endtask

// Frames of pairs of classes for the rounds: distinct classes from NC - 2 down when the build has
// enough, else one class a pair from the top, and the tail frame's class below them
function automatic int ends_class(input int i, input int pairs);
  return NC >= 2 * pairs + 2 ? NC - 2 - i : NC - 1 - i / 2;
endfunction

// Source port of frame i: frames of one class from one port, so that they queue in order
function automatic int ends_src(input int i, input int pairs);
  int sources;
  sources = NP > 6 ? 5 : NP - 1;
  return NC >= 2 * pairs + 2 ? i % sources : (i / 2) % sources;
endfunction

// ------------------------------------------------------------------
// The held resend: four or six frames of the express context ended early or handed back within
// a few microseconds, while the first one's class stays closed for 100 us (8,000 cycles). Every
// frame must leave whole once, the held resend first, and every cut must come from a late swap,
// so no end is lost and no frame underruns.

task automatic t_ends_held_express();
  localparam longint Hold = 100000;
  int pairs, rounds;
  int aheads[4] = '{40, 60, 100, 40};
  int lens[4] = '{1500, 600, 80, 1200};
  gate_setup();
  m_strict_gates(1);
  ends_rules_on();
  apb_sync();
  pairs = NC >= 8 ? 3 : 2;
  rounds = 6;
  max_cycles = 400000 + rounds * 40000;
  for (int r = 0; r < rounds; r++) begin
    ends_frame_t frames[$], tail;
    longint ahead[$], t_open;
    frames.delete();
    ahead.delete();
    for (int i = 0; i < 2 * pairs; i++) begin
      ends_frame_t f;
      f.cls = ends_class(i, pairs);
      // the frame on the wire is long, the one picked behind it of any length
      f.len = i % 2 == 0 ? 1522 - 2 * i : lens[(r + i / 2) % 4] + 2 * i;
      f.src = ends_src(i, pairs);
      frames.push_back(f);
      if (i % 2 == 0) ahead.push_back(aheads[(r + i / 2) % 4]);
    end
    tail.cls = NC >= 2 * pairs + 2 ? ends_class(2 * pairs, pairs) : 0;
    tail.len = 300 + r;
    tail.src = NP > 6 ? 5 : 1;
    ends_round(r, frames, pairs, ahead, 560 + 20 * r, Hold, NC >= 2 * pairs + 2, tail, 0, t_open);
  end
  ends_report();
  check(m_ends_starts() > 0, "some Start followed an end and was judged against the bound");
endtask

// ------------------------------------------------------------------
// An express frame picked right behind a hand-back while the frame before it is still being
// dropped. A first swap cuts a 1,522-byte frame near its end and hands back the one behind it,
// and their classes stay closed, so the scheduler holds the first as its resend. A second swap
// cuts the next 1,518-byte frame 20 to 100 ns before its end, with the commit written 560 to 620
// ns ahead of that, and hands back the 1,504-byte frame behind it. The tail frame of a lower class is then picked. It must start within the bound after the end, and
// its class closes a little after the latest time it could end, so a late start would cut it
// under an unchanged list.

task automatic t_ends_pick_behind_drop();
  localparam longint Hold = 60000;
  int aheads[5] = '{40, 20, 60, 100, 70};
  int leads[5] = '{560, 580, 560, 600, 620};
  int tails[3] = '{80, 300, 1000};
  gate_setup();
  m_strict_gates(1);
  ends_rules_on();
  apb_sync();
  check(NC >= 3, $sformatf("the build has %0d classes, and the test needs three", NC));
  if (NC < 3) return;
  max_cycles = 400000 + 15 * 30000;
  for (int r = 0; r < 15; r++) begin
    ends_frame_t frames[$], tail;
    longint ahead[$], t_open, window;
    frames.delete();
    ahead.delete();
    for (int i = 0; i < 4; i++) begin
      ends_frame_t f;
      f.cls = ends_class(i, 2);
      f.len = i % 2 == 0 ? 1522 - 2 * i : 1500 + 2 * i;
      f.src = ends_src(i, 2);
      frames.push_back(f);
    end
    ahead.push_back(40);
    ahead.push_back(aheads[r % 5]);
    tail.cls = ends_class(4, 2);
    tail.len = tails[r / 5] + r;
    tail.src = NP > 6 ? 5 : 1;
    // room to start by the bound after the end and finish 25 ns ahead of the close, and 200 ns more
    window = aheads[r % 5] + 120 + EndsBusyNs + 400 + 8 * (8 + tail.len - 4) + 25 + 200;
    ends_round(r, frames, 2, ahead, leads[r % 5], Hold, 1'b1, tail, window, t_open);
  end
  ends_report();
  check(m_ends_starts() > 0, "some Start followed an end and was judged against the bound");
endtask

// ------------------------------------------------------------------
// Resends held per class

// Gate list from change on, with every class in closed shut until its own open_at[c] and every
// gate open for after ns from the last of them
task automatic ends_reopen_list(input int unsigned closed, input longint open_at[$], input longint change,
                                input longint after, output int len, output longint cycle_ns);
  int unsigned gates[$];
  longint intervals[$], times[$];
  longint t;

  // sort the openings ahead
  for (int c = 0; c < NC; c++)
    if (closed[c] && open_at[c] > change) times.push_back(open_at[c]);
  times.sort();
  times = times.unique();

  // add an entry per opening
  t = change;
  foreach (times[i]) begin
    int unsigned g;
    g = ends_all();
    for (int c = 0; c < NC; c++) if (closed[c] && open_at[c] > t) g &= ~(1 << c);
    gates.push_back(g);
    intervals.push_back(times[i] - t);
    t = times[i];
  end
  gates.push_back(ends_all());
  intervals.push_back(after);
  ends_write_list(Eg, gates, intervals);
  len = gates.size();
  cycle_ns = 0;
  foreach (intervals[i]) cycle_ns += intervals[i];
endtask

// Index in the log of port Eg, from entry n, of the first frame of len bytes, or -1
function automatic int ends_log_index(input int n, input int len);
  for (int i = n; i < tx_log_len[Eg].size(); i++) if (tx_log_len[Eg][i] == len) return i;
  return -1;
endfunction

// Check that the frames of one class, given by their logged lengths in queue order, left in that
// order, the first within the lead of a pick once its class opened at t_open and the line was free
task automatic ends_check_class(input int round, input int cls, input int n, input int lens[$], input longint t_open);
  int at[$];
  longint free_at;
  foreach (lens[k]) begin
    at.push_back(ends_log_index(n, lens[k]));
    check(at[k] >= 0, $sformatf("round %0d: the %0d-byte frame of class %0d left whole", round, lens[k], cls));
  end
  if (at[0] < 0) return;

  // take the line as free at the opening or after the frame ahead
  free_at = t_open;
  if (at[0] > n && tx_log_sfd[Eg][at[0]-1] + 8 * tx_log_len[Eg][at[0]-1] + 96 > free_at)
    free_at = tx_log_sfd[Eg][at[0]-1] + 8 * tx_log_len[Eg][at[0]-1] + 96;
  $display("tb_top: %s round %0d: class %0d opened at %0d ns, its first frame starts %0d ns after the line was free",
           test_name, round, cls, t_open, tx_log_sfd[Eg][at[0]] - 64 - free_at);
  check(tx_log_sfd[Eg][at[0]] > t_open && tx_log_sfd[Eg][at[0]] - 64 <= free_at + 425 + 13, $sformatf(
        "round %0d: the first %0d-byte frame of class %0d starts %0d ns after its class opened at %0d ns %s", round,
        lens[0], cls, tx_log_sfd[Eg][at[0]] - 64 - free_at, t_open, "and the line was free, within 400 ns"));

  // check the queue order
  for (int k = 1; k < lens.size(); k++)
    if (at[k] >= 0)
      check(at[k] > at[k-1], $sformatf("round %0d: the %0d-byte frame of class %0d left after the %0d-byte one", round,
                                       lens[k], cls, lens[k-1]));
endtask

// Length of the later frame k of pair j in round r: frames 0 and 1 of the class behind, then one
// of the class on the wire, each length once in a round
function automatic int ends_later_len(input int r, input int j, input int k);
  return 120 + 16 * k + 8 * j + r;
endfunction

// Write the list for a swap at change, with every class in closed shut until its open_at, and
// commit it lead ns ahead
task automatic ends_swap(input int r, input string what, input longint change, input int unsigned closed,
                         input longint open_at[$], input int lead);
  longint cycle_ns;
  int entries;
  ends_reopen_list(closed, open_at, change, 300000, entries, cycle_ns);
  $display("tb_top: %s round %0d: swap at %0d ns ends %s, classes 0x%0h shut", test_name, r, change, what, closed);
  ends_commit(Eg, entries, change, cycle_ns, lead);
endtask

// Each pair j has a frame A of class NC - 1 - 2j and a frame B of class NC - 2 - 2j. Behind B come
// a frame B' two bytes longer and a short frame of B's class from B's port, and a short frame of
// each class from A's port. The pairs go one after the other. A swap near the end of A ends it
// early, shuts A's class for 120 us (9,600 cycles) and B's class for 1 us, so B is handed back if
// it was picked. A second swap ends the frame of B's class then on the wire (B, or B' when B waits
// unseen), keeps B's class shut until 2 us after the last swap of the round and lets the next
// pair out. Every frame of B's class must then leave in queue order, the first within the lead of
// a pick, while A's resend is still held, and A's class must keep its order when it opens.
task automatic t_ends_resend_per_class();
  localparam longint Queue = 40000;
  localparam longint After = 300000;
  localparam longint Short = 1000;
  localparam longint Soon = 2000;
  localparam longint HoldWire = 120000;
  int aheads[6] = '{40, 100, 60, 80, 40, 70};
  int leads[6] = '{560, 600, 660, 580, 620, 640};
  int b_lens[6] = '{900, 1000, 1100, 1200, 1300, 1400};
  int pairs, rounds, sources;
  gate_setup();
  m_strict_gates(1);
  ends_rules_on();
  apb_sync();
  pairs = NC >= 4 ? 2 : 1;
  rounds = 6;
  sources = NP > 6 ? 5 : NP - 1;
  max_cycles = 400000 + rounds * 30000;
  for (int r = 0; r < rounds; r++) begin
    ends_frame_t a[$], b[$];
    longint open_at[$];
    int unsigned closed;
    longint s0, t_later, t_from, t_wire, t_behind;
    int logged, copies0, swaps;
    logged = tx_log_len[Eg].size();
    copies0 = m_ends_cut_copies(Eg);

    // choose the pairs
    closed = 0;
    for (int j = 0; j < pairs; j++) begin
      ends_frame_t fa, fb;
      fa.cls = NC - 1 - 2 * j;
      fa.len = j == 0 ? 1522 - 2 * r : 1200 + 2 * r;
      fa.src = (2 * j) % sources;
      fb.cls = NC - 2 - 2 * j;
      fb.len = b_lens[(r + 3 * j) % 6] + 2 * j;
      fb.src = (2 * j + 1) % sources;
      a.push_back(fa);
      b.push_back(fb);
      if (j > 0) closed |= (1 << fa.cls) | (1 << fb.cls);
    end

    // shut every gate while the frames queue, then open the first pair
    ends_write_list(Eg, '{0, ends_all() & ~closed, ends_all()}, '{Queue, Queue + HoldWire, After});
    gcl_commit(Eg, 3, longint'(ptp_ns) + 3000, Queue + Queue + HoldWire + After, 0);
    gcl_wait_swap(Eg);
    begin
      int unsigned ns;
      bit err;
      rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
      s0 = ns;
    end
    t_later = cyc + (2 * 1410 + 200) * 8 * 10 / 125;
    for (int j = 0; j < pairs; j++) begin
      int unsigned sa, sb;
      sa = 'h0000_0e20 + 2 * j;
      sb = 'h0000_0e21 + 2 * j;
      send(a[j].src, frame(gate_dmac, mac('h0200, sa), vtag(ends_pcp(a[j].cls), 1), -1, a[j].len));
      send(b[j].src, frame(gate_dmac, mac('h0200, sb), vtag(ends_pcp(b[j].cls), 1), -1, b[j].len));
      send(b[j].src, frame(gate_dmac, mac('h0200, sb), vtag(ends_pcp(b[j].cls), 1), -1, b[j].len + 2));
      send(b[j].src, frame(gate_dmac, mac('h0200, sb), vtag(ends_pcp(b[j].cls), 1), -1, ends_later_len(r, j, 0)));
      // Send these after the frames from B's port have been received, so that each class's queue
      // order is known.
      send(a[j].src, frame(gate_dmac, mac('h0200, sa), vtag(ends_pcp(b[j].cls), 1), -1, ends_later_len(r, j, 1)), 0,
           t_later);
      send(a[j].src, frame(gate_dmac, mac('h0200, sa), vtag(ends_pcp(a[j].cls), 1), -1, ends_later_len(r, j, 2)), 0,
           t_later);
    end

    // end both frames of each pair
    for (int c = 0; c < NC; c++) open_at.push_back(0);
    t_from = s0 + Queue - 100;
    t_wire = 0;
    t_behind = 0;
    swaps = 0;
    for (int j = 0; j < pairs; j++) begin
      longint t_sfd, change;
      int k;

      // end A, and hand B back if it was picked
      k = (r + 2 * j) % 6;
      ends_wait_start(Eg, t_from, 8000, t_sfd);
      if (t_sfd < 0) break;
      // allow for the tag removed at egress
      change = t_sfd + 8 * (a[j].len - 4) - aheads[k];
      if (j == 0) t_wire = change + HoldWire;
      closed |= (1 << a[j].cls) | (1 << b[j].cls);
      for (int c = 0; c < NC; c++) if (closed[c]) open_at[c] = t_wire;
      open_at[b[j].cls] = change + Short;
      ends_swap(r, $sformatf("the class %0d frame on the wire", a[j].cls), change, closed, open_at, leads[k]);
      swaps++;

      // end the first frame of B's class
      k = (r + 2 * j + 1) % 6;
      ends_wait_start(Eg, change + Short - 100, 4000, t_sfd);
      if (t_sfd < 0) break;
      change = t_sfd + 8 * (b[j].len - 4) - aheads[k];
      if (j == pairs - 1) begin
        t_behind = change + Soon;
        for (int i = 0; i <= j; i++) open_at[b[i].cls] = t_behind;
      end else begin
        open_at[b[j].cls] = t_wire;
        closed &= ~((1 << a[j+1].cls) | (1 << b[j+1].cls));
      end
      ends_swap(r, $sformatf("the class %0d frame on the wire", b[j].cls), change, closed, open_at, leads[k]);
      swaps++;
      t_from = change - 400;
    end

    // wait for the upper classes to open
    wait_ptp(t_wire);
    drain(60000);
    for (int i = logged; i < tx_log_len[Eg].size(); i++)
      $display("tb_top: %s round %0d: %0d bytes, delimiter at %0d ns", test_name, r, tx_log_len[Eg][i],
               tx_log_sfd[Eg][i]);

    // count the early ends
    check(swaps == 2 * pairs && m_ends_cut_copies(Eg) - copies0 == swaps, $sformatf(
          "round %0d: %0d copies ended early by %0d of %0d swaps", r, m_ends_cut_copies(Eg) - copies0, swaps, 2 * pairs));
    for (int i = 0; i < swaps && copies0 + i < m_ends_cut_copies(Eg); i++)
      check(m_ends_cut_class(Eg, copies0 + i) == (i % 2 ? b[i/2].cls : a[i/2].cls), $sformatf(
            "round %0d: end %0d is of class %0d, expected %0d", r, i, m_ends_cut_class(Eg, copies0 + i),
            i % 2 ? b[i/2].cls : a[i/2].cls));
    check(m_ends_cut_resent(Eg) == m_ends_cut_copies(Eg), $sformatf("round %0d: %0d of %0d copies cut were resent whole",
                                                                    r, m_ends_cut_resent(Eg), m_ends_cut_copies(Eg)));

    // check each class from its opening
    for (int j = 0; j < pairs && swaps == 2 * pairs; j++) begin
      ends_check_class(r, b[j].cls, logged, '{b[j].len - 4, b[j].len - 2, ends_later_len(r, j, 0) - 4,
                                              ends_later_len(r, j, 1) - 4}, t_behind);
      ends_check_class(r, a[j].cls, logged, '{a[j].len - 4, ends_later_len(r, j, 2) - 4}, t_wire);
    end
  end
  ends_report();
  check(m_ends_judged() > 0, "some Start after an end was judged against the bound of a queued frame");
endtask

// ------------------------------------------------------------------
// Order of a preemptable class behind an early end

// Lengths of the four class 0 frames of round r, as received, each used once in a run. The first
// is long, so that it is on the wire when a swap ends it, and the second is picked behind it.
function automatic int ends_pre_len(input int r, input int k);
  int lens[4] = '{1522, 1000, 200, 120};
  return lens[k] - 2 * r;
endfunction

// Class 0 is preemptable on port PeTx, which preempts with class NC - 1 express. In each round
// four class 0 frames are queued behind shut gates and every gate opens, so the first frame A is
// on the wire with the second frame B picked behind it. A late swap ends A near its end and
// shuts class 0 for only a few tens of ns. An express frame picked around A's end keeps B's first
// word out of the merge sublayer until its Start, so that class 0 is often open again when that
// word is taken. B must then be refused, and every frame of the class must leave in the order of
// its queue, A's resend first. The model checks that order for every frame, and the test checks
// it from the log of the port.
task automatic t_ends_preemptable_order();
  localparam int Rounds = 16;
  localparam longint Queue = 40000;
  localparam longint After = 300000;
  localparam int ExpressLen = 300;
  longint shuts[4] = '{20, 40, 20, 60};
  longint dmac;
  gate_setup();
  m_strict_gates(1);
  dmac = mac('h0200, 'h0000_0667);
  fdb_add(dmac, 1, 1 << PeTx, 1'b1);
  preempt_cfg(PeTx, 1 << (NC - 1), 64);
  mm_set_min_frag(PeTx, 64);
  apb_sync();
  max_cycles = 400000 + Rounds * 40000;
  for (int r = 0; r < Rounds; r++) begin
    longint s0, t_sfd, change, shut, express_end;
    int logged, cuts0, ahead, lead;
    int at[4];
    ahead = 90 + 10 * (r % 3);
    lead = 560 + 7 * r;
    shut = shuts[r % 4];
    logged = tx_log_len[PeTx].size();
    cuts0 = int'(m_ends_seen(PeTx));

    // queue the frames behind shut gates, then open every gate
    ends_write_list(PeTx, '{0, ends_all()}, '{Queue, After});
    gcl_commit(PeTx, 2, longint'(ptp_ns) + 3000, Queue + After, 0);
    gcl_wait_swap(PeTx);
    begin
      int unsigned ns;
      bit err;
      rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
      s0 = ns;
    end
    for (int k = 0; k < 4; k++)
      send(0, frame(dmac, mac('h0200, 'h0000_0f80 + 16 * r + k), vtag(0, 1), -1, ends_pre_len(r, k)));

    // end the first frame near its end, with an express frame received 600 to 150 ns before the
    // change, and open the class again soon after
    ends_wait_start(PeTx, s0 + Queue - 100, 8000, t_sfd);
    if (t_sfd < 0) continue;
    change = t_sfd + 8 * (ends_pre_len(r, 0) - 4) - ahead;
    express_end = change - 600 + 30 * r;
    send(PeSrc, frame(dmac, mac('h0200, 'h0000_0fc0 + r), vtag(ends_pcp(NC - 1), 1), -1, ExpressLen + 2 * r), 0,
         cyc + (express_end - 8 * (ExpressLen + 2 * r + 8) - longint'(ptp_ns)) * 10 / 125);
    ends_write_list(PeTx, '{ends_all() & ~1, ends_all()}, '{shut, After});
    $display("tb_top: %s round %0d: swap at %0d ns, %0d ns before the end of the frame on the wire, shuts class 0 for %0d ns, express frame received by %0d ns",
             test_name, r, change, ahead, shut, express_end);
    ends_commit(PeTx, 2, change, shut + After, lead);
    drain(60000);

    // one early end, and the order of the class
    for (int i = logged; i < tx_log_len[PeTx].size(); i++)
      $display("tb_top: %s round %0d: %0d bytes, delimiter at %0d ns", test_name, r, tx_log_len[PeTx][i],
               tx_log_sfd[PeTx][i]);
    check(int'(m_ends_seen(PeTx)) - cuts0 == 1, $sformatf("round %0d: %0d early ends by one late swap", r,
                                                          int'(m_ends_seen(PeTx)) - cuts0));
    for (int k = 0; k < 4; k++) begin
      int copies;
      // each frame leaves untagged, 4 bytes shorter
      at[k] = -1;
      copies = 0;
      for (int i = logged; i < tx_log_len[PeTx].size(); i++)
        if (tx_log_len[PeTx][i] == ends_pre_len(r, k) - 4) begin
          if (at[k] < 0) at[k] = i;
          copies++;
        end
      check(copies == 1, $sformatf("round %0d: the %0d-byte class 0 frame left whole %0d times, once expected", r,
                                   ends_pre_len(r, k), copies));
    end
    for (int k = 1; k < 4; k++)
      if (at[k] >= 0 && at[k-1] >= 0)
        check(at[k] > at[k-1], $sformatf("round %0d: the %0d-byte class 0 frame left after the %0d-byte one ahead of it",
                                         r, ends_pre_len(r, k), ends_pre_len(r, k - 1)));
  end
  check(m_ends_cut_resent(PeTx) == m_ends_cut_copies(PeTx), $sformatf("%0d of %0d copies cut were resent whole",
                                                                      m_ends_cut_resent(PeTx),
                                                                      m_ends_cut_copies(PeTx)));
  check(mm_errors() == 0, "mPacket checks");
endtask
