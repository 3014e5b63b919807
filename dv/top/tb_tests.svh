// Top-level tests

localparam int unsigned OpSet = GFT_GCL_OP_SET;
localparam int unsigned OpHold = GFT_GCL_OP_SET_AND_HOLD;
localparam int unsigned OpRelease = GFT_GCL_OP_SET_AND_RELEASE;

// Egress port of the gate and FRER tests
localparam int Eg = NP > 6 ? 6 : NP - 1;
localparam int PathA = 1;
localparam int PathB = NP > 3 ? 2 : 0;

int seed = 1;

function automatic int rnd(input int lo, input int hi);
  return lo + int'($urandom(seed++) % (hi - lo + 1));
endfunction

task automatic run_test(input string name);
  // The test reset_from_zero releases the resets itself
  if (!$test$plusargs("test=reset_from_zero")) do_reset();
  case (name)
    "loopback": t_loopback();
    "acceptance": t_acceptance();
    "fwd_unicast": t_fwd_unicast();
    "fwd_flood": t_fwd_flood();
    "fwd_learn_age": t_fwd_learn_age();
    "vlan_tags": t_vlan_tags();
    "rx_errors": t_rx_errors();
    "gate_commit_future": t_gate_commit(0);
    "gate_commit_past": t_gate_commit(1);
    "gate_commit_near": t_gate_commit(2);
    "gate_commit_boundary": t_gate_commit_boundary();
    "gate_write_running": t_gate_write_running();
    "gate_list_short": t_gate_list_sum(0);
    "gate_list_long": t_gate_list_sum(1);
    "gate_timing": t_gate_timing();
    "gate_close_pick": t_gate_close_pick();
    "gate_adjust": t_gate_adjust();
    "gate_step": t_gate_step();
    "frer_split": t_frer_split();
    "frer_recover_skew": t_frer_recover(CFG.frer_history - 1, 10, 0, 300);
    "frer_recover_zero": t_frer_zero_skew();
    "frer_wrap": t_frer_recover(CFG.frer_history / 2, 10, 65536 - 60, 120);
    "line_rate": t_line_rate();
    "min_frames": t_min_frames();
    "reset_core": t_reset_core();
    "reset_apb": t_reset_apb();
    "reset_port": t_reset_port();
    "random_init": t_random_init();
    "driver_calls": t_driver_calls();
    "gate_list_1024": t_gate_list_1024();
    "swap_on_wire": t_swap_on_wire();
    "step_on_wire": t_step_on_wire();
    "admission": t_admission();
    "residence": t_residence();
    "stream_gate_step": t_stream_gate_step();
    "cpu_inject_gaps": t_cpu_inject_gaps();
    "line_rate_large": t_line_rate_uniform();
    "timestamps": t_timestamps();
    "port_stats": t_port_stats();
    default: begin
      bit found;
      run_test_va(name, found);
      if (!found) run_test_vb(name, found);
      if (!found) run_test_vc(name, found);
      if (!found) run_test_vd(name, found);
      if (!found) run_test_ve(name, found);
      if (!found) run_test_vf(name, found);
      if (!found) run_test_cov(name, found);
      if (!found) run_test_faults(name, found);
      if (!found) run_test_sched(name, found);
      if (!found) run_test_egress_ends(name, found);
      check(found, $sformatf("unknown test %s", name));
    end
  endcase
endtask

// ------------------------------------------------------------------
// Testbench models looped back into the monitors

task automatic t_loopback();
  for (int i = 0; i < 40; i++)
    for (int p = 0; p < NP; p++) begin
      int id;
      id = frame(mac('h0200, i), mac('h0200, 'h100 + p), -1, -1, rnd(64, 300));
      m_expect_raw(p, id, cyc);
      apb_sync();
      send(p, id);
    end
  drain(200000);
  for (int p = 0; p < NP; p++) begin
    check(tx_frames[p] == 40, $sformatf("port %0d looped %0d frames", p, tx_frames[p]));
    check(tx_backtoback[p] > 30, $sformatf("port %0d back to back %0d", p, tx_backtoback[p]));
  end
endtask

// ------------------------------------------------------------------
// Acceptance: port 0 to port Eg through a committed gate list and a FRER stream

task automatic t_acceptance();
  longint dmac, base;
  longint counters[7];
  int ids[$];
  int sid;
  bring_up();
  basic_setup();
  capture(1 << Eg);
  dmac = mac('h0200, 'h0000_0600);
  // stream 17 as in the requirements where the build has it
  sid = CFG.num_streams > 17 ? 17 : 7;
  vlan_write(40, 1 | (1 << Eg), 0);
  stream_add(sid, dmac, 40, 7, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, 1 << Eg);

  // class 7 open for 25 us, the rest for 25 us, in a 50 us cycle
  gcl_write(Eg, 0, 'h80, 25000, OpHold);
  gcl_write(Eg, -1, 'h7f, 25000, OpRelease);
  apb_sync();
  base = longint'(ptp_ns) + 20000;
  gcl_commit(Eg, 2, base, 50000, 2000);
  gcl_wait_swap(Eg);

  // frames spread over two cycles, some in the closed half
  for (int i = 0; i < 12; i++) begin
    int id;
    id = frame(dmac, mac('h0200, 'h0000_0100), vtag(7, 40), -1, 64 + 40 * i);
    ids.push_back(id);
    apb_sync();
    send(0, id, 0, cyc + i * 700);
  end
  drain(30000);
  check(tx_frames[Eg] == 12, $sformatf("acceptance: %0d of 12 frames left port %0d", tx_frames[Eg], Eg));
  dissect(1 << Eg);
  frer_stats(sid, counters);
endtask

// ------------------------------------------------------------------
// Forwarding

function automatic void read_counters(input int p);
  for (int k = 0; k < 32; k++) begin
    if (k == 0 || k == 1 || k == 2 || k == 3 || (k >= 9 && k <= 12) || k == 17 || k == 18 || k == 19 ||
        k == 21 || k == 23 || k == 24)
      begin
        rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
        rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
      end
  end
endfunction

task automatic t_fwd_unicast();
  longint m1, m2, src;
  bring_up();
  basic_setup();
  m1 = mac('h0200, 'h0000_0a01);
  m2 = mac('h0200, 'h0000_0a02);
  src = mac('h0200, 'h0000_0b00);

  // static entry to port 3 (or the last port)
  fdb_add(m1, 1, 1 << (NP > 3 ? 3 : NP - 1), 1'b1);
  apb_sync();
  for (int i = 0; i < 6; i++) send(0, frame(m1, src + i, -1, -1, rnd(64, 400)), 0, cyc + i * 300);
  drain(20000);

  // learn m2 on port 2 from a flooded frame, then unicast to it
  send(NP > 2 ? 2 : 1, frame(mac('h0200, 'h0000_0cc0), m2, -1, -1, 100));
  drain(20000);
  for (int i = 0; i < 6; i++) send(NP > 5 ? 5 : 0, frame(m2, src + 16 + i, -1, -1, rnd(64, 400)), 0, cyc + i * 300);
  drain(20000);

  // an entry with the wrong VID does not match
  for (int i = 0; i < 3; i++) send(1, frame(m1, src + 32 + i, vtag(0, 1), -1, 80));
  drain(20000);
  for (int p = 0; p < NP; p++) read_counters(p);
endtask

task automatic t_fwd_flood();
  longint mc, src;
  bring_up();
  basic_setup(1'b1);
  mc = mac('h0100, 'h5e00_0001);
  src = mac('h0200, 'h0000_0d00);
  fdb_add(mc, 1, (1 << (NP - 1)) | 2 | (1 << NP), 1'b1);
  // broadcast, known multicast, unknown multicast, unknown unicast
  for (int i = 0; i < 4; i++) begin
    apb_sync();
    send(0, frame(mac('hffff, 'hffff_ffff), src, -1, -1, 64 + 30 * i), 0, cyc + i * 400);
    send(NP - 1, frame(mc, src + 1, -1, -1, 70 + 30 * i), 0, cyc + i * 400);
    send(1, frame(mac('h0100, 'h5e00_0077), src + 2, -1, -1, 90 + 30 * i), 0, cyc + i * 400);
    send(NP > 2 ? 2 : 0, frame(mac('h0200, 'h0000_7777 + i), src + 3, -1, -1, 120), 0, cyc + i * 400);
  end
  drain(40000);
  check(cpu_frames > 0, $sformatf("%0d frames extracted to the CPU", cpu_frames));
  // injected frames: directed and forwarded
  cpu_inject(frame(mac('h0200, 'h0000_0042), src + 5, -1, -1, 100), GFT_INJ_DIRECTED | (3 << GFT_INJ_TC_SHIFT) | 1);
  inject_gap_pct = 30;
  cpu_inject(frame(mac('hffff, 'hffff_ffff), src + 6, -1, -1, 300), 0);
  drain(20000);
  for (int p = 0; p <= NP; p++) read_counters(p);
endtask

task automatic t_fwd_learn_age();
  longint m2, m3, src;
  longint t_learn;
  int lp;
  bring_up();
  basic_setup();
  // one bucket every 32 cycles, the fastest aging, so a sweep is 32,768 cycles
  wr(GFT_SW_TICK, (32 << 16) | 1);
  m2 = mac('h0200, 'h0000_0e02);
  m3 = mac('h0200, 'h0000_0e03);
  src = mac('h0200, 'h0000_0f00);
  lp = NP > 2 ? 2 : 1;
  fdb_add(m3, 1, 1 << (NP - 1), 1'b1);
  apb_sync();
  send(lp, frame(mac('h0200, 'h0000_1234), m2, -1, -1, 64));
  t_learn = cyc;
  // well inside one sweep: unicast to the learned port
  idle(600);
  send(0, frame(m2, src, -1, -1, 64));
  send(0, frame(m3, src + 1, -1, -1, 64));
  // past two sweeps, each visit up to one tick late: m2 floods again, static m3 stays
  while (cyc < t_learn + 2 * 33 * 1024 + 400) @(posedge clk);
  send(0, frame(m2, src + 2, -1, -1, 64));
  send(0, frame(m3, src + 3, -1, -1, 64));
  drain(20000);
  // learning switched off: a new source is not learned
  wr(GFT_SW_FWD, (CFG.ct_delay << 8));
  wr(GFT_SW_TICK, 0);
  send(lp, frame(mac('h0200, 'h0000_1234), src + 9, -1, -1, 64));
  drain(20000);
  send(0, frame(src + 9, src + 4, -1, -1, 64));
  drain(20000);
endtask

// VLAN membership, push, pop and filtering, from the scapy-built pcap
task automatic t_vlan_tags();
  int first, count;
  int unsigned v;
  bring_up();
  for (int p = 0; p < NP; p++) wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  wr(GFT_PORT_BASE(0) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_INGRESS_FILTER);
  wr(GFT_PORT_BASE(0) + GFT_PORT_VLAN, 10 | (5 << 12));
  vlan_write(10, 'b0111, 'b0100);
  vlan_write(20, 'b1011, 'b1011);
  vlan_write(30, 'b1010, 'b0000);
  capture('b1110);
  first = m_pcap_load("dv/tests/cases/vlan_tags.pcap", count);
  check(count == 8, $sformatf("vlan_tags.pcap holds %0d frames", count));
  apb_sync();
  for (int i = 0; i < count; i++) send(0, first + i, 0, cyc + i * 400);
  drain(30000);
  dissect('b1110);
  rdc(GFT_PORT_BASE(0) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_VLAN)));
  read_counters(0);
endtask

// Receive errors: FCS, runt, oversize and a code error
task automatic t_rx_errors();
  int first, count, id;
  bring_up();
  basic_setup();
  first = m_pcap_load("dv/tests/cases/rx_errors.pcap", count);
  check(count == 6, $sformatf("rx_errors.pcap holds %0d frames", count));
  apb_sync();
  for (int i = 0; i < count; i++) send(0, first + i, 0, cyc + i * 1200);
  id = frame(mac('hffff, 'hffff_ffff), mac('h0200, 'h0000_0101), -1, -1, 200);
  send(1, id, RxfCode, 0, 20);
  send(1, frame(mac('hffff, 'hffff_ffff), mac('h0200, 'h0000_0101), -1, -1, 200));
  drain(30000);
  read_counters(0);
  read_counters(1);
endtask

// ------------------------------------------------------------------
// Gates

longint gate_dmac = 0;

// Static entry to the egress port and a traffic thread of mixed classes
task automatic gate_setup();
  bring_up();
  basic_setup();
  gate_dmac = mac('h0200, 'h0000_0666);
  fdb_add(gate_dmac, 1, 1 << Eg, 1'b1);
endtask

// Frames of class 7 and class 0 (PCP 7 and 0) from port 0 and port 1
task automatic gate_traffic(input int n, input int spacing, input int min_len = 64, input int max_len = 600);
  longint t;
  t = cyc;
  for (int i = 0; i < n; i++) begin
    send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), vtag(7, 1), -1, rnd(min_len, max_len)), 0, t + i * spacing);
    send(1, frame(gate_dmac, mac('h0200, 'h0000_0101), vtag(0, 1), -1, rnd(min_len, max_len)), 0,
         t + i * spacing + spacing / 2);
  end
endtask

// Two-entry list: class 7 for the first part, the rest for the second
function automatic void two_entry_list(input int port, input int open7, input int rest);
  gcl_write(port, 0, 'h80, open7, OpSet);
  gcl_write(port, -1, 'h7f, rest, OpSet);
endfunction

task automatic t_gate_commit(input int kind);
  longint base;
  gate_setup();
  apb_sync();
  gate_traffic(60, 300);
  two_entry_list(Eg, 8000, 8000);
  apb_sync();
  case (kind)
    0: base = longint'(ptp_ns) + 30000;
    1: base = 1000;
    default: base = longint'(ptp_ns) + 700;
  endcase
  gcl_commit(Eg, 2, base, 16000, 2000);
  gcl_wait_swap(Eg);
  drain(60000);
  check(tx_frames[Eg] == 120, $sformatf("%0d of 120 frames left", tx_frames[Eg]));
endtask

// A commit issued inside the last entry of the running list
task automatic t_gate_commit_boundary();
  int unsigned lo, hi, ns;
  bit err;
  longint s0, t;
  gate_setup();
  gcl_write(Eg, 0, 'h81, 4000, OpSet);
  gcl_write(Eg, -1, 'h82, 4000, OpSet);
  gcl_write(Eg, -1, 'h84, 4000, OpSet);
  gcl_write(Eg, -1, 'hfe, 4000, OpSet);
  apb_sync();
  gcl_commit(Eg, 4, longint'(ptp_ns) + 10000, 16000, 1500);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  apb_sync();
  // class 0 is open for 4 us at a time, so frames stay under 400 bytes
  gate_traffic(80, 250, 64, 400);
  // wait until the running list is 3 us from its cycle end, in its last entry
  t = longint'(ptp_ns);
  t = s0 + ((t - s0) / 16000 + 2) * 16000 - 3000;
  two_entry_list(Eg, 5000, 5000);
  apb_sync();
  t = t - 500;
  wait_ptp(t);
  gcl_commit(Eg, 2, s0, 10000, 1500);
  gcl_wait_swap(Eg);
  drain(60000);
  check(tx_frames[Eg] == 160, $sformatf("%0d of 160 frames left", tx_frames[Eg]));
endtask

// Admin writes while the operational list runs leave it running
task automatic t_gate_write_running();
  gate_setup();
  two_entry_list(Eg, 6000, 6000);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 8000, 12000, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  gate_traffic(80, 300);
  idle(3000);
  // a different list into the admin bank under traffic
  gcl_write(Eg, 0, 'h01, 3000, OpSet);
  gcl_write(Eg, -1, 'h80, 3000, OpSet);
  gcl_write(Eg, -1, 'hff, 3000, OpSet);
  idle(6000);
  apb_sync();
  gcl_commit(Eg, 3, longint'(ptp_ns) + 5000, 9000, 0);
  gcl_wait_swap(Eg);
  drain(60000);
  check(tx_frames[Eg] == 160, $sformatf("%0d of 160 frames left", tx_frames[Eg]));
endtask

// List sums shorter (stretch) and longer (truncate) than the cycle
task automatic t_gate_list_sum(input bit longer);
  gate_setup();
  apb_sync();
  gate_traffic(80, 300, 64, longer ? 600 : 300);
  if (longer) begin
    gcl_write(Eg, 0, 'h80, 6000, OpSet);
    gcl_write(Eg, -1, 'h7f, 6000, OpSet);
    gcl_write(Eg, -1, 'h80, 6000, OpSet);
    gcl_write(Eg, -1, 'h01, 6000, OpSet);
    apb_sync();
    gcl_commit(Eg, 4, longint'(ptp_ns) + 6000, 15000, 0);
  end else begin
    gcl_write(Eg, 0, 'h80, 3000, OpSet);
    gcl_write(Eg, -1, 'h01, 3000, OpSet);
    apb_sync();
    gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, 14000, 0);
  end
  gcl_wait_swap(Eg);
  drain(80000);
  check(tx_frames[Eg] == 160, $sformatf("%0d of 160 frames left", tx_frames[Eg]));
endtask

// Gate state register against the model's timeline around transitions
task automatic t_gate_timing();
  localparam int Short = 500;
  localparam int Long = 5000;
  int good, polls, entries;
  int unsigned top, rest, mask;
  longint cycle_ns;
  gate_setup();

  // fill the build's list depth: short entries that alternate the top class with the others,
  // then one long window for each
  mask = (1 << NC) - 1;
  top = 1 << (NC - 1);
  rest = mask & ~top;
  entries = CFG.gcl_depth;
  for (int i = 0; i < entries - 2; i++) gcl_write(Eg, i == 0 ? 0 : -1, i % 2 ? rest : top, Short, OpSet);
  gcl_write(Eg, entries == 2 ? 0 : -1, top, Long, OpSet);
  gcl_write(Eg, -1, rest, Long, OpSet);
  cycle_ns = longint'(entries - 2) * Short + 2 * Long;
  apb_sync();
  $display("tb_top: gate_timing list of %0d entries, cycle %0d ns", entries, cycle_ns);
  gcl_commit(Eg, entries, longint'(ptp_ns) + 6000, cycle_ns, 0);
  gcl_wait_swap(Eg);

  // poll the gate state, comparing only the class bits
  good = 0;
  polls = 0;
  for (int i = 0; i < 200; i++) begin
    int unsigned v;
    bit err;
    longint t0, t1;
    int a, b;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    t1 = longint'(ptp_ns);
    a = m_gate_now(Eg, t0 - 13) & mask;
    b = m_gate_now(Eg, t1 + 13) & mask;
    polls++;
    // a read straddling one change may show either side
    if (!err && ((v & mask) == a || (v & mask) == b)) good++;
    else check(1'b0, $sformatf("GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", v, t0, t1, a, b));
  end
  check(good == polls, $sformatf("gate state agreed on %0d of %0d reads", good, polls));

  // lone frames waiting for their gate start within 400 ns of it opening
  for (int i = 0; i < 10; i++) begin
    apb_sync();
    send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), vtag(7, 1), -1, 64), 0, cyc + i * 700);
  end
  drain(30000 + int'(3 * cycle_ns / 12));
  check(tx_frames[Eg] == 10, $sformatf("%0d of 10 frames left", tx_frames[Eg]));
endtask

// Long frames against a close, so that the guard band decides
task automatic t_gate_close_pick();
  gate_setup();
  two_entry_list(Eg, 20000, 6000);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, 26000, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  for (int i = 0; i < 50; i++)
    send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), vtag(7, 1), -1, rnd(1000, 1522)), 0, cyc);
  for (int i = 0; i < 40; i++)
    send(1, frame(gate_dmac, mac('h0200, 'h0000_0101), vtag(0, 1), -1, rnd(64, 600)), 0, cyc);
  drain(200000);
  $display("tb_top: gate_close_pick smallest margin from a frame end to its close %0d ns", m_gate_margin_min());
  check(tx_frames[Eg] == 90, $sformatf("%0d of 90 frames left", tx_frames[Eg]));
endtask

// Rate changes near a close
task automatic t_gate_adjust();
  gate_setup();
  two_entry_list(Eg, 5000, 5000);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, 10000, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  gate_traffic(80, 300, 64, 500);
  wait_ptp(((longint'(ptp_ns) / 10000) + 1) * 10000 + 4700);
  ptp_adjust(-412);
  idle(4000);
  wait_ptp(((longint'(ptp_ns) / 10000) + 1) * 10000 + 4800);
  ptp_adjust(900000);
  idle(4000);
  ptp_adjust(0);
  drain(80000);
  check(tx_frames[Eg] == 160, $sformatf("%0d of 160 frames left", tx_frames[Eg]));
endtask

// Backward and forward steps in mid-cycle under traffic
task automatic t_gate_step();
  gate_setup();
  two_entry_list(Eg, 5000, 5000);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, 10000, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  gate_traffic(100, 300, 64, 500);
  idle(3000);
  ptp_step(-3700);
  idle(3000);
  ptp_step(12300);
  idle(2000);
  ptp_step(-1000);
  drain(80000);
  check_time();
  check(tx_frames[Eg] == 200, $sformatf("%0d of 200 frames left", tx_frames[Eg]));
endtask

// ------------------------------------------------------------------
// FRER

longint frer_dmac = 0;

task automatic t_frer_split();
  longint counters[7];
  int e2;
  bring_up();
  basic_setup();
  e2 = NP > 4 ? 4 : 1;
  frer_dmac = mac('h0200, 'h0000_0777);
  vlan_write(50, (1 << NP) - 1, 0);
  capture((1 << Eg) | (1 << e2));
  stream_add(20, frer_dmac, 50, 5, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, (1 << Eg) | (1 << e2));
  apb_sync();
  for (int i = 0; i < 40; i++) send(0, frame(frer_dmac, mac('h0200, 'h0000_0200), vtag(5, 50), -1, rnd(64, 300)));
  drain(40000);
  check(tx_frames[Eg] == 40 && tx_frames[e2] == 40, "split copies on both ports");
  dissect((1 << Eg) | (1 << e2));
  frer_stats(20, counters);
endtask

// Two member paths, skewed by a number of frames, each losing a share at random
task automatic t_frer_recover(input int skew, input int loss_pct, input int first_seq, input int n);
  longint counters[7];
  int ids[$];
  int sid;
  int both_lost;
  int spacing;
  bring_up();
  basic_setup();
  frer_dmac = mac('h0200, 'h0000_0888);
  fdb_add(frer_dmac, 1, 1 << Eg, 1'b1);
  // the small build has 16 streams and 2 classes
  sid = CFG.num_streams > 30 ? 30 : CFG.num_streams - 1;
  stream_add(sid, frer_dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  spacing = 160;
  both_lost = 0;
  for (int i = 0; i < n; i++) begin
    int id;
    bit lost_a, lost_b;
    id = frame(frer_dmac, mac('h0200, 'h0000_0300), -1, (first_seq + i) & 'hffff, rnd(64, 200));
    lost_a = rnd(0, 99) < loss_pct;
    lost_b = rnd(0, 99) < loss_pct;
    both_lost += lost_a && lost_b;
    apb_sync();
    if (!lost_a) send(PathA, id, 0, cyc + 100 + i * spacing);
    if (!lost_b) send(PathB, id, 0, cyc + 100 + (i + skew) * spacing + spacing / 3);
  end
  drain(300000);
  $display("tb_top: %s skew %0d frames, %0d numbers lost on both paths, %0d delivered", test_name, skew, both_lost,
           tx_frames[Eg]);
  check(tx_frames[Eg] == n - both_lost, $sformatf("%0d delivered, expected %0d", tx_frames[Eg], n - both_lost));
  frer_stats(sid, counters);
endtask

// Zero skew: one copy of some numbers ends bad, fails admission or exceeds max SDU
task automatic t_frer_zero_skew();
  longint counters[7];
  int n;
  bring_up();
  basic_setup();
  frer_dmac = mac('h0200, 'h0000_0999);
  fdb_add(frer_dmac, 1, 1 << Eg, 1'b1);
  stream_add(31, frer_dmac, 1, 7, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0, 400);
  n = 0;
  apb_sync();
  for (int i = 0; i < 90; i++) begin
    int id, other, bad_path;
    id = frame(frer_dmac, mac('h0200, 'h0000_0400), -1, i, rnd(64, 300));
    other = id;
    bad_path = i % 2 ? PathA : PathB;
    case (i % 3)
      0: begin
        other = m_frame_copy(id);
        m_frame_bad_fcs(other);
      end
      1: begin
        other = frame(frer_dmac, mac('h0200, 'h0000_0400), -1, i, 500);
      end
      default: ;
    endcase
    send(bad_path, other, 0, cyc + 200 + i * 500);
    send(bad_path == PathA ? PathB : PathA, id, 0, cyc + 200 + i * 500);
  end
  drain(100000);
  check(tx_frames[Eg] == 90, $sformatf("%0d of 90 numbers delivered", tx_frames[Eg]));
  // admission: path B refused at its first cell, path A delivers
  wr(GFT_PORT_BASE(PathB) + GFT_PORT_CELL_LIMIT, 0);
  for (int i = 90; i < 120; i++) begin
    int id;
    id = frame(frer_dmac, mac('h0200, 'h0000_0400), -1, i, rnd(64, 300));
    send(PathB, id, 0, cyc + 200 + (i - 90) * 500);
    send(PathA, id, 0, cyc + 200 + (i - 90) * 500);
  end
  drain(100000);
  check(tx_frames[Eg] == 120, $sformatf("%0d of 120 numbers delivered", tx_frames[Eg]));
  frer_stats(31, counters);
  read_counters(PathB);
endtask

// ------------------------------------------------------------------
// Throughput

task automatic t_line_rate();
  int n;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
  n = 60;
  // Keeping pace: with equal rates in and out, every frame ends within the latency allowance and one
  // longest frame time of the end of its reception, however long the run.
  m_set_latency_bound(5000 + 8 * (8 + 1522));
  for (int p = 0; p < NP; p++) begin
    int d;
    d = (p + 1) % NP;
    for (int i = 0; i < n; i++) begin
      int len;
      len = i % 4 == 0 ? 64 : i % 4 == 1 ? 1522 : rnd(64, 1522);
      apb_sync();
      send(p, frame(mac('h0200, 'h0000_5000 + d), mac('h0200, 'h0000_6000 + p), -1, -1, len), 0, cyc + 50);
    end
  end
  drain(400000);
  for (int p = 0; p < NP; p++) begin
    int s;
    real in_rate, out_rate;
    s = (p + NP - 1) % NP;
    in_rate = 8.0 * (rx_bytes[s] + 20.0 * rx_frames[s]) / real'(rx_end_ptp[s] - rx_first_ptp[s] + 12 * 8);
    out_rate = 8.0 * tx_wire_bytes[p] / real'(tx_last_ptp[p] - tx_first_ptp[p] + 12 * 8);
    $display("tb_top: line_rate port %0d egress %0.1f Mb/s over %0d frames, ingress of port %0d %0.1f Mb/s", p,
             1000.0 * out_rate, tx_frames[p], s, 1000.0 * in_rate);
    check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
  end
endtask

// Minimum frames on every port, headers arriving in the same cycle
task automatic t_min_frames();
  int n;
  longint t;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_7000 + p), 1, 1 << p, 1'b1);
  for (int p = 0; p < NP; p++) rx_jitter[p] = 1'b0;
  n = 150;
  t = cyc + 64;
  apb_sync();
  for (int p = 0; p < NP; p++)
    for (int i = 0; i < n; i++)
      send(p, frame(mac('h0200, 'h0000_7000 + (p + NP / 2 + (NP % 2 == 0 ? 0 : 1)) % NP), mac('h0200,
                                                                                              'h0000_8000 + p),
                    -1, -1, 64), 0, t);
  drain(200000);
  for (int p = 0; p < NP; p++) check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d", p, tx_frames[p], n));
endtask

// ------------------------------------------------------------------
// Resets

task automatic background_traffic(input int n, input int spacing);
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_9000 + p), 1, 1 << p, 1'b1);
  apb_sync();
  for (int i = 0; i < n; i++)
    for (int p = 0; p < NP; p++)
      send(p, frame(mac('h0200, 'h0000_9000 + (p + 1) % NP), mac('h0200, 'h0000_a000 + p), -1, -1, rnd(64, 500)), 0,
           cyc + i * spacing);
endtask

// Retry an access right after a reset until it completes, within the limit
task automatic first_access_after_reset(input string which);
  int unsigned v;
  bit err;
  int tries;
  tries = 0;
  do begin
    rd_raw(GFT_SCRATCH, v, err);
    tries++;
  end while (err && tries < 16);
  check(!err, $sformatf("an access completes after %s within %0d tries", which, tries));
  $display("tb_top: first access after %s: %0d tries", which, tries);
endtask

task automatic t_reset_core();
  bring_up();
  basic_setup();
  wr(GFT_SCRATCH, 'h1234_5678);
  apb_sync();
  background_traffic(40, 500);
  idle(6000);
  // rst_n alone in mid-traffic
  for (int p = 0; p < NP; p++) tx_reset_window[p] = 1'b1;
  m_inflight_optional();
  for (int p = 0; p <= NP; p++) m_port_optional(p);
  @(posedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  check(s_tready === 1'b0, "s_tready low during rst_n");
  begin
    int unsigned v;
    bit err;
    rd_raw(GFT_SCRATCH, v, err);
    check(err && v == 0, "an access during rst_n ends with PSLVERR and zero data");
  end
  repeat (17) @(posedge clk);
  rst_n = 1'b1;
  m_reset_core(cyc);
  // an access in the first cycle after the release
  @(posedge pclk);
  first_access_after_reset("rst_n");
  for (int p = 0; p < NP; p++) tx_reset_window[p] = 1'b0;
  bring_up();
  begin
    int unsigned v;
    rdc(GFT_SCRATCH);
    rdc(GFT_PORT_BASE(0) + GFT_PORT_CTRL);
  end
  drain(60000);
  basic_setup();
  apb_sync();
  background_traffic(10, 400);
  drain(60000);
endtask

task automatic t_reset_apb();
  int unsigned v;
  bring_up();
  basic_setup();
  wr(GFT_SCRATCH, 'h5555_aaaa);
  apb_sync();
  background_traffic(40, 400);
  idle(5000);
  apb_sync();
  // presetn alone: traffic goes on and nothing is lost
  @(posedge pclk);
  presetn = 1'b0;
  repeat (4) @(posedge pclk);
  begin
    int unsigned v;
    bit err;
    rd_raw(GFT_SCRATCH, v, err);
    check(err && v == 0, "an access during presetn ends with PSLVERR and zero data");
  end
  repeat (8) @(posedge pclk);
  presetn = 1'b1;
  first_access_after_reset("presetn");
  rdc(GFT_SCRATCH);
  rdc(GFT_PORT_BASE(1) + GFT_PORT_CTRL);
  drain(80000);
endtask

task automatic t_reset_port();
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  apb_sync();
  background_traffic(60, 500);
  for (int p = 0; p < NP && p < 4; p++) begin
    idle(2500 + 300 * p);
    tx_reset_window[p] = 1'b1;
    wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    for (int i = 0; i < 2000; i++) begin
      rd_raw(GFT_PORT_BASE(p) + GFT_PORT_STATUS, v, err);
      if (!err && v[0]) break;
    end
    check(!err && v[0], $sformatf("port %0d reports IN_RESET", p));
    // frames classified while the release crosses into the core may or may not include the port
    m_inflight_optional();
    wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    // a frame into and out of the port right after the release
    send(p, frame(mac('h0200, 'h0000_9000 + (p + 1) % NP), mac('h0200, 'h0000_b000 + p), -1, -1, 64));
    send((p + NP - 1) % NP, frame(mac('h0200, 'h0000_9000 + p), mac('h0200, 'h0000_c000 + p), -1, -1, 64));
    idle(3000);
    tx_reset_window[p] = 1'b0;
  end
  drain(80000);
endtask

// Run from the random start state that the simulator was asked for
task automatic t_random_init();
  check(!$isunknown(tx_valid), "tx_valid known after reset");
  check(!$isunknown(s_tready) && !$isunknown(m_tvalid) && !$isunknown(irq), "CPU port and irq known after reset");
  bring_up();
  basic_setup();
  apb_sync();
  background_traffic(10, 400);
  drain(40000);
endtask

// ------------------------------------------------------------------
// Driver calls not covered elsewhere: psfp_meter, preempt_cfg, ts_pop

task automatic t_driver_calls();
  int id;
  bit valid;
  int unsigned seq_msg;
  longint stamp;
  int tp;
  bring_up();
  basic_setup(1'b1);
  apb_sync();

  // meter fields are stored and read back
  stream_add(5, mac('h0200, 'h0000_0505), 1, 3, GFT_FRER_MODE_PASS, 2);
  psfp_meter(5, 1000, 3000, 200);
  tbl_cmd(GFT_TBL_PSFP, GFT_OP_READ, 5);
  for (int i = 0; i < 6; i++) rdc(GFT_TBL_DATA(i));

  // preemption settings on a merge-capable port, refused on another
  preempt_cfg(0, 'h80, 128);
  rdc(GFT_PORT_BASE(0) + GFT_PORT_PREEMPT);
  for (int p = 0; p < NP; p++)
    if (!CFG.merge_mask[p]) begin
      preempt_cfg(p, 'h80, 64);
      rdc(GFT_PORT_BASE(p) + GFT_PORT_PREEMPT);
      break;
    end

  // a gPTP Sync is trapped to the CPU and stamped in the receive FIFO
  tp = NP > 3 ? 3 : 1;
  id = frame(mac('h011b, 'h1900_0000), mac('h0200, 'h0000_0303), -1, -1, 90, 16'h88f7);
  m_frame_set_byte(id, 14, 'h00);
  m_frame_set_byte(id, 14 + 30, 'h12);
  m_frame_set_byte(id, 14 + 31, 'h34);
  m_frame_refcs(id);
  apb_sync();
  send(tp, id);
  drain(20000);
  ts_pop(tp, 1'b0, valid, seq_msg, stamp);
  check(valid && seq_msg[15:0] == 16'h1234 && seq_msg[19:16] == 0,
        $sformatf("receive timestamp entry %08h", seq_msg));
  check(stamp >= rx_last_ptp[tp] - 25 && stamp <= rx_last_ptp[tp] + 25,
        $sformatf("receive stamp %0d ns, delimiter at %0d ns", stamp, rx_last_ptp[tp]));
  ts_pop(tp, 1'b0, valid, seq_msg, stamp);
  check(!valid, "receive timestamp FIFO empty after one pop");
  check(cpu_frames == 1, $sformatf("%0d frames trapped to the CPU", cpu_frames));

  // an injected frame with the capture bit stamps the transmit FIFO of its port
  id = frame(mac('h011b, 'h1900_0000), mac('h0200, 'h0000_0303), -1, -1, 90, 16'h88f7);
  m_frame_set_byte(id, 14, 'h00);
  m_frame_set_byte(id, 14 + 30, 'h56);
  m_frame_set_byte(id, 14 + 31, 'h78);
  m_frame_refcs(id);
  cpu_inject(id, GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << tp));
  drain(20000);
  ts_pop(tp, 1'b1, valid, seq_msg, stamp);
  check(valid && seq_msg[15:0] == 16'h5678, $sformatf("transmit timestamp entry %08h", seq_msg));
  check(stamp >= tx_sfd_ptp[tp] - 25 && stamp <= tx_sfd_ptp[tp] + 25,
        $sformatf("transmit stamp %0d ns, delimiter sent at %0d ns", stamp, tx_sfd_ptp[tp]));
endtask

// ------------------------------------------------------------------
// Full-depth list of short entries

// Class 0 is open in every entry and the upper classes toggle at every entry, so a look-ahead
// that restarts at each gate event never sees a long frame fit.
task automatic t_gate_list_1024();
  int n, depth;
  int unsigned iv;
  longint base;
  real out_rate;
  max_cycles = 1500000;
  gate_setup();
  depth = CFG.gcl_depth;
  iv = 244;
  $display("tb_top: writing %0d entries of %0d ns to engine %0d", depth, iv, Eg);
  wr(GFT_GCL_SEL, Eg);
  wr(GFT_GCL_INDEX, 0);
  wr(GFT_GCL_INTERVAL, iv);
  for (int i = 0; i < depth; i++) begin
    wr(GFT_GCL_GATES, i % 2 ? 'h01 : 'hff);
    wr(GFT_GCL_WRITE, OpSet);
  end
  apb_sync();
  rdc(GFT_GCL_INDEX);
  base = longint'(ptp_ns) + 20000;
  gcl_commit(Eg, depth, base, depth * iv, 0);
  gcl_wait_swap(Eg);
  $display("tb_top: list of %0d entries running from cycle %0d", depth, cyc);

  // top-class frames that never fit their 244 ns windows
  for (int i = 0; i < 3; i++) send(2, frame(gate_dmac, mac('h0200, 'h0000_0102), vtag(7, 1), -1, 64));
  // class 0 at line rate from two ports, so the egress queue is backlogged from the second frame
  n = 20;
  for (int i = 0; i < n; i++) begin
    send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), -1, -1, 1522));
    send(1, frame(gate_dmac, mac('h0200, 'h0000_0101), -1, -1, 1522));
  end
  drain(200000);
  out_rate = 8.0 * tx_wire_bytes[Eg] / real'(tx_last_ptp[Eg] - tx_first_ptp[Eg] + 12 * 8);
  $display("tb_top: gate_list_1024 port %0d sent %0d frames at %0.1f Mb/s, %0d back to back", Eg, tx_frames[Eg],
           1000.0 * out_rate, tx_backtoback[Eg]);
  check(tx_frames[Eg] == 2 * n, $sformatf("%0d of %0d class 0 frames left", tx_frames[Eg], 2 * n));
  check(tx_backtoback[Eg] >= 2 * n - 2, $sformatf(
        "%0d of the last %0d frames started at the minimum gap", tx_backtoback[Eg], 2 * n - 1));
endtask

// ------------------------------------------------------------------
// A swap or a step that closes the gate of a frame on the wire

// One 1,522-byte class 0 frame from port 0, queued for port Eg
function automatic int long_class0_frame();
  return frame(gate_dmac, mac('h0200, 'h0000_0100), -1, -1, 1522);
endfunction

task automatic wait_on_wire(input int p);
  int waited;
  waited = 0;
  while (!tx_in_frame[p] && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  check(tx_in_frame[p], $sformatf("a frame is on the wire of port %0d", p));
endtask

task automatic t_swap_on_wire();
  longint t;
  gate_setup();
  m_strict_gates(1);
  // old list: every gate open
  gcl_write(Eg, 0, 'hff, 50000, OpSet);
  apb_sync();
  gcl_commit(Eg, 1, longint'(ptp_ns) + 8000, 50000, 0);
  gcl_wait_swap(Eg);
  // new list: class 0 closed for 20 us, then every gate open for 20 us
  gcl_write(Eg, 0, 'hfe, 20000, OpSet);
  gcl_write(Eg, -1, 'hff, 20000, OpSet);
  apb_sync();
  send(0, long_class0_frame());
  wait_on_wire(Eg);
  t = longint'(ptp_ns);
  idle(80);
  // the swap lands about 5 us into a frame that holds the wire for 12.2 us
  gcl_commit(Eg, 2, longint'(ptp_ns) + 4000, 40000, 0);
  $display("tb_top: commit with base %0d ns for a frame on the wire from %0d ns", longint'(ptp_ns) + 4000, t);
  gcl_wait_swap(Eg);
  drain(60000);
  check(tx_frames[Eg] >= 1, $sformatf("%0d frames left port %0d", tx_frames[Eg], Eg));
endtask

task automatic t_step_on_wire();
  int unsigned ns;
  bit err;
  longint s0, t;
  gate_setup();
  m_strict_gates(1);
  // class 0 open for 14 us and closed for 6 us
  gcl_write(Eg, 0, 'hff, 14000, OpSet);
  gcl_write(Eg, -1, 'hfe, 6000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 20000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  // the frame is received across the open window and waits for the next one
  t = s0 + ((longint'(ptp_ns) - s0) / 20000 + 1) * 20000 + 2600;
  wait_ptp(t);
  send(0, long_class0_frame());
  wait_on_wire(Eg);
  t = longint'(ptp_ns);
  $display("tb_top: frame on the wire from %0d ns, %0d ns into the cycle", t, (t - s0) % 20000);
  wait_ptp(t + 3000);
  // back into the closed window while the frame is sent
  ptp_step(-8000);
  $display("tb_top: stepped back 8,000 ns at %0d ns into the frame", longint'(ptp_ns) + 8000 - t);
  drain(60000);
  check_time();
  check(tx_frames[Eg] >= 1, $sformatf("%0d frames left port %0d", tx_frames[Eg], Eg));
endtask

// ------------------------------------------------------------------
// Buffer admission under congestion

// Send one frame and wait until it has been received, so that frames never compete for a cell
task automatic send_alone(input int p, input int pcp, input int len);
  int id;
  id = frame(gate_dmac, mac('h0200, 'h0000_0e00 + p), pcp > 0 ? vtag(pcp, 1) : -1, -1, len);
  apb_sync();
  send(p, id);
  repeat (2) @(posedge clk);
  while (rx_busy[p]) @(posedge clk);
  idle(150);
  // the admission drop counters of the ingress and egress ports after every frame
  for (int r = GFT_DROP_PORT_CELLS; r <= GFT_DROP_TRUNCATED; r++) begin
    rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(GFT_CNT_DROP(r)));
    rdc(GFT_PORT_BASE(Eg) + GFT_COUNTER_LO(GFT_CNT_DROP(r)));
  end
  apb_sync();
endtask

task automatic check_cells(input string when);
  int unsigned v;
  bit err;
  for (int p = 0; p < NP; p++) begin
    rd_raw(GFT_PORT_BASE(p) + GFT_PORT_CELLS_USED, v, err);
    check(!err && int'(v & GFT_PORT_CELLS_MASK) == m_cells_used(p), $sformatf(
          "%s: port %0d holds %0d cells, model %0d", when, p, v, m_cells_used(p)));
  end
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && int'(v & GFT_SW_FREE_CELLS_MASK) == m_free_cells(), $sformatf(
        "%s: %0d free cells, model %0d", when, v, m_free_cells()));
endtask

task automatic read_drop_counters();
  for (int p = 0; p <= NP; p++)
    for (int r = 1; r <= 15; r++) begin
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(GFT_CNT_DROP(r)));
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(GFT_CNT_DROP(r)));
    end
  apb_sync();
endtask

// Ports 0 to 5 send to port Eg while its gates are closed, so that nothing leaves while cells
// are granted. The model decides every grant and every drop.
task automatic t_admission();
  int unsigned ns;
  bit err;
  longint s0;
  gate_setup();
  // reserve 4 cells per class, shared pool of 6, 4 frames per queue, port 1 limited to 6 cells
  wr(GFT_SW_CELLS, 4 | (6 << 16));
  wr(GFT_SW_QUEUE, 4);
  wr(GFT_PORT_BASE(1) + GFT_PORT_CELL_LIMIT, 6);
  gcl_write(Eg, 0, 'h00, 400000, OpSet);
  gcl_write(Eg, -1, 'hff, 100000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 500000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wait_ptp(s0 + 500);
  m_admission(1);

  // class 3: four frames in the reserve, then two over the queue limit
  for (int i = 0; i < 6; i++) send_alone(4 + i % 2, 3, 100);
  // class 0 from port 1: two frames of 3 cells fill its limit of 6, the next is refused
  send_alone(1, 0, 300);
  send_alone(1, 0, 300);
  send_alone(1, 0, 100);
  // with a limit of 8 a frame of 3 cells is cut at its third cell
  wr(GFT_PORT_BASE(1) + GFT_PORT_CELL_LIMIT, 8);
  send_alone(1, 0, 300);
  // class 1 from port 2 fills its reserve and the shared pool, the fifth frame is refused
  for (int i = 0; i < 4; i++) send_alone(2, 1, 200);
  send_alone(2, 1, 100);
  // class 2 still has its reserve, and is cut once the reserve is full
  send_alone(3, 2, 300);
  send_alone(3, 2, 200);
  // class 0 is over its reserve and the pool is full
  send_alone(0, 0, 100);
  drain(2000);
  $display("tb_top: admission fill done at %0d ns, gate opens at %0d ns", longint'(ptp_ns), s0 + 400000);
  check(longint'(ptp_ns) < s0 + 400000, "every frame arrived while the gates were closed");
  check_cells("gates closed");

  // the stimulus reaches every targeted reason
  check(m_counter(1, GFT_CNT_DROP(GFT_DROP_PORT_CELLS)) > 0, "a frame refused by the port limit");
  check(m_counter(1, GFT_CNT_DROP(GFT_DROP_TRUNCATED)) > 0, "a frame cut by the port limit");
  check(m_counter(2, GFT_CNT_DROP(GFT_DROP_CLASS_CELLS)) > 0, "a frame refused by the shared pool");
  check(m_counter(3, GFT_CNT_DROP(GFT_DROP_TRUNCATED)) > 0, "a frame cut by the class reserve");
  check(m_counter(Eg, GFT_CNT_DROP(GFT_DROP_QUEUE_FULL)) > 0, "a copy refused by the queue limit");

  // the gates open and every admitted copy leaves
  wait_ptp(s0 + 400000);
  drain(60000);
  check_cells("after the drain");
  read_drop_counters();
endtask

// Copies that waited behind a closed gate longer than the maximum residence are dropped
task automatic t_residence();
  int unsigned ns;
  bit err;
  longint s0;
  gate_setup();
  // one tick per microsecond, aging off, residence limit 40 ticks
  wr(GFT_SW_TICK, 80);
  wr(GFT_SW_RESIDENCE, 40);
  gcl_write(Eg, 0, 'h00, 100000, OpSet);
  gcl_write(Eg, -1, 'hff, 60000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 160000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;

  // old copies arrive in the first 20 us of the closed window
  wait_ptp(s0 + 2000);
  for (int i = 0; i < 4; i++) begin
    send(i % 2, frame(gate_dmac, mac('h0200, 'h0000_0f00 + i), -1, -1, rnd(64, 400)), 0, cyc + i * 200);
    send(2, frame(gate_dmac, mac('h0200, 'h0000_0f10 + i), vtag(5, 1), -1, rnd(64, 400)), 0, cyc + i * 300);
  end
  // young copies arrive in the last 12 us
  wait_ptp(s0 + 88000);
  for (int i = 0; i < 3; i++) begin
    send(3, frame(gate_dmac, mac('h0200, 'h0000_0f20 + i), -1, -1, rnd(64, 300)), 0, cyc + i * 150);
    send(4, frame(gate_dmac, mac('h0200, 'h0000_0f30 + i), vtag(5, 1), -1, rnd(64, 300)), 0, cyc + i * 150);
  end
  wait_ptp(s0 + 100000);
  drain(60000);
  check(m_counter(Eg, GFT_CNT_DROP(GFT_DROP_RESIDENCE)) == 8, $sformatf(
        "the model drops %0d old copies", m_counter(Eg, GFT_CNT_DROP(GFT_DROP_RESIDENCE))));
  check(tx_frames[Eg] == 6, $sformatf("%0d of 6 young copies left", tx_frames[Eg]));
  read_drop_counters();
endtask

// ------------------------------------------------------------------
// FRER stream behind a stream gate across steps

localparam longint SgCycle = 20000;

// The stream gate must not change from 400 ns before to 3,500 ns after t
function automatic bit sg_clear(input longint t);
  int g;
  g = m_gate_now(NP, t - 400) & 1;
  for (longint dt = -300; dt <= 3500; dt += 100) if ((m_gate_now(NP, t + dt) & 1) != g) return 1'b0;
  return 1'b1;
endfunction

task automatic t_stream_gate_step();
  longint counters[7];
  int unsigned ns;
  bit err;
  longint s0;
  int n, sent, skew, spacing, sent_a, sent_b;
  bring_up();
  basic_setup();
  frer_dmac = mac('h0200, 'h0000_0aaa);
  fdb_add(frer_dmac, 1, 1 << Eg, 1'b1);
  stream_add(30, frer_dmac, 1, 7, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0, 0, 0);
  // stream gate 0 open for 14 us and closed for 6 us
  gcl_write(NP, 0, 'hffff, 14000, OpSet);
  gcl_write(NP, -1, 'hfffe, 6000, OpSet);
  apb_sync();
  gcl_commit(NP, 2, longint'(ptp_ns) + 10000, SgCycle, 0);
  gcl_wait_swap(NP);
  rd_raw(GFT_GATE_BASE(NP) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;

  n = 240;
  sent = 0;
  sent_a = 0;
  sent_b = 0;
  skew = 56;
  spacing = 100;
  fork
    begin : sender
      for (int i = 0; i < n; i++) begin
        int id;
        longint t;
        id = frame(frer_dmac, mac('h0200, 'h0000_0500), -1, i, rnd(64, 100));
        t = longint'(ptp_ns);
        // copies whose header could meet a gate change are not sent
        if (sg_clear(t)) begin
          send(PathA, id);
          sent_a++;
        end
        if (sg_clear(t + skew * 12)) begin
          send(PathB, id, 0, cyc + skew);
          sent_b++;
        end
        sent++;
        idle(spacing);
      end
    end
    begin : stepper
      // steps in the middle of the open window, where old and new time see the gate open
      longint steps[4] = '{-1000, 3000, -2500, 1500};
      for (int k = 0; k < 4; k++) begin
        wait (sent >= (k + 1) * n / 5);
        wait_ptp(s0 + ((longint'(ptp_ns) - s0) / SgCycle + 1) * SgCycle + 4500);
        ptp_step(steps[k]);
        $display("tb_top: stepped %0d ns after number %0d", steps[k], sent);
      end
    end
  join
  drain(60000);
  check_time();
  $display("tb_top: stream_gate_step sent %0d copies on path A and %0d on path B, %0d numbers delivered", sent_a,
           sent_b, tx_frames[Eg]);
  check(tx_frames[Eg] == m_frer_counter(30, 0), $sformatf(
        "%0d numbers delivered, model passes %0d", tx_frames[Eg], m_frer_counter(30, 0)));
  frer_stats(30, counters);
  read_drop_counters();
endtask

// ------------------------------------------------------------------
// CPU injection with long tvalid pauses inside frames

task automatic t_cpu_inject_gaps();
  longint src;
  bring_up();
  basic_setup();
  src = mac('h0200, 'h0000_c000);
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_c100 + p), 1, 1 << p, 1'b1);
  apb_sync();
  // 2 us pauses every 50 words and around the first and last data words
  inject_pause_cycles = 160;
  inject_pause_every = 50;
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < NC; c++) begin
      int pcp, d, len;
      pcp = (c * 8 + NC - 1) / NC;
      d = (c + round) % NP;
      len = round == 0 ? 1500 : rnd(64, 1500);
      $display("tb_top: class %0d: forwarded frame of %0d bytes to port %0d", c, len, d);
      cpu_inject(frame(mac('h0200, 'h0000_c100 + d), src, vtag(pcp, 1), -1, len), 0);
      len = round == 0 ? 64 : rnd(64, 1500);
      $display("tb_top: class %0d: directed frame of %0d bytes to ports %0d and %0d", c, len, d, (d + 1) % NP);
      cpu_inject(frame(mac('h0200, 'h0000_c1ff), src, -1, -1, len), GFT_INJ_DIRECTED | (c << GFT_INJ_TC_SHIFT) |
                 (1 << d) | (1 << ((d + 1) % NP)));
    end
  // a broadcast to every port
  cpu_inject(frame(mac('hffff, 'hffff_ffff), src, -1, -1, 1200), 0);
  drain(60000);
  for (int p = 0; p <= NP; p++)
    for (int k = 0; k < 4; k++) begin
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
    end
  apb_sync();
endtask

// ------------------------------------------------------------------
// Uniform traffic on every port

// Each round every port sends one frame of the round's length to a destination rotated by the
// round number, so each egress port takes exactly one frame per round from a changing source.
task automatic t_line_rate_uniform();
  int n;
  int lens[$];
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
  n = 48;
  for (int i = 0; i < n; i++) lens.push_back(i % 4 == 0 ? 64 : i % 4 == 1 ? 1522 : rnd(64, 1522));
  m_set_latency_bound(5000 + 8 * (8 + 1522));
  apb_sync();
  for (int i = 0; i < n; i++)
    for (int p = 0; p < NP; p++) begin
      int d;
      d = (p + 1 + i % (NP - 1)) % NP;
      send(p, frame(mac('h0200, 'h0000_5000 + d), mac('h0200, 'h0000_6000 + p), -1, -1, lens[i]), 0, cyc + 50);
    end
  drain(400000);
  for (int p = 0; p < NP; p++) begin
    real in_rate, out_rate;
    in_rate = 8.0 * (rx_bytes[p] + 20.0 * rx_frames[p]) / real'(rx_end_ptp[p] - rx_first_ptp[p] + 12 * 8);
    out_rate = 8.0 * tx_wire_bytes[p] / real'(tx_last_ptp[p] - tx_first_ptp[p] + 12 * 8);
    $display("tb_top: line_rate_large port %0d egress %0.1f Mb/s over %0d frames, ingress %0.1f Mb/s", p,
             1000.0 * out_rate, tx_frames[p], 1000.0 * in_rate);
    check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
  end
endtask

// ------------------------------------------------------------------
// Timestamp FIFOs

// A gPTP message of the given type and sequenceId
function automatic int ptp_frame(input int src, input int msg, input int seq, input bit with_tag = 1'b0,
                                 input int len = 90);
  int id, o;
  id = frame(mac('h011b, 'h1900_0000), mac('h0200, 'h0000_0d00 + src), with_tag ? vtag(0, 1) : -1, -1, len, 16'h88f7);
  o = with_tag ? 18 : 14;
  m_frame_set_byte(id, o, msg);
  m_frame_set_byte(id, o + 30, seq >> 8);
  m_frame_set_byte(id, o + 31, seq & 'hff);
  m_frame_refcs(id);
  return id;
endfunction

// Pop one entry and compare it with the model's, the stamp to within one cycle
task automatic ts_pop_check(input int p, input bit tx);
  int unsigned b, v, lo, hi, ns;
  bit err;
  int valid, ovf, seq, msg;
  longint stamp, seen;
  string dir;
  dir = tx ? "transmit" : "receive";
  b = GFT_PORT_BASE(p);
  rd_raw(b + (tx ? GFT_TS_TX_POP : GFT_TS_RX_POP), v, err);
  m_ts_pop(p, tx, valid, ovf, seq, msg, stamp);
  check(!err && v[31] == valid[0] && v[30] == ovf[0] && (!valid || (v[15:0] == seq[15:0] && v[19:16] == msg[3:0])),
        $sformatf("port %0d %s pop %08h, model valid %0d overflow %0d type %0d seq %0d", p, dir, v, valid, ovf, msg,
                  seq));
  if (!err && v[31] && valid) begin
    rd_raw(b + (tx ? GFT_TS_TX_SEC_LO : GFT_TS_RX_SEC_LO), lo, err);
    rd_raw(b + (tx ? GFT_TS_TX_SEC_HI : GFT_TS_RX_SEC_HI), hi, err);
    rd_raw(b + (tx ? GFT_TS_TX_NS : GFT_TS_RX_NS), ns, err);
    seen = longint'({hi[15:0], lo}) * 1000000000 + ns;
    check(seen >= stamp - 13 && seen <= stamp + 13, $sformatf(
          "port %0d %s stamp %0d ns, model %0d ns (%0d)", p, dir, seen, stamp, seen - stamp));
  end
endtask

// Pop until the model's FIFO is empty, then once more for an empty pop
task automatic ts_pop_all(input int p, input bit tx);
  while (m_ts_count(p, tx) > 0) ts_pop_check(p, tx);
  ts_pop_check(p, tx);
endtask

task automatic t_timestamps();
  int ports[3];
  int seq;
  bring_up();
  basic_setup();
  ports = '{1, NP > 3 ? 3 : 2, NP - 1};
  // receive and transmit latencies
  wr(GFT_PORT_BASE(ports[0]) + GFT_PORT_LATENCY, 120 | (340 << 16));
  wr(GFT_PORT_BASE(ports[2]) + GFT_PORT_LATENCY, 1000 | (57 << 16));
  rdc(GFT_PORT_BASE(ports[0]) + GFT_PORT_LATENCY);
  apb_sync();
  seq = 'h100;

  // receive: event messages stamp, a Follow_Up, an Announce and a bad frame do not
  for (int k = 0; k < 3; k++) begin
    int p, id;
    p = ports[k];
    send(p, ptp_frame(p, 0, seq++));
    send(p, ptp_frame(p, 8, seq++));
    send(p, ptp_frame(p, 2, seq++, 1'b1, 120));
    send(p, ptp_frame(p, 11, seq++));
    id = ptp_frame(p, 3, seq++);
    m_frame_bad_fcs(id);
    send(p, id);
    send(p, ptp_frame(p, 1, seq++, 1'b0, 200));
  end
  drain(30000);
  rdc(GFT_IRQ_TS);
  for (int k = 0; k < 3; k++) ts_pop_all(ports[k], 1'b0);
  rdc(GFT_IRQ_TS);

  // transmit: captured injections directed to three ports
  for (int i = 0; i < 3; i++)
    cpu_inject(ptp_frame(NP, i, seq++), GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << ports[0]) | (1 << ports[1]) |
               (1 << ports[2]));
  drain(30000);
  rdc(GFT_IRQ_TS);
  for (int p = 0; p < NP; p++) ts_pop_all(p, 1'b1);
  // a forwarded injection stamps every port that sends it
  cpu_inject(ptp_frame(NP, 2, seq++), GFT_INJ_TS_REQ);
  drain(30000);
  rdc(GFT_IRQ_TS);
  for (int p = 0; p < NP; p++) ts_pop_all(p, 1'b1);

  // overflow: six messages into a FIFO of four, on receive and on transmit
  for (int i = 0; i < 6; i++) send(ports[1], ptp_frame(ports[1], 0, seq++));
  for (int i = 0; i < 6; i++) cpu_inject(ptp_frame(NP, 1, seq++), GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << 0));
  drain(30000);
  rdc(GFT_IRQ_TS);
  ts_pop_all(ports[1], 1'b0);
  ts_pop_all(0, 1'b1);
  rdc(GFT_IRQ_TS);

  // frames that are not PTP messages stamp with a zero type and sequenceId, directed and forwarded
  cpu_inject(frame(mac('h0200, 'h0000_0d41), mac('h0200, 'h0000_0d40), -1, -1, 100), GFT_INJ_DIRECTED |
             GFT_INJ_TS_REQ | (1 << ports[1]));
  drain(30000);
  rdc(GFT_IRQ_TS);
  for (int p = 0; p < NP; p++) ts_pop_all(p, 1'b1);
  cpu_inject(frame(mac('hffff, 'hffff_ffff), mac('h0200, 'h0000_0d40), -1, -1, 100), GFT_INJ_TS_REQ);
  drain(30000);
  rdc(GFT_IRQ_TS);
  for (int p = 0; p < NP; p++) ts_pop_all(p, 1'b1);
endtask

// ------------------------------------------------------------------
// Port statistics of a known mix, counted from the stimulus

// Read one statistics counter, low word first
task automatic stat_read(input int p, input int k, output longint unsigned value);
  int unsigned lo, hi;
  bit err_lo, err_hi;
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_LO(k), lo, err_lo);
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_HI(k), hi, err_hi);
  check(!err_lo && !err_hi, $sformatf("statistics port %0d counter %0d read without error", p, k));
  value = {hi, lo};
endtask

task automatic stat_expect(input int p, input int k, input longint unsigned want, input string what);
  longint unsigned value;
  stat_read(p, k, value);
  check(value == want, $sformatf("port %0d %s: %0d, sent %0d", p, what, value, want));
endtask

task automatic t_port_stats();
  int in_port, out_port, id;
  longint src;
  bring_up();
  basic_setup();
  in_port = 1;
  out_port = 0;
  src = mac('h0200, 'h0000_0e00);
  apb_sync();

  // Broadcast, multicast and flooded unicast frames in three size bands
  $display("tb_top: port statistics of a known mix");
  for (int i = 0; i < 3; i++) send(in_port, frame(mac('hffff, 'hffff_ffff), src, -1, -1, 100));
  for (int i = 0; i < 2; i++) send(in_port, frame(mac('h0100, 'h5e00_0099), src, -1, -1, 300));
  for (int i = 0; i < 2; i++) send(in_port, frame(mac('h0200, 'h0000_7f00 + i), src, -1, -1, 1000));

  // A runt with a right FCS, one with a wrong FCS, and a frame with a wrong FCS
  send(in_port, frame(mac('h0200, 'h0000_7f10), src, -1, -1, 40));
  id = frame(mac('h0200, 'h0000_7f11), src, -1, -1, 40);
  m_frame_set_byte(id, 20, 'h5a);
  send(in_port, id);
  id = frame(mac('h0200, 'h0000_7f12), src, -1, -1, 200);
  m_frame_set_byte(id, 20, 'h5a);
  send(in_port, id);
  drain(40000);

  stat_expect(in_port, GFT_STAT_RX_BCAST, 3, "RX_BCAST");
  stat_expect(in_port, GFT_STAT_RX_MCAST, 2, "RX_MCAST");
  stat_expect(in_port, GFT_STAT_RX_UNDERSIZE, 1, "RX_UNDERSIZE");
  stat_expect(in_port, GFT_STAT_RX_FRAGMENTS, 1, "RX_FRAGMENTS");
  stat_expect(in_port, GFT_STAT_RX_BAND(1), 3, "RX_BAND_1");
  stat_expect(in_port, GFT_STAT_RX_BAND(2), 1, "RX_BAND_2 (wrong FCS)");
  stat_expect(in_port, GFT_STAT_RX_BAND(3), 2, "RX_BAND_3");
  stat_expect(in_port, GFT_STAT_RX_BAND(4), 2, "RX_BAND_4");
  stat_expect(in_port, GFT_STAT_RX_BAND(0), 0, "RX_BAND_0");
  stat_expect(out_port, GFT_STAT_TX_BCAST, 3, "TX_BCAST");
  stat_expect(out_port, GFT_STAT_TX_MCAST, 2, "TX_MCAST");
  stat_expect(out_port, GFT_STAT_TX_BAND(1), 3, "TX_BAND_1");
  stat_expect(out_port, GFT_STAT_TX_BAND(3), 2, "TX_BAND_3");
  stat_expect(out_port, GFT_STAT_TX_BAND(4), 2, "TX_BAND_4");
  stat_expect(out_port, GFT_STAT_RX_BCAST, 0, "RX_BCAST of the egress port");
  read_counters(in_port);
  read_counters(out_port);
endtask
