// Top-level tests of the frame order of a class

task automatic run_test_class_order(input string name, output bit known);
  known = 1'b1;
  case (name)
    "order_picked_behind_end": t_order_picked_behind_end();
    "order_resend_ended_twice": t_order_resend_ended_twice();
    "order_contexts_ct": t_order_contexts_ct();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Frames of one class around early ends

// Lengths of the four frames of class c in round r, as received. The first is long, so that it
// is on the wire when a swap ends it, and every length is used once in the run.
function automatic int order_len(input int r, input int k);
  int lens[4] = '{1522, 1000, 200, 120};
  return lens[k] - 2 * r;
endfunction

// Queue the four frames of the class on port 0 behind shut gates, open every gate and return
// the swap time of that list
task automatic order_queue(input int r, input int cls, output longint s0);
  localparam longint Queue = 40000;
  localparam longint After = 300000;
  ends_write_list(Eg, '{0, ends_all()}, '{Queue, After});
  gcl_commit(Eg, 2, longint'(ptp_ns) + 3000, Queue + After, 0);
  gcl_wait_swap(Eg);
  begin
    int unsigned ns;
    bit err;
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
    s0 = ns;
  end
  for (int k = 0; k < 4; k++)
    send(0, frame(gate_dmac, mac('h0200, 'h0000_0f00 + 16 * r + k), vtag(ends_pcp(cls), 1), -1, order_len(r, k)));
endtask

// Check that the four frames of round r left whole, once each, in the order they were queued
task automatic order_check(input int r, input int cls, input int logged);
  int at[4];
  for (int i = logged; i < tx_log_len[Eg].size(); i++)
    $display("tb_top: %s round %0d: %0d bytes, delimiter at %0d ns", test_name, r, tx_log_len[Eg][i],
             tx_log_sfd[Eg][i]);
  for (int k = 0; k < 4; k++) begin
    int copies;
    // each frame leaves untagged, 4 bytes shorter
    at[k] = ends_log_index(logged, order_len(r, k) - 4);
    copies = 0;
    for (int i = logged; i < tx_log_len[Eg].size(); i++) copies += tx_log_len[Eg][i] == order_len(r, k) - 4;
    check(copies == 1, $sformatf("round %0d: the %0d-byte frame of class %0d left whole %0d times, once expected", r,
                                 order_len(r, k), cls, copies));
  end
  for (int k = 1; k < 4; k++)
    if (at[k] >= 0 && at[k-1] >= 0)
      check(at[k] > at[k-1], $sformatf("round %0d: the %0d-byte frame of class %0d left after the %0d-byte one ahead of it in its queue",
                                       r, order_len(r, k), cls, order_len(r, k - 1)));
endtask

// A swap ends the first frame of the class on the wire while the second, already picked behind
// it, waits for its Start. The new list shuts the class for only shut ns from the change, so the
// second frame still fits when its Start comes. Every frame of the class must still leave in the
// order of its queue, the resend of the first one ahead of the others.
task automatic t_order_picked_behind_end();
  localparam int Rounds = 16;
  localparam longint After = 300000;
  localparam longint Shut = 40;
  int cls;
  gate_setup();
  m_strict_gates(1);
  ends_rules_on();
  apb_sync();
  cls = NC - 1;
  max_cycles = 400000 + Rounds * 40000;
  for (int r = 0; r < Rounds; r++) begin
    longint s0, t_sfd, change;
    int logged, cuts0, ahead, lead;
    // the second frame reaches its Start after the reopening in about one round in five
    ahead = 90 + 10 * (r % 4);
    lead = 560 + 7 * r;
    logged = tx_log_len[Eg].size();
    cuts0 = int'(m_ends_seen(Eg));
    order_queue(r, cls, s0);

    // end the first frame near its end and open the class again soon after
    ends_wait_start(Eg, s0 + 40000 - 100, 8000, t_sfd);
    if (t_sfd < 0) continue;
    change = t_sfd + 8 * (order_len(r, 0) - 4) - ahead;
    ends_write_list(Eg, '{ends_all() & ~(1 << cls), ends_all()}, '{Shut, After});
    $display("tb_top: %s round %0d: swap at %0d ns, %0d ns before the end of the frame on the wire, shuts class %0d for %0d ns",
             test_name, r, change, ahead, cls, Shut);
    ends_commit(Eg, 2, change, Shut + After, lead);
    drain(60000);

    // one early end, and the order of the class
    check(int'(m_ends_seen(Eg)) - cuts0 == 1, $sformatf("round %0d: %0d early ends by one late swap", r,
                                                        int'(m_ends_seen(Eg)) - cuts0));
    order_check(r, cls, logged);
  end
  ends_report();
  check(m_ends_cut_resent(Eg) == m_ends_cut_copies(Eg), $sformatf("%0d of %0d copies cut were resent whole",
                                                                  m_ends_cut_resent(Eg), m_ends_cut_copies(Eg)));
endtask

// A first swap ends the first frame A of the class on the wire and hands back the second frame B
// picked behind it, so the scheduler holds A and B waits in the reader. The class opens again
// for a window that A's resend fits and B behind it does not, so B is taken as the held resend
// when A is picked again and is not picked behind it. A second swap ends A again. Both must then
// leave in the order of their queue, A first, and the two frames queued behind them after.
task automatic t_order_resend_ended_twice();
  localparam int Rounds = 6;
  localparam longint After = 300000;
  localparam longint Shut = 3000;
  int aheads[Rounds] = '{40, 60, 100, 80, 40, 70};
  int leads[Rounds] = '{560, 580, 600, 620, 640, 660};
  int cls;
  gate_setup();
  m_strict_gates(1);
  ends_rules_on();
  apb_sync();
  cls = NC - 1;
  max_cycles = 400000 + Rounds * 45000;
  for (int r = 0; r < Rounds; r++) begin
    longint s0, t_sfd, change, t_open, window, t_shut;
    int logged, cuts0;
    int unsigned others;
    logged = tx_log_len[Eg].size();
    cuts0 = int'(m_ends_seen(Eg));
    others = ends_all() & ~(1 << cls);
    order_queue(r, cls, s0);

    // first swap: end A and hand B back, then open a window for A's resend alone
    ends_wait_start(Eg, s0 + 40000 - 100, 8000, t_sfd);
    if (t_sfd < 0) continue;
    change = t_sfd + 8 * (order_len(r, 0) - 4) - aheads[r];
    t_open = change + Shut;
    // the resend counts with 10 bytes of edits, 400 ns from its pick and 300 ns to spare
    window = 400 + 8 * (order_len(r, 0) - 4 + 10 + 8) + 25 + 300;
    ends_write_list(Eg, '{others, ends_all(), others, ends_all()}, '{Shut, window, 20000, After});
    $display("tb_top: %s round %0d: first swap at %0d ns ends A, class %0d opens for %0d ns from %0d ns", test_name, r,
             change, cls, window, t_open);
    ends_commit(Eg, 4, change, Shut + window + 20000 + After, leads[r]);
    check(m_ends_handed_back(Eg, order_len(r, 1) - 4) == 0, $sformatf(
          "round %0d: B is still queued for the model", r));

    // second swap: end A's resend near its end
    ends_wait_start(Eg, t_open - 100, 4000, t_sfd);
    if (t_sfd < 0) continue;
    check(t_sfd - 64 <= t_open + 425 + 13, $sformatf("round %0d: the resend of A starts %0d ns after its class opens",
                                                     r, t_sfd - 64 - t_open));
    change = t_sfd + 8 * (order_len(r, 0) - 4) - aheads[(r + 3) % Rounds];
    t_shut = change + Shut;
    ends_write_list(Eg, '{others, ends_all()}, '{Shut, After});
    $display("tb_top: %s round %0d: second swap at %0d ns ends A again, class %0d opens at %0d ns", test_name, r,
             change, cls, t_shut);
    ends_commit(Eg, 2, change, Shut + After, leads[(r + 2) % Rounds]);
    drain(60000);

    // two early ends, and the order of the class
    check(int'(m_ends_seen(Eg)) - cuts0 == 2, $sformatf("round %0d: %0d early ends by two late swaps, 2 expected", r,
                                                        int'(m_ends_seen(Eg)) - cuts0));
    order_check(r, cls, logged);
  end
  ends_report();
  check(m_ends_cut_resent(Eg) == m_ends_cut_copies(Eg), $sformatf("%0d of %0d copies cut were resent whole",
                                                                  m_ends_cut_resent(Eg), m_ends_cut_copies(Eg)));
endtask

// ------------------------------------------------------------------
// Order across the two receive contexts of a merge-capable port

// A frame P of the top class arrives whole on the preemptable context of a merge-capable port
// (one SMD-S mPacket), and an express frame X of the same class follows at the shortest gap,
// both to the idle port CtOut with the class in CT_MASK. P never cuts through, and X must not
// leave ahead of it, because the frames of a class keep the order in which their port received
// them. In the first rounds P closes within the ingress close bound, with other ports ending
// long frames in the same cycles in the loaded ones. In the parked rounds a 64-byte copy P0 of a
// RECOVER stream goes ahead of P on the preemptable context, parked behind the accepted copy of
// its number, a 1,500-byte frame still arriving on another port, so the end of P waits for that
// outcome while X is decided.
task automatic t_order_contexts_ct();
  localparam int Rounds = 12;
  localparam int Sink = 3;
  localparam int Stream = 60;
  int p_lens[4] = '{1288, 1290, 644, 260};
  int no_cuts[$];
  int rx, acc, f, cls;
  int unsigned load;
  longint dmac, dmac_sink, dmac_frer;
  rx = -1;
  for (int p = 0; p < NP; p++)
    if (rx < 0 && CFG.merge_mask[p] && p != CtOut && p != Sink) rx = p;
  check(rx >= 0 && NP >= 6, "the build has a merge-capable receive port besides the egress and sink ports");
  if (rx < 0 || NP < 6) return;
  bring_up();
  basic_setup();
  cls = NC - 1;
  dmac = mac('h0200, 'h0000_0f80);
  dmac_sink = mac('h0200, 'h0000_0f81);
  dmac_frer = mac('h0200, 'h0000_0f82);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(dmac_sink, 1, 1 << Sink, 1'b1);
  fdb_add(dmac_frer, 1, 1 << Sink, 1'b1);
  stream_add(Stream % CFG.num_streams, dmac_frer, 1, NC - 2, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  ct_enable(1 << cls);
  load = ((1 << NP) - 1) & ~((1 << rx) | (1 << CtOut) | (1 << Sink));
  acc = 0;
  while (!load[acc]) acc++;
  $display("tb_top: %s: receive port %0d, egress port %0d, load ports 0x%0h, accepted copies on port %0d", test_name,
           rx, CtOut, load, acc);
  f = 0;
  max_cycles = cyc + Rounds * 12000 + 40000;
  for (int r = 0; r < Rounds; r++) begin
    int id_p, id_x, len_p, len_x, at_p, at_x, logged, kind;
    longint t0, sent0, sent1;
    logged = tx_log_len[CtOut].size();
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent0);
    // 0 alone, 1 with long frames ending on the load ports, 2 behind a parked copy
    kind = r < 4 ? 0 : r < 8 ? 1 : 2;
    len_p = kind == 2 ? 200 + r : p_lens[r % 4] + 2 * (r / 4);
    len_x = 100 + r;
    id_p = frame(dmac, mac('h0200, 'h0000_0f90 + r), vtag(ends_pcp(cls), 1), -1, len_p);
    id_x = frame(dmac, mac('h0200, 'h0000_0fa0 + r), vtag(ends_pcp(cls), 1), -1, len_x);
    apb_sync();
    t0 = cyc + 20;

    // long frames of the other ports that end with P, or the accepted copy ahead of P0
    if (kind == 1)
      for (int p = 0; p < NP; p++)
        if (load[p]) send(p, frame(dmac_sink, mac('h0200, 'h0000_0fb0 + p), vtag(0, 1), -1, len_p), 0, t0);
    if (kind == 2) send(acc, fl_frame(Stream % CFG.num_streams, 100 + r, dmac_frer, mac('h0200, 'h0000_0fc0), vtag(0, 1),
                                      1500), 0, t0);
    while (cyc < t0 + (kind == 2 ? 100 : 0)) @(posedge clk);
    if (kind == 2) begin
      send_fragments(rx, fl_frame(Stream % CFG.num_streams, 100 + r, dmac_frer, mac('h0200, 'h0000_0fc1), vtag(0, 1),
                                  64), f, no_cuts);
      f = (f + 1) % 4;
    end
    send_fragments(rx, id_p, f, no_cuts);
    f = (f + 1) % 4;
    send(rx, id_x);
    $display("tb_top: %s round %0d: a %0d-byte preemptable frame and a %0d-byte express frame of class %0d on port %0d%s",
             test_name, r, len_p, len_x, cls, rx, kind == 1 ? ", with long frames ending on the load ports" :
             kind == 2 ? ", behind a parked copy" : "");
    drain(12000);
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent1);
    $display("tb_top: %s round %0d: %0d copies cut through to port %0d", test_name, r, sent1 - sent0, CtOut);

    // P first, then X
    at_p = -1;
    at_x = -1;
    for (int i = logged; i < tx_log_len[CtOut].size(); i++) begin
      if (tx_log_len[CtOut][i] == len_p - 4 && at_p < 0) at_p = i;
      if (tx_log_len[CtOut][i] == len_x - 4 && at_x < 0) at_x = i;
    end
    check(at_p >= 0 && at_x >= 0, $sformatf("round %0d: both frames left port %0d whole", r, CtOut));
    if (at_p >= 0 && at_x >= 0)
      check(at_x > at_p, $sformatf("round %0d: the express frame (delimiter at %0d ns) left after the preemptable frame received before it (%0d ns)",
                                   r, tx_log_sfd[CtOut][at_x], tx_log_sfd[CtOut][at_p]));
  end
endtask
