// FRER tests

import "DPI-C" function int m_vb_latent_irq();
import "DPI-C" function void m_vb_latent_irq_clear();
import "DPI-C" function int m_vb_latent_tests(input int s);
import "DPI-C" function int m_vb_latent_errors(input int s);
import "DPI-C" function int m_vb_latent_open(input int s);

// Interrupt bit of the latent error test
localparam int unsigned VbIrqFrerLatent = 1 << 2;

task automatic run_test_frer(input string name, output bit found);
  found = 1'b1;
  case (name)
    "frer_split": t_frer_split();
    "frer_recover_skew": t_frer_recover(CFG.frer_history - 1, 10, 0, 300);
    "frer_recover_zero": t_frer_zero_skew();
    "frer_wrap": t_frer_recover(CFG.frer_history / 2, 10, 65536 - 60, 120);
    "frer_rogue_ahead": t_frer_rogue_ahead();
    "frer_late_window": t_frer_late_window();
    "frer_lost_commit": t_frer_lost_commit();
    "frer_three_frames": t_frer_three_frames();
    "frer_latent": t_frer_latent();
    "frer_given_up": t_frer_given_up();
    "frer_ct_ring": t_frer_ct_ring();
    "frer_ct_two_kept": t_frer_ct_two_kept();
    "frer_ct_longest": t_frer_ct_longest();
    "frer_ct_seven_aside": t_frer_ct_seven_aside();
    "frer_ct_runts_wait": t_frer_ct_runts_wait();
    "frer_ct_reset_aside": t_frer_ct_reset_aside();
    "frer_ct_three_kept": t_frer_ct_three_kept();
    "frer_ct_wait_end": t_frer_ct_wait_end();
    "frer_ct_bad_aside": t_frer_ct_bad_aside();
    "frer_split_tagged": t_frer_split_tagged();
    "frer_latent_bad_path": t_frer_latent_bad_path();
    "frer_latent_from_row": t_frer_latent_from_row();
    "frer_aside_shortest_gap": t_frer_aside_shortest_gap();
    "frer_over_sdu_parked": t_frer_over_sdu_parked();
    "frer_row_write_commit": t_frer_row_write_commit();
    "frer_old_partner": t_frer_old_partner();
    "frer_split_rewrites": t_frer_split_rewrites();
    "frer_parked_rewrites": t_frer_parked_rewrites();
    default: found = 1'b0;
  endcase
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
// FRER: parked copies and records of crowded contexts

// A parked copy of s waits for a long accepted copy of s on the other path while four frames start
// behind it on its own path. When the second of them starts, the parked copy is given up, and the
// frames behind are decided without waiting. The accepted copy passes s in the first round and ends
// bad in the second, so s is lost there.
task automatic t_frer_given_up();
  int history;
  history = 8;
  recover_setup(history);
  rec_alone(PathA, 40);
  for (int round = 0; round < 2; round++) begin
    int first, accepted;
    longint t0;
    first = 41 + 10 * round;
    apb_sync();
    t0 = cyc + 50;
    accepted = rec_frame(first, 1500);
    if (round == 1) m_frame_bad_fcs(accepted);
    send(PathA, accepted, 0, t0);
    for (int k = 0; k < 4; k++) send(PathB, rec_frame(first + k, 64), 0, t0 + 60);
    drain(20000);
    check(m_frer_delivered(RecStream, first) == (round == 0 ? 1 : 0), $sformatf(
          "the model delivers %0d %0d times", first, m_frer_delivered(RecStream, first)));
    for (int k = 1; k < 4; k++)
      check(m_frer_delivered(RecStream, first + k) == 1, $sformatf("the model delivers %0d once", first + k));
    rec_counters();
  end

  // the window moves past the number lost in the second round
  for (int s = 55; s <= 52 + history + 1; s++) rec_alone(PathA, s);
  drain(20000);
  rec_counters();
  check(tx_frames[Eg] == 8 + history - 1, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], 8 + history - 1));
endtask

// A stored frame of a RECOVER stream is truncated by its port's cell limit while its copy cuts
// through, so its record waits for the cut-through copy's commit. Three short frames of the stream
// follow at once on the same port, and each must find a record and pass. In the later rounds the
// queue max SDU stomps the cut-through copy, so the record waits its full 192 cycles without a
// commit while the three headers come.
task automatic t_frer_ct_ring();
  longint dmac, truncated;
  longint counters[7];
  int unsigned v;
  bit err;
  int index;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d807);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(24, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  for (int round = 0; round < 8; round++) begin
    int first;
    first = 60 + 10 * round;

    // queue max SDU of 600 bytes for the top class from the fifth round
    if (round == 4) begin
      index = (NC - 1) / 2;
      rd_raw(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * index, v, err);
      v = (NC - 1) % 2 ? (v & 'h0000_ffff) | (600 << 16) : (v & 'hffff_0000) | 600;
      wr(GFT_PORT_BASE(CtOut) + GFT_PORT_MAX_SDU0 + 4 * index, v);
    end
    apb_sync();
    send(CtIn, frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), first, 1000));
    for (int k = 1; k < 4; k++) send(CtIn, frame(dmac, mac('h0200, 'h0000_d800), vtag(7, 1), first + k, 64));
    drain(30000);
    check(m_frer_delivered(24, first) == (round < 4 ? 1 : 0), $sformatf("the model delivers %0d %0d times", first,
                                                                       m_frer_delivered(24, first)));
    for (int k = 1; k < 4; k++)
      check(m_frer_delivered(24, first + k) == 1, $sformatf("the model delivers %0d once", first + k));
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  check(truncated == 8, $sformatf("%0d of 8 long stored frames truncated by the port cell limit", truncated));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_TRUNCATED)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  frer_stats(24, counters);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Kept FRER records

// Two 200-byte frames of two RECOVER streams end within 192 cycles of each other on one port, and
// each stored frame is truncated by a one-cell port limit while its cut-through copy leaves good
// on its own idle port, with CT_DELAY at its largest and both tags removed. Three short frames of the streams follow on the same port, and the other
// path's copies of all five numbers come later, during the kept time in even rounds and after it
// in odd rounds. Every number must leave exactly once.
task automatic t_frer_ct_two_kept();
  localparam int PathOther = 1;
  localparam int OtherOut = NP > 4 ? 4 : 2;
  int stream[2] = '{26, 28};
  int out[2];
  longint dmac[2];
  longint truncated;
  longint counters[7];
  int numbers[2];
  int unsigned fwd;
  bit err;
  bring_up();
  basic_setup();
  out = '{CtOut, OtherOut};
  for (int k = 0; k < 2; k++) begin
    dmac[k] = mac('h0200, 'h0000_d810 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(stream[k], dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 1);
  ct_enable(1 << (NC - 1));

  // the longest delay line, so that the cut-through commits come as late as they can
  rd_raw(GFT_SW_FWD, fwd, err);
  wr(GFT_SW_FWD, (fwd & ~32'h0000_ff00) | (64 << 8));
  rdc(GFT_SW_FWD);
  apb_sync();
  idle(200);
  numbers = '{0, 0};
  for (int round = 0; round < 6; round++) begin
    int ids[5], which[5], seq[5];
    int first;
    first = 200 + 10 * round;

    // long frames of each stream, then short ones of both
    which = '{0, 1, 0, 1, 0};
    seq = '{first, first, first + 1, first + 1, first + 2};
    for (int k = 0; k < 5; k++)
      ids[k] = frame(dmac[which[k]], mac('h0200, 'h0000_d81f), vtag(7, 1), seq[k], k < 2 ? 200 : 64);
    apb_sync();
    for (int k = 0; k < 5; k++) send(CtIn, ids[k]);
    for (int k = 0; k < 5; k++) send(PathOther, ids[k], 0, cyc + (round % 2 ? 1500 : 250));
    numbers[0] += 3;
    numbers[1] += 2;
    drain(30000);
    for (int k = 0; k < 5; k++)
      check(m_frer_delivered(stream[which[k]], seq[k]) == 1, $sformatf(
            "the model delivers %0d of stream %0d %0d times, once expected", seq[k], stream[which[k]],
            m_frer_delivered(stream[which[k]], seq[k])));
    $display("tb_top: frer_ct_two_kept round %0d: %0d and %0d numbers left ports %0d and %0d", round, tx_frames[CtOut],
             tx_frames[OtherOut], CtOut, OtherOut);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: frer_ct_two_kept: %0d stored frames truncated on port %0d", truncated, CtIn);
  for (int k = 0; k < 2; k++) begin
    check(tx_frames[out[k]] == numbers[k], $sformatf("%0d of %0d numbers of stream %0d left, each once",
                                                     tx_frames[out[k]], numbers[k], stream[k]));
    frer_stats(stream[k], counters);
  end
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// The longest cut-through path: CT_DELAY at its largest, and a VLAN tag and an R-tag removed. The
// stored 1,000-byte frame is truncated by the port cell limit while its cut-through copy leaves
// good, and the other path's copy comes during the kept time or after it. Every number must
// leave exactly once.
task automatic t_frer_ct_longest();
  localparam int Stream = 27;
  localparam int PathOther = 1;
  longint dmac, truncated;
  longint counters[7];
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d820);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  rd_raw(GFT_SW_FWD, v, err);
  wr(GFT_SW_FWD, (v & ~32'h0000_ff00) | (64 << 8));
  rdc(GFT_SW_FWD);
  apb_sync();
  // the delay lines take the new value after 64 idle cycles
  idle(200);
  for (int seq = 0; seq < 6; seq++) begin
    int id;
    id = frame(dmac, mac('h0200, 'h0000_d821), vtag(7, 1), 300 + seq, 1000);
    apb_sync();
    send(CtIn, id);
    send(PathOther, id, 0, cyc + (seq % 2 ? 1400 : 700));
    drain(30000);
    check(m_frer_delivered(Stream, 300 + seq) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                              300 + seq, m_frer_delivered(Stream, 300 + seq)));
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  $display("tb_top: frer_ct_longest: %0d stored frames truncated on port %0d", truncated, CtIn);
  check(truncated == 6, $sformatf("%0d of 6 stored frames truncated by the port cell limit", truncated));
  check(tx_frames[CtOut] == 6, $sformatf("%0d of 6 numbers left, each once", tx_frames[CtOut]));
  frer_stats(Stream, counters);
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Records held aside

// A RECOVER stream cuts through from CtIn to the idle CtOut. Six, then seven, 32-byte runts of it
// come back to back on CtIn, so each cut-through copy is stomped. A frame that ends bad releases
// its record at its end and never holds a place aside, so seven such ends within 200 cycles
// leave the ring free. Three good 64-byte frames follow at the minimum gap, and the other path
// brings every number later. Each number must leave once, and the FRER counters must match the
// model.
task automatic t_frer_ct_seven_aside();
  localparam int Stream = 29;
  localparam int PathOther = 1;
  localparam int Good = 3;
  int runs[2] = '{6, 7};
  longint dmac;
  longint counters[7];
  int first, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc50);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  apb_sync();
  first = 900;
  sent = 0;
  foreach (runs[r]) begin
    int ids[$];
    longint t0;
    ids.delete();
    for (int k = 0; k < runs[r] + Good; k++)
      ids.push_back(frame(dmac, mac('h0200, 'h0000_dc5f), vtag(7, 1), first + k, k < runs[r] ? 32 : 64));
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < runs[r] + Good; k++) send(CtIn, ids[k], 0, t0);

    // the other path: good copies of every number, after the waits
    for (int k = 0; k < runs[r] + Good; k++) begin
      int id;
      id = k < runs[r] ? frame(dmac, mac('h0200, 'h0000_dc5f), vtag(7, 1), first + k, 64) : ids[k];
      send(PathOther, id, 0, t0 + 1500);
    end
    drain(30000);
    for (int k = 0; k < runs[r] + Good; k++)
      check(m_frer_delivered(Stream, first + k) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                                first + k, m_frer_delivered(Stream, first + k)));
    sent += runs[r] + Good;
    $display("tb_top: frer_ct_seven_aside: %0d runts and %0d good frames, %0d frames in all left port %0d", runs[r],
             Good, tx_frames[CtOut], CtOut);
    first += 20;
  end
  frer_stats(Stream, counters);
  check(counters[0] == sent, $sformatf("FRER passed %0d of %0d numbers", counters[0], sent));
  for (int c = 0; c < 2; c++)
    check(counters[c] == m_frer_counter(Stream, c), $sformatf("FRER counter %0d is %0d, model %0d", c, counters[c],
                                                               m_frer_counter(Stream, c)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A 1,000-byte frame of a RECOVER stream on CtIn cuts through to the idle CtOut with CT_DELAY at
// 64, while runts of 16 to 40 bytes arrive at the minimum gap on every port but CtIn, CtOut and
// the other path, from 300 cycles before its end to 1,600 cycles after it. In even rounds the
// stored frame is truncated by a limit of 3 cells and its copy leaves good, so the commit must
// come within the wait and the other path's copy, 130 cycles behind the end, is discarded. In
// odd rounds the frame has a bad FCS, its copy is stomped, its record is released at its end,
// and the other path's copy passes at its own end. Each number must leave once.
task automatic t_frer_ct_runts_wait();
  localparam int Stream = 30;
  localparam int PathOther = 1;
  localparam int Rounds = 4;
  localparam int Long = 1000;
  localparam int LongCycles = ((Long + 8) / 4) * 64 / 25;
  longint dmac, sink;
  longint counters[7];
  int runts;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc60);
  sink = mac('h0200, 'h0000_dc6f);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(sink, 1, 0, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  runts = 0;
  for (int round = 0; round < Rounds; round++) begin
    int id, other, logged;
    longint t0, t_end;
    id = frame(dmac, mac('h0200, 'h0000_dc61), vtag(7, 1), 1000 + round, Long);
    other = m_frame_copy(id);
    if (round % 2) m_frame_bad_fcs(id);
    apb_sync();
    logged = tx_frames[CtOut];
    t0 = cyc + 100;
    t_end = t0 + LongCycles;

    // runts through the whole wait on every other port
    for (int p = 0; p < NP; p++) begin
      if (p == CtIn || p == CtOut || p == PathOther) continue;
      for (longint t = t_end - 300; t < t_end + 1600; t += 30) begin
        send(p, frame(sink, mac('h0300, 'h0000_dc70 + p), -1, -1, rnd(16, 40)), 0, t_end - 300);
        runts++;
      end
    end
    send(CtIn, id, 0, t0);
    send(PathOther, other, 0, t_end + 130);
    drain(40000);
    check(m_frer_delivered(Stream, 1000 + round) == 1, $sformatf(
          "round %0d: the model delivers the number %0d times, once expected", round,
          m_frer_delivered(Stream, 1000 + round)));
    // the stomped copy of a bad frame is a frame on the wire too
    check(tx_frames[CtOut] == logged + 1 + round % 2, $sformatf("round %0d: %0d frames left port %0d, %0d expected",
                                                               round, tx_frames[CtOut] - logged, CtOut, 1 + round % 2));
    $display("tb_top: frer_ct_runts_wait round %0d: %s stored frame, %0d runts so far", round,
             round % 2 ? "bad" : "truncated", runts);
  end
  frer_stats(Stream, counters);
  check(counters[0] == Rounds, $sformatf("FRER passed %0d of %0d numbers", counters[0], Rounds));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A 1,000-byte frame of a RECOVER stream on CtIn cuts through to the idle CtOut with CT_DELAY at
// 64, and CtIn is put in soft reset 400 to 600 cycles into it. The frame ends aborted, its copy
// is stomped and commits nothing, and its record is released at its end. The other path's copy
// of the number comes 60 to 160 cycles after the reset and must pass exactly once.
task automatic t_frer_ct_reset_aside();
  localparam int Stream = 31;
  localparam int PathOther = 1;
  localparam int Rounds = 4;
  longint dmac;
  int unsigned v;
  bit err;
  bring_up();
  basic_setup();
  m_abort_on_reset(1);
  dmac = mac('h0200, 'h0000_dc80);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int round = 0; round < Rounds; round++) begin
    int id, other, logged, whole, waited;
    longint t0, t_reset, t_write, t_pass;
    id = frame(dmac, mac('h0200, 'h0000_dc81), vtag(7, 1), 1100 + round, 1000);
    other = frame(dmac, mac('h0200, 'h0000_dc81), vtag(7, 1), 1100 + round, 64);
    apb_sync();
    logged = tx_log_len[CtOut].size();
    t0 = cyc + 50;
    send(CtIn, id, 0, t0);
    while (cyc < t0 + 400 + 50 * round) @(posedge clk);

    // reset the ingress port in the middle of the frame
    tx_reset_window[CtIn] = 1'b1;
    tx_reset_window[CtOut] = 1'b1;
    t_write = longint'(ptp_ns);
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    t_reset = cyc;
    send(PathOther, other, 0, t_reset + 60 + 25 * round);

    // wait for the port to settle in reset, then release it
    waited = 0;
    do begin
      rd_raw(GFT_PORT_BASE(CtIn) + GFT_PORT_STATUS, v, err);
      waited++;
    end while (!(v & GFT_PORT_STATUS_IN_RESET) && waited < 200);
    check(waited < 200, $sformatf("round %0d: port %0d reads IN_RESET", round, CtIn));
    idle(1500);
    wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
    drain(40000);
    tx_reset_window[CtIn] = 1'b0;
    tx_reset_window[CtOut] = 1'b0;

    // count the whole copies
    whole = 0;
    t_pass = -1;
    for (int i = logged; i < tx_log_len[CtOut].size(); i++) begin
      if (tx_log_len[CtOut][i] == 1000) whole++;
      if (tx_log_len[CtOut][i] == 64) begin
        whole++;
        t_pass = tx_log_sfd[CtOut][i];
      end
    end
    check(whole == 1, $sformatf("round %0d: %0d whole copies of the number left port %0d, one expected", round, whole,
                                CtOut));
    $display("tb_top: frer_ct_reset_aside round %0d: reset written from %0d ns, the other path's copy left %0d ns later",
             round, t_write, t_pass - t_write);
  end
endtask

// ------------------------------------------------------------------
// Kept FRER records

// Set CT_DELAY to its largest, so that cut-through commits come as late as one copy allows
task automatic vf_ct_delay_64();
  int unsigned fwd;
  bit err;
  rd_raw(GFT_SW_FWD, fwd, err);
  wr(GFT_SW_FWD, (fwd & ~GFT_SW_FWD_CT_DELAY_MASK) | (64 << GFT_SW_FWD_CT_DELAY_SHIFT));
  rdc(GFT_SW_FWD);
  apb_sync();
  // the delay lines take the new value after 64 idle cycles
  idle(200);
endtask

// Three 140-byte frames of three RECOVER streams arrive back to back on CtIn, each to its own
// idle port, so their stored ends fall within 205 cycles, less than the commit wait of 289. Each
// stored frame is truncated by a one-cell port limit while its cut-through copy leaves good.
// Three 64-byte frames of the streams follow on CtIn, right behind in even rounds and 8 us later
// in odd rounds. The other path brings every number too, while the records wait in rounds 0 to
// 3 and later in rounds 4 and 5. Every number must leave exactly once.
task automatic t_frer_ct_three_kept();
  localparam int PathOther = 1;
  localparam int Rounds = 6;
  int stream[3] = '{29, 30, 31};
  int out[3];
  longint dmac[3];
  longint truncated, refused;
  longint counters[7];
  int numbers[3];
  out = '{CtOut, NP > 4 ? 4 : 2, NP > 5 ? 5 : 2};
  bring_up();
  basic_setup();
  for (int k = 0; k < 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_d830 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(stream[k], dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  end
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 1);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  numbers = '{0, 0, 0};
  for (int round = 0; round < Rounds; round++) begin
    int ids[6];
    int first, other_at;
    longint t0;
    first = 400 + 10 * round;
    for (int k = 0; k < 6; k++)
      ids[k] = frame(dmac[k % 3], mac('h0200, 'h0000_d83f), vtag(7, 1), first + k / 3, k < 3 ? 140 : 64);
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < 3; k++) send(CtIn, ids[k], 0, t0);
    for (int k = 3; k < 6; k++) send(CtIn, ids[k], 0, round % 2 ? t0 + 640 : t0);
    other_at = round < 4 ? 60 + 40 * round : 1500;
    for (int k = 0; k < 6; k++) send(PathOther, ids[k], 0, t0 + other_at);
    for (int k = 0; k < 3; k++) numbers[k] += 2;
    drain(30000);
    for (int k = 0; k < 6; k++)
      check(m_frer_delivered(stream[k % 3], first + k / 3) == 1, $sformatf(
            "the model delivers %0d of stream %0d %0d times, once expected", first + k / 3, stream[k % 3],
            m_frer_delivered(stream[k % 3], first + k / 3)));
    $display("tb_top: frer_ct_three_kept round %0d: other path %0d cycles behind, %0d, %0d and %0d numbers left",
             round, other_at, tx_frames[out[0]], tx_frames[out[1]], tx_frames[out[2]]);
  end
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS), refused);
  $display("tb_top: frer_ct_three_kept: %0d stored frames truncated and %0d refused on port %0d, model %0d and %0d",
           truncated, refused, CtIn, m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_TRUNCATED)),
           m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS)));
  // a long frame is refused at its first cell instead when the cells of the frame ahead are not
  // yet free, and a short one behind it can be refused too; the records wait either way
  check(truncated + refused >= 3 * Rounds, $sformatf(
        "%0d stored frames truncated or refused by the port cell limit, at least %0d expected", truncated + refused,
        3 * Rounds));
  for (int k = 0; k < 3; k++) begin
    check(tx_frames[out[k]] == numbers[k], $sformatf("%0d of %0d numbers of stream %0d left, each once",
                                                     tx_frames[out[k]], numbers[k], stream[k]));
    frer_stats(stream[k], counters);
  end
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A RECOVER stream cuts through from CtIn to the idle CtOut. Three, then six, 64-byte frames of
// it with a bad FCS come back to back on CtIn, so each cut-through copy is stomped, no commit
// comes and each record is released at its end. Four good frames follow at the minimum gap,
// within a commit wait, and the other path brings every number after such a wait.
// The good numbers must leave once, from CtIn, and the bad ones once from the other path.
task automatic t_frer_ct_bad_aside();
  localparam int Stream = 28;
  localparam int PathOther = 1;
  int bad_runs[2] = '{3, 6};
  longint dmac;
  longint counters[7];
  int first, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d850);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  first = 600;
  sent = 0;
  foreach (bad_runs[r]) begin
    int ids[$];
    longint t0;
    ids.delete();
    for (int k = 0; k < bad_runs[r] + 4; k++)
      ids.push_back(frame(dmac, mac('h0200, 'h0000_d85f), vtag(7, 1), first + k, 64));
    apb_sync();
    t0 = cyc + 20;
    for (int k = 0; k < bad_runs[r] + 4; k++) begin
      if (k < bad_runs[r]) begin
        int bad;
        bad = m_frame_copy(ids[k]);
        m_frame_bad_fcs(bad);
        send(CtIn, bad, 0, t0);
      end else send(CtIn, ids[k], 0, t0);
    end
    for (int k = 0; k < bad_runs[r] + 4; k++) send(PathOther, ids[k], 0, t0 + 1500);
    drain(30000);
    for (int k = 0; k < bad_runs[r] + 4; k++)
      check(m_frer_delivered(Stream, first + k) == 1, $sformatf("the model delivers %0d %0d times, once expected",
                                                                first + k, m_frer_delivered(Stream, first + k)));
    sent += bad_runs[r] + 4;
    $display("tb_top: frer_ct_bad_aside: %0d bad frames and 4 good ones, %0d frames in all left port %0d",
             bad_runs[r], tx_frames[CtOut], CtOut);
    first += 20;
  end
  frer_stats(Stream, counters);
  check(counters[0] == sent, $sformatf("FRER passed %0d of %0d numbers", counters[0], sent));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// Every port sends a 1,000-byte frame of its own RECOVER stream in the same cycle to the next
// port, with CT_DELAY at 64 and both tags removed, and every stored frame is truncated by a
// port limit of 3 cells while its cut-through copy leaves good. The 16 commits then queue
// together behind the headers of the frames that follow. Behind its long frame and two short
// ones, port p + N/2 sends the other path's 64-byte copy of port p's number, which is parked if
// it comes while the record waits, and three more short frames follow. FRER serves the headers
// of the short frames ahead of the commits. A cut-through commit after the wait would pass the
// parked copy too. Every number must leave exactly once.
task automatic t_frer_ct_wait_end();
  localparam int Rounds = 3;
  // receive cycles of the 1,000-byte frame with its preamble, at 25 words in 64 cycles
  localparam int LongWords = (1008 / 4) * 64 / 25;
  longint dmac[NP], sink;
  longint counters[7];
  longint truncated;
  int first_stream;
  max_cycles = 200000;
  first_stream = CFG.num_streams > 2 * NP ? CFG.num_streams - NP : 0;
  bring_up();
  basic_setup();
  // a static entry with no port, so the short frames are dropped at their headers and hold no cells
  sink = mac('h0200, 'h0000_d980);
  fdb_add(sink, 1, 0, 1'b1);
  for (int p = 0; p < NP; p++) begin
    dmac[p] = mac('h0200, 'h0000_d900 + p);
    fdb_add(dmac[p], 1, 1 << ((p + 1) % NP), 1'b1);
    stream_add(first_stream + p, dmac[p], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
    wr(GFT_PORT_BASE(p) + GFT_PORT_CELL_LIMIT, 3);
  end
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int round = 0; round < Rounds; round++) begin
    longint start;
    int logged[NP];
    for (int p = 0; p < NP; p++) logged[p] = tx_log_len[p].size();
    start = cyc + 100 + 16 * round;
    for (int p = 0; p < NP; p++) begin
      int q;
      q = (p + NP / 2) % NP;
      send(p, frame(dmac[p], mac('h0200, 'h0000_d9f0 + p), vtag(7, 1), 700 + round, 1000), 0, start);
      // headers of every port through the wait, which FRER serves ahead of the commits
      for (int k = 0; k < 2; k++) send(p, frame(sink, mac('h0300, 'h0000_d9e0 + p), -1, -1, 64), 0, start);
      // The other path of stream q starts at least 118 cycles after port p's own long frame ends.
      // Until the writer has closed that truncated frame, within the ingress close bound of 103
      // cycles, the port holds its limit of cells, and the copy could be refused at its first cell.
      send(p, frame(dmac[q], mac('h0200, 'h0000_d9f0 + q), vtag(7, 1), 700 + round, 64), 0, start + LongWords + 118);
      for (int k = 0; k < 3; k++) send(p, frame(sink, mac('h0300, 'h0000_d9e0 + p), -1, -1, 64), 0, start);
    end
    drain(40000);
    for (int p = 0; p < NP; p++) begin
      int d;
      d = (p + 1) % NP;
      check(m_frer_delivered(first_stream + p, 700 + round) == 1, $sformatf(
            "round %0d: the model delivers stream %0d's number %0d times, once expected", round, first_stream + p,
            m_frer_delivered(first_stream + p, 700 + round)));
      check(tx_log_len[d].size() == logged[d] + 1, $sformatf("round %0d: %0d copies of port %0d's number left port %0d, one expected",
                                                            round, tx_log_len[d].size() - logged[d], p, d));
    end
    begin
      longint latest;
      latest = 0;
      // the long frame ended six 64-byte frames with their gaps before the port's last end
      for (int p = 0; p < NP; p++) begin
        longint after_end;
        after_end = (tx_last_ptp[(p + 1) % NP] - (rx_end_ptp[p] - 6 * (64 + 20) * 8)) * 10 / 125;
        if (after_end > latest) latest = after_end;
      end
      $display("tb_top: frer_ct_wait_end round %0d: the last good copy ended %0d cycles after its stored frame, wait 289",
               round, latest);
    end
  end
  for (int p = 0; p < NP; p++) begin
    read_raw_counter(p, GFT_CNT_DROP(GFT_DROP_TRUNCATED), truncated);
    check(truncated == Rounds, $sformatf("port %0d truncated %0d of %0d stored frames", p, truncated, Rounds));
  end
  frer_stats(first_stream, counters);
  frer_stats(first_stream + NP - 1, counters);
  apb_sync();
endtask

// ------------------------------------------------------------------
// SPLIT and latent errors against frames that carry their own R-tag or end bad

// A SPLIT stream to port 1 whose row was just written takes a frame with an R-tag of 0x1234, then
// one without. The first copy keeps its own R-tag only, and the second draws number 0.
task automatic t_frer_split_tagged();
  localparam int In = 0;
  localparam int Out = 1;
  longint dmac;
  longint counters[7];
  int with_rtag, plain, sent, sid;
  bring_up();
  basic_setup();
  sid = CFG.num_streams > 22 ? 22 : CFG.num_streams - 1;
  dmac = mac('h0200, 'h0000_0e06);
  stream_add(sid, dmac, 1, 5, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, 1 << Out);
  apb_sync();
  with_rtag = frame(dmac, mac('h0200, 'h0000_0e10), -1, 'h1234, 100);
  plain = frame(dmac, mac('h0200, 'h0000_0e11), -1, -1, 100);
  sent = tx_frames[Out];

  // send the tagged frame, then the plain one
  send(In, with_rtag);
  send(In, plain, 0, cyc + 600);
  drain(20000);
  $display("tb_top: frer_split_tagged: %0d copies on port %0d, lengths %p", tx_frames[Out] - sent, Out, tx_log_len[Out]);
  check(tx_frames[Out] - sent == 2, $sformatf("%0d of 2 copies left port %0d", tx_frames[Out] - sent, Out));
  check(tx_log_len[Out].size() >= 2 && tx_log_len[Out][0] == 100, $sformatf(
        "the tagged frame leaves with its own length of 100 bytes"));
  check(tx_log_len[Out].size() >= 2 && tx_log_len[Out][1] == 106, $sformatf(
        "the plain frame leaves with one R-tag, 106 bytes"));
  frer_stats(sid, counters);
  read_counters(In);
  read_counters(Out);
endtask

// Read the FRER counters of stream s. Counters 0 to 5 are compared with the model. A latent error
// test whose window is open may or may not have taken place, so counter 6 must lie between the
// model's count before the read and its count after it with the open test.
task automatic frer_stats_latent(input int s, output longint latent);
  int unsigned lo, hi;
  bit err;
  longint low_bound;
  for (int c = 0; c < 6; c++) begin
    tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(s, c));
    rd(GFT_TBL_DATA(0), lo);
    rd(GFT_TBL_DATA(1), hi);
    $display("tb_top: stream %0d counter %0d: %0d, model %0d", s, c, {hi, lo}, m_frer_counter(s, c));
  end
  apb_sync();
  low_bound = m_frer_counter(s, 6);
  tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(s, 6));
  apb_sync();
  rd_raw(GFT_TBL_DATA(0), lo, err);
  rd_raw(GFT_TBL_DATA(1), hi, err);
  latent = {hi, lo};
  $display("tb_top: stream %0d counter 6: %0d, model %0d to %0d", s, latent, low_bound,
           m_frer_counter(s, 6) + m_vb_latent_open(s));
  check(!err && latent >= low_bound && latent <= m_frer_counter(s, 6) + m_vb_latent_open(s), $sformatf(
        "stream %0d latent errors %0d, model %0d to %0d", s, latent, low_bound,
        m_frer_counter(s, 6) + m_vb_latent_open(s)));
endtask

// Two paths of a RECOVER stream under the latent error test (2 paths, difference 3, period 4,
// no reset period, TICK_DIV 1). Path A delivers every number good, and path B brings each one
// 200 cycles later with a bad FCS. The bad copies count in no FRER counter, so the balance grows
// by one a number, and every test from the first finds a latent error.
task automatic t_frer_latent_bad_path();
  localparam int Numbers = 19;
  localparam int Spacing = 700;
  int unsigned v;
  bit err;
  longint latent;
  int sid;
  bring_up();
  basic_setup();
  sid = CFG.num_streams > RecStream ? RecStream : CFG.num_streams - 1;
  wr(GFT_SW_TICK, 1);
  rec_dmac = mac('h0200, 'h0000_0a47);
  fdb_add(rec_dmac, 1, 1 << Eg, 1'b1);
  stream_add(sid, rec_dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);

  // write the row with the latent error test
  tbl_cmd(GFT_TBL_FRER, GFT_OP_WRITE, sid, GFT_FRER_MODE_RECOVER | (CFG.frer_history << 19),
          (1 << 11) | (2 << 12) | (3 << 15), 4 >> 1);
  apb_sync();
  $display("tb_top: frer_latent_bad_path: row written by cycle %0d, a test due every 4,096 cycles", cyc);

  // send each number good on path A and bad on path B
  for (int i = 0; i < Numbers; i++) begin
    int good, bad;
    good = frame(rec_dmac, mac('h0200, 'h0000_0b07), -1, i, 64);
    bad = m_frame_copy(good);
    m_frame_bad_fcs(bad);
    send(PathA, good, 0, cyc + 20);
    send(PathB, bad, 0, cyc + 220);
    idle(Spacing);
  end
  drain(20000);
  $display("tb_top: frer_latent_bad_path: %0d numbers, %0d delivered, the model ran %0d tests with %0d errors",
           Numbers, tx_frames[Eg], m_vb_latent_tests(sid), m_vb_latent_errors(sid));
  check(tx_frames[Eg] == Numbers, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], Numbers));
  check(m_vb_latent_errors(sid) >= 1, $sformatf("the model found %0d latent errors", m_vb_latent_errors(sid)));

  // read the counters, the interrupt and the drops
  $display("tb_top: frer_latent_bad_path: counters read from cycle %0d", cyc);
  frer_stats_latent(sid, latent);
  check(latent > 0, "the latent errors are counted");
  rd_raw(GFT_IRQ_STATUS, v, err);
  check(!err && (v & VbIrqFrerLatent) != 0 && m_vb_latent_irq() != 0, $sformatf(
        "IRQ_STATUS %08h, FRER_LATENT expected set", v));
  rdc(GFT_PORT_BASE(PathB) + GFT_COUNTER_LO(GFT_CNT_RX_FCS));
  rdc(GFT_PORT_BASE(PathB) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_RX_ERROR)));
  rdc(GFT_PORT_BASE(PathB) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A latent error test with a period of one unit (1,024 ticks, 81,920 cycles at the reset
// TICK_DIV of 80), written about 5,000 cycles after rst_n. Path A delivers eight numbers and path
// B none, so the first test finds an error. No test may take place before a whole period after
// the row write, so counter 6 must still read 0 some 4,000 cycles before then, and 1 once the
// test is certain. A period counted from rst_n would end about 5,000 cycles early.
task automatic t_frer_latent_from_row();
  localparam int Numbers = 8;
  localparam longint PeriodCycles = 1024 * 80;
  longint latent, t_row;
  int unsigned v;
  bit err;
  int sid;
  max_cycles = 200000;
  bring_up();
  basic_setup();
  sid = CFG.num_streams > RecStream ? RecStream : CFG.num_streams - 1;
  rec_dmac = mac('h0200, 'h0000_0a48);
  fdb_add(rec_dmac, 1, 1 << Eg, 1'b1);
  stream_add(sid, rec_dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  apb_sync();
  while (cyc < cyc_rst + 5000) @(posedge clk);

  // write the row with the latent error test: 2 paths, difference 3, period 1
  tbl_cmd(GFT_TBL_FRER, GFT_OP_WRITE, sid, GFT_FRER_MODE_RECOVER | (CFG.frer_history << 19),
          (1 << 11) | (2 << 12) | (3 << 15) | (1 << 31), 0);
  apb_sync();
  t_row = cyc;
  $display("tb_top: frer_latent_from_row: row written by cycle %0d, %0d cycles after rst_n, the test due at cycle %0d",
           t_row, t_row - cyc_rst, t_row + PeriodCycles);

  // send every number on path A only
  for (int i = 0; i < Numbers; i++) begin
    send(PathA, frame(rec_dmac, mac('h0200, 'h0000_0b08), -1, i, 64), 0, cyc + 20);
    idle(300);
  end
  drain(20000);
  check(tx_frames[Eg] == Numbers, $sformatf("%0d of %0d numbers delivered", tx_frames[Eg], Numbers));

  // read counter 6 before the period has run, then after the test
  while (cyc < t_row + PeriodCycles - 4000) @(posedge clk);
  $display("tb_top: frer_latent_from_row: counters read from cycle %0d, %0d cycles after the row write", cyc,
           cyc - t_row);
  frer_stats_latent(sid, latent);
  check(latent == 0, $sformatf("%0d latent errors counted before a whole period after the row write", latent));
  rd_raw(GFT_IRQ_STATUS, v, err);
  check(!err && (v & VbIrqFrerLatent) == 0, $sformatf("IRQ_STATUS %08h, FRER_LATENT clear before the test", v));
  while (cyc < t_row + PeriodCycles + 200 + 80 + 8 * CFG.num_streams + 500) @(posedge clk);
  $display("tb_top: frer_latent_from_row: counters read from cycle %0d, the model ran %0d tests with %0d errors", cyc,
           m_vb_latent_tests(sid), m_vb_latent_errors(sid));
  frer_stats_latent(sid, latent);
  check(m_vb_latent_tests(sid) == 1 && m_vb_latent_errors(sid) == 1, "the model's first test finds an error");
  check(latent == 1, $sformatf("%0d latent errors counted after the first test, 1 expected", latent));
  rd_raw(GFT_IRQ_STATUS, v, err);
  check(!err && (v & VbIrqFrerLatent) != 0 && m_vb_latent_irq() != 0, $sformatf(
        "IRQ_STATUS %08h, FRER_LATENT expected set", v));
endtask

// ------------------------------------------------------------------
// Kept records at the shortest receive gap, a frame over its max SDU and a row write

// Last-word cycles and PTP times of the frames that port p receives from now on, in order
longint fa_end_cyc[$];
longint fa_end_ptp[$];

task automatic fa_log_ends(input int p, input int count);
  fa_end_cyc.delete();
  fa_end_ptp.delete();
  fork
    begin
      longint last;
      last = rx_end_ptp[p];
      while (fa_end_cyc.size() < count) begin
        @(posedge clk);
        if (rx_end_ptp[p] != last) begin
          last = rx_end_ptp[p];
          fa_end_cyc.push_back(cyc);
          fa_end_ptp.push_back(rx_end_ptp[p]);
        end
      end
    end
  join_none
endtask

// Seven 64-byte frames S0 to S6 come on CtIn at the shortest gap, so their last words are 51.2
// cycles apart. Each is of a RECOVER stream of its own to its own idle port, because copies that
// close together cannot all cut through to one port. CtIn's PORT_CELL_LIMIT is 0, so every frame
// is refused at its first cell, and a queue max SDU of 40 bytes on each port stomps every
// cut-through copy, so with CT_DELAY 64 each record waits 292 cycles for a commit that never
// comes. Twelve frames of a RECOVER stream of class 0, which do not cut through, follow at the
// same gap. Once the queue max SDU of the ports of S5 and S6 is back at 1,518, the other path
// brings S5 and S6 while their records wait, and S0 to S4 later. No header of CtIn may be
// discarded, every number must leave once, and S5 and S6 must leave only after their waits.
task automatic t_frer_aside_shortest_gap();
  localparam int Kept = 7;
  localparam int Probes = 12;
  localparam int Stream = 40;
  localparam int First = 800;
  localparam longint WaitNs = 292 * 125 / 10;
  longint dmac[Kept];
  longint probe_dmac;
  longint refused, duplicates, t_restore;
  int other[Kept];
  int logged[Kept];
  bring_up();
  basic_setup();

  // a stream per kept frame to ports 1 to 7, and the class 0 stream
  for (int k = 0; k < Kept; k++) begin
    dmac[k] = mac('h0200, 'h0000_da00 + k);
    fdb_add(dmac[k], 1, 1 << (k + 1), 1'b1);
    stream_add(Stream + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
    other[k] = k == 0 ? 2 : 1;
  end
  probe_dmac = mac('h0200, 'h0000_da20);
  fdb_add(probe_dmac, 1, 1 << 1, 1'b1);
  stream_add(Stream + 8, probe_dmac, 1, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int k = 0; k < Kept; k++) fl_queue_sdu(k + 1, NC - 1, 40);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 0);
  rdc(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT);
  apb_sync();
  rx_gap_words[CtIn] = 1;
  rx_gap_words[1] = 1;

  // S0 to S6 and the frames behind them, back to back
  fa_log_ends(CtIn, Kept + Probes);
  for (int k = 0; k < Kept; k++)
    send(CtIn, frame(dmac[k], mac('h0200, 'h0000_da0f), vtag(7, 1), First + k, 64), 0, cyc + 20);
  for (int k = 0; k < Probes; k++)
    send(CtIn, frame(probe_dmac, mac('h0200, 'h0000_da2f), vtag(7, 1), 600 + k, 64), 0, cyc + 20);
  while (fa_end_cyc.size() < Kept) @(posedge clk);
  $display("tb_top: %s: S0 to S6 ended from cycle %0d to %0d, %0d frames behind them", test_name, fa_end_cyc[0],
           fa_end_cyc[Kept-1], Probes);
  for (int k = 1; k < Kept; k++)
    check(fa_end_cyc[k] - fa_end_cyc[k-1] <= 52, $sformatf("S%0d ended %0d cycles after S%0d, at most 52", k,
                                                           fa_end_cyc[k] - fa_end_cyc[k-1], k - 1));

  // the queue max SDU of S5's and S6's ports back once S6's stomped copy has left
  while (cyc < fa_end_cyc[Kept-1] + 100) @(posedge clk);
  for (int k = 0; k < Kept; k++) begin
    check(tx_frames[k + 1] == 1, $sformatf("%0d stomped copies of S%0d left port %0d, one expected", tx_frames[k + 1],
                                           k, k + 1));
    logged[k] = tx_log_sfd[k + 1].size();
  end
  rx_past_writes = 1'b1;
  for (int k = 5; k < Kept; k++) fl_queue_sdu(k + 1, NC - 1, 1518);
  apb_sync();
  t_restore = cyc;

  // the other path: S5 and S6 during their waits, S0 to S4 after every wait
  for (int k = 5; k < Kept; k++)
    send(other[k], frame(dmac[k], mac('h0200, 'h0000_da0f), vtag(7, 1), First + k, 64), 0, cyc);
  for (int k = 0; k < 5; k++) fl_queue_sdu(k + 1, NC - 1, 1518);
  apb_sync();
  rx_past_writes = 1'b0;
  for (int k = 0; k < 5; k++)
    send(other[k], frame(dmac[k], mac('h0200, 'h0000_da0f), vtag(7, 1), First + k, 64), 0,
         fa_end_cyc[Kept-1] + 600);
  $display("tb_top: %s: queue max SDU of S5's and S6's ports back %0d cycles after S6 ended", test_name,
           t_restore - fa_end_cyc[Kept-1]);
  drain(30000);

  // every number once, S5 and S6 from the other path after their records' waits
  for (int k = 0; k < Kept; k++) begin
    check(tx_log_sfd[k + 1].size() == logged[k] + 1, $sformatf("%0d copies of S%0d from the other path left port %0d",
                                                               tx_log_sfd[k + 1].size() - logged[k], k, k + 1));
    check(m_frer_delivered(Stream + k, First + k) == 1, $sformatf("the model delivers S%0d %0d times, once expected",
                                                                  k, m_frer_delivered(Stream + k, First + k)));
  end
  for (int k = 5; k < Kept; k++)
    if (tx_log_sfd[k + 1].size() > logged[k]) begin
      longint after;
      after = tx_log_sfd[k + 1][logged[k]] - fa_end_ptp[k];
      $display("tb_top: %s: the other path's S%0d left %0d ns after S%0d's last word, wait %0d ns", test_name, k,
               after, k, WaitNs);
      check(after > WaitNs, $sformatf("the parked S%0d left %0d ns after S%0d's last word, within its wait of %0d ns",
                                      k, after, k, WaitNs));
    end

  // no header of CtIn discarded, every frame refused at its first cell
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE), duplicates);
  read_raw_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS), refused);
  $display("tb_top: %s: port %0d discarded %0d headers as duplicates and refused %0d frames at the first cell, model %0d and %0d",
           test_name, CtIn, duplicates, refused, m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)),
           m_counter(CtIn, GFT_CNT_DROP(GFT_DROP_PORT_CELLS)));
  check(duplicates == 0, $sformatf("port %0d discarded %0d headers", CtIn, duplicates));
  check(refused == Kept + Probes, $sformatf("port %0d refused %0d frames at the first cell, %0d expected", CtIn,
                                            refused, Kept + Probes));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_PORT_CELLS)));
  for (int k = 0; k < Kept; k++) fl_frer_counts(Stream + k, 1);
  fl_frer_counts(Stream + 8, 0);
  apb_sync();
endtask

// A 300-byte frame of a RECOVER stream with a max SDU of 200 bytes cuts through from CtIn to the
// idle CtOut, stomped, and its stored frame is dropped (DropMaxSdu). The other path's 64-byte copy
// of its number ends 10 to 180 cycles after it, parked in the first rounds, and two frames follow
// it at the shortest gap. The record is released at the long frame's end, so the other path's
// copy is judged at its own good end and passes. Were the record kept for the wait of 292 cycles,
// the second frame behind the parked copy would give it up and the number would be lost.
task automatic t_frer_over_sdu_parked();
  localparam int Stream = 34;
  localparam int PathOther = 1;
  localparam int Behind = NP > 3 ? 3 : 2;
  localparam int First = 900;
  localparam int Long = 300;
  // receive cycles from the Start of the long frame to its Terminate word, and of a 64-byte frame
  localparam int LongCycles = (2 + Long / 4) * 64 / 25;
  localparam int ShortCycles = 18 * 64 / 25;
  int offsets[4] = '{10, 60, 120, 180};
  longint dmac, sink;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_db00);
  sink = mac('h0200, 'h0000_db0e);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  fdb_add(sink, 1, 1 << Behind, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0, 200);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  rx_gap_words[PathOther] = 1;
  foreach (offsets[r]) begin
    int logged, frames_in;
    longint a_start;
    logged = tx_log_sfd[CtOut].size();
    frames_in = rx_frames[CtIn];
    apb_sync();

    // the long frame, then the other path's copy timed from its Start
    fa_log_ends(PathOther, 1);
    send(CtIn, frame(dmac, mac('h0200, 'h0000_db0f), vtag(7, 1), First + r, Long));
    while (rx_frames[CtIn] == frames_in) @(posedge clk);
    a_start = cyc;
    send(PathOther, frame(dmac, mac('h0200, 'h0000_db0f), vtag(7, 1), First + r, 64), 0,
         a_start + LongCycles - ShortCycles + offsets[r]);
    for (int k = 0; k < 2; k++) send(PathOther, frame(sink, mac('h0200, 'h0000_db1f), vtag(0, 1), -1, 64), 0, a_start);
    drain(30000);

    begin
      longint a_end;
      a_end = rx_end_ptp[CtIn];
      $display("tb_top: %s round %0d: the other path's copy ended %0d ns after the long frame, %0d copies left port %0d",
               test_name, r, fa_end_ptp.size() > 0 ? fa_end_ptp[0] - a_end : -1, tx_log_sfd[CtOut].size() - logged,
               CtOut);
      if (tx_log_sfd[CtOut].size() == logged + 2)
        $display("tb_top: %s round %0d: its copy left %0d ns after the long frame's last word", test_name, r,
                 tx_log_sfd[CtOut][logged+1] - a_end);
    end
    check(tx_log_sfd[CtOut].size() == logged + 2, $sformatf(
          "round %0d: %0d frames left port %0d, the stomped copy and the other path's copy expected", r,
          tx_log_sfd[CtOut].size() - logged, CtOut));
    check(m_frer_delivered(Stream, First + r) == 1, $sformatf("round %0d: the model delivers the number %0d times",
                                                              r, m_frer_delivered(Stream, First + r)));
  end
  fl_frer_counts(Stream, $size(offsets));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_MAX_SDU)));
  rdc(GFT_PORT_BASE(PathOther) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  apb_sync();
endtask

// A 1,000-byte frame of a RECOVER stream cuts through from CtIn to the idle CtOut with CT_DELAY
// 64 while its stored frame is truncated by a port limit of 3 cells, so its copy commits about
// 90 cycles after its last word. The stream's FRER row is written again, take-any set, right
// after that word, before the commit. Five good numbers of the new stream from 0 on follow. The
// old commit must not move the new window, so each new number passes once.
task automatic t_frer_row_write_commit();
  localparam int Stream = 35;
  localparam int Rounds = 3;
  localparam int Long = 1000;
  localparam int Fresh = 5;
  longint dmac;
  longint counters[7];
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc00);
  fdb_add(dmac, 1, 1 << CtOut, 1'b1);
  stream_add(Stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 3);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  for (int round = 0; round < Rounds; round++) begin
    int old, logged;
    longint t_write, t_copy_end;
    old = 1000 + 100 * round;
    logged = tx_log_sfd[CtOut].size();

    // an old number, then the row's data ahead of the long frame
    send(CtIn, frame(dmac, mac('h0200, 'h0000_dc0f), vtag(7, 1), old, 64));
    drain(20000);
    poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
    wr(GFT_TBL_DATA(0), GFT_FRER_MODE_RECOVER | (CFG.frer_history << 19));
    for (int i = 1; i < 6; i++) wr(GFT_TBL_DATA(i), 0);
    apb_sync();

    // the long frame, and the command at its last word
    fa_log_ends(CtIn, 1);
    send(CtIn, frame(dmac, mac('h0200, 'h0000_dc0f), vtag(7, 1), old + 1, Long));
    while (fa_end_cyc.size() < 1) @(posedge clk);
    wr(GFT_TBL_CMD, GFT_TBL_CMD_VALUE(GFT_TBL_FRER, GFT_OP_WRITE, Stream));
    apb_sync();
    t_write = longint'(ptp_ns);
    poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
    rdc(GFT_TBL_STATUS);
    drain(20000);
    t_copy_end = tx_last_ptp[CtOut];
    $display("tb_top: %s round %0d: row written %0d ns after the long frame's last word, its copy ended %0d ns after that",
             test_name, round, t_write - fa_end_ptp[0], t_copy_end - fa_end_ptp[0]);
    check(t_copy_end > t_write, $sformatf("round %0d: the cut-through copy ended %0d ns before the row write", round,
                                          t_write - t_copy_end));

    // the new stream's numbers
    for (int i = 0; i < Fresh; i++) send(CtIn, frame(dmac, mac('h0200, 'h0000_dc0f), vtag(7, 1), i, 64), 0,
                                         cyc + 300 * i);
    drain(20000);
    $display("tb_top: %s round %0d: %0d frames left port %0d, %0d expected", test_name, round,
             tx_log_sfd[CtOut].size() - logged, CtOut, Fresh + 2);
    check(tx_log_sfd[CtOut].size() - logged == Fresh + 2, $sformatf("round %0d: %0d frames left port %0d, %0d expected",
                                                                  round, tx_log_sfd[CtOut].size() - logged, CtOut,
                                                                  Fresh + 2));
    for (int i = 0; i < Fresh; i++)
      check(m_frer_delivered(Stream, i) == 1, $sformatf("round %0d: the model delivers new number %0d %0d times",
                                                        round, i, m_frer_delivered(Stream, i)));

    // rogue and discarded against the model; passed depends on whether the old commit counts
    for (int c = 0; c < 5; c++) begin
      int unsigned lo, hi;
      bit err;
      tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(Stream, c));
      apb_sync();
      rd_raw(GFT_TBL_DATA(0), lo, err);
      rd_raw(GFT_TBL_DATA(1), hi, err);
      counters[c] = {hi, lo};
    end
    $display("tb_top: %s round %0d: passed %0d, discarded %0d, out of order %0d, rogue %0d, lost %0d (model %0d %0d %0d %0d %0d)",
             test_name, round, counters[0], counters[1], counters[2], counters[3], counters[4],
             m_frer_counter(Stream, 0), m_frer_counter(Stream, 1), m_frer_counter(Stream, 2),
             m_frer_counter(Stream, 3), m_frer_counter(Stream, 4));
    check(counters[3] == 0 && m_frer_counter(Stream, 3) == 0, $sformatf("round %0d: %0d copies counted rogue", round,
                                                                        counters[3]));
    check(counters[1] == m_frer_counter(Stream, 1), $sformatf("round %0d: %0d copies counted discarded, model %0d",
                                                              round, counters[1], m_frer_counter(Stream, 1)));
  end
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  rdc(GFT_PORT_BASE(CtIn) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_TRUNCATED)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Records from before a row write

localparam int OwStream = 36;
localparam int OwHistory = 8;
// Label of the frames sent after a row write, in the egress counts of fl_frame
localparam int OwFresh = OwStream | 'h80;

longint ow_dmac = 0;

task automatic ow_setup(input int mode, input int unsigned split_mask = 0);
  fl_watch_start();
  bring_up();
  basic_setup();
  ow_dmac = mac('h0200, 'h0000_dd00);
  fdb_add(ow_dmac, 1, 1 << Eg, 1'b1);
  stream_add(OwStream, ow_dmac, 1, NC - 1, mode, OwHistory, 0, split_mask);
  apb_sync();
endtask

// Load the data of the stream's FRER row ahead, so that the command alone can be timed
function automatic void ow_row_data(input int mode, input int unsigned split_mask = 0);
  poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
  wr(GFT_TBL_DATA(0), mode | (split_mask << 2) | (OwHistory << 19));
  for (int i = 1; i < 6; i++) wr(GFT_TBL_DATA(i), 0);
endfunction

function automatic void ow_row_cmd();
  wr(GFT_TBL_CMD, GFT_TBL_CMD_VALUE(GFT_TBL_FRER, GFT_OP_WRITE, OwStream));
  poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
  rdc(GFT_TBL_STATUS);
endfunction

function automatic int ow_frame(input int label, input int seq, input int p, input int len);
  return fl_frame(label, seq, ow_dmac, mac('h0200, 'h0000_dd10 + p), -1, len);
endfunction

// Send a long copy A of number s on PathA and wait for its Start; returns the cycle of the Start
task automatic ow_send_long(input int s, input int len, input bit bad, output longint start);
  int id, frames_in;
  frames_in = rx_frames[PathA];
  id = ow_frame(OwStream, s, PathA, len);
  if (bad) m_frame_bad_fcs(id);
  send(PathA, id);
  while (rx_frames[PathA] == frames_in) @(posedge clk);
  start = cyc;
endtask

// An accepted copy A (1,000 bytes on PathA) and a parked copy B (on PathB, its header over 100
// cycles after A's) of one number s of a RECOVER stream are both received before the stream's row
// is written again. A then ends good and passes against the new state. B waits for A's outcome
// and must then be discarded, so s leaves once. B ends before the write in round 0 and after A in
// round 1. In round 2 a new copy of s - 50 from a third port passes after the write, before A ends,
// so take-any is already clear when A and B are judged. Copies of one number of the old stream
// are checked apart from those of the new stream.
task automatic t_frer_old_partner();
  localparam int Long = 1000;
  localparam int LongCycles = (2 + Long / 4 + 1) * 64 / 25;
  int third, s;
  longint a_start, t_write;
  ow_setup(GFT_FRER_MODE_RECOVER);
  third = NP > 3 ? 3 : 0;
  rx_past_writes = 1'b1;
  for (int round = 0; round < 3; round++) begin
    int b_at, b_len, write_at;
    s = 100 * (round + 1);
    b_at = round == 1 ? 500 : 100;
    b_len = round == 1 ? 300 : 64;
    write_at = round == 1 ? 560 : 300;
    $display("tb_top: %s round %0d: number %0d, B of %0d bytes %0d cycles after A, row written at %0d", test_name,
             round, s, b_len, b_at, write_at);

    // Start a fresh stream, and load the data of the row written during the round
    ow_row_data(GFT_FRER_MODE_RECOVER);
    ow_row_cmd();
    ow_row_data(GFT_FRER_MODE_RECOVER);
    apb_sync();
    idle(100);

    // Send A and B, write the row, and in round 2 send a number of the new stream
    ow_send_long(s, Long, 1'b0, a_start);
    send(PathB, ow_frame(OwStream, s, PathB, b_len), 0, a_start + b_at);
    while (cyc < a_start + write_at) @(posedge clk);
    ow_row_cmd();
    apb_sync();
    t_write = cyc;
    if (round == 2) send(third, ow_frame(OwFresh, s - 50, third, 64));
    drain(20000);

    $display("tb_top: %s round %0d: row written %0d cycles after A's Start, A ended about %0d, number %0d left %0d times",
             test_name, round, t_write - a_start, LongCycles, s, fl_count(Eg, OwStream, s));
    check(t_write < a_start + LongCycles - 20, $sformatf("round %0d: the row write came %0d cycles after A's Start",
                                                          round, t_write - a_start));
    check(fl_count(Eg, OwStream, s) == 1, $sformatf("round %0d: number %0d of the old stream left %0d times, once expected",
                                                    round, s, fl_count(Eg, OwStream, s)));
    if (round == 2)
      check(fl_count(Eg, OwFresh, s - 50) == 1, $sformatf("round %0d: new number %0d left %0d times", round, s - 50,
                                                          fl_count(Eg, OwFresh, s - 50)));
    rec_counters_of(OwStream);
  end
  rx_past_writes = 1'b0;
endtask

// Read the recovery counters and both paths' FRER drops; the model checks the drops
task automatic rec_counters_of(input int stream);
  longint counters[7];
  frer_stats(stream, counters);
  rdc(GFT_PORT_BASE(PathA) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathB) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(PathB) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  apb_sync();
endtask

// A SPLIT stream draws numbers for five frames, then its row is written once or several times with
// no header between, and four frames follow. After every write the numbers must restart at 0, so
// both split ports see 0 to 3 after each set of writes.
task automatic t_frer_split_rewrites();
  int writes[5] = '{2, 1, 2, 3, 4};
  int e2, frames_sent;
  int unsigned split;
  e2 = NP > 4 ? 4 : 1;
  split = (1 << Eg) | (1 << e2);
  ow_setup(GFT_FRER_MODE_SPLIT, split);
  for (int k = 0; k < 5; k++) send(0, frame(ow_dmac, mac('h0200, 'h0000_dd20), -1, -1, 64));
  drain(20000);
  frames_sent = 5;
  foreach (writes[r]) begin
    int first[2];
    ow_row_data(GFT_FRER_MODE_SPLIT, split);
    for (int w = 0; w < writes[r]; w++) ow_row_cmd();
    apb_sync();
    idle(50);
    first[0] = fl_rtag_count(Eg);
    first[1] = fl_rtag_count(e2);
    for (int k = 0; k < 4; k++) send(0, frame(ow_dmac, mac('h0200, 'h0000_dd20), -1, -1, 64));
    frames_sent += 4;
    drain(20000);
    for (int j = 0; j < 2; j++) begin
      int p;
      string seen;
      p = j == 0 ? Eg : e2;
      seen = "";
      for (int i = first[j]; i < fl_rtag_count(p); i++) seen = {seen, $sformatf(" %0d", fl_rtag(p, i))};
      $display("tb_top: %s round %0d: %0d writes, port %0d sent R-tag numbers%s", test_name, r, writes[r], p, seen);
      check(fl_rtag_count(p) - first[j] == 4, $sformatf("round %0d: port %0d sent %0d of 4 frames", r, p,
                                                         fl_rtag_count(p) - first[j]));
      for (int i = 0; i < 4 && first[j] + i < fl_rtag_count(p); i++)
        check(fl_rtag(p, first[j] + i) == i, $sformatf("round %0d: after %0d writes frame %0d on port %0d has number %0d",
                                                       r, writes[r], i, p, fl_rtag(p, first[j] + i)));
    end
  end
  check(tx_frames[Eg] == frames_sent && tx_frames[e2] == frames_sent, $sformatf(
        "%0d and %0d of %0d split copies left", tx_frames[Eg], tx_frames[e2], frames_sent));
endtask

// A 1,522-byte accepted copy A of number s on PathA ends bad, and a 64-byte parked copy B of s on
// PathB, its header over 100 cycles after A's, waits for A's outcome. The stream's row is written
// once, twice or three times between B's header and A's end. After one write B passes at its own
// good end against the new state, and its number must not commit there. A second write leaves B's
// record the partner of no record, so B loses its number at that write and s, with A failed, is
// lost. Either way a copy of s of the new stream sent afterwards on PathA must pass, and so must the
// number after it. In the last two rounds A ends good with no parked copy, so A passes without a
// commit, and the new stream's copies must pass as well.
task automatic t_frer_parked_rewrites();
  localparam int Long = 1522;
  localparam int LongCycles = (2 + Long / 4 + 1) * 64 / 25;
  int writes[6] = '{2, 1, 2, 3, 2, 1};
  bit lone[6] = '{0, 0, 0, 0, 1, 1};
  ow_setup(GFT_FRER_MODE_RECOVER);
  rx_past_writes = 1'b1;
  foreach (writes[r]) begin
    int s, old_left;
    longint a_start, t_write;
    s = 100 * (r + 1);

    // Start a fresh stream, and load the data of the rows written during the round
    ow_row_data(GFT_FRER_MODE_RECOVER);
    ow_row_cmd();
    ow_row_data(GFT_FRER_MODE_RECOVER);
    apb_sync();
    idle(100);

    // Send A and B, and write the row
    ow_send_long(s, Long, !lone[r], a_start);
    if (!lone[r]) send(PathB, ow_frame(OwStream, s, PathB, 64), 0, a_start + 100);
    while (cyc < a_start + 300) @(posedge clk);
    for (int w = 0; w < writes[r]; w++) ow_row_cmd();
    apb_sync();
    t_write = cyc;
    drain(20000);

    // Send the new stream's copies of s and s + 1
    send(PathA, ow_frame(OwFresh, s, PathA, 64));
    send(PathA, ow_frame(OwFresh, s + 1, PathA, 64), 0, cyc + 200);
    drain(20000);
    $display("tb_top: %s round %0d: %0d writes done %0d cycles after A's Start (A ends about %0d), the old %0d left %0d times, the new stream's %0d and %0d left %0d and %0d times",
             test_name, r, writes[r], t_write - a_start, LongCycles, s, fl_count(Eg, OwStream, s), s, s + 1,
             fl_count(Eg, OwFresh, s), fl_count(Eg, OwFresh, s + 1));
    check(t_write < a_start + LongCycles - 20, $sformatf("round %0d: the writes ended %0d cycles after A's Start", r,
                                                          t_write - a_start));
    old_left = (!lone[r] && writes[r] >= 2) ? 0 : 1;
    check(fl_count(Eg, OwStream, s) == old_left, $sformatf("round %0d: the old stream's %0d left %0d times, not %0d",
                                                           r, s, fl_count(Eg, OwStream, s), old_left));
    check(fl_count(Eg, OwFresh, s) == 1, $sformatf("round %0d: the new stream's copy of %0d left %0d times", r, s,
                                                   fl_count(Eg, OwFresh, s)));
    check(fl_count(Eg, OwFresh, s + 1) == 1, $sformatf("round %0d: the new stream's copy of %0d left %0d times", r,
                                                       s + 1, fl_count(Eg, OwFresh, s + 1)));
    rec_counters_of(OwStream);
  end
  rx_past_writes = 1'b0;
endtask
