// Reset tests

task automatic run_test_resets(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_core": t_reset_core();
    "reset_apb": t_reset_apb();
    "reset_port": t_reset_port();
    "random_init": t_random_init();
    "reset_port_cells": t_reset_port_cells();
    "reset_from_zero": t_reset_from_zero();
    "reset_power_on": t_reset_power_on();
    "reset_drops_picked": t_reset_drops_picked();
    "reset_sweep_pe_start": t_reset_sweep_pe_start(1'b0);
    "reset_sweep_pe_behind": t_reset_sweep_pe_start(1'b1);
    "reset_sweep_suspended": t_reset_sweep_suspended();
    "reset_sweep_ct_claim": t_reset_sweep_ct_claim();
    "reset_sweep_gate_end": t_reset_sweep_gate_end();
    "reset_sweep_frame_end": t_reset_sweep_frame_end();
    default: found = 1'b0;
  endcase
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
// Port soft reset: IN_RESET only once the port's cells are free

task automatic t_reset_port_cells();
  int unsigned free0, v, free_now, st, swap_ns;
  bit err;
  int polls, queued, late;
  longint dmac, other;
  gate_setup();
  dmac = gate_dmac;
  other = mac('h0200, 'h0000_0c00);
  fdb_add(other, 1, 1, 1'b1);
  // every gate of port Eg closed for 400 us, so copies for it stay queued
  gcl_write(Eg, 0, 'h00, 400000, OpSet);
  gcl_write(Eg, -1, 'hff, 100000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 500000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, swap_ns, err);
  rd_raw(GFT_SW_FREE_CELLS, free0, err);
  check(!err && free0 == 1024, $sformatf("%0d free cells before the traffic", free0));

  // 1,000-byte copies of every class from ports other than Eg
  for (int i = 0; i < 12; i++)
    for (int p = 0; p < 6 && p < NP; p++)
      if (p != Eg) send(p, frame(dmac, mac('h0200, 'h0000_0d00 + p), vtag((i + p) % 8, 1), -1, 1000));
  drain(3000);
  while (1) begin
    bit busy;
    busy = 1'b0;
    for (int p = 0; p < NP; p++) busy |= rx_busy[p];
    if (!busy) break;
    @(posedge clk);
  end
  idle(400);
  queued = m_outstanding(Eg);
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  $display("tb_top: %0d copies queued for port %0d, %0d free cells", queued, Eg, v);
  check(queued > 40 && v < free0 - 300, "the copies for the port hold cells");

  // a long frame being received on Eg when the reset starts
  send(Eg, frame(other, mac('h0200, 'h0000_0e00), -1, -1, 1522));
  repeat (2) @(posedge clk);
  idle(300);
  tx_reset_window[Eg] = 1'b1;
  m_port_optional(Eg);
  m_inflight_optional();
  wr(GFT_PORT_BASE(Eg) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  apb_sync();

  // every read of IN_RESET as 1 must be followed by a read of every cell free
  polls = 0;
  late = 0;
  st = 0;
  for (int i = 0; i < 400; i++) begin
    rd_raw(GFT_PORT_BASE(Eg) + GFT_PORT_STATUS, st, err);
    rd_raw(GFT_SW_FREE_CELLS, free_now, err);
    if (!err && st[0]) begin
      if (free_now != free0) late++;
      break;
    end
    polls++;
  end
  $display("tb_top: IN_RESET read as 1 after %0d reads of 0, free cells then %0d of %0d", polls, free_now, free0);
  check(st[0] == 1'b1, "IN_RESET reads 1 after the soft reset");
  check(late == 0, $sformatf("IN_RESET reads 1 while %0d cells are still held", free0 - free_now));
  rd_raw(GFT_PORT_BASE(Eg) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SOFT_RESET)), v, err);
  // the queued copies and the frame being received
  check(!err && int'(v) == queued + 1, $sformatf("port %0d counts %0d drops for the reset, expected %0d", Eg, v,
                                                 queued + 1));

  // the port works again after the release
  wr(GFT_PORT_BASE(Eg) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(2000);
  tx_reset_window[Eg] = 1'b0;
  send(Eg, frame(other, mac('h0200, 'h0000_0e01), -1, -1, 200));
  drain(20000);
  // no cell may stay held once the gates of Eg have opened
  wait_ptp(longint'(swap_ns) + 400000 + 2000);
  drain(20000);
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && v == free0, $sformatf("%0d free cells at the end", v));
endtask

// ------------------------------------------------------------------
// Resets released from time zero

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

// ------------------------------------------------------------------
// Power-on reset: rst_n and presetn low from time zero with the clocks running, so that no
// reset flop sees a falling edge

bit power_on_low = 1'b0;
int power_on_falls = 0;

initial power_on_low = rst_n === 1'b0 && presetn === 1'b0;
always @(negedge rst_n) power_on_falls++;

task automatic t_reset_power_on();
  longint dmac;
  int unsigned v;
  bit err;
  int out;
  check(power_on_low && power_on_falls == 0, $sformatf(
        "both resets low from time zero, %0d falling edges of rst_n", power_on_falls));
  check(cyc_rst > 0 && cyc_rst < 20, $sformatf("rst_n released at cycle %0d", cyc_rst));
  bring_up();
  basic_setup();
  out = NP - 1;

  // add an FDB entry right after the VLAN row of the set-up, then read the row back
  $display("tb_top: reset_power_on: table accesses from cycle %0d after the release", cyc - cyc_rst);
  dmac = mac('h0200, 'h0000_cb01);
  fdb_add(dmac, 1, 1 << out, 1'b1);
  tbl_cmd(GFT_TBL_VLAN, GFT_OP_READ, 1);
  rdc(GFT_TBL_DATA(0));
  rdc(GFT_TBL_DATA(1));
  apb_sync();

  // send a frame through both tables
  send(0, frame(dmac, mac('h0200, 'h0000_cb00), -1, -1, 200));
  drain(20000);
  rd_raw(GFT_TBL_STATUS, v, err);
  check(!err && v == 0, $sformatf("TBL_STATUS %0h after the accesses", v));
endtask

// ------------------------------------------------------------------
// Soft reset with copies queued and picked behind a long frame on the wire

int unsigned picked_victims = 0;
// Delay from each SOFT_RESET write to its Error word, to aim the next write
longint picked_latencies[$];

// Read the 15 drop counters of port p
task automatic read_drops(input int p, output longint drops[16]);
  drops[0] = 0;
  for (int r = 1; r <= 15; r++) read_raw_counter(p, GFT_CNT_DROP(r), drops[r]);
endtask

// Compare every listed counter of every port with the model, except DropSoftReset of the ports
// that this test resets, which each round checks by its own step.
function automatic void picked_counters_against_model();
  for (int p = 0; p <= NP; p++)
    for (int k = 0; k < 32; k++) begin
      if ((k >= 4 && k <= 8) || k == 15 || k == 16) continue;
      if (k == GFT_CNT_DROP(GFT_DROP_SOFT_RESET) && p < NP && picked_victims[p]) continue;
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
    end
endfunction

// One round on port p: a 1,500-byte frame on the wire, three tagged copies queued behind it, and
// SOFT_RESET written so that the frame is cut about lead ns before its end.
task automatic picked_round(input int p, input int round, input int lead, input bit late);
  longint dmac, drops_before[16], drops_after[16], sfd_cyc, t_sfd, t_end, t_push, t_cut, latency;
  int src, long_id, frames_before, aborts_before, achieved;
  int unsigned v;
  bit err, cut;
  string aim;
  dmac = mac('h0200, 'h0000_ce00 + p);
  src = (p + 1) % NP;
  read_drops(p, drops_before);
  frames_before = tx_frames[p];
  aborts_before = tx_aborts[p];

  // send the long frame and wait for its Start on p
  sfd_cyc = tx_sfd_cyc[p];
  long_id = frame(dmac, mac('h0200, 'h0000_cf00 + round), -1, -1, 1500);
  send(src, long_id);
  for (int i = 0; i < 4000 && tx_sfd_cyc[p] == sfd_cyc; i++) @(posedge clk);
  check(tx_sfd_cyc[p] != sfd_cyc, $sformatf("round %0d: the long frame starts on port %0d", round, p));
  t_sfd = tx_sfd_ptp[p];
  t_end = t_sfd + 8 * m_frame_len(long_id);

  // queue three tagged copies behind it
  for (int i = 0; i < 3; i++) begin
    int from, len, pcp;
    from = (p + 1 + i % (NP - 1)) % NP;
    len = rnd(64, 100);
    pcp = rnd(0, 7);
    send(from, frame(dmac, mac('h0200, 'h0000_d000 + 4 * round + i), vtag(pcp, 1), -1, len));
    $display("tb_top: reset_drops_picked: round %0d: copy %0d of %0d bytes, PCP %0d, from port %0d", round, i, len,
             pcp, from);
  end
  while (1) begin
    bit busy;
    busy = 1'b0;
    for (int q = 0; q < NP; q++) busy |= rx_busy[q];
    if (!busy) break;
    @(posedge clk);
  end
  idle(200);
  check(m_outstanding(p) == 4, $sformatf("round %0d: the model holds %0d copies for port %0d, 4 expected", round,
                                         m_outstanding(p), p));

  // write SOFT_RESET so that the cut comes lead ns before the end
  // The first write of the test has no measured delay, so 250 ns is taken and its round is early.
  latency = 250;
  if (picked_latencies.size() > 0) begin
    latency = 0;
    foreach (picked_latencies[i]) latency += picked_latencies[i];
    latency /= picked_latencies.size();
  end
  t_push = t_end - lead - latency;
  check(t_push > longint'(ptp_ns) + 100, $sformatf("round %0d: the write can still be placed", round));
  apb_sync();
  wait_ptp(t_push);
  check(tx_in_frame[p], $sformatf("round %0d: the long frame is on the wire at the write", round));
  tx_reset_window[p] = 1'b1;
  m_port_optional(p);
  t_push = longint'(ptp_ns);
  wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);

  // wait for the Error word or the end of the frame
  for (int i = 0; i < 2000 && tx_aborts[p] == aborts_before && tx_frames[p] == frames_before; i++)
    @(posedge clk);
  t_cut = longint'(ptp_ns);
  cut = tx_aborts[p] == aborts_before + 1 && tx_frames[p] == frames_before;
  achieved = int'(t_end - t_cut);
  if (late) aim = "late";
  else aim = "early";
  if (cut) picked_latencies.push_back(t_cut - t_push);
  $display("tb_top: reset_drops_picked: round %0d port %0d: cut %0d ns before the end, aimed at %0d ns (%s), %s",
           round, p, achieved, lead, aim, $sformatf("%0d ns after the write began", t_cut - t_push));
  check(cut, $sformatf("round %0d: the long frame on port %0d ends with an Error word", round, p));
  if (late)
    check(achieved >= 50 && achieved <= 250, $sformatf(
          "round %0d: the cut comes %0d ns before the end, within 50 to 250 ns", round, achieved));
  else check(achieved > 250, $sformatf("round %0d: the cut comes %0d ns before the end, over 250 ns", round, achieved));

  // wait for IN_RESET
  apb_sync();
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(p) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], $sformatf("round %0d: port %0d reports IN_RESET", round, p));
  idle(400);

  // release, and look for any of the copies
  m_inflight_optional();
  wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(2000);
  tx_reset_window[p] = 1'b0;
  check(tx_frames[p] == frames_before, $sformatf("round %0d: %0d frames left port %0d after the reset, none expected",
                                                 round, tx_frames[p] - frames_before, p));

  // a new frame through the port
  send(src, frame(dmac, mac('h0200, 'h0000_cf80 + round), -1, -1, 200));
  drain(20000);
  check(tx_frames[p] == frames_before + 1, $sformatf("round %0d: %0d frames left port %0d, only the new frame expected",
                                                     round, tx_frames[p] - frames_before, p));

  // DropSoftReset counts the three copies, and no other drop counter of p moves
  read_drops(p, drops_after);
  $display("tb_top: reset_drops_picked: round %0d port %0d: DropSoftReset moved by %0d, 3 expected", round, p,
           drops_after[GFT_DROP_SOFT_RESET] - drops_before[GFT_DROP_SOFT_RESET]);
  check(drops_after[GFT_DROP_SOFT_RESET] - drops_before[GFT_DROP_SOFT_RESET] == 3, $sformatf(
        "round %0d (cut %0d ns before the end): DropSoftReset of port %0d moved by %0d, 3 expected", round, achieved, p,
        drops_after[GFT_DROP_SOFT_RESET] - drops_before[GFT_DROP_SOFT_RESET]));
  for (int r = 1; r <= 15; r++)
    if (r != GFT_DROP_SOFT_RESET)
      check(drops_after[r] == drops_before[r], $sformatf("round %0d: drop counter %0d of port %0d moved by %0d", round,
                                                         r, p, drops_after[r] - drops_before[r]));
  m_drop_add(p, GFT_DROP_SOFT_RESET, 3);

  // every other counter as the model has it
  picked_counters_against_model();
  apb_sync();
endtask

// Each round on two ports cuts a 1,500-byte frame with a soft reset while three tagged copies
// wait behind it. Late rounds cut it 50 to 250 ns before its end, when the next copy is likely
// picked, and early rounds aim at 700 to 1,200 ns before it. The moment is taken at the Error
// word on the wire, and the write is aimed from the delay of the writes before it.
task automatic t_reset_drops_picked();
  int victims[2];
  int round;
  bring_up();
  basic_setup();

  // Mix in a draw from the simulator's seed, kept so that seed 1 draws as before
  seed += int'($urandom_range(0, 9999));
  $display("tb_top: reset_drops_picked: stimulus seed %0d", seed);
  victims[0] = 1;
  victims[1] = NP - 1;
  foreach (victims[i]) begin
    picked_victims[victims[i]] = 1'b1;
    fdb_add(mac('h0200, 'h0000_ce00 + victims[i]), 1, 1 << victims[i], 1'b1);
  end
  apb_sync();

  round = 0;
  foreach (victims[i])
    for (int k = 0; k < 6; k++) begin
      bit late;
      int lead;
      late = k >= 1 && k <= 4;
      lead = late ? 110 + 30 * (k - 1) + rnd(-8, 8) : rnd(700, 1200);
      picked_round(victims[i], round, lead, late);
      round++;
    end
endtask

// ------------------------------------------------------------------
// Soft reset swept over one moment of a frame's way to the wire

localparam int SweepHalf = 20;

// Wire events of the swept port
localparam int EvExpress = 0;
localparam int EvFirst = 1;
localparam int EvContinuation = 2;
localparam int EvTerminate = 3;
localparam int EvExpressCut = 4;
localparam int EvPreemptableCut = 5;
localparam int EvDelimiterCut = 6;

int sweep_port = -1;
int sweep_state = 0;
int sweep_kind = 0;
int sweep_event_kind[$];
longint sweep_event_cyc[$];

// Cycles from the first cycle of a SOFT_RESET write to its Error word on the wire
longint sweep_latencies[$];
longint sweep_latency_min = 0;
longint sweep_latency_max = 0;
longint sweep_latency_mean = 0;

// Counts of the step in progress, read before its frames
longint sweep_tx_before;
longint sweep_drops_before[16];
longint sweep_source_drops_before[$];
int sweep_sources[$];
int sweep_monitor_before;
longint sweep_model_tx_before;
longint sweep_write_cyc;
// Cycle at which the gate's Error word is due, from the step's reference
longint sweep_gate_cut_cyc;

function automatic string sweep_event_name(input int kind);
  case (kind)
    EvExpress: return "E";
    EvFirst: return "S";
    EvContinuation: return "C";
    EvTerminate: return "T";
    EvExpressCut: return "e";
    EvPreemptableCut: return "s";
    default: return "d";
  endcase
endfunction

function automatic void sweep_note(input int kind);
  sweep_event_kind.push_back(kind);
  sweep_event_cyc.push_back(cyc);
endfunction

// Decode the swept port's words on their own, so that a step sees every Start, delimiter and end
always @(posedge clk) begin
  if (sweep_port >= 0 && rst_n && tx_valid[sweep_port] === 1'b1) begin
    logic [31:0] d;
    logic [3:0] c;
    int f;
    d = tx_data[sweep_port];
    c = tx_ctrl[sweep_port];
    case (sweep_state)
      0: if (c == 4'h1 && d == 32'h5555_55fb) sweep_state = 1;
      1: begin
        if (c == 4'hf && d == 32'hfefe_fefe) begin
          sweep_note(EvDelimiterCut);
          sweep_state = 0;
        end else if (c == 4'h0) begin
          if (d[31:24] == 8'hd5) sweep_kind = EvExpress;
          else if (mm_smd_kind(d[31:24], f) == 2) sweep_kind = EvFirst;
          else sweep_kind = EvContinuation;
          sweep_note(sweep_kind);
          sweep_state = 2;
        end else sweep_state = 0;
      end
      default: begin
        if (c == 4'hf && d == 32'hfefe_fefe) begin
          sweep_note(sweep_kind == EvExpress ? EvExpressCut : EvPreemptableCut);
          sweep_state = 0;
        end else
          for (int k = 0; k < 4; k++)
            if (c[k] && d[8*k+:8] == 8'hfd) begin
              sweep_note(EvTerminate);
              sweep_state = 0;
            end
      end
    endcase
  end
end

// First cycle of the kind of event, the n-th one counted from 0, at or after cycle from (-1: none)
function automatic longint sweep_find(input int kind, input longint from = 0, input int n = 0);
  foreach (sweep_event_kind[i])
    if (sweep_event_kind[i] == kind && sweep_event_cyc[i] >= from) begin
      if (n == 0) return sweep_event_cyc[i];
      n--;
    end
  return -1;
endfunction

// A cycle a multiple of 64 cycles ahead, so that every receive model is at the same pacing phase
function automatic longint sweep_base();
  return ((cyc + 300) / 64 + 1) * 64;
endfunction

// Write SOFT_RESET of p so that its first cycle is at cycle at, and note the cycle it began
task automatic sweep_fire(input int p, input longint at);
  check(at > cyc + 1, $sformatf("port %0d: the reset write at cycle %0d can still be placed", p, at));
  while (cyc < at - 1) @(posedge clk);
  tx_reset_window[p] = 1'b1;
  wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  apb_sync();
  sweep_write_cyc = apb_c0;
endtask

// Wait for IN_RESET, then release the port and let any stray copy show
task automatic sweep_release(input int p);
  int unsigned v;
  bit err;
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(p) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], $sformatf("port %0d reports IN_RESET", p));
  if (CFG.merge_mask[p]) mm_port_restart(p);
  m_inflight_optional();

  // Release at one phase of the 64-cycle pacing pattern, where pclk has one phase too, because
  // the transmit pacing of p restarts at the release and moves the start of the next frames.
  while (cyc % 64 != 63) @(posedge clk);
  wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(600);
  tx_reset_window[p] = 1'b0;
endtask

// Measure the delay from a SOFT_RESET write to its Error word, with a 1,000-byte express frame on
// the wire
task automatic sweep_measure(input int p, input int src, input longint dmac, input string name);
  longint total;
  sweep_port = p;
  for (int i = 0; i < 6; i++) begin
    longint c_cut;
    sweep_event_kind.delete();
    sweep_event_cyc.delete();
    send(src, frame(dmac, mac('h0200, 'h0000_e700 + i), vtag(7, 1), -1, 1000));
    wait_on_wire(p);
    idle(60 + 5 * i);
    sweep_fire(p, cyc + 3);
    idle(200);
    c_cut = sweep_find(EvExpressCut, sweep_write_cyc);
    check(c_cut > 0, $sformatf("%s: the frame on the wire of port %0d ends with an Error word", name, p));
    if (c_cut > 0) sweep_latencies.push_back(c_cut - sweep_write_cyc);
    sweep_release(p);
  end
  sweep_latency_min = 1 << 30;
  sweep_latency_max = 0;
  total = 0;
  foreach (sweep_latencies[i]) begin
    total += sweep_latencies[i];
    if (sweep_latencies[i] < sweep_latency_min) sweep_latency_min = sweep_latencies[i];
    if (sweep_latencies[i] > sweep_latency_max) sweep_latency_max = sweep_latencies[i];
  end
  sweep_latency_mean = sweep_latencies.size() > 0 ? total / sweep_latencies.size() : 12;
  $display("tb_top: %s: write to Error word %0d to %0d cycles, mean %0d", name, sweep_latency_min, sweep_latency_max,
           sweep_latency_mean);
endtask

// Read the counts that a step compares: TX_FRAMES and the drops of p, and the drops of the sources
task automatic sweep_read(input int p, output longint tx, output longint drops[16],
                          output longint source_drops[$]);
  read_raw_counter(p, GFT_CNT_TX_FRAMES, tx);
  read_drops(p, drops);
  source_drops.delete();
  foreach (sweep_sources[i])
    for (int r = 1; r <= 15; r++) begin
      longint v;
      read_raw_counter(sweep_sources[i], GFT_CNT_DROP(r), v);
      source_drops.push_back(v);
    end
endtask

// Open a step on p: clear the events and read the counts
task automatic sweep_open(input int p, input int sources[$]);
  sweep_port = p;
  sweep_sources = sources;
  sweep_read(p, sweep_tx_before, sweep_drops_before, sweep_source_drops_before);
  sweep_event_kind.delete();
  sweep_event_cyc.delete();
  sweep_state = 0;
  sweep_monitor_before = tx_frames[p];
  sweep_model_tx_before = m_counter(p, GFT_CNT_TX_FRAMES);
  rx_past_writes = 1'b1;
endtask

// Close a step whose reset was written at sweep_write_cyc, with n frames sent to p. Every frame
// must have left whole once and be counted in TX_FRAMES, or be the frame being sent at the reset
// (cut on the wire, or a preemptable frame left suspended) and be counted nowhere, or be counted
// once as a drop. With gate_cuts set, an express frame may also have been ended early by its gate
// before the reset, and is then held and must count as DropSoftReset. An Error word within the
// spread of the write's delay that is not ahead of the gate's may come from either.
task automatic sweep_close(input int p, input string name, input int step, input int n, input bit gate_cuts,
                           input longint dmac, input int src);
  longint tx, drops[16], source_drops[$], first, last;
  int whole_express, express_cut, gate_held, ambiguous, first_mpackets, delimiter_cuts, whole, whole_late;
  int preemptable_whole, open_preemptable, x_low, x_high, dropped, other_drops;
  string seen;

  // let every frame of the set end its reception inside the reset
  while (1) begin
    bit busy;
    busy = 1'b0;
    foreach (sweep_sources[i]) busy |= rx_busy[sweep_sources[i]];
    if (!busy) break;
    @(posedge clk);
  end
  idle(300);
  sweep_release(p);
  whole = tx_frames[p] - sweep_monitor_before;

  // sort the events of the step
  whole_express = 0;
  express_cut = 0;
  gate_held = 0;
  ambiguous = 0;
  first_mpackets = 0;
  delimiter_cuts = 0;
  whole_late = 0;
  seen = "";
  first = sweep_write_cyc + sweep_latency_min - 2;
  last = sweep_write_cyc + sweep_latency_max + 2;
  foreach (sweep_event_kind[i]) begin
    longint c;
    c = sweep_event_cyc[i];
    seen = {seen, $sformatf(" %s@%0d", sweep_event_name(sweep_event_kind[i]), c - sweep_write_cyc)};
    if (sweep_event_kind[i] <= EvContinuation && c > last + 8) whole_late++;
    case (sweep_event_kind[i])
      EvFirst: first_mpackets++;
      EvTerminate: if (i > 0 && sweep_event_kind[i-1] == EvExpress) whole_express++;
      EvExpressCut:
      if (gate_cuts && c < first) gate_held++;
      else if (gate_cuts && c <= last && c >= sweep_gate_cut_cyc - 2) ambiguous++;
      else begin
        express_cut++;
        check(c >= first, $sformatf("%s step %0d: an express frame on port %0d was cut %0d cycles before the reset",
                                    name, step, p, first - c));
      end
      EvDelimiterCut: delimiter_cuts++;
      default: ;
    endcase
  end
  preemptable_whole = whole - whole_express;
  open_preemptable = first_mpackets - preemptable_whole;
  check(preemptable_whole >= 0 && open_preemptable >= 0, $sformatf(
        "%s step %0d: %0d whole frames on port %0d against %0d express and %0d first mPackets", name, step, whole, p,
        whole_express, first_mpackets));

  // frames being sent at the reset, counted nowhere
  // An Error word in place of a delimiter may end a continuation of a frame already counted here.
  x_low = express_cut + open_preemptable;
  x_high = x_low + delimiter_cuts + ambiguous;

  // read the counts
  sweep_read(p, tx, drops, source_drops);
  dropped = 0;
  other_drops = 0;
  for (int r = 1; r <= 15; r++) begin
    if (r == GFT_DROP_SOFT_RESET) dropped += drops[r] - sweep_drops_before[r];
    else other_drops += drops[r] - sweep_drops_before[r];
  end
  foreach (source_drops[i])
    if (source_drops[i] != sweep_source_drops_before[i]) begin
      dropped += source_drops[i] - sweep_source_drops_before[i];
      seen = {seen, $sformatf(" (reason %0d +%0d at port %0d)", i % 15 + 1, source_drops[i] - sweep_source_drops_before[i],
                              sweep_sources[i/15])};
    end
  if (gate_cuts)
    seen = {seen, $sformatf(" (gate's Error word due at %0d, %0d held)", sweep_gate_cut_cyc - sweep_write_cyc,
                            gate_held)};
  $display("tb_top: %s: step %0d: write at cycle %0d, whole %0d, being sent %0d to %0d, drops %0d (DropSoftReset %0d), TX_FRAMES +%0d, events%s",
           name, step, sweep_write_cyc, whole, x_low, x_high, dropped,
           drops[GFT_DROP_SOFT_RESET] - sweep_drops_before[GFT_DROP_SOFT_RESET], tx - sweep_tx_before, seen);

  // every frame once
  check(whole_late == 0, $sformatf("%s step %0d: %0d mPackets or frames started on port %0d after the reset", name,
                                   step, whole_late, p));
  check(tx - sweep_tx_before == whole, $sformatf("%s step %0d: TX_FRAMES of port %0d moved by %0d, %0d frames left whole",
                                                 name, step, p, tx - sweep_tx_before, whole));
  check(dropped >= n - whole - x_high && dropped <= n - whole - x_low, $sformatf(
        "%s step %0d: %0d drops for %0d frames to port %0d, %0d left whole and %0d to %0d were being sent, so %0d to %0d expected",
        name, step, dropped, n, p, whole, x_low, x_high, n - whole - x_high, n - whole - x_low));
  check(other_drops == 0, $sformatf("%s step %0d: %0d drops of other reasons at port %0d", name, step, other_drops, p));
  check(tx - sweep_tx_before == m_counter(p, GFT_CNT_TX_FRAMES) - sweep_model_tx_before, $sformatf(
        "%s step %0d: TX_FRAMES of port %0d moved by %0d, the model's by %0d", name, step, p, tx - sweep_tx_before,
        m_counter(p, GFT_CNT_TX_FRAMES) - sweep_model_tx_before));
  m_drop_add(p, GFT_DROP_SOFT_RESET, int'(drops[GFT_DROP_SOFT_RESET] - sweep_drops_before[GFT_DROP_SOFT_RESET]));
  apb_sync();

  // a new frame through the port
  whole = tx_frames[p];
  send(src, frame(dmac, mac('h0200, 'h0000_e800 + step), -1, -1, 64));
  for (int i = 0; i < 4000 && tx_frames[p] == whole; i++) @(posedge clk);
  check(tx_frames[p] == whole + 1, $sformatf("%s step %0d: a new frame leaves port %0d after the release", name, step,
                                             p));
  idle(200);
  rx_past_writes = 1'b0;
endtask

// Send the frame set of a sweep from base and return how many frames go to p
task automatic sweep_send(input string name, input int p, input longint base, input longint dmac, output int n);
  int s1, s2, s3;
  s1 = (p + 1) % NP;
  s2 = (p + 2) % NP;
  s3 = (p + 3) % NP;
  n = 2;
  case (name)
    "reset_sweep_pe_start": begin
      send(s1, frame(dmac, mac('h0200, 'h0000_e901), -1, -1, 64), 0, base);
      send(s2, frame(dmac, mac('h0200, 'h0000_e902), -1, -1, 100), 0, base + 150);
    end
    "reset_sweep_pe_behind": begin
      send(s3, frame(dmac, mac('h0200, 'h0000_e900), vtag(7, 1), -1, 64), 0, base);
      send(s1, frame(dmac, mac('h0200, 'h0000_e901), -1, -1, 64), 0, base + 40);
      send(s2, frame(dmac, mac('h0200, 'h0000_e902), -1, -1, 100), 0, base + 150);
      n = 3;
    end
    "reset_sweep_suspended": begin
      longint from;
      send(s1, frame(dmac, mac('h0200, 'h0000_e911), -1, -1, 1500), 0, base);
      for (int i = 0; i < 6000 && sweep_find(EvFirst, base) < 0; i++) @(posedge clk);
      check(sweep_find(EvFirst, base) > 0, $sformatf("%s: the long frame starts on port %0d", name, p));

      // the express frame and a frame queued behind, once the long frame is on the wire
      from = (cyc / 64 + 2) * 64;
      send(s2, frame(dmac, mac('h0200, 'h0000_e912), vtag(7, 1), -1, 100), 0, from);
      send(s3, frame(dmac, mac('h0200, 'h0000_e913), -1, -1, 100), 0, from + 64);
      n = 3;
    end
    "reset_sweep_ct_claim": begin
      send(s1, frame(dmac, mac('h0200, 'h0000_e921), vtag(7, 1), -1, 300), 0, base);
      send(s2, frame(dmac, mac('h0200, 'h0000_e922), vtag(7, 1), -1, 100), 0, base + 200);
    end
    "reset_sweep_gate_end": begin
      longint sfd, close;
      sfd = tx_sfd_cyc[p];
      send(s1, frame(dmac, mac('h0200, 'h0000_e931), -1, -1, 1522), 0, base);
      send(s2, frame(dmac, mac('h0200, 'h0000_e932), -1, -1, 200), 0, base + 1100);
      for (int i = 0; i < 4000 && tx_sfd_cyc[p] == sfd; i++) @(posedge clk);
      check(tx_sfd_cyc[p] != sfd, $sformatf("%s: the long frame starts on port %0d", name, p));

      // close class 0 for 3 us from 5 us after the delimiter
      close = tx_sfd_ptp[p] + 5000;
      gcl_write(p, 0, 'hfe, 3000, OpSet);
      gcl_write(p, -1, 'hff, 100000000, OpSet);
      gcl_commit(p, 2, close, 100003000, 0);
      apb_sync();
    end
    default: begin
      send(s1, frame(dmac, mac('h0200, 'h0000_e941), -1, -1, 200), 0, base);
      send(s2, frame(dmac, mac('h0200, 'h0000_e942), -1, -1, 100), 0, base + 180);
    end
  endcase
endtask

// Sweep the first cycle of the reset's Error word over the moment of the n-th event of the kind,
// from 20 cycles before it to 20 after. The write is aimed from the measured delay of the write
// and from an earlier event of the same step (the base of the step when reference is -1).
task automatic sweep_run(input string name, input int p, input int kind, input int nth, input int reference,
                         input int reference_nth, input bit gate_cuts);
  longint dmac, base, at, from;
  int sources[$], n;
  dmac = mac('h0200, 'h0000_e600 + p);
  for (int i = 1; i <= 3 && i < NP; i++) sources.push_back((p + i) % NP);
  fdb_add(dmac, 1, 1 << p, 1'b1);
  apb_sync();
  max_cycles = cyc + 60000 + (2 * SweepHalf + 1) * 8000;
  sweep_measure(p, sources[0], dmac, name);

  // find the moment with the frame set alone
  sweep_open(p, sources);
  base = sweep_base();
  sweep_send(name, p, base, dmac, n);
  for (int i = 0; i < 6000 && sweep_find(kind, base, nth) < 0; i++) @(posedge clk);
  at = sweep_find(kind, base, nth);
  from = reference < 0 ? base : sweep_find(reference, base, reference_nth);
  check(at > 0 && from > 0, $sformatf("%s: the events of the sweep happen on port %0d without a reset", name, p));
  at -= from;
  $display("tb_top: %s: event %0d cycles after its reference, first data word in at %0d, events from the base with no reset:",
           name, at, rx_data_cyc[sources[0]] - base);
  foreach (sweep_event_kind[i])
    $display("tb_top: %s:   %s at %0d", name, sweep_event_name(sweep_event_kind[i]), sweep_event_cyc[i] - base);
  if (gate_cuts) gcl_wait_swap(p);
  drain(40000);
  rx_past_writes = 1'b0;

  // one frame set a step
  for (int k = -SweepHalf; k <= SweepHalf; k++) begin
    sweep_open(p, sources);
    base = sweep_base();
    sweep_send(name, p, base, dmac, n);
    from = base;
    if (reference >= 0) begin
      for (int i = 0; i < 6000 && sweep_find(reference, base, reference_nth) < 0; i++) @(posedge clk);
      from = sweep_find(reference, base, reference_nth);
      check(from > 0, $sformatf("%s step %0d: the reference event happens on port %0d", name, k, p));
    end
    sweep_gate_cut_cyc = from + at;
    sweep_fire(p, from + at + k - sweep_latency_mean);
    idle(100);
    if (gate_cuts) gcl_wait_swap(p);
    sweep_close(p, name, k, n, gate_cuts, dmac, sources[0]);
  end
  sweep_port = -1;
endtask

// A 64-byte preemptable frame on an idle merge-capable port, reset from 20 cycles before its
// delimiter to 20 after, so across its first word reaching the MAC (the frame has no Start yet)
// and its end reported by the merge sublayer before the MAC starts it. A second preemptable frame
// is queued behind it. With behind set, the frame follows a 64-byte express frame at the
// minimum gap, and the sweep is aimed from the express delimiter.
task automatic t_reset_sweep_pe_start(input bit behind);
  int p;
  bring_up();
  basic_setup();
  p = 1;
  check(CFG.merge_mask[p], "the swept port is merge capable");
  preempt_cfg(p, 1 << (NC - 1), 64);
  mm_set_min_frag(p, 64);
  if (behind) sweep_run("reset_sweep_pe_behind", p, EvFirst, 0, EvExpress, 0, 1'b0);
  else sweep_run("reset_sweep_pe_start", p, EvFirst, 0, -1, 0, 1'b0);
  check(mm_errors() == 0, "mPacket checks");
endtask

// A 1,500-byte preemptable frame split by a 100-byte express frame, reset from 20 cycles before
// the express delimiter to 20 after, with a preemptable frame queued. The suspended frame is
// released with the express frame without a drop count (Ending a frame early), so both count as
// being sent.
task automatic t_reset_sweep_suspended();
  int p;
  bring_up();
  basic_setup();
  p = 1;
  check(CFG.merge_mask[p], "the swept port is merge capable");
  preempt_cfg(p, 1 << (NC - 1), 64);
  mm_set_min_frag(p, 64);
  sweep_run("reset_sweep_suspended", p, EvExpress, 0, EvFirst, 0, 1'b0);
  check(mm_errors() == 0, "mPacket checks");
endtask

// A 300-byte frame of a cut-through class to an idle port, reset from 20 cycles before the copy's
// delimiter to 20 after, with a second frame of the class stored behind it. A reset that reaches
// the classification first leaves the frame no destination, and the specification then counts it
// as DropNoDest at its ingress, which the step accepts in place of DropSoftReset.
task automatic t_reset_sweep_ct_claim();
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));
  sweep_run("reset_sweep_ct_claim", Eg, EvExpress, 0, -1, 0, 1'b0);
endtask

// A 1,522-byte class 0 frame ended early by a late swap that closes class 0 for 3 us, reset from
// 20 cycles before the gate's Error word to 20 after, with a class 0 frame queued. A frame ended
// by its gate is held for its resend and must count as DropSoftReset. The specification does not
// order a close and a reset that take effect within the spread of the write's delay, so an
// Error word inside that spread may end either the frame being sent or a frame held.
task automatic t_reset_sweep_gate_end();
  bring_up();
  basic_setup();
  gcl_write(Eg, 0, 'hff, 50000, OpSet);
  apb_sync();
  gcl_commit(Eg, 1, longint'(ptp_ns) + 8000, 50000, 0);
  gcl_wait_swap(Eg);
  sweep_run("reset_sweep_gate_end", Eg, EvExpressCut, 0, EvExpress, 0, 1'b1);
endtask

// A 200-byte frame with a 100-byte frame queued behind it, reset from 20 cycles before its
// Terminate to 20 after. A Terminate that leaves before the Error word is a frame sent whole,
// however late its end reaches the statistics.
task automatic t_reset_sweep_frame_end();
  bring_up();
  basic_setup();
  sweep_run("reset_sweep_frame_end", 1, EvTerminate, 0, EvExpress, 0, 1'b0);
endtask
