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
