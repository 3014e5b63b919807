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
