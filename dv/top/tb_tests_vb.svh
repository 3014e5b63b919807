// Top-level tests of recovery, soft reset, trapping, aging, counters, shaper, meters and latent errors

import "DPI-C" function longint m_vb_stat(input int p, input int k);
import "DPI-C" function int m_vb_meter_count(input int stream, input int color);
import "DPI-C" function int m_vb_tx_count(input int p);
import "DPI-C" function void m_vb_tx_entry(input int p, input int i, output int cls, output int len, output longint t);
import "DPI-C" function int m_vb_latent_irq();
import "DPI-C" function void m_vb_latent_irq_clear();
import "DPI-C" function int m_fdb_fill_plan(input longint base, input int stride, input int vid, input int buckets);
import "DPI-C" function longint m_fdb_fill_mac(input int b, input int w);
import "DPI-C" function int m_vb_latent_tests(input int s);
import "DPI-C" function int m_vb_latent_errors(input int s);

// Port statistics block and the interrupt bit of the latent error test
localparam int unsigned VbStatsBase = 'h8000;
localparam int unsigned VbStatsCount = 64;
localparam int unsigned VbIrqFrerLatent = 1 << 2;

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_vb(input string name, output bit known);
  known = 1'b1;
  case (name)
    "frer_rogue_ahead": t_frer_rogue_ahead();
    "frer_late_window": t_frer_late_window();
    "frer_lost_commit": t_frer_lost_commit();
    "frer_three_frames": t_frer_three_frames();
    "reset_port_cells": t_reset_port_cells();
    "ptp_rtag": t_ptp_rtag();
    "fdb_age_full": t_fdb_age_full();
    "counters_mixed": t_counters_mixed(1'b0);
    "counters_stats": t_counters_mixed(1'b1);
    "cbs_rate": t_cbs_rate();
    "cbs_two_classes": t_cbs_two_classes();
    "cbs_gate_hold": t_cbs_gate_hold();
    "cbs_idle_burst": t_cbs_idle_burst();
    "meter_rate": t_meter_rate();
    "meter_burst": t_meter_burst();
    "meter_max_sdu": t_meter_max_sdu();
    "meter_full_load": t_meter_full_load();
    "frer_latent": t_frer_latent();
    "gcl_readback": t_gcl_readback();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// FRER recovery faults

localparam int RecStream = 40;

longint rec_dmac = 0;

// A RECOVER stream on VLAN 1 to port Eg, with the given history length
task automatic recover_setup(input int history);
  bring_up();
  basic_setup();
  rec_dmac = mac('h0200, 'h0000_0a40);
  fdb_add(rec_dmac, 1, 1 << Eg, 1'b1);
  stream_add(RecStream, rec_dmac, 1, 6, GFT_FRER_MODE_RECOVER, history);
  apb_sync();
endtask

function automatic int rec_frame(input int seq, input int len = 64);
  return frame(rec_dmac, mac('h0200, 'h0000_0b00), -1, seq & 'hffff, len);
endfunction

// Send one copy and wait until the port has sent it and the switch has decided it
task automatic rec_alone(input int p, input int seq, input int len = 64);
  apb_sync();
  send(p, rec_frame(seq, len));
  repeat (2) @(posedge clk);
  while (rx_busy[p]) @(posedge clk);
  idle(200);
endtask

// Compare the recovery counters and the FRER drop counters of both paths with the model
task automatic rec_counters();
  longint counters[7];
  frer_stats(RecStream, counters);
  for (int i = 0; i < 2; i++) begin
    int p;
    p = i == 0 ? PathA : PathB;
    rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
    rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  end
  apb_sync();
endtask

// Only numbers behind the window are rogue: numbers at and far past the history length ahead
// restart the window, and a number far behind, one half the sequence space away and a number
// that the restart left behind are rogue
task automatic t_frer_rogue_ahead();
  int history, delivered;
  int numbers[8];
  history = 4;
  numbers = '{100, 100 + history, 100 + history - 1, 100 + history - 1 + 1000, 100 + history, 100 + history - 30000,
              100 + history + 32767, 100 + history + 1};
  recover_setup(history);
  // take-any: 100 becomes R
  rec_alone(PathA, numbers[0]);
  // exactly the history length ahead, then one less
  rec_alone(PathA, numbers[1]);
  rec_alone(PathB, numbers[2]);
  // far ahead, then a number it left behind
  rec_alone(PathA, numbers[3]);
  rec_alone(PathB, numbers[4]);
  // far behind, and the numbers around the wrap of the sequence space
  rec_alone(PathA, numbers[5]);
  rec_alone(PathA, numbers[6]);
  rec_alone(PathB, numbers[7]);
  drain(20000);
  delivered = 0;
  foreach (numbers[i]) begin
    bit first;
    first = 1'b1;
    for (int j = 0; j < i; j++) if ((numbers[j] & 'hffff) == (numbers[i] & 'hffff)) first = 1'b0;
    if (first) delivered += m_frer_delivered(RecStream, numbers[i] & 'hffff);
  end
  check(m_frer_counter(RecStream, GFT_FRER_CNT_ROGUE) == 3, $sformatf(
        "the stimulus makes 3 rogue numbers in the model, seen %0d", m_frer_counter(RecStream, GFT_FRER_CNT_ROGUE)));
  check(delivered == 5, $sformatf("the model delivers %0d numbers, 5 expected of the stimulus", delivered));
  check(tx_frames[Eg] == delivered, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], delivered));
  rec_counters();
endtask

// A long copy of s is still arriving when the other path commits s + L, so at its end s is behind
// the window and must be discarded as rogue
task automatic t_frer_late_window();
  int history;
  longint t0;
  history = 4;
  recover_setup(history);
  rec_alone(PathA, 9);
  apb_sync();
  t0 = cyc + 50;
  send(PathA, rec_frame(10, 1500), 0, t0);
  for (int s = 11; s <= 10 + history; s++) send(PathB, rec_frame(s, 64), 0, t0 + 120);
  drain(20000);
  check(m_frer_delivered(RecStream, 10) == 0, "the model discards number 10");
  check(tx_frames[Eg] == 1 + history, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], 1 + history));
  // the window goes on from the numbers of path B
  rec_alone(PathA, 11 + history);
  rec_counters();
endtask

// Lost counts only numbers that never commit: late numbers inside the window are not lost, a
// number never sent is, and so is a pending number that leaves the window and ends rogue
task automatic t_frer_lost_commit();
  int history;
  longint t0;
  history = 8;
  recover_setup(history);
  rec_alone(PathA, 0);
  rec_alone(PathA, 2);
  rec_alone(PathA, 3);
  // number 1 arrives late on path B, inside the window
  rec_alone(PathB, 1);
  rec_alone(PathA, 4);
  // number 5 is never sent, and the window moves past it
  for (int s = 6; s <= 5 + history + 2; s++) rec_alone(s % 2 ? PathA : PathB, s);
  for (int s = 5 + history + 3; s < 20; s++) rec_alone(PathA, s);
  // number 20 is pending on path A while path B commits 21 to 20 + L
  apb_sync();
  t0 = cyc + 50;
  send(PathA, rec_frame(20, 1500), 0, t0);
  for (int s = 21; s <= 20 + history; s++) send(PathB, rec_frame(s, 64), 0, t0 + 120);
  drain(20000);
  for (int s = 21 + history; s < 21 + 2 * history; s++) rec_alone(PathA, s);
  drain(20000);
  // the L - 1 clear bits behind the first number count as lost when they leave the window
  check(m_frer_counter(RecStream, GFT_FRER_CNT_LOST) == history - 1 + 2, $sformatf(
        "the model counts numbers 5 and 20 lost besides the %0d behind the first, %0d in all", history - 1,
        m_frer_counter(RecStream, GFT_FRER_CNT_LOST)));
  rec_counters();
endtask

// A parked copy of s ends good while the accepted copy of s is still arriving, so its end waits,
// and its context receives two more headers meanwhile. Neither may be dropped.
task automatic t_frer_three_frames();
  int history;
  longint t0;
  history = 8;
  recover_setup(history);
  rec_alone(PathA, 40);
  apb_sync();
  t0 = cyc + 50;
  // accepted copy of 41: long, on path A
  send(PathA, rec_frame(41, 1500), 0, t0);
  // parked copy of 41 and two decisions on path B, all while 41 arrives on path A
  send(PathB, rec_frame(41, 64), 0, t0 + 60);
  send(PathB, rec_frame(42, 64), 0, t0 + 60);
  send(PathB, rec_frame(43, 64), 0, t0 + 60);
  drain(20000);
  check(tx_frames[Eg] == 4, $sformatf("%0d of 4 numbers delivered", tx_frames[Eg]));
  for (int s = 41; s <= 43; s++)
    check(m_frer_delivered(RecStream, s) == 1, $sformatf("the model delivers number %0d once", s));
  // the same with the accepted copy injected by the CPU with long pauses
  inject_pause_cycles = 300;
  inject_pause_every = 40;
  fork
    cpu_inject(rec_frame(44, 600), 0);
    begin
      idle(400);
      send(PathB, rec_frame(44, 64));
      send(PathB, rec_frame(45, 64));
      send(PathB, rec_frame(46, 64));
    end
  join
  inject_pause_every = 0;
  drain(30000);
  check(tx_frames[Eg] == 7, $sformatf("%0d of 7 numbers delivered", tx_frames[Eg]));
  rec_counters();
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
// gPTP behind an R-tag is trapped and stamped

task automatic t_ptp_rtag();
  int tp, o;
  int ids[$];
  bring_up();
  basic_setup(1'b1);
  tp = NP > 3 ? 3 : 1;
  // a RECOVER stream on the gPTP address, which trapping must take precedence over
  stream_add(41, mac('h011b, 'h1900_0000), 1, 5, GFT_FRER_MODE_RECOVER, 4);
  apb_sync();
  for (int i = 0; i < 4; i++) begin
    int id;
    bit with_vlan;
    with_vlan = i % 2;
    id = frame(mac('h011b, 'h1900_0000), mac('h0200, 'h0000_0f00 + i), with_vlan ? vtag(0, 1) : -1, 300 + i, 96,
               16'h88f7);
    o = (with_vlan ? 18 : 14) + 6;
    m_frame_set_byte(id, o, i);
    m_frame_set_byte(id, o + 30, 'h40);
    m_frame_set_byte(id, o + 31, i);
    m_frame_refcs(id);
    ids.push_back(id);
    apb_sync();
    send(tp, id);
    drain(6000);
  end
  check(cpu_frames == 4, $sformatf("%0d of 4 gPTP frames behind an R-tag trapped to the CPU", cpu_frames));
  ts_pop_all(tp, 1'b0);
  // an injected gPTP frame behind an R-tag with the capture bit stamps the transmit FIFO
  cpu_inject(ids[0], GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << tp));
  drain(6000);
  ts_pop_all(tp, 1'b1);
endtask

// ------------------------------------------------------------------
// Aging at its fastest allowed rate over a table filled by learning

// Aging at its fastest setting: a visit every 32 cycles, however small AGE_PERIOD x TICK_DIV
localparam int AgeVisitMin = 32;

// Buckets of the FDB, and the ways of each that learning fills
localparam int FdbBuckets = CFG.fdb_entries / CFG.fdb_ways;
localparam int FdbWays = CFG.fdb_ways;

// Learned address k of the fill plan is way k mod ways of bucket k / ways, learned on port k mod N
function automatic longint fill_mac(input int k);
  return m_fdb_fill_mac(k / FdbWays, k % FdbWays);
endfunction

// Probe learned addresses from the port five above the one that learned them
task automatic age_probes(input int first, input int count, input int step);
  for (int i = first; i < first + count; i++) begin
    int k;
    // way 0 of every bucket is learned whatever static entries share the bucket
    k = ((i * step * 37) % FdbBuckets) * FdbWays;
    send((k + 5) % NP, frame(fill_mac(k), mac('h0200, 'h0000_d000 + i % NP), -1, -1, 64));
  end
endtask

task automatic t_fdb_age_full();
  int n, tried, extra, drops;
  int unsigned v;
  bit err;
  longint t_on, sweep;
  longint dst[NP];
  max_cycles = 700000;
  bring_up();
  basic_setup();
  wr(GFT_SW_TICK, 1);
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_c000 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
  end
  apb_sync();

  // pick every bucket's share of addresses, so that learning alone fills the whole table
  tried = m_fdb_fill_plan(mac('h0600, 'h1000_0000), 7919, 1, FdbBuckets);
  check(tried > 0, $sformatf("addresses found for every way of the %0d buckets (%0d tried)", FdbBuckets, tried));
  if (tried <= 0) return;

  // learn the ways of every bucket with aging off, slowly enough that the learning queue never
  // fills, because the model cannot know its occupancy; a static entry takes one way of its bucket
  n = FdbBuckets * FdbWays;
  t_on = cyc + 100;
  for (int k = 0; k < n; k++)
    send(k % NP, frame(dst[(k + 1) % NP], fill_mac(k), -1, -1, rnd(64, 120)), 0, t_on + (k / NP) * 120);
  drain(400000);
  $display("tb_top: fdb_age_full: %0d learning requests for %0d entries, %0d static", n, CFG.fdb_entries, NP);

  // the table is full, so every further new source is refused and counted
  extra = 8;
  for (int i = 0; i < extra; i++) begin
    longint m;
    m = m_fdb_fill_mac((i * 131) % FdbBuckets, FdbWays);
    send(i % NP, frame(dst[(i + 1) % NP], m, -1, -1, 64), 0, cyc + 20 + i * 120);
  end
  drain(20000);
  // the last way learned in each bucket with a static entry, and every extra address, is refused
  drops = NP + extra;
  rd_raw(GFT_SW_LEARN_DROPS, v, err);
  check(!err && int'(v) == drops, $sformatf("SW_LEARN_DROPS %0d after filling the table, %0d expected", v, drops));
  rdc(GFT_SW_LEARN_DROPS);

  // learning off, so that the probes' own sources are never looked up inside the aging band
  wr(GFT_SW_FWD, (CFG.ct_delay << 8));
  // learned addresses go unicast
  age_probes(0, 8, 7);
  drain(20000);
  // aging on at its fastest setting; within one sweep the entries stay, after two they are gone
  wr(GFT_SW_TICK, (1 << 16) | 1);
  apb_sync();
  t_on = cyc;
  sweep = longint'(AgeVisitMin) * FdbBuckets;
  while (cyc < t_on + sweep / 2) @(posedge clk);
  age_probes(8, 8, 5);
  while (cyc < t_on + 2 * sweep + 400) @(posedge clk);
  age_probes(16, 48, 5);
  drain(100000);
  $display("tb_top: fdb_age_full learned a full table of %0d entries, sweep %0d cycles at the fastest setting",
           CFG.fdb_entries, sweep);
  rdc(GFT_SW_LEARN_DROPS);
endtask

// ------------------------------------------------------------------
// Counters of a mixed run against the model, as 64-bit values

task automatic read_all_counters();
  for (int p = 0; p <= NP; p++)
    for (int k = 0; k < 32; k++) begin
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
    end
  apb_sync();
endtask

task automatic read_all_stats();
  for (int p = 0; p <= NP; p++)
    for (int k = 0; k < VbStatsCount; k++) begin
      rdc(VbStatsBase + 'h200 * p + 8 * k);
      rdc(VbStatsBase + 'h200 * p + 8 * k + 4);
    end
  // a high word read without its low word first returns the counter as it is
  rdc(VbStatsBase + 'h200 * Eg + 8 * 8 + 4);
  apb_sync();
endtask

task automatic t_counters_mixed(input bit stats);
  longint dst[NP];
  longint mc;
  int lens[$];
  bring_up();
  basic_setup(1'b1);
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_e000 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
  end
  mc = mac('h0100, 'h5e00_0001);
  fdb_add(mc, 1, (1 << 1) | (1 << 3) | (1 << Eg), 1'b1);
  // a VLAN without members, for VLAN drops, and a stream with a max SDU
  wr(GFT_PORT_BASE(2) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_INGRESS_FILTER);
  stream_add(42, dst[4 % NP], 1, 2, GFT_FRER_MODE_PASS, 2, 0, 0, 1'b0, 400);
  apb_sync();
  // sizes across every band from 64 to 2,000 bytes
  lens = '{64, 65, 127, 128, 255, 256, 511, 512, 1023, 1024, 1518, 1519, 1522, 1600, 2000};
  for (int i = 0; i < lens.size(); i++)
    for (int p = 0; p < NP; p++)
      send(p, frame(dst[(p + 1 + i % (NP - 1)) % NP], mac('h0200, 'h0000_f000 + p), vtag(i % 8, 1), -1, lens[i]));
  // broadcast and multicast
  for (int p = 0; p < NP; p++) begin
    send(p, frame(mac('hffff, 'hffff_ffff), mac('h0200, 'h0000_f000 + p), -1, -1, 100 + p));
    send(p, frame(mc, mac('h0200, 'h0000_f000 + p), vtag(5, 1), -1, 200 + p));
  end
  drain(100000);
  // errors of each kind: FCS, runt, oversize, code
  begin
    int id;
    id = frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 300);
    m_frame_bad_fcs(id);
    send(1, id);
    send(1, frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 48));
    send(1, frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 2004));
    send(1, frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 200), RxfCode, 0, 20);
    // a fragment and a jabber: runt and oversize with a wrong FCS
    id = frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 40);
    m_frame_bad_fcs(id);
    send(1, id);
    id = frame(dst[0], mac('h0200, 'h0000_f101), -1, -1, 2010);
    m_frame_bad_fcs(id);
    send(1, id);
  end
  // drops: VLAN 0xFFF, the ingress filter, no destination, max SDU
  send(0, frame(dst[1], mac('h0200, 'h0000_f102), vtag(0, 'hfff), -1, 100));
  send(2, frame(dst[1], mac('h0200, 'h0000_f102), vtag(0, 77), -1, 100));
  send(0, frame(dst[0], mac('h0200, 'h0000_f103), -1, -1, 100));
  send(0, frame(dst[4 % NP], mac('h0200, 'h0000_f104), -1, -1, 600));
  // CPU injection and trapping
  cpu_inject(frame(dst[0], mac('h0200, 'h0000_f105), -1, -1, 300), 0);
  send(0, frame(mac('h0180, 'hc200_000e), mac('h0200, 'h0000_f106), -1, -1, 70));
  drain(60000);
  read_all_counters();
  if (stats) begin
    read_all_stats();
    check(m_vb_stat(1, 2) == 1 && m_vb_stat(1, 3) == 1 && m_vb_stat(1, 4) == 1 && m_vb_stat(1, 5) == 1 &&
          m_vb_stat(0, 0) == 1, "the stimulus reaches undersize, fragments, long, jabber and broadcast in the model");
  end
endtask

// ------------------------------------------------------------------
// Credit-based shaper

// The driver call of the specification
function automatic void cbs_cfg(input int port, input int tc, input int unsigned idle_slope_kbps,
                                input int unsigned hi_credit);
  longint slope;
  slope = (longint'(idle_slope_kbps) * 65536 + 500000) / 1000000;
  wr(GFT_PORT_BASE(port) + GFT_CBS_HI_CREDIT(tc), hi_credit);
  wr(GFT_PORT_BASE(port) + GFT_CBS_SLOPE(tc), int'(slope));
endfunction

function automatic int cbs_slope(input int unsigned idle_slope_kbps);
  return int'((longint'(idle_slope_kbps) * 65536 + 500000) / 1000000);
endfunction

// Frames of one class on port p as the model matched them: start time and charge in bytes
longint cbs_t[$];
longint cbs_bytes[$];

task automatic cbs_collect(input int p, input int cls);
  cbs_t.delete();
  cbs_bytes.delete();
  for (int i = 0; i < m_vb_tx_count(p); i++) begin
    int c, len;
    longint t;
    m_vb_tx_entry(p, i, c, len, t);
    if (c == cls) begin
      cbs_t.push_back(t);
      cbs_bytes.push_back((len < 64 ? 64 : len) + 20);
    end
  end
endtask

// Open time of gate cls within [a, b] for a list that repeats every cycle_ns from s0: open from
// the start of each cycle for open_ns
function automatic longint open_time(input longint a, input longint b, input longint s0, input longint cycle_ns,
                                     input longint open_ns);
  longint sum, k0, k1;
  sum = 0;
  if (b <= a) return 0;
  k0 = (a - s0) / cycle_ns - 1;
  k1 = (b - s0) / cycle_ns + 1;
  for (longint k = k0; k <= k1; k++) begin
    longint lo, hi;
    lo = s0 + k * cycle_ns;
    hi = lo + open_ns;
    if (lo < a) lo = a;
    if (hi > b) hi = b;
    if (hi > lo) sum += hi - lo;
  end
  return sum;
endfunction

// The bounds of the specification over the frames collected. The upper bound holds over every
// interval. The lower bound is checked from the second frame to the last, while the class always
// has a frame waiting. With a gate list, only the open time of the class counts, from 16 us before
// the interval so that picks ahead of the first start are covered.
task automatic cbs_bounds(input string what, input int slope, input int hi_credit, input bit lower,
                          input longint s0 = 0, input longint cycle_ns = 0, input longint open_ns = 0);
  longint worst_over, worst_under, total;
  real rate;
  int n;
  n = cbs_t.size();
  check(n >= 10, $sformatf("%s: %0d frames of the shaped class", what, n));
  if (n < 10) return;
  worst_over = -(64'sd1 << 40);
  for (int i = 0; i < n; i++) begin
    longint sum;
    sum = 0;
    for (int j = i; j < n; j++) begin
      longint t, allowed;
      sum += cbs_bytes[j];
      t = cycle_ns > 0 ? open_time(cbs_t[i] - 16000, cbs_t[j], s0, cycle_ns, open_ns) : cbs_t[j] - cbs_t[i];
      allowed = hi_credit + longint'(slope) * t / 524288 + 8192;
      if (sum - allowed > worst_over) worst_over = sum - allowed;
    end
  end
  check(worst_over <= 0, $sformatf("%s: the bytes of an interval exceed the upper bound by %0d", what, worst_over));
  total = 0;
  for (int j = 1; j < n; j++) total += cbs_bytes[j];
  rate = 8.0 * (total - cbs_bytes[n-1]) / real'(cbs_t[n-1] - cbs_t[1]);
  $display("tb_top: %s: %0d frames, %0.1f Mb/s from the second start to the last, idle slope %0.1f Mb/s, largest excess over the upper bound %0d bytes",
           what, n, 1000.0 * rate, 1000.0 * slope / 65536.0, worst_over);
  if (lower) begin
    longint t, need;
    t = cycle_ns > 0 ? open_time(cbs_t[1], cbs_t[n-1], s0, cycle_ns, open_ns) : cbs_t[n-1] - cbs_t[1];
    need = longint'(slope) * t / 524288 - hi_credit - 8192;
    worst_under = need - (total - cbs_bytes[n-1]);
    check(worst_under <= 0, $sformatf("%s: %0d bytes over %0d ns, the lower bound is %0d", what, total - cbs_bytes[n-1],
                                      t, need));
  end
endtask

// One class to port Eg from port src: n frames of len bytes
task automatic class_frames(input int src, input int pcp, input int n, input int len, input longint start = 0);
  for (int i = 0; i < n; i++)
    send(src, frame(gate_dmac, mac('h0200, 'h0000_5100 + src), vtag(pcp, 1), -1, len), 0, start);
endtask

// A shaped class at 200 Mb/s over a long run, with best-effort traffic
task automatic t_cbs_rate();
  int slope;
  gate_setup();
  slope = cbs_slope(200000);
  cbs_cfg(Eg, 5, 200000, 4096);
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(5));
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_HI_CREDIT(5));
  apb_sync();
  class_frames(0, 5, 60, 600);
  class_frames(1, 0, 60, 1000);
  drain(200000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 200 Mb/s", slope, 4096, 1'b1);
endtask

// Two shaped classes and best-effort traffic: the higher one meets both bounds, the lower one the
// upper bound
task automatic t_cbs_two_classes();
  int slope6, slope5;
  gate_setup();
  slope6 = cbs_slope(300000);
  slope5 = cbs_slope(200000);
  cbs_cfg(Eg, 6, 300000, 4096);
  cbs_cfg(Eg, 5, 200000, 6000);
  // an idle slope above 65,536 is refused and leaves the register as it was
  wr(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(4), 65537);
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(4));
  apb_sync();
  class_frames(0, 6, 40, 1000);
  class_frames(1, 5, 40, 1000);
  class_frames(2, 0, 60, 1000);
  drain(200000);
  cbs_collect(Eg, 6);
  cbs_bounds("class 6 at 300 Mb/s", slope6, 4096, 1'b1);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 200 Mb/s", slope5, 6000, 1'b0);
endtask

// The credit is held while the gate of the class is closed, so only its open time earns credit
task automatic t_cbs_gate_hold();
  int slope;
  int unsigned ns;
  bit err;
  longint s0;
  gate_setup();
  slope = cbs_slope(400000);
  cbs_cfg(Eg, 5, 400000, 4096);
  // class 5 open for 40 us of every 200 us, every other class always
  gcl_write(Eg, 0, 'hff, 40000, OpSet);
  gcl_write(Eg, -1, 'hdf, 160000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 20000, 200000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wait_ptp(s0 + 5000);
  max_cycles = 700000;
  class_frames(0, 5, 40, 1000);
  class_frames(1, 0, 40, 1000);
  drain(500000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 400 Mb/s behind a gate open 40 of 200 us", slope, 4096, 1'b1, s0, 200000, 40000);
endtask

// A shaped class waits while two ports keep a higher class busy; its burst afterwards is bounded
// by its high credit
task automatic t_cbs_idle_burst();
  int slope;
  gate_setup();
  slope = cbs_slope(400000);
  cbs_cfg(Eg, 5, 400000, 3000);
  apb_sync();
  class_frames(0, 6, 17, 1500);
  class_frames(2, 6, 17, 1500);
  class_frames(1, 5, 30, 1500, cyc + 800);
  drain(200000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 400 Mb/s after waiting behind class 6", slope, 3000, 1'b0);
endtask

// ------------------------------------------------------------------
// Meters

localparam int MeterStream = 43;

longint meter_dmac = 0;

// A metered stream from port 0 to port Eg
task automatic meter_setup(input int stream, input int unsigned cir_kbps, input int unsigned cbs,
                           input int max_sdu, input int src = 0, input int dst = Eg);
  meter_dmac = mac('h0200, 'h0000_4300 + stream);
  fdb_add(meter_dmac, 1, 1 << dst, 1'b1);
  stream_add(stream, meter_dmac, 1, 3, GFT_FRER_MODE_OFF, 2, 0, 0, 1'b0, max_sdu);
  psfp_meter(stream, cir_kbps, cbs, max_sdu);
  apb_sync();
endtask

function automatic int meter_frame(input int stream, input int len);
  return frame(mac('h0200, 'h0000_4300 + stream), mac('h0200, 'h0000_4400 + stream), -1, -1, len);
endfunction

task automatic meter_counts(input int stream, input int src);
  $display("tb_top: meter %0d: %0d green, %0d yellow, %0d red in the model", stream, m_vb_meter_count(stream, 0),
           m_vb_meter_count(stream, 1), m_vb_meter_count(stream, 2));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_METER)));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_HI(GFT_CNT_DROP(GFT_DROP_METER)));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_MAX_SDU)));
  apb_sync();
endtask

// 1,004-byte frames every 20 us against 100 Mb/s. The first frame finds the bucket full and so loses
// 8 us of fill, and after it the levels stay 125 bytes away from 0 at every header, so the model
// knows every color.
task automatic t_meter_rate();
  longint t0;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 100000, 4225, 1600);
  t0 = cyc + 100;
  for (int i = 0; i < 40; i++) send(0, meter_frame(MeterStream, 1004), 0, t0 + 1600 * i);
  drain(200000);
  check(m_vb_meter_count(MeterStream, 0) >= 10 && m_vb_meter_count(MeterStream, 2) >= 10,
        "the stimulus makes green and red frames in the model");
  check(tx_frames[Eg] == m_vb_meter_count(MeterStream, 0), $sformatf(
        "%0d frames delivered, %0d green in the model", tx_frames[Eg], m_vb_meter_count(MeterStream, 0)));
  meter_counts(MeterStream, 0);
endtask

// A burst after a long idle time finds the bucket full at CBS, never above it. At 20 Mb/s the
// 2 ms between bursts would refill 5,000 bytes without the limit.
task automatic t_meter_burst();
  longint t0;
  max_cycles = 700000;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 20000, 3000, 1600);
  for (int burst = 0; burst < 3; burst++) begin
    int greens;
    greens = m_vb_meter_count(MeterStream, 0);
    apb_sync();
    t0 = cyc + 100;
    for (int i = 0; i < 10; i++) send(0, meter_frame(MeterStream, 604), 0, t0 + 800 * i);
    drain(30000);
    $display("tb_top: meter burst %0d: %0d green in the model", burst, m_vb_meter_count(MeterStream, 0) - greens);
    check(m_vb_meter_count(MeterStream, 0) - greens == 6, "6 green frames in each burst in the model");
    idle(160000);
  end
  meter_counts(MeterStream, 0);
endtask

// A frame over max SDU is green at its header, charged at its end and dropped
task automatic t_meter_max_sdu();
  longint t0;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 10000, 1000, 500);
  t0 = cyc + 100;
  send(0, meter_frame(MeterStream, 704), 0, t0);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 1000);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 2000);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 3000);
  drain(30000);
  check(m_counter(0, GFT_CNT_DROP(GFT_DROP_MAX_SDU)) == 1 && m_vb_meter_count(MeterStream, 2) >= 1,
        "the model drops one frame at max SDU and one or more as red");
  meter_counts(MeterStream, 0);
endtask

// Every port sends at line rate, alternating a frame of its own metered stream and a 1,000-byte
// frame of other traffic, each to the next port. Each meter fills half a metered frame per pair,
// and its CBS is set so that the levels at the headers are half of that fill away from 0, so the
// colors alternate and the model knows every one.
task automatic t_meter_full_load();
  longint t0;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) begin
    longint len, period_ns, fill, cir, cbs;
    len = 600 + 16 * p;
    period_ns = (len + 4 + 20 + 1000 + 20) * 8;
    fill = len / 2;
    cir = (fill * 8 * 1000000 + period_ns / 2) / period_ns;
    cbs = len + fill / 2 - fill * (period_ns - (len + 4) * 8) / period_ns;
    fdb_add(mac('h0200, 'h0000_4500 + p), 1, 1 << ((p + 1) % NP), 1'b1);
    meter_setup(MeterStream + p, int'(cir), int'(cbs), 1600, p, (p + 1) % NP);
  end
  apb_sync();
  t0 = cyc + 100;
  for (int i = 0; i < 30; i++)
    for (int p = 0; p < NP; p++) begin
      send(p, meter_frame(MeterStream + p, 600 + 16 * p + 4), 0, t0);
      send(p, frame(mac('h0200, 'h0000_4500 + p), mac('h0200, 'h0000_4600 + p), -1, -1, 1000), 0, t0);
    end
  drain(300000);
  for (int p = 0; p < NP; p++) begin
    check(m_vb_meter_count(MeterStream + p, 0) >= 10 && m_vb_meter_count(MeterStream + p, 2) >= 10, $sformatf(
          "meter %0d has green and red frames in the model", MeterStream + p));
    meter_counts(MeterStream + p, p);
  end
endtask

// ------------------------------------------------------------------
// FRER latent error test

// Paths 2, difference 8, TICK_DIV 32, a test every 2,048 ticks (65,536 cycles) and a reset every
// 5,120 ticks, so that no reset can fall due together with a test. Path B is broken from before
// the second test to after it, for more than a whole test period, and the reset between the second
// and the third test clears the error. The phases keep every test and reset window of the model
// inside one phase.
task automatic t_frer_latent();
  int unsigned v;
  bit err;
  longint t_row, counters[7];
  int seq;
  max_cycles = 900000;
  bring_up();
  basic_setup();
  wr(GFT_SW_TICK, 32);
  rec_dmac = mac('h0200, 'h0000_0a41);
  fdb_add(rec_dmac, 1, 1 << Eg, 1'b1);
  stream_add(RecStream, rec_dmac, 1, 6, GFT_FRER_MODE_RECOVER, 8);
  tbl_cmd(GFT_TBL_FRER, GFT_OP_WRITE, RecStream, GFT_FRER_MODE_RECOVER | (8 << 19), (1 << 11) | (2 << 12) |
          (8 << 15), 1 | (5 << 15));
  apb_sync();
  t_row = cyc;
  seq = 0;
  while (cyc < t_row + 216000) begin
    bit broken;
    broken = cyc > t_row + 72000 && cyc < t_row + 140000;
    send(PathA, frame(rec_dmac, mac('h0200, 'h0000_0b01), -1, seq & 'hffff, 64), 0, cyc);
    if (!broken) send(PathB, frame(rec_dmac, mac('h0200, 'h0000_0b01), -1, seq & 'hffff, 64), 0, cyc + 80);
    seq++;
    idle(160);
    if (seq % 200 == 0) begin
      rd_raw(GFT_IRQ_STATUS, v, err);
      $display("tb_top: frer_latent at cycle %0d: %0d tests and %0d latent errors in the model, IRQ_STATUS %08h",
               cyc - t_row, m_vb_latent_tests(RecStream), m_vb_latent_errors(RecStream), v);
    end
  end
  drain(20000);
  rd_raw(GFT_IRQ_STATUS, v, err);
  check(!err && ((v & VbIrqFrerLatent) != 0) == (m_vb_latent_irq() != 0), $sformatf(
        "IRQ_STATUS %08h, FRER_LATENT expected %0d", v, m_vb_latent_irq()));
  check(m_vb_latent_tests(RecStream) == 3 && m_vb_latent_errors(RecStream) == 1, $sformatf(
        "the model ran %0d tests with %0d errors", m_vb_latent_tests(RecStream), m_vb_latent_errors(RecStream)));
  wr(GFT_IRQ_STATUS, VbIrqFrerLatent);
  m_vb_latent_irq_clear();
  apb_sync();
  rd_raw(GFT_IRQ_STATUS, v, err);
  check(!err && (v & VbIrqFrerLatent) == 0, "FRER_LATENT clears when written with 1");
  frer_stats(RecStream, counters);
  tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, RecStream);
  for (int i = 0; i < 3; i++) rdc(GFT_TBL_DATA(i));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Gate control list readback through the window

localparam int unsigned VbGclRead = 'h0214;

// Read entries first to first + n - 1 of engine e and compare them with the values given
task automatic gcl_read_check(input int e, input int first, input int n, input int unsigned gates[6],
                              input int unsigned iv[6], input int unsigned ops[6], input string when);
  wr(GFT_GCL_SEL, e);
  wr(GFT_GCL_INDEX, first);
  for (int i = 0; i < n; i++) begin
    int unsigned g, t, o, idx;
    wr(VbGclRead, 1);
    rd(GFT_GCL_GATES, g);
    rd(GFT_GCL_INTERVAL, t);
    rd(GFT_GCL_WRITE, o);
    rd(GFT_GCL_INDEX, idx);
    check(g == gates[i] && t == iv[i] && o == ops[i] && idx == first + i + 1, $sformatf(
          "%s: engine %0d entry %0d reads %04h, %0d ns, op %0d, index then %0d", when, e, first + i, g, t, o, idx));
  end
endtask

task automatic t_gcl_readback();
  int unsigned g1[6] = '{'h0001, 'h8000, 'hffff, 'h5a5a, 'h0000, 'h1234};
  int unsigned i1[6] = '{1000, 2000, 123456, 40, 999999, 7};
  int unsigned o1[6] = '{0, 0, 0, 0, 0, 0};
  int unsigned g2[6] = '{'h00f0, 'h000f, 'h0ff0, 0, 0, 0};
  int unsigned i2[6] = '{5000, 6000, 7000, 0, 0, 0};
  int unsigned o2[6] = '{0, 0, 0, 0, 0, 0};
  int unsigned gp[6] = '{'h80, 'h7f, 'hff, 0, 0, 0};
  int unsigned ip[6] = '{10000, 20000, 30000, 0, 0, 0};
  int unsigned op[6] = '{OpHold, OpRelease, OpSet, 0, 0, 0};
  int unsigned zero[6] = '{0, 0, 0, 0, 0, 0};
  bring_up();
  basic_setup();
  // stream gate engine N and one port engine
  for (int i = 0; i < 6; i++) gcl_write(NP, i == 0 ? 0 : -1, g1[i], i1[i], o1[i]);
  for (int i = 0; i < 3; i++) gcl_write(Eg, i == 0 ? 0 : -1, gp[i], ip[i], op[i]);
  apb_sync();
  gcl_read_check(NP, 0, 6, g1, i1, o1, "admin list");
  gcl_read_check(Eg, 0, 3, gp, ip, op, "port admin list");
  // an entry never written reads as zero
  gcl_read_check(NP, 10, 1, zero, zero, zero, "entry never written");
  // after a swap the admin bank holds the old operational list, empty at first
  gcl_commit(NP, 6, longint'(ptp_ns) + 20000, 2000000, 0);
  gcl_wait_swap(NP);
  gcl_read_check(NP, 0, 6, zero, zero, zero, "after the first swap");
  // a second list swaps the first one back into the admin bank
  for (int i = 0; i < 3; i++) gcl_write(NP, i == 0 ? 0 : -1, g2[i], i2[i], o2[i]);
  apb_sync();
  gcl_read_check(NP, 0, 3, g2, i2, o2, "second admin list");
  gcl_commit(NP, 3, longint'(ptp_ns) + 20000, 20000, 0);
  gcl_wait_swap(NP);
  gcl_read_check(NP, 0, 6, g1, i1, o1, "after the second swap");
endtask
