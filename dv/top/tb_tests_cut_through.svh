// Cut-through tests

task automatic run_test_cut_through(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_latency": t_ct_latency_edits();
    "ct_busy": t_ct_busy();
    "ct_bad_fcs": t_ct_bad_fcs();
    "ct_max_sdu": t_ct_max_sdu();
    "ct_cpu_gaps": t_ct_cpu_gaps();
    "ct_multicast": t_ct_multicast();
    "ct_line_rate": t_ct_line_rate();
    "ct_reset_port": t_ct_reset_port();
    "ct_frer_recover": t_ct_frer_recover();
    "ct_gate_close": t_ct_gate_close();
    "ct_all_headers": t_ct_all_headers();
    "ct_latency_all_ports": t_ct_latency_all_ports();
    "ct_delay_change_edge": t_ct_delay_change_edge();
    "ct_rxcode_end": t_ct_rxcode_end();
    "ct_every_class": t_ct_every_class();
    "ct_order_after_stored": t_ct_order_after_stored();
    "ct_queue_sdu_stomp": t_ct_queue_sdu_stomp();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Cut-through

localparam int CtIn = 0;
localparam int CtOut = Eg;

// Write CT_MASK and keep the build's CT_DELAY
task automatic ct_enable(input int unsigned classes);
  int unsigned v;
  bit err;
  rd_raw(GFT_SW_FWD, v, err);
  check(!err, "SW_FWD read");
  wr(GFT_SW_FWD, (v & ~GFT_SW_FWD_CT_MASK_MASK) | (classes << GFT_SW_FWD_CT_MASK_SHIFT));
  rdc(GFT_SW_FWD);
  apb_sync();
endtask

// Send one frame on port p, wait until port d has sent it and return the time from delimiter
// in to delimiter out
task automatic ct_one(input int p, input int d, input int id, output longint latency);
  int sent;
  longint t_in;
  sent = tx_frames[d];
  apb_sync();
  send(p, id);
  while (!rx_busy[p]) @(posedge clk);
  wait_sent(d, sent + 1);
  // rx_last_ptp holds the delimiter time of the port's latest frame
  t_in = rx_last_ptp[p];
  latency = tx_sfd_ptp[d] - t_in;
  drain(10000);
endtask

// Latency from delimiter in to delimiter out of lone express frames, 64 and 1,522 bytes, with
// no edit, a VLAN tag removed, a VLAN tag pushed, an R-tag inserted and an R-tag removed. The
// delimiter must also leave between the start cycle S = f + CT_DELAY + A and S + 20, one cycle
// either way for where the testbench samples the ports.
task automatic t_ct_latency_edits();
  longint dmac_plain, dmac_split, dmac_recover, lat, worst;
  int unsigned fwd;
  bit err;
  int delay;
  int adds[5] = '{0, 3, 0, 0, 4};
  int lens[2] = '{64, 1522};
  string edits[5] = '{"no edit", "VLAN tag removed", "VLAN tag pushed", "R-tag inserted", "R-tag removed"};
  bring_up();
  basic_setup();
  dmac_plain = mac('h0200, 'h0000_d006);
  dmac_split = mac('h0200, 'h0000_d016);
  dmac_recover = mac('h0200, 'h0000_d026);
  // VLAN 5 is tagged everywhere, VLAN 1 untagged
  vlan_write(5, (1 << NP) - 1, 0);
  fdb_add(dmac_plain, 1, 1 << CtOut, 1'b1);
  fdb_add(dmac_plain, 5, 1 << CtOut, 1'b1);
  stream_add(21, dmac_split, 5, NC - 1, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, 1 << CtOut);
  fdb_add(dmac_recover, 5, 1 << CtOut, 1'b1);
  stream_add(25, dmac_recover, 5, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, fwd, err);
  delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  if (delay > 64) delay = 64;
  worst = 0;
  for (int e = 0; e < 5; e++)
    for (int k = 0; k < 2; k++) begin
      int id;
      case (e)
        0: id = frame(dmac_plain, mac('h0200, 'h0000_d100), vtag(7, 5), -1, lens[k]);
        1: id = frame(dmac_plain, mac('h0200, 'h0000_d100), vtag(7, 1), -1, lens[k]);
        2: begin
          // untagged in with port default PCP 7 and PVID 5
          wr(GFT_PORT_BASE(CtIn) + GFT_PORT_VLAN, 5 | (7 << 12));
          id = frame(dmac_plain, mac('h0200, 'h0000_d100), -1, -1, lens[k]);
        end
        3: id = frame(dmac_split, mac('h0200, 'h0000_d100), vtag(7, 5), -1, lens[k]);
        default: id = frame(dmac_recover, mac('h0200, 'h0000_d100), vtag(7, 5), 200 + k, lens[k]);
      endcase
      ct_one(CtIn, CtOut, id, lat);
      if (e == 2) wr(GFT_PORT_BASE(CtIn) + GFT_PORT_VLAN, 1);
      $display("tb_top: ct_latency %0d ports: %0d-byte frame, %s: %0d ns from delimiter in to delimiter out", NP,
               lens[k], edits[e], lat);
      check(lat <= 1000, $sformatf("%0d-byte frame with %s: latency %0d ns, at most 1,000 ns", lens[k], edits[e], lat));
      begin
        longint s;
        s = rx_data_cyc[CtIn] + delay + adds[e];
        $display("tb_top: ct_latency: delimiter out in cycle S + %0d (CT_DELAY %0d)", tx_sfd_cyc[CtOut] - s, delay);
        check(tx_sfd_cyc[CtOut] >= s - 1 && tx_sfd_cyc[CtOut] <= s + 21, $sformatf(
              "%0d-byte frame with %s: delimiter out %0d cycles after S", lens[k], edits[e], tx_sfd_cyc[CtOut] - s));
      end
      if (lat > worst) worst = lat;
    end
  $display("tb_top: ct_latency worst %0d ns on the %0d-port build", worst, NP);
endtask

// Egress busy or a lower class queued: copies are stored and order per class is kept
task automatic t_ct_busy();
  longint dmac, lat;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d206);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  // a lone express frame cuts through
  ct_one(CtIn, CtOut, frame(dmac, mac('h0200, 'h0000_d200), vtag(7, 1), -1, 200), lat);
  check(lat <= 1000, $sformatf("lone express frame latency %0d ns", lat));
  // long best-effort frames from two ports keep the egress busy and a lower class queued
  for (int i = 0; i < 6; i++) begin
    send(1, frame(dmac, mac('h0200, 'h0000_d210), vtag(0, 1), -1, 1522));
    send(2, frame(dmac, mac('h0200, 'h0000_d220), vtag(0, 1), -1, 1522));
  end
  // express frames behind them from two ports, some while the wire is busy
  for (int i = 0; i < 12; i++) begin
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d230), vtag(7, 1), -1, rnd(64, 400)), 0, cyc + 300 + i * 900);
    send(3, frame(dmac, mac('h0200, 'h0000_d240), vtag(7, 1), -1, rnd(64, 400)), 0, cyc + 700 + i * 1100);
  end
  drain(100000);
  check(tx_frames[CtOut] == 37, $sformatf("%0d of 37 frames left", tx_frames[CtOut]));
endtask

// Bad FCS at ingress: every copy that cut through leaves with a stomped FCS
task automatic t_ct_bad_fcs();
  longint dmac, group;
  int id;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d306);
  group = mac('h0300, 'h0000_d3ff);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(group, 1, (1 << CtOut) | (1 << 1) | (1 << 2), 1'b1);
  ct_enable(1 << (NC - 1));
  apb_sync();
  for (int i = 0; i < 4; i++) begin
    id = frame(i % 2 ? group : dmac, mac('h0200, 'h0000_d300), vtag(7, 1), -1, i < 2 ? 300 : 1522);
    m_frame_bad_fcs(id);
    send(CtIn, id);
    drain(20000);
    // a good one behind it
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d300), vtag(7, 1), -1, 200));
    drain(20000);
  end
  check(m_counter(CtIn, GFT_CNT_RX_FCS) == 4, "four frames ended with a bad FCS");
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_RX_FCS));
  apb_sync();
endtask

// Over max SDU: a cut-through copy over its stream's max SDU, or over the queue max SDU of its
// port, is truncated and stomped. A frame over the queue max SDU of one port only is stored
// to its other ports as usual.
task automatic t_ct_max_sdu();
  longint dmac, group;
  int c, reg_index;
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d406);
  group = mac('h0300, 'h0000_d4ff);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(group, 1, (1 << CtOut) | (1 << 1), 1'b1);
  stream_add(22, dmac, 1, NC - 1, GFT_FRER_MODE_OFF, CFG.frer_history, 0, 0, 1'b0, 500);
  // queue max SDU of 300 bytes for the top class on the cut-through port only
  c = NC - 1;
  reg_index = c / 2;
  rd_raw(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index, v, err);
  v = c % 2 ? (v & 'h0000_ffff) | (300 << 16) : (v & 'hffff_0000) | 300;
  wr(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index, v);
  rdc(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * reg_index);
  ct_enable(1 << c);
  apb_sync();
  // the stream's max SDU of 500
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d400), vtag(7, 1), -1, i % 2 ? 1200 : 280));
    drain(20000);
  end
  check(m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_MAX_SDU)) == 2, "two frames over the stream's max SDU");
  // the queue max SDU of 300 on one of two destinations
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(group, mac('h0200, 'h0000_d410), vtag(7, 1), -1, i % 2 ? 800 : 200));
    drain(20000);
  end
  check(tx_frames[1] == 4, $sformatf("%0d of 4 multicast copies left whole on port 1", tx_frames[1]));
endtask

// CPU injection in a cut-through class with long tvalid gaps: never cut through, never underrun
task automatic t_ct_cpu_gaps();
  longint dmac;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d506);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable('hff);
  apb_sync();
  inject_pause_cycles = 160;
  inject_pause_every = 40;
  for (int i = 0; i < 6; i++) begin
    longint t_last;
    int sent;
    sent = tx_frames[CtOut];
    cpu_inject(frame(dmac, mac('h0200, 'h0000_d500), vtag(7, 1), -1, i % 2 ? 1500 : 200), 0);
    t_last = longint'(ptp_ns);
    wait_sent(CtOut, sent + 1);
    $display("tb_top: ct_cpu_gaps: injected frame %0d took its last word at %0d ns, delimiter out at %0d ns", i,
             t_last, tx_sfd_ptp[CtOut]);
    check(tx_sfd_ptp[CtOut] > t_last, "an injected frame starts only after its last word was taken");
  end
  drain(20000);
endtask

// Multicast with some destinations busy: each destination decides on its own
task automatic t_ct_multicast();
  longint group, busy;
  int d1, d2;
  bring_up();
  basic_setup();
  d1 = 1;
  d2 = NP > 3 ? 3 : 2;
  group = mac('h0300, 'h0000_d6ff);
  busy = mac('h0200, 'h0000_d606);
  fdb_add(group, 1, (1 << CtOut) | (1 << d1) | (1 << d2), 1'b1);
  fdb_add(busy, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  apb_sync();
  for (int i = 0; i < 8; i++) begin
    longint t0;
    // keep CtOut busy with a long best-effort frame from another port
    send(d1, frame(busy, mac('h0200, 'h0000_d610), vtag(0, 1), -1, 1522));
    wait_on_wire(CtOut);
    t0 = longint'(ptp_ns);
    send(CtIn, frame(group, mac('h0200, 'h0000_d600), vtag(7, 1), -1, rnd(64, 600)));
    while (rx_busy[CtIn]) @(posedge clk);
    drain(30000);
    // the idle destinations cut through
    check(tx_sfd_ptp[d2] - rx_last_ptp[CtIn] <= 1000, $sformatf("idle destination latency %0d ns",
                                                               tx_sfd_ptp[d2] - rx_last_ptp[CtIn]));
  end
endtask

// Line rate on every port with a cut-through class mixed into uniform traffic. Strict priority
// lets a stored frame wait behind later frames of higher classes, so the model checks instead
// that no port idles while a frame is queued, every gate being open.
task automatic t_ct_line_rate();
  int n;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
  ct_enable(1 << (NC - 1));
  m_work_conserving(1);
  n = 40;
  apb_sync();
  // every port sends the round's length to a destination rotated by the round, so no egress
  // takes more than one frame a round
  for (int i = 0; i < n; i++) begin
    int len;
    len = i % 3 == 0 ? 1522 : rnd(64, 1522);
    for (int p = 0; p < NP; p++) begin
      int d;
      d = (p + 1 + i % (NP - 1)) % NP;
      send(p, frame(mac('h0200, 'h0000_5000 + d), mac('h0200, 'h0000_6000 + p), vtag((i + p) % 4 == 1 ? 7 : 0, 1), -1,
                    len), 0, cyc + 50);
    end
  end
  drain(300000);
  for (int p = 0; p < NP; p++) check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
  check(m_work_judged() > 0, "the model judged no idle time against a queued frame");
  $display("tb_top: ct_line_rate: %0d idle times judged against queued frames, the longest %0d ns past its due start",
           m_work_judged(), m_work_idle_max());
endtask

// Soft reset of the ingress port while its frame cuts through to an idle port and is stored
// for a busy one. Nothing of the frame may leave whole, the cut-through copy ends stomped, and
// every cell comes back.
task automatic t_ct_reset_port();
  longint group, busy;
  int unsigned free0, v;
  bit err;
  int d2, logged, logged2, full;
  bring_up();
  basic_setup();
  d2 = NP > 3 ? 3 : 2;
  group = mac('h0300, 'h0000_d7ff);
  busy = mac('h0200, 'h0000_d703);
  fdb_add(group, 1, (1 << CtOut) | (1 << d2), 1'b1);
  fdb_add(busy, 1, 1 << d2, 1'b1);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FREE_CELLS, free0, err);
  for (int round = 0; round < 3; round++) begin
    int received;
    // the second destination is busy with a long best-effort frame
    send(1, frame(busy, mac('h0200, 'h0000_d710), vtag(0, 1), -1, 1522));
    wait_on_wire(d2);
    logged = tx_log_len[CtOut].size();
    logged2 = tx_log_len[d2].size();
    received = rx_frames[CtIn];
    full = 1400 - 200 * round;
    send(CtIn, frame(group, mac('h0200, 'h0000_d700), vtag(7, 1), -1, full + 4));
    while (rx_frames[CtIn] == received) @(posedge clk);
    idle(300 + 100 * round);
    tx_reset_window[CtIn] = 1'b1;
    tx_reset_window[CtOut] = 1'b1;
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    idle(2000);
    m_inflight_optional();
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    drain(40000);
    tx_reset_window[CtIn] = 1'b0;
    tx_reset_window[CtOut] = 1'b0;
    // the copy that cut through was cut short, and no copy left whole
    begin
      int cut, whole;
      cut = 0;
      whole = 0;
      for (int i = logged; i < tx_log_len[CtOut].size(); i++) begin
        if (tx_log_len[CtOut][i] < full) cut++;
        if (tx_log_len[CtOut][i] == full) whole++;
      end
      for (int i = logged2; i < tx_log_len[d2].size(); i++) if (tx_log_len[d2][i] == full) whole++;
      check(cut == 1, $sformatf("round %0d: %0d cut copies on port %0d, one expected", round, cut, CtOut));
      check(whole == 0, $sformatf("round %0d: %0d whole copies of the reset frame left", round, whole));
    end
  end
  // every cell is free again
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && v == free0, $sformatf("%0d free cells after the drain, %0d before the test", v, free0));
  for (int p = 0; p < NP; p++) begin
    rd_raw(GFT_PORT_BASE(p) + GFT_PORT_CELLS_USED, v, err);
    check(!err && (v & GFT_PORT_CELLS_MASK) == 0, $sformatf("port %0d holds %0d cells after the drain", p, v));
  end
endtask

// A RECOVER stream whose cut-through copy leaves good while its stored frame is truncated by
// the port cell limit: the number is committed, so the second path's copy is discarded
task automatic t_ct_frer_recover();
  longint dmac;
  longint counters[7];
  longint truncated;
  int path_b;
  bring_up();
  basic_setup();
  path_b = 1;
  dmac = mac('h0200, 'h0000_d806);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(23, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  for (int seq = 0; seq < 4; seq++) begin
    int id;
    id = frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), seq, 1000);
    send(CtIn, id);
    // the second path's copy arrives after the first has ended
    send(path_b, id, 0, cyc + 1200);
    drain(30000);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: ct_frer_recover: %0d stored frames truncated on port %0d", truncated, CtIn);
  check(truncated == 4, $sformatf("%0d of 4 stored frames truncated by the port cell limit", truncated));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_TRUNCATED)));
  check(tx_frames[CtOut] == 4, $sformatf("%0d of 4 numbers delivered", tx_frames[CtOut]));
  frer_stats(23, counters);
  rdc(GFT_PORT_BASE(path_b) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A gate that closes before the class's max SDU would end from the cut-through start: the copy
// is stored and sent in the next window
task automatic t_ct_gate_close();
  longint dmac, s0, close;
  int unsigned ns;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d906);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << (NC - 1));
  // every class open for 14 us, then only class 0 for 6 us
  gcl_write(CtOut, 0, 'hff, 14000, OpSet);
  gcl_write(CtOut, -1, 'h01, 6000, OpSet);
  apb_sync();
  gcl_commit(CtOut, 2, longint'(ptp_ns) + 10000, 20000, 0);
  gcl_wait_swap(CtOut);
  rd_raw(GFT_GATE_BASE(CtOut) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  for (int i = 0; i < 4; i++) begin
    int sent;
    // a 600-byte frame whose delimiter arrives 5.5 us before the close
    close = s0 + ((longint'(ptp_ns) - s0) / 20000 + 1) * 20000 + 14000;
    wait_ptp(close - 5500 - 200);
    sent = tx_frames[CtOut];
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d900), vtag(7, 1), -1, 600));
    wait_sent(CtOut, sent + 1);
    $display("tb_top: ct_gate_close: gate closed at %0d ns, frame out at %0d ns", close, tx_sfd_ptp[CtOut]);
    check(tx_sfd_ptp[CtOut] >= close + 6000, $sformatf("the copy waited for the next window (out at %0d ns)",
                                                      tx_sfd_ptp[CtOut]));
    drain(10000);
  end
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
// A frame that ends with an Error code in place of its Terminate

// Lone 128-byte express frames that cut through to an idle port, with an Error code in byte 44,
// 46 or 61, each to a port of its own where the build has enough. The copy carries the bytes
// ahead of the code, padded with zeros to 60 bytes, and a stomped FCS, so it is 64, 64 and 65
// bytes long on the wire. The model checks the bytes, and the frame counts in RX_CODE.
task automatic t_ct_rxcode_end();
  int code_bytes[3] = '{44, 46, 61};
  int outs[3];
  longint dmac[3];
  bring_up();
  basic_setup();
  vlan_write(5, (1 << NP) - 1, 0);
  // every port but the ingress in turn, so the 3-port build uses port 2 twice
  foreach (outs[k]) outs[k] = 1 + (CtOut - 1 + k) % (NP - 1);
  foreach (dmac[k]) begin
    dmac[k] = mac('h0200, 'h0000_d0c0 + k);
    fdb_add(dmac[k], 5, 1 << outs[k], 1'b1);
  end
  ct_enable(1 << (NC - 1));
  foreach (code_bytes[k]) begin
    int sent, length;
    sent = tx_log_len[outs[k]].size();
    length = (code_bytes[k] < 60 ? 60 : code_bytes[k]) + 4;
    apb_sync();
    send_marred(CtIn, frame(dmac[k], mac('h0200, 'h0000_d1c0 + k), vtag(7, 5), -1, 128), RxfCode, code_bytes[k]);
    drain(10000);
    check(tx_log_len[outs[k]].size() == sent + 1, $sformatf(
          "one copy of the frame with the code in byte %0d left port %0d", code_bytes[k], outs[k]));
    if (tx_log_len[outs[k]].size() > sent) begin
      $display("tb_top: ct_rxcode_end: code in byte %0d, copy of %0d bytes on port %0d, %0d expected", code_bytes[k],
               tx_log_len[outs[k]][sent], outs[k], length);
      check(tx_log_len[outs[k]][sent] == length, $sformatf("code in byte %0d: copy of %0d bytes, %0d expected",
                                                           code_bytes[k], tx_log_len[outs[k]][sent], length));
    end
  end
  read_counters(CtIn);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Every class in CT_MASK

// CT_MASK holds every class and the egress port has no list. One 300-byte frame of each class,
// from the highest class down and twice over, arrives while the port is idle and has been for
// microseconds. Each must cut through: its delimiter leaves between S - 1 and S + 21 cycles
// with S = f + CT_DELAY, at most 1.0 us after it came in, and CT_SENT counts it.
task automatic t_ct_every_class();
  localparam int Rounds = 2;
  longint dmac, lat;
  int unsigned fwd, v;
  bit err;
  int delay, stored;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d506);
  vlan_write(5, (1 << NP) - 1, 0);
  fdb_add(dmac, 5, 1 << CtOut, 1'b1);
  ct_enable((1 << NC) - 1);
  rd_raw(GFT_SW_FWD, fwd, err);
  delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  if (delay > 64) delay = 64;
  if (delay < 2) delay = 2;
  stored = 0;
  for (int r = 0; r < Rounds; r++)
    for (int c = NC - 1; c >= 0; c--) begin
      longint s;
      bit cut;
      ct_one(CtIn, CtOut, frame(dmac, mac('h0200, 'h0000_d510 + c), vtag(class_pcp(c), 5), -1, 300), lat);
      s = rx_data_cyc[CtIn] + delay;
      cut = tx_sfd_cyc[CtOut] >= s - 1 && tx_sfd_cyc[CtOut] <= s + 21;
      if (!cut) stored++;
      $display("tb_top: ct_every_class: class %0d, delimiter out %0d ns after delimiter in, cycle S + %0d", c, lat,
               tx_sfd_cyc[CtOut] - s);
      check(cut && lat <= 1000, $sformatf("class %0d cuts through: delimiter out in cycle S + %0d, %0d ns after it came in",
                                          c, tx_sfd_cyc[CtOut] - s, lat));
    end
  $display("tb_top: ct_every_class: %0d of %0d copies stored", stored, Rounds * NC);

  // counts of the model, and the design's own
  rd(GFT_STAT_BASE(CtOut) + GFT_STAT_LO(GFT_STAT_CT_SENT), v);
  check(v == Rounds * NC, $sformatf("CT_SENT of port %0d reads %0d, %0d copies sent", CtOut, v, Rounds * NC));
  rd(GFT_STAT_BASE(CtOut) + GFT_STAT_LO(GFT_STAT_CT_STORED), v);
  check(v == 0, $sformatf("CT_STORED of port %0d reads %0d", CtOut, v));
endtask

// ------------------------------------------------------------------
// Frame order behind a stored copy, and the latency once the port is idle

// Unique id, delimiter time and delimiter cycle of every frame sent whole on CtOut while
// co_watch is set
bit co_watch = 1'b0;
int co_uid[$];
longint co_sfd_ptp[$];
longint co_sfd_cyc[$];
int co_state = 0;
int co_count = 0;
longint co_t, co_c;
logic [7:0] co_head[40];

always @(posedge clk) begin
  if (!rst_n || !co_watch) co_state = 0;
  else if (tx_valid[CtOut] === 1'b1) begin
    logic [31:0] d;
    logic [3:0] c;
    d = tx_data[CtOut];
    c = tx_ctrl[CtOut];
    case (co_state)
      0: if (c == 4'h1 && d == 32'h5555_55fb) co_state = 1;
      1: begin
        co_state = c == 4'h0 && d == 32'hd555_5555 ? 2 : 0;
        co_count = 0;
        co_t = longint'(ptp_ns);
        co_c = cyc;
      end
      default:
        for (int k = 0; k < 4; k++) begin
          if (co_state != 2) continue;
          if (!c[k]) begin
            if (co_count < 40) co_head[co_count] = d[8*k+:8];
            co_count++;
          end else begin
            if (d[8*k+:8] == 8'hfd) co_log_frame();
            co_state = 0;
          end
        end
    endcase
  end
end

function automatic void co_log_frame();
  int o;
  o = 12;
  if (co_head[o] == 8'h81 && co_head[o+1] == 8'h00) o += 4;
  if (co_head[o] == 8'hf1 && co_head[o+1] == 8'hc1) o += 6;
  if (co_count < o + 6) return;
  co_uid.push_back({co_head[o+2], co_head[o+3], co_head[o+4], co_head[o+5]});
  co_sfd_ptp.push_back(co_t);
  co_sfd_cyc.push_back(co_c);
endfunction

// Delimiter time and first data cycle of every frame that CtIn receives while co_watch is set
longint co_rx_sfd[$];
longint co_rx_first[$];

task automatic co_log_rx();
  co_rx_sfd.delete();
  co_rx_first.delete();
  fork
    begin
      longint last;
      last = rx_data_cyc[CtIn];
      while (co_watch) begin
        @(posedge clk);
        if (rx_data_cyc[CtIn] != last) begin
          last = rx_data_cyc[CtIn];
          co_rx_first.push_back(rx_data_cyc[CtIn]);
          co_rx_sfd.push_back(rx_last_ptp[CtIn]);
        end
      end
    end
  join_none
endtask

// Class NC - 2 is the cut-through class, and its frames come from CtIn to CtOut. In each round
// CtOut is busy with 1,522-byte class 0 frames from another port when a 1,518-byte frame of
// class NC - 2 arrives, which is stored, and 64-byte frames of the class follow at the shortest
// gap. After a pause in which CtOut sends every copy and stays idle, three more frames come at
// the shortest gap, and after another pause a lone frame. Every frame of CtIn must leave CtOut
// once and in the order received. The first frame after each pause finds CtOut idle (nothing on
// its line, nothing queued and no earlier stored copy of the class still to be sent), so it must
// cut through, with its delimiter from S - 1 to S + 21 cycles (S = f + CT_DELAY + 3, the VLAN
// tag removed) and at most 1,000 ns after the receive delimiter.
task automatic t_ct_order_after_stored();
  localparam int Rounds = 3;
  localparam int More = 3;
  localparam int Busy = NP > 3 ? 3 : 1;
  int bursts[Rounds] = '{8, 24, 16};
  int busy_frames[Rounds] = '{3, 1, 1};
  int cls, pcp, delay, shown, order_bad, worst;
  int unsigned fwd;
  bit err;
  longint dmac;
  int uids[$];
  int judged[$];
  bit mine[int];
  int out_uid[$];
  longint out_ptp[$];
  longint out_cyc[$];
  bring_up();
  basic_setup();
  cls = NC - 2;
  pcp = (cls * 8 + NC - 1) / NC;
  dmac = mac('h0200, 'h0000_d700);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  ct_enable(1 << cls);
  rd_raw(GFT_SW_FWD, fwd, err);
  delay = (fwd & GFT_SW_FWD_CT_DELAY_MASK) >> GFT_SW_FWD_CT_DELAY_SHIFT;
  if (delay > 64) delay = 64;
  rx_gap_words[CtIn] = 1;
  co_watch = 1'b1;
  co_log_rx();

  for (int r = 0; r < Rounds; r++) begin
    longint sent0, stored0, sent1, stored1;
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent0);
    stat_raw(CtOut, GFT_STAT_CT_STORED, stored0);

    // the long frame behind the busy port, and the burst behind it
    for (int i = 0; i < busy_frames[r]; i++) send(Busy, frame(dmac, mac('h0200, 'h0000_d7f0), vtag(0, 1), -1, 1522));
    while (!tx_in_frame[CtOut]) @(posedge clk);
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d70f), vtag(pcp, 1), -1, 1518));
    uids.push_back(uid - 1);
    for (int i = 0; i < bursts[r]; i++) begin
      send(CtIn, frame(dmac, mac('h0200, 'h0000_d70f), vtag(pcp, 1), -1, 64));
      uids.push_back(uid - 1);
    end
    drain(60000);
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent1);
    stat_raw(CtOut, GFT_STAT_CT_STORED, stored1);
    $display("tb_top: %s round %0d: %0d busy frames, 1,518 bytes and %0d frames at the shortest gap, %0d cut through and %0d stored",
             test_name, r, busy_frames[r], bursts[r], sent1 - sent0, stored1 - stored0);

    // after a pause, three frames at the shortest gap, then a lone one
    idle(300 * r);
    judged.push_back(uids.size());
    for (int i = 0; i < More; i++) begin
      send(CtIn, frame(dmac, mac('h0200, 'h0000_d70f), vtag(pcp, 1), -1, 64));
      uids.push_back(uid - 1);
    end
    drain(20000);
    judged.push_back(uids.size());
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d70f), vtag(pcp, 1), -1, 64));
    uids.push_back(uid - 1);
    drain(20000);
  end
  co_watch = 1'b0;

  // the frames of CtIn among those that left, without the class 0 frames
  foreach (uids[i]) mine[uids[i]] = 1'b1;
  for (int i = 0; i < co_uid.size(); i++)
    if (mine.exists(co_uid[i])) begin
      out_uid.push_back(co_uid[i]);
      out_ptp.push_back(co_sfd_ptp[i]);
      out_cyc.push_back(co_sfd_cyc[i]);
    end

  // every frame once and in order
  check(out_uid.size() == uids.size(), $sformatf("%0d frames of port %0d left port %0d whole, %0d expected",
                                                 out_uid.size(), CtIn, CtOut, uids.size()));
  check(co_rx_sfd.size() == uids.size(), $sformatf("port %0d took %0d frames, %0d sent", CtIn, co_rx_sfd.size(),
                                                   uids.size()));
  order_bad = 0;
  shown = 0;
  for (int i = 0; i < uids.size() && i < out_uid.size(); i++)
    if (out_uid[i] != uids[i]) begin
      order_bad++;
      if (shown++ < 5) $display("tb_top: %s: frame %0d to leave port %0d has id %0d, id %0d expected", test_name, i,
                                CtOut, out_uid[i], uids[i]);
    end
  check(order_bad == 0, $sformatf("%0d frames left port %0d out of their order", order_bad, CtOut));

  // the first frame after each pause cuts through within the target
  worst = 0;
  foreach (judged[j]) begin
    int i;
    longint lat, s;
    i = judged[j];
    if (i >= out_uid.size() || i >= co_rx_sfd.size()) continue;
    lat = out_ptp[i] - co_rx_sfd[i];
    s = co_rx_first[i] + delay + 3;
    $display("tb_top: %s: frame %0d after a pause: %0d ns from delimiter in to delimiter out, S + %0d cycles",
             test_name, i, lat, out_cyc[i] - s);
    check(out_cyc[i] >= s - 1 && out_cyc[i] <= s + 21, $sformatf(
          "frame %0d on an idle port: delimiter out %0d cycles after S, so it did not cut through", i, out_cyc[i] - s));
    check(lat <= 1000, $sformatf("frame %0d on an idle port: %0d ns from delimiter in to delimiter out, at most 1,000",
                                 i, lat));
    if (lat > worst) worst = lat;
  end
  $display("tb_top: %s: %0d frames in order, worst latency on an idle port %0d ns on the %0d-port build", test_name,
           out_uid.size() - order_bad, worst, NP);
endtask

// ------------------------------------------------------------------
// Copies stomped at the queue max SDU

// Seven 64-byte frames of RECOVER streams of their own come on CtIn, all to CtOut, whose queue
// max SDU of 40 bytes for the class truncates every copy that cuts through. CT_DELAY is 64. The
// frames come at an 8-byte gap and in a second round at a 12-byte gap, so a stomped copy, padded
// to 64 bytes, still holds the line when the next frame is judged. Every frame must leave CtOut
// once, cut through and stomped or stored and whole, with no Error word. Lone frames then check
// the limit itself on an idle CtOut: a frame of 60 bytes without FCS is stomped at a limit of 59
// and leaves whole at 60, and one of 62 bytes is stomped at 61. Last, a 296-byte frame exactly at
// its limit cuts through from CtIn, and a 64-byte frame from port 1 starts 200 to 244 cycles after
// it, so that its copy is decided while the first copy still leaves its delay line. Both must
// leave whole. The model gives each copy.
task automatic t_ct_queue_sdu_stomp();
  localparam int Kept = 7;
  localparam int Stream = 8;
  localparam int First = 300;
  int gaps[2] = '{1, 2};
  int limits[3] = '{59, 60, 61};
  int lengths[3] = '{64, 64, 66};
  longint dmac[Kept];
  longint lone;
  int cls;
  bring_up();
  basic_setup();
  cls = NC - 1;
  for (int k = 0; k < Kept; k++) begin
    dmac[k] = mac('h0200, 'h0000_dc00 + k);
    fdb_add(dmac[k], 1, 1 << CtOut, 1'b1);
    stream_add(Stream + k, dmac[k], 1, cls, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  lone = mac('h0200, 'h0000_dc10);
  vlan_write(5, (1 << NP) - 1, 0);
  fdb_add(lone, 5, 1 << CtOut, 1'b1);
  ct_enable(1 << cls);
  vf_ct_delay_64();

  // seven frames at each gap, every copy truncated at 40 bytes
  fl_queue_sdu(CtOut, cls, 40);
  apb_sync();
  foreach (gaps[r]) begin
    int sent, aborts;
    longint stomped0, stomped1, stored0, stored1;
    sent = tx_frames[CtOut];
    aborts = tx_aborts[CtOut];
    stat_raw(CtOut, GFT_STAT_CT_STOMPED, stomped0);
    stat_raw(CtOut, GFT_STAT_CT_STORED, stored0);
    rx_gap_words[CtIn] = gaps[r];
    for (int k = 0; k < Kept; k++)
      send(CtIn, frame(dmac[k], mac('h0200, 'h0000_dc0f), vtag(7, 1), First + Kept * r + k, 64), 0, cyc + 20);
    drain(20000);
    stat_raw(CtOut, GFT_STAT_CT_STOMPED, stomped1);
    stat_raw(CtOut, GFT_STAT_CT_STORED, stored1);
    $display("tb_top: %s: gap of %0d bytes, %0d frames left port %0d, %0d cut through stomped and %0d stored, %0d Error ends",
             test_name, 4 + 4 * gaps[r], tx_frames[CtOut] - sent, CtOut, stomped1 - stomped0, stored1 - stored0,
             tx_aborts[CtOut] - aborts);
    check(tx_frames[CtOut] - sent == Kept, $sformatf("gap of %0d bytes: %0d frames left port %0d, %0d expected",
                                                     4 + 4 * gaps[r], tx_frames[CtOut] - sent, CtOut, Kept));
    check(tx_aborts[CtOut] == aborts, $sformatf("gap of %0d bytes: %0d copies ended early on port %0d",
                                                4 + 4 * gaps[r], tx_aborts[CtOut] - aborts, CtOut));
    check(stomped1 - stomped0 + stored1 - stored0 == Kept, $sformatf(
          "gap of %0d bytes: %0d copies stomped and %0d stored, %0d frames sent", 4 + 4 * gaps[r],
          stomped1 - stomped0, stored1 - stored0, Kept));
    check(stomped1 > stomped0, $sformatf("gap of %0d bytes: no copy cut through", 4 + 4 * gaps[r]));
  end
  rx_gap_words[CtIn] = -1;

  // lone frames at the limit on the idle port
  foreach (limits[i]) begin
    int sent;
    longint stomped0, stomped1, model0, model1;
    fl_queue_sdu(CtOut, cls, limits[i]);
    apb_sync();
    idle(200);
    sent = tx_frames[CtOut];
    stat_raw(CtOut, GFT_STAT_CT_STOMPED, stomped0);
    model0 = m_vb_stat(CtOut, GFT_STAT_CT_STOMPED);
    send(CtIn, frame(lone, mac('h0200, 'h0000_dc1f), vtag(7, 5), -1, lengths[i]));
    drain(10000);
    stat_raw(CtOut, GFT_STAT_CT_STOMPED, stomped1);
    model1 = m_vb_stat(CtOut, GFT_STAT_CT_STOMPED);
    $display("tb_top: %s: %0d bytes without FCS at a queue max SDU of %0d, %0d copies, %0d stomped, model %0d",
             test_name, lengths[i] - 4, limits[i], tx_frames[CtOut] - sent, stomped1 - stomped0, model1 - model0);
    check(tx_frames[CtOut] - sent == 1, $sformatf("%0d copies of the %0d-byte frame left port %0d",
                                                  tx_frames[CtOut] - sent, lengths[i] - 4, CtOut));
    check(stomped1 - stomped0 == model1 - model0, $sformatf(
          "the %0d-byte frame at a queue max SDU of %0d: %0d copies stomped, model %0d", lengths[i] - 4, limits[i],
          stomped1 - stomped0, model1 - model0));
  end

  // a copy at its limit and one decided while it still leaves its line
  fl_queue_sdu(CtOut, cls, 296);
  apb_sync();
  for (int offset = 200; offset <= 244; offset += 4) begin
    int sent, aborts;
    longint start, sent0, sent1;
    sent = tx_frames[CtOut];
    aborts = tx_aborts[CtOut];
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent0);
    start = cyc + 20;
    send(CtIn, frame(lone, mac('h0200, 'h0000_dc2f), vtag(7, 5), -1, 300), 0, start);
    send(1, frame(lone, mac('h0200, 'h0000_dc3f), vtag(7, 5), -1, 64), 0, start + offset);
    drain(20000);
    stat_raw(CtOut, GFT_STAT_CT_SENT, sent1);
    $display("tb_top: %s: second frame %0d cycles behind, %0d frames left port %0d, %0d cut through, %0d Error ends",
             test_name, offset, tx_frames[CtOut] - sent, CtOut, sent1 - sent0, tx_aborts[CtOut] - aborts);
    check(tx_frames[CtOut] - sent == 2 && tx_aborts[CtOut] == aborts, $sformatf(
          "second frame %0d cycles behind: %0d frames and %0d Error ends on port %0d", offset, tx_frames[CtOut] - sent,
          tx_aborts[CtOut] - aborts, CtOut));
    idle(300);
  end
  read_counters(CtOut);
  apb_sync();
endtask
