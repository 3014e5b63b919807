// Top-level tests of recovery, soft reset, trapping, aging and counters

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
    "counters_mixed": t_counters_mixed();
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

// A number at least the history length ahead of R is rogue, and so is one far behind
task automatic t_frer_rogue_ahead();
  int history;
  history = 4;
  recover_setup(history);
  // take-any: 100 becomes R
  rec_alone(PathA, 100);
  // exactly the history length ahead, then one less
  rec_alone(PathA, 100 + history);
  rec_alone(PathB, 100 + history - 1);
  // far ahead, then the next number
  rec_alone(PathA, 100 + history - 1 + 1000);
  rec_alone(PathB, 100 + history);
  // far behind, and the numbers around the wrap of the sequence space
  rec_alone(PathA, 100 + history - 30000);
  rec_alone(PathA, 100 + history + 32767);
  rec_alone(PathB, 100 + history + 1);
  drain(20000);
  check(m_frer_counter(RecStream, GFT_FRER_CNT_ROGUE) == 4, $sformatf(
        "the stimulus makes 4 rogue numbers in the model, seen %0d", m_frer_counter(RecStream, GFT_FRER_CNT_ROGUE)));
  check(tx_frames[Eg] == 4, $sformatf("%0d of 4 numbers delivered", tx_frames[Eg]));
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
  check(m_frer_counter(RecStream, GFT_FRER_CNT_LOST) == 2, $sformatf(
        "the model counts numbers 5 and 20 lost, %0d in all", m_frer_counter(RecStream, GFT_FRER_CNT_LOST)));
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

// Fastest aging rate the specification allows, as clock cycles per bucket
localparam int AgeCyclesMin = 1;

task automatic t_fdb_age_full();
  int n, probes;
  longint t_on, sweep;
  longint dst[NP];
  bring_up();
  basic_setup();
  wr(GFT_SW_TICK, 1);
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_c000 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
  end
  apb_sync();
  // learn new source addresses on every port with aging off, slowly enough that the learning
  // queue never fills, because the model cannot know its occupancy
  n = 3072 / NP;
  t_on = cyc + 100;
  for (int i = 0; i < n; i++)
    for (int p = 0; p < NP; p++)
      send(p, frame(dst[(p + 1) % NP], mac('h0600 + p, 'h1000_0000 + i * 7919), -1, -1, rnd(64, 120)), 0,
           t_on + i * 120);
  drain(400000);
  // aging on at its fastest rate: every learned entry must go within two sweeps
  wr(GFT_SW_TICK, (AgeCyclesMin << 16) | 1);
  apb_sync();
  t_on = cyc;
  sweep = longint'(AgeCyclesMin) * 1024;
  while (cyc < t_on + 2 * sweep + 400) @(posedge clk);
  // every probe to a learned address floods again
  probes = 48;
  for (int i = 0; i < probes; i++)
    send(i % NP, frame(mac('h0600 + (i + 3) % NP, 'h1000_0000 + (i * 5) * 7919), mac('h0200, 'h0000_d000 + i % NP),
                       -1, -1, 64));
  drain(100000);
  $display("tb_top: fdb_age_full learned %0d sources, sweep %0d cycles", n * NP, sweep);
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

task automatic t_counters_mixed();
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
endtask
