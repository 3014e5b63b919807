// Guard band and late close tests

import "DPI-C" function void m_lone_tolerance(input longint ns);
import "DPI-C" function longint m_lone_checked();
import "DPI-C" function longint m_lone_missed();
import "DPI-C" function longint m_lone_delay_max();
import "DPI-C" function longint m_lone_in_window_max();
import "DPI-C" function void m_lone_report();
import "DPI-C" function void m_head_rule(input int on);
import "DPI-C" function longint m_head_checked();
import "DPI-C" function longint m_head_delay_max();
import "DPI-C" function void m_head_order(input int on);
import "DPI-C" function longint m_head_order_judged();
import "DPI-C" function longint m_head_order_late_max();
import "DPI-C" function longint m_held_copies();
import "DPI-C" function int m_queue_depth_max(input int p);
import "DPI-C" function void m_swap_at_commit(input int on);
import "DPI-C" function int m_gcl_resolved(input int e);

task automatic run_test_guard_band(input string name, output bit found);
  found = 1'b1;
  case (name)
    "guard_tight": t_guard_tight();
    "gate_late_pick": t_gate_late_pick();
    "gate_late_pick_idle": t_gate_late_pick_idle();
    "pe_late_continuation": t_pe_late_continuation();
    "pe_close_fast_rate": t_pe_close_rate(1000000);
    "pe_close_slow_rate": t_pe_close_rate(-1000000);
    "pe_close_idle_late": t_pe_close_idle_late();
    "pe_close_entered": t_pe_close_entered();
    "pe_close_first_pick": t_pe_close_first_pick();
    "pe_swap_behind_express": t_pe_swap_behind_express();
    "pe_ahead_express_open": t_pe_ahead_express_open();
    "pe_preempt_off_ahead": t_pe_preempt_off_ahead();
    "gate_handback_resend": t_gate_handback_resend();
    "pe_rate_fast": t_pe_rate_close(1000);
    "pe_rate_slow": t_pe_rate_close(-1000);
    "pe_start_after_hold": t_pe_start_after_hold();
    "guard_open_head": t_guard_open_head();
    "guard_open_bound": t_guard_open_bound();
    "guard_dense_closes": t_guard_dense_closes();
    default: found = 1'b0;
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

// ------------------------------------------------------------------
// Late closes of an idle port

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
// Late closes with the time base off its nominal rate

// With the time base rate_ppm off its nominal rate, at 1,000 ppm either way, a late swap closes
// class 0 shortly before or after the last byte of a 1,522-byte preemptable frame that is on the
// wire of PeTx as one mPacket. Each run makes one rate change from the nominal rate, because the
// testbench follows a change of the increment a few cycles after the design. The close is placed from the mPacket's delimiter and its wire time at that rate,
// and the swap is committed about 5 us ahead of it. No byte may be on the wire after the close,
// an mPacket that ends 40 ns or more before the close must leave whole, and one whose last byte
// would pass the close must be ended early.
task automatic t_pe_rate_close(input int rate_ppm);
  localparam int Margins[8] = '{-30, -5, 3, 8, 15, 25, 40, 80};
  localparam int Bytes = 1518;
  longint to_tx, to_far;
  int cut, whole;
  pe_setup(64, to_tx, to_far);
  cut   = 0;
  whole = 0;
  ptp_adjust(rate_ppm * 1000);
  begin
    foreach (Margins[m]) begin
      longint t_before, t_sfd, end_ns, close, last_end;
      int aborts0;

      // old list: every gate open
      gcl_write(PeTx, 0, 'hff, 50000, OpSet);
      apb_sync();
      gcl_commit(PeTx, 1, longint'(ptp_ns) + 8000, 50000, 0);
      gcl_wait_swap(PeTx);

      // new list: class 0 closed for 20 us, then every gate open for 20 us
      gcl_write(PeTx, 0, 'hfe, 20000, OpSet);
      gcl_write(PeTx, -1, 'hff, 20000, OpSet);
      apb_sync();
      aborts0  = tx_aborts[PeTx];
      t_before = longint'(ptp_ns);
      send(0, frame(to_tx, mac('h0200, 'h0000_fb00 + m), vtag(0, 2), -1, 1522));
      wait_on_wire(PeTx);
      idle(12);
      t_sfd = tx_sfd_ptp[PeTx];
      check(t_sfd > t_before, "the delimiter of the mPacket was seen");

      // place the close from the wire time at this rate, the delimiter word included
      end_ns = t_sfd + (longint'(8 * (4 + Bytes)) * (1000000 + rate_ppm)) / 1000000;
      close  = end_ns + Margins[m];
      while (longint'(ptp_ns) < close - 5000) @(posedge clk);
      gcl_commit(PeTx, 2, close, 40000, 0);

      // follow the wire up to 2 us past the close
      last_end = 0;
      while (longint'(ptp_ns) < close + 2000) begin
        logic [31:0] d;
        logic [ 3:0] c;
        @(negedge clk);
        if (tx_valid[PeTx] !== 1'b1) continue;
        d = tx_data[PeTx];
        c = tx_ctrl[PeTx];
        if ((c == 4'hf && d == 32'hfefe_fefe) || (c[0] && d[7:0] == 8'hfb)) begin
          last_end = longint'(ptp_ns) + 32;
        end else begin
          for (int k = 0; k < 4; k++) if (!c[k]) last_end = longint'(ptp_ns) + 8 * (k + 1);
        end
      end
      $display("tb_top: pe_rate_close: %0d ppm, close %0d ns after the expected end, last byte %0d ns from it, %s",
               rate_ppm, Margins[m], last_end - close, tx_aborts[PeTx] != aborts0 ? "ended early" : "whole");
      check(last_end <= close, $sformatf("%0d ppm, close %0d ns after the end: a byte until %0d ns after the close",
                                         rate_ppm, Margins[m], last_end - close));
      if (Margins[m] >= 40) begin
        check(tx_aborts[PeTx] == aborts0, $sformatf(
              "%0d ppm: an mPacket ending %0d ns before the close was ended early", rate_ppm, Margins[m]));
      end
      if (Margins[m] < 0) begin
        check(tx_aborts[PeTx] != aborts0, $sformatf(
              "%0d ppm: an mPacket ending %0d ns after the close was not ended early", rate_ppm, -Margins[m]));
      end
      if (tx_aborts[PeTx] != aborts0) cut++;
      else whole++;
      gcl_wait_swap(PeTx);
      drain(80000);
    end
  end
  $display("tb_top: pe_rate_close: %0d mPackets ended early, %0d whole", cut, whole);
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Start of a preemptable frame against its allowances

// Reception ends of the frames of one port, in order
int rl_port = -1;
longint rl_end[$];
longint rl_last = 0;

always @(negedge clk) begin
  if (rl_port >= 0 && rx_end_ptp[rl_port] != rl_last) rl_end.push_back(rx_end_ptp[rl_port]);
  if (rl_port >= 0) rl_last = rx_end_ptp[rl_port];
end

// Class 1 express and class 0 preemptable with MIN_FRAG 192, under a list of SET_AND_HOLD for
// 17 us and SET_AND_RELEASE for 26 us with every gate open. One port sends class 0 frames of 300
// to 1,500 bytes and every third frame is a class 1 frame of 64 to 200 bytes from another port.
// Every preemptable frame B after the first must start by the latest of its queued time plus
// 400 ns and the end of the frame before it plus the gap and 400 ns, moved later by the span of
// every express frame on the wire in between and, when a hold meets that time, to 400 ns after
// the release. The end of the frame on the wire stands in for its leaving the merge sublayer,
// the frame counts as queued 5 us after its reception and every build takes 400 ns from pick
// to wire, all of which can only make the bound later.
task automatic t_pe_start_after_hold();
  localparam int HoldNs = 17000;
  localparam int ReleaseNs = 26000;
  localparam int Frames = 90;
  int tx, src, ex_src, judged, late, k, judge_until;
  longint dmac, s0, t, worst;
  int unsigned ns;
  bit err;
  tx = 0;
  src = 1;
  ex_src = 2;
  seed = seed_start(4400);
  bring_up();
  basic_setup();
  m_strict_gates(1);
  ends_rules_on();
  check(CFG.merge_mask[tx] && NC >= 2, $sformatf("port %0d is merge capable and the build has two classes", tx));
  dmac = mac('h0200, 'h0000_c404);
  fdb_add(dmac, 1, 1 << tx, 1'b1);
  preempt_cfg(tx, 1 << 1, 192);
  mm_set_min_frag(tx, 192);
  gcl_write(tx, 0, (1 << NC) - 1, HoldNs, OpHold);
  gcl_write(tx, -1, (1 << NC) - 1, ReleaseNs, OpRelease);
  apb_sync();
  gcl_commit(tx, 2, longint'(ptp_ns) + 10000, HoldNs + ReleaseNs, 0);
  gcl_wait_swap(tx);
  rd_raw(GFT_GATE_BASE(tx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wl_port = tx;
  rl_port = src;
  rl_last = rx_end_ptp[src];

  // first one stream of frames at the line rate split over two ports, then class 0 frames back to
  // back with the class 1 frames on top
  for (int phase = 0; phase < 2; phase++) begin
    longint t_class1;
    t = cyc + 100;
    t_class1 = t;
    for (int i = 0; i < Frames; i++) begin
      int len;
      if (i % 3 == 2) begin
        len = rnd(64, 200);
        send(ex_src, frame(dmac, mac('h0200, 'h0000_c420), vtag(class_pcp(1), 1), -1, len), 0, phase ? t_class1 : t);
      end else begin
        len = rnd(300, 1500);
        send(src, frame(dmac, mac('h0200, 'h0000_c410), vtag(0, 1), -1, len), 0, phase ? 0 : t);
      end
      t += (len + 20) * 8 * 10 / 125;
      if (i % 3 == 1) t_class1 = t + rnd(0, 600);
    end
    max_cycles = t + 300000;
    drain(200000);
    $display("tb_top: pe_start_after_hold: phase %0d sent, %0d frames left port %0d", phase, tx_frames[tx], tx);
  end
  judge_until = wl_kind.size();

  // Then class 0 closes for the last 2 us of every cycle, so that the fit of every preemptable
  // frame is judged against a close. The model's strict gates and early-end rules check that
  // no word leaves under the closed gate and no mPacket ends with Error words under this list.
  gcl_write(tx, 0, (1 << NC) - 1, HoldNs, OpHold);
  gcl_write(tx, -1, (1 << NC) - 1, ReleaseNs - 2000, OpRelease);
  gcl_write(tx, -1, ((1 << NC) - 1) & ~1, 2000, OpSet);
  apb_sync();
  gcl_commit(tx, 3, longint'(ptp_ns) + 10000, HoldNs + ReleaseNs, 0);
  gcl_wait_swap(tx);
  t = cyc + 100;
  for (int i = 0; i < Frames; i++) begin
    if (i % 3 == 2) begin
      t += rnd(1000, 2000);
      send(ex_src, frame(dmac, mac('h0200, 'h0000_c420), vtag(class_pcp(1), 1), -1, rnd(64, 200)), 0, t);
    end else send(src, frame(dmac, mac('h0200, 'h0000_c410), vtag(0, 1), -1, rnd(300, 1500)));
  end
  max_cycles = t + 300000;
  drain(200000);
  $display("tb_top: pe_start_after_hold: phase 2 sent, %0d frames left port %0d, %0d ended early, %0d abandoned",
           tx_frames[tx], tx, tx_early_ends[tx], mm_count(tx, 3));

  // judge every preemptable frame after the first
  judged = 0;
  late = 0;
  worst = -1000000;
  k = 0;
  for (int b = 0; b < judge_until; b++) begin
    longint a_end, queued, w0, allow;
    bit used[$];
    bit changed;
    if (wl_kind[b] != 2) continue;
    k++;
    if (k == 1 || k > rl_end.size()) continue;
    a_end = 0;
    for (int j = 0; j < b; j++) if (wl_kind[j] >= 2) a_end = wl_end[j];
    queued = rl_end[k-1] + 5000;
    w0 = rl_end[k-1] > a_end ? rl_end[k-1] : a_end;
    allow = queued + 400 > a_end + 128 + 400 ? queued + 400 : a_end + 128 + 400;
    used.delete();
    for (int j = 0; j < wl_kind.size(); j++) used.push_back(1'b0);
    do begin
      changed = 1'b0;
      for (longint h = s0; h <= allow; h += HoldNs + ReleaseNs)
        if (h + HoldNs + 13 > w0 && h + HoldNs + 13 + 400 > allow) begin
          allow = h + HoldNs + 13 + 400;
          changed = 1'b1;
        end
      for (int j = 0; j < wl_kind.size(); j++)
        if (wl_kind[j] == 1 && !used[j] && wl_end[j] > w0 && wl_start[j] <= allow) begin
          allow += wl_end[j] - wl_start[j] + 128;
          used[j] = 1'b1;
          changed = 1'b1;
        end
    end while (changed);
    judged++;
    $display("tb_top: pe_start_after_hold: frame %0d starts at %0d ns, bound %0d ns (queued %0d ns, frame before it ended at %0d ns)",
             k - 1, wl_start[b], allow, queued, a_end);
    if (wl_start[b] > a_end + 128 + 400)
      for (int j = 0; j < b; j++)
        if (wl_end[j] > a_end - 2000)
          $display("tb_top: pe_start_after_hold:   before it, kind %0d from %0d to %0d ns", wl_kind[j], wl_start[j],
                   wl_end[j]);
    if (wl_start[b] - allow > worst) worst = wl_start[b] - allow;
    if (wl_start[b] > allow + 25) begin
      late++;
      if (late <= 5)
        $display("tb_top: pe_start_after_hold: frame %0d starts at %0d ns, %0d ns after its bound (queued %0d ns, %s",
                 k - 1, wl_start[b], wl_start[b] - allow, queued, $sformatf("frame before it ended at %0d ns)", a_end));
    end
  end
  $display("tb_top: pe_start_after_hold: %0d frames judged, %0d late, latest Start %0d ns from its bound", judged, late,
           worst);
  check(judged > Frames, $sformatf("%0d preemptable frames judged", judged));
  check(late == 0, $sformatf("%0d preemptable frames started after every allowance", late));
  check(tx_frames[tx] == 3 * Frames, $sformatf("%0d of %0d frames left port %0d", tx_frames[tx], 3 * Frames, tx));
  check(tx_early_ends[tx] == 0, $sformatf("%0d mPackets ended with Error words under unchanged lists", tx_early_ends[tx]));
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Head frames as their gates open

// Port 1 runs a list of 256 entries (the GCL depth if smaller) of 100 ns to 1.5 us, in which each
// class has a window of four entries of at least 1,150 ns and the other gate bits are random.
// Tagged frames of every class, 64 to 300 bytes, come from the other ports 4 to 12 us apart. The
// model judges each frame that starts as the head of the highest class holding a frame on an
// idle port: it must start within 400 ns of the first cycle in which it fits.
task automatic t_guard_open_head();
  localparam int Frames = 150;
  localparam int Run = 4;
  int q, entries, per_class, sent;
  int unsigned gates[$];
  int unsigned intervals[$];
  longint dmac, cycle_ns, t;
  q = 1;
  seed = seed_start(4800);
  bring_up();
  basic_setup();
  m_strict_gates(1);
  m_head_rule(1);
  dmac = mac('h0200, 'h0000_c801);
  vlan_write(5, (1 << NP) - 1, 0);
  fdb_add(dmac, 5, 1 << q, 1'b1);

  // random entries, then one window a class
  entries = CFG.gcl_depth < 256 ? CFG.gcl_depth : 256;
  per_class = entries / NC;
  check(per_class >= Run, $sformatf("%0d entries give each class a window", entries));
  for (int i = 0; i < entries; i++) begin
    int unsigned g;
    g = 0;
    for (int c = 0; c < NC; c++) if (rnd(0, 9) < 3) g |= 1 << c;
    gates.push_back(g);
    intervals.push_back(rnd(100, 1500));
  end
  for (int c = 0; c < NC; c++) begin
    int at;
    at = c * per_class + rnd(0, per_class - Run);
    for (int j = 0; j < Run; j++) begin
      gates[at+j] |= 1 << c;
      intervals[at+j] = rnd(1150, 1500);
    end
  end
  cycle_ns = 0;
  foreach (gates[i]) begin
    gcl_write(q, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
    cycle_ns += intervals[i];
  end
  apb_sync();
  gcl_commit(q, entries, longint'(ptp_ns) + 20000, cycle_ns, 0);
  gcl_wait_swap(q);
  $display("tb_top: guard_open_head: port %0d list of %0d entries, cycle %0d ns", q, entries, cycle_ns);

  // frames of every class from the other ports
  sent = 0;
  t = cyc + 100;
  for (int i = 0; i < Frames; i++) begin
    int src;
    src = (q + 1 + i % (NP - 1)) % NP;
    send(src, frame(dmac, mac('h0200, 'h0000_c810 + src), vtag(rnd(0, 7), 5), -1, rnd(64, 300)), 0, t);
    sent++;
    t += rnd(320, 960);
  end
  max_cycles = t + 300000;
  drain(200000);
  $display("tb_top: guard_open_head: %0d head frames judged, longest delay from fit to Start %0d ns, %0d lone frames",
           m_head_checked(), m_head_delay_max(), m_lone_checked());
  m_lone_report();
  check(m_head_checked() > 0, "some head frames were judged");
  check(tx_frames[q] == sent, $sformatf("%0d of %0d frames left port %0d", tx_frames[q], sent, q));
endtask

// ------------------------------------------------------------------
// Head frames while the guard bound of their class catches up

localparam int BoundRounds = NP > 3 ? 16 : 48;
localparam int BoundRunNs = 4500;
localparam int BoundTrafficNs = 200000;

function automatic longint bound_dmac(input int q);
  return mac('h0200, 'h0000_c900 + q);
endfunction

// Write a random list for port q and return its cycle time
function automatic longint bound_list(input int q, input int round);
  int unsigned gates[$];
  int unsigned intervals[$];
  int entries, per_class;
  longint sum_ns, cycle_ns, run_end;
  entries = CFG.gcl_depth < 256 ? CFG.gcl_depth : 256;
  per_class = entries / NC;

  // random gates, half the intervals from the short end
  for (int i = 0; i < entries; i++) begin
    int unsigned g;
    g = 0;
    for (int c = 0; c < NC; c++) if (rnd(0, 9) < 6) g |= 1 << c;
    gates.push_back(g);
    intervals.push_back(rnd(0, 1) == 1 ? rnd(100, 400) : rnd(100, 1500));
  end

  // one open run of at least 4.5 us a class, lengthening its entries where its slot ends first
  run_end = 0;
  for (int c = 0; c < NC; c++) begin
    int at, j;
    longint open_ns, end_ns;
    at = c * per_class + rnd(0, per_class - 3);
    open_ns = 0;
    j = at;
    while (open_ns < BoundRunNs && j < (c + 1) * per_class) begin
      gates[j] |= 1 << c;
      open_ns += intervals[j];
      j++;
    end
    for (int k = at; k < j && open_ns < BoundRunNs; k++) begin
      open_ns += 1500 - intervals[k];
      intervals[k] = 1500;
    end
    check(open_ns >= BoundRunNs, $sformatf("round %0d: class %0d open for %0d ns in one run", round, c, open_ns));
    end_ns = 0;
    for (int k = 0; k < j; k++) end_ns += intervals[k];
    if (end_ns > run_end) run_end = end_ns;
  end

  // cycle up to 3 us off the sum, but never cutting into a run
  sum_ns = 0;
  foreach (intervals[i]) sum_ns += intervals[i];
  cycle_ns = sum_ns + rnd(-3000, 3000);
  if (cycle_ns < run_end) cycle_ns = run_end;
  foreach (gates[i]) gcl_write(q, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
  $display("tb_top: guard_open_bound round %0d: port %0d list of %0d entries, %0d ns, cycle %0d ns", round, q, entries,
           sum_ns, cycle_ns);
  return cycle_ns;
endfunction

// Each round commits a new list on one port, turning from port to port: 256 entries (the GCL
// depth if smaller) of 100 ns to 1.5 us with random gates, half of them drawn from the short end,
// in which every class has one run of entries open for at least 4.5 us. The cycle time is the sum
// of the intervals or up to 3 us more or less, so the list is stretched or cut. Tagged frames of
// every class, 64 to 300 bytes, come from the other ports 1 to 4 us apart for two cycles of the
// list, and at least 200 us, so the port is often idle and heads wait for their gates to open.
// The model checks that no byte leaves under a closed gate, that each head frame on an idle port
// starts within 400 ns of the first cycle in which it fits, and that no frame of a lower class
// starts later than that while a higher class's head fits. The next list is written while the
// frames of a round are on their way, to another port's admin list, and a round is committed
// only once the port has sent every frame of the previous one.
task automatic t_guard_open_bound();
  int sent, sent_total, failed_rounds;
  longint cycle_ns, next_cycle_ns;
  bring_up();
  basic_setup();
  m_strict_gates(1);
  m_head_rule(1);
  m_head_order(1);
  vlan_write(5, (1 << NP) - 1, 0);
  for (int q = 0; q < NP; q++) fdb_add(bound_dmac(q), 5, 1 << q, 1'b1);
  apb_sync();
  rx_past_writes = 1'b1;

  // Mix in a draw from the simulator's seed, kept so that seed 1 draws as before
  seed = seed_start(5200) + int'($urandom() % 100000);
  $display("tb_top: guard_open_bound: stimulus seed %0d", seed);
  next_cycle_ns = bound_list(1 % NP, 0);
  apb_sync();
  sent = 0;
  failed_rounds = 0;
  for (int round = 0; round < BoundRounds; round++) begin
    int q, frames;
    longint judged, errors, t, t_end, t0_ns, wire0, span;
    q = (round + 1) % NP;
    cycle_ns = next_cycle_ns;
    judged = m_head_checked() + m_head_order_judged() + m_lone_checked();
    errors = m_errors();
    gcl_commit(q, CFG.gcl_depth < 256 ? CFG.gcl_depth : 256, longint'(ptp_ns) + 10000, int'(cycle_ns), 0);
    gcl_wait_swap(q);

    // frames of every class from the other ports
    t = cyc + 100;
    t0_ns = longint'(ptp_ns) + 1250;
    wire0 = tx_wire_bytes[q];
    t_end = t + (cycle_ns > BoundTrafficNs / 2 ? 2 * cycle_ns : BoundTrafficNs) * 2 / 25;
    frames = 0;
    while (t < t_end) begin
      int src;
      src = (q + 1 + frames % (NP - 1)) % NP;
      send(src, frame(bound_dmac(q), mac('h0200, 'h0000_c910 + src), vtag(rnd(0, 7), 5), -1, rnd(64, 300)), 0, t);
      frames++;
      t += rnd(80, 320);
    end
    sent += frames;
    max_cycles = t + 4 * cycle_ns * 2 / 25 + 100000;

    // next list meanwhile, then wait for every frame
    if (round + 1 < BoundRounds) next_cycle_ns = bound_list((round + 2) % NP, round + 1);
    apb_sync();
    drain(int'(t - cyc) + 4 * int'(cycle_ns) * 2 / 25 + 40000);
    check(m_outstanding(q) == 0, $sformatf("round %0d: port %0d sent every frame before the next round", round, q));
    if (m_errors() != errors) failed_rounds++;
    span = tx_last_ptp[q] > t0_ns ? tx_last_ptp[q] - t0_ns : 1;
    $display("tb_top: guard_open_bound round %0d: %0d frames, port busy %0d%% of the time up to its last one, %s",
             round, frames, (tx_wire_bytes[q] - wire0) * 8 * 100 / span,
             $sformatf("%0d judged, %0d model errors", m_head_checked() + m_head_order_judged() + m_lone_checked() -
                       judged, m_errors() - errors));
  end

  $display("tb_top: guard_open_bound: %0d head frames judged, longest delay from fit to Start %0d ns", m_head_checked(),
           m_head_delay_max());
  $display("tb_top: guard_open_bound: %0d lone frames judged, longest delay from fit to Start %0d ns", m_lone_checked(),
           m_lone_delay_max());
  $display("tb_top: guard_open_bound: %0d lower-class Starts judged against a fitting head, latest %0d ns past its bound",
           m_head_order_judged(), m_head_order_late_max());
  $display("tb_top: guard_open_bound: %0d of %0d rounds failed", failed_rounds, BoundRounds);
  m_lone_report();
  sent_total = 0;
  for (int q = 0; q < NP; q++) sent_total += tx_frames[q];
  check(m_head_checked() > 0, "some head frames were judged");
  // two classes seldom give a lower-class Start beside a fitting head
  if (NC > 2) check(m_head_order_judged() > 0, "some lower-class Starts were judged against a fitting head");
  check(failed_rounds == 0, $sformatf("%0d of %0d rounds broke a rule of the guard band", failed_rounds, BoundRounds));
  check(sent_total == sent, $sformatf("%0d of %0d frames left", sent_total, sent));
endtask

// ------------------------------------------------------------------
// Head frames of classes that close more often than the guard band queues

localparam int DenseRounds = NP > 3 ? 8 : 24;
localparam int DenseLongest = 300;
localparam int DenseLongRunNs = 3000;
localparam int DenseQueueLimit = 64;

// Longest time for which class c stays open over consecutive entries of a list
function automatic longint dense_longest_open(input int unsigned gates[$], input int unsigned intervals[$],
                                              input int c);
  longint run_ns, best_ns;
  run_ns = 0;
  best_ns = 0;
  foreach (gates[i]) begin
    run_ns = ((gates[i] >> c) & 1) != 0 ? run_ns + intervals[i] : 0;
    if (run_ns > best_ns) best_ns = run_ns;
  end
  return best_ns;
endfunction

// Write a list for port q of 256 entries (the GCL depth if smaller) of 100 to 300 ns. The top
// class, and class 1 with four classes or more, changes at every entry in bursts of 24 to 60
// entries, between open runs of 1.5 to 4.5 us, so that each burst closes it 12 to 30 times. The
// first open run of a busy class lasts at least 3 us. The other gate bits are random, open with a
// chance of 0.6, and every other class is open for at least 3 us in one run from a random entry.
// On a list of fewer than 64 entries a burst has 3 to n - 3 entries, the first one ends at least
// two entries before the list does, and the entries of an open run last 2 to 3 us instead.
// Returns the cycle time, the sum of the intervals.
function automatic longint dense_list(input int q, input int round);
  int unsigned gates[$];
  int unsigned intervals[$];
  int busy[$];
  int entries, bursts;
  longint cycle_ns;
  entries = CFG.gcl_depth < 256 ? CFG.gcl_depth : 256;
  busy.push_back(NC - 1);
  if (NC >= 4) busy.push_back(1);
  for (int i = 0; i < entries; i++) begin
    int unsigned g;
    g = 0;
    for (int c = 0; c < NC; c++) if (rnd(0, 9) < 6) g |= 1 << c;
    gates.push_back(g);
    intervals.push_back(rnd(100, 300));
  end

  // bursts and open runs of the busy classes, each from its own point
  bursts = 0;
  foreach (busy[b]) begin
    int c, i;
    bit first;
    c = busy[b];
    i = rnd(0, entries / 4);
    first = 1'b1;
    while (i < entries) begin
      int len;
      longint open_ns, run_ns;
      len = entries < 64 ? rnd(3, first ? entries - i - 2 : entries - 3) : rnd(24, 60);
      for (int j = 0; j < len && i < entries; j++, i++) begin
        if (j % 2 == 0) gates[i] &= ~(1 << c);
        else gates[i] |= 1 << c;
      end
      bursts++;
      run_ns = rnd(first ? DenseLongRunNs : 1500, 4500);
      first = 1'b0;
      open_ns = 0;
      while (open_ns < run_ns && i < entries) begin
        gates[i] |= 1 << c;
        if (entries < 64 && intervals[i] < 2000) intervals[i] = rnd(2000, 3000);
        open_ns += intervals[i];
        i++;
      end
    end
  end

  // one long run of every other class, back from the end of the list when it gets there
  for (int c = 0; c < NC; c++) begin
    int at;
    longint open_ns;
    if (c == NC - 1 || (NC >= 4 && c == 1)) continue;
    at = rnd(0, entries - 1);
    open_ns = 0;
    for (int j = at; j < entries && open_ns < DenseLongRunNs; j++) begin
      gates[j] |= 1 << c;
      open_ns += intervals[j];
    end
    for (int j = at - 1; j >= 0 && open_ns < DenseLongRunNs; j--) begin
      gates[j] |= 1 << c;
      open_ns += intervals[j];
    end
  end

  // check that the longest frame of every class fits a window in each cycle
  for (int c = 0; c < NC; c++)
    check(dense_longest_open(gates, intervals, c) >= DenseLongRunNs,
          $sformatf("round %0d: class %0d open for %0d ns in one run", round, c, dense_longest_open(gates, intervals, c)));
  cycle_ns = 0;
  foreach (intervals[i]) cycle_ns += intervals[i];
  foreach (gates[i]) gcl_write(q, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
  $display("tb_top: guard_dense_closes round %0d: port %0d list of %0d entries, cycle %0d ns, %0d bursts", round, q,
           entries, cycle_ns, bursts);
  return cycle_ns;
endfunction

// Built like guard_open_bound, with the lists of dense_list: each round commits a new list on one
// port, turning from port to port. Tagged frames of every class, 64 to 300 bytes, half of them of
// the busy classes, come from the other ports 1 to 4 us apart for two cycles of the list and at
// least 200 us, so heads of the busy classes wait through their bursts and go when their classes
// open for a run. A 300-byte frame needs 400 + 2,464 + 25 ns of its window on an idle port, so
// the run of at least 3 us that every class has in each cycle lets every head go, and no copy is
// held behind a head that fits no window. At most 64 frames of a class are sent in a round, so no
// class queue reaches QUEUE_LIMIT and no copy is refused. Strict gates, the head-frame rule and
// the class order of the model, with each list run from its change time as resolved at the
// commit, and every frame must leave within its round.
task automatic t_guard_dense_closes();
  int sent, sent_total, failed_rounds;
  longint cycle_ns, next_cycle_ns;
  bring_up();
  basic_setup();
  m_strict_gates(1);
  m_head_rule(1);
  m_head_order(1);
  m_swap_at_commit(1);
  vlan_write(5, (1 << NP) - 1, 0);
  for (int q = 0; q < NP; q++) fdb_add(bound_dmac(q), 5, 1 << q, 1'b1);
  apb_sync();
  rx_past_writes = 1'b1;

  // stimulus follows the simulator's seed
  seed = 6100 + int'($urandom() % 100000);
  $display("tb_top: guard_dense_closes: stimulus seed %0d", seed);
  next_cycle_ns = dense_list(1 % NP, 0);
  apb_sync();
  sent = 0;
  failed_rounds = 0;
  for (int round = 0; round < DenseRounds; round++) begin
    int q, frames;
    int class_frames[];
    longint judged, errors, held, t, t_end;
    q = (round + 1) % NP;
    cycle_ns = next_cycle_ns;
    judged = m_head_checked() + m_head_order_judged() + m_lone_checked();
    errors = m_errors();
    held = m_held_copies();
    gcl_commit(q, CFG.gcl_depth < 256 ? CFG.gcl_depth : 256, longint'(ptp_ns) + 10000, int'(cycle_ns), 0);
    apb_sync();
    check(m_gcl_resolved(q) == 1, $sformatf("round %0d: change time of port %0d resolved at the commit", round, q));
    gcl_wait_swap(q);

    // frames of every class from the other ports, half of them of the busy classes
    t = cyc + 100;
    t_end = t + (cycle_ns > BoundTrafficNs / 2 ? 2 * cycle_ns : BoundTrafficNs) * 2 / 25;
    frames = 0;
    class_frames = new[NC];
    while (t < t_end && frames < NC * DenseQueueLimit) begin
      int src, pcp;
      src = (q + 1 + frames % (NP - 1)) % NP;
      pcp = rnd(0, 7);
      if (rnd(0, 1) == 1) pcp = class_pcp((NC >= 4 && rnd(0, 1) == 1) ? 1 : NC - 1);
      // draw again for a class that has its queue's worth of frames in this round
      while (class_frames[pcp * NC / 8] >= DenseQueueLimit) pcp = rnd(0, 7);
      class_frames[pcp * NC / 8]++;
      send(src, frame(bound_dmac(q), mac('h0200, 'h0000_c980 + src), vtag(pcp, 5), -1, rnd(64, DenseLongest)), 0, t);
      frames++;
      t += rnd(80, 320);
    end
    sent += frames;
    max_cycles = t + 4 * cycle_ns * 2 / 25 + 100000;

    // next list meanwhile, then wait for every frame
    if (round + 1 < DenseRounds) next_cycle_ns = dense_list((round + 2) % NP, round + 1);
    apb_sync();
    drain(int'(t - cyc) + 4 * int'(cycle_ns) * 2 / 25 + 40000);
    check(m_outstanding(q) == 0, $sformatf("round %0d: port %0d sent every frame before the next round", round, q));
    check(m_held_copies() == held, $sformatf("round %0d: %0d copies held behind a head that fits no window", round,
                                             m_held_copies() - held));
    check(m_queue_depth_max(q) <= DenseQueueLimit, $sformatf("round %0d: port %0d queued at most %0d copies of a class",
                                                             round, q, m_queue_depth_max(q)));
    if (m_errors() != errors) failed_rounds++;
    $display("tb_top: guard_dense_closes round %0d: %0d frames, %0d judged, %0d model errors, deepest class queue %0d",
             round, frames, m_head_checked() + m_head_order_judged() + m_lone_checked() - judged, m_errors() - errors,
             m_queue_depth_max(q));
  end

  $display("tb_top: guard_dense_closes: %0d head frames judged, longest delay from fit to Start %0d ns",
           m_head_checked(), m_head_delay_max());
  $display("tb_top: guard_dense_closes: %0d lower-class Starts judged against a fitting head, latest %0d ns past its bound",
           m_head_order_judged(), m_head_order_late_max());
  $display("tb_top: guard_dense_closes: %0d of %0d rounds failed", failed_rounds, DenseRounds);
  m_lone_report();
  sent_total = 0;
  for (int q = 0; q < NP; q++) sent_total += tx_frames[q];
  check(m_head_checked() > 0, "some head frames were judged");
  check(failed_rounds == 0, $sformatf("%0d of %0d rounds broke a rule of the guard band", failed_rounds, DenseRounds));
  check(sent_total == sent, $sformatf("%0d of %0d frames left", sent_total, sent));
endtask
