// Buffer admission tests

task automatic run_test_buffer(input string name, output bit found);
  found = 1'b1;
  case (name)
    "admission": t_admission();
    "residence": t_residence();
    "cpu_cell_limit": t_cpu_cell_limit();
    "tick_div_change": t_tick_div_change();
    "buf_runt_class": t_buf_runt_class();
    "buf_end_queue_runts": t_buf_end_queue_runts();
    "buf_end_queue_gap": t_buf_end_queue_gap();
    "buf_reset_end_queue": t_buf_reset_end_queue();
    default: found = 1'b0;
  endcase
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

// Runts of one class, many of them decided after their only cell has become the spare, must
// leave the class charge at zero, so that the class reserve then admits exactly its own cells
task automatic t_buf_runt_class();
  int unsigned ns;
  bit err;
  longint s0;
  longint class_drops0;
  longint class_drops;
  longint error_drops0;
  longint error_drops;
  int runts;
  gate_setup();
  // reserve 4 cells per class and no shared pool, class 3 shut at port Eg for the first 200 us
  wr(GFT_SW_CELLS, 4);
  gcl_write(Eg, 0, 'h00, 200000, OpSet);
  gcl_write(Eg, -1, 'hff, 100000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 300000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wait_ptp(s0 + 500);
  m_admission(1);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_CLASS_CELLS), class_drops0);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), error_drops0);

  // send bursts of runts of 20 to 59 bytes at the minimum gap
  runts = 0;
  for (int b = 0; b < 4; b++) begin
    for (int i = 0; i < 12; i++) begin
      send(0, frame(gate_dmac, mac('h0200, 'h0000_0e40), vtag(3, 1), -1, rnd(20, 59)));
      runts++;
    end
    repeat (2) @(posedge clk);
    while (rx_busy[0]) @(posedge clk);
    idle(200);
  end
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), error_drops);
  check(error_drops - error_drops0 == runts, $sformatf("DropRxError counted %0d of %0d runts",
        error_drops - error_drops0, runts));
  check_cells("after the runts");

  // fill the reserve of class 3 with four one-cell frames, and see the fifth refused
  for (int i = 0; i < 5; i++) send_alone(0, 3, 100);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_CLASS_CELLS), class_drops);
  $display("tb_top: buf_runt_class: %0d runts, then %0d of 5 frames refused by the class reserve",
           runts, class_drops - class_drops0);
  check(class_drops - class_drops0 == 1, $sformatf("%0d of 5 frames refused by a reserve of 4 cells",
        class_drops - class_drops0));
  check_cells("reserve full");

  // open the gate and let the four admitted frames leave
  wait_ptp(s0 + 200000);
  drain(60000);
  check(tx_frames[Eg] == 4, $sformatf("%0d of 4 admitted frames left", tx_frames[Eg]));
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
// Cell limit of the CPU port

// With the CPU port's PORT_CELL_LIMIT at 2, four one-cell injections wait behind the shut gates
// of port Eg. The ingress port's limit applies to the CPU port too, so the first two hold a cell
// each and the last two are refused at their first cell (DropPortCells at the CPU port). The
// model does not follow cells without admission on, and admission on would stop it where a
// frame reaches its port limit with its first cell, so the test gives the two drops from the
// rule and leaves the copies to port Eg optional, counting the two that must leave.
task automatic t_cpu_cell_limit();
  localparam int Injections = 4;
  localparam int Limit = 2;
  int unsigned ns, v;
  bit err;
  longint s0;
  gate_setup();
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CELL_LIMIT, Limit);
  rdc(GFT_PORT_BASE(CPU) + GFT_PORT_CELL_LIMIT);
  gcl_write(Eg, 0, 'h00, 200000, OpSet);
  gcl_write(Eg, -1, 'hff, 100000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 300000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wait_ptp(s0 + 500);

  // inject four one-cell frames behind the shut gates
  for (int i = 0; i < Injections; i++) begin
    cpu_inject(frame(gate_dmac, mac('h0200, 'h0000_0c10 + i), -1, -1, 100), 0);
    idle(200);
  end
  m_port_optional(Eg);
  m_drop_add(CPU, GFT_DROP_PORT_CELLS, Injections - Limit);
  rd_raw(GFT_PORT_BASE(CPU) + GFT_PORT_CELLS_USED, v, err);
  $display("tb_top: cpu_cell_limit: the CPU port holds %0d cells with a limit of %0d", v & GFT_PORT_CELLS_MASK, Limit);
  check(!err && (v & GFT_PORT_CELLS_MASK) == Limit, $sformatf("the CPU port holds %0d cells, limit %0d",
                                                               v & GFT_PORT_CELLS_MASK, Limit));
  check(longint'(ptp_ns) < s0 + 200000, "every injection came while the gates were shut");
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_PORT_CELLS)));

  // open the gates and let the admitted copies leave
  wait_ptp(s0 + 200000);
  drain(40000);
  $display("tb_top: cpu_cell_limit: %0d copies left port %0d", tx_frames[Eg], Eg);
  check(tx_frames[Eg] == Limit, $sformatf("%0d copies left port %0d, %0d expected", tx_frames[Eg], Eg, Limit));
  rd_raw(GFT_PORT_BASE(CPU) + GFT_PORT_CELLS_USED, v, err);
  check(!err && (v & GFT_PORT_CELLS_MASK) == 0, $sformatf("the CPU port holds %0d cells after the drain", v));
  read_drop_counters();
endtask

// ------------------------------------------------------------------
// A change of TICK_DIV

// TICK_DIV goes from 80 to 3 when the prescaler has counted about 40 cycles, and MAX_RESIDENCE is
// 300 ticks. One frame then waits about 29 us (770 ticks) behind the shut gates of port Eg and
// is dropped, and one waits about 3 us (80 ticks) and leaves.
task automatic t_tick_div_change();
  int unsigned ns;
  bit err;
  longint s0;
  gate_setup();
  wr(GFT_SW_RESIDENCE, 300);
  gcl_write(Eg, 0, 'h00, 30000, OpSet);
  gcl_write(Eg, -1, 'hff, 70000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 10000, 100000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;

  // change TICK_DIV with the prescaler well past 2, which the write reaches some 15 cycles later
  while ((cyc - cyc_rst) % 80 != 25) @(posedge clk);
  wr(GFT_SW_TICK, 3);
  apb_sync();
  rdc(GFT_SW_TICK);
  $display("tb_top: tick_div_change: TICK_DIV 3 from cycle %0d, %0d after rst_n", cyc, cyc - cyc_rst);

  // send an old and a young frame in the next shut window
  wait_ptp(s0 + 100000 + 500);
  send(0, frame(gate_dmac, mac('h0200, 'h0000_0f50), -1, -1, 200));
  wait_ptp(s0 + 100000 + 27000);
  send(1, frame(gate_dmac, mac('h0200, 'h0000_0f51), -1, -1, 200));
  wait_ptp(s0 + 100000 + 30000);
  drain(40000);
  $display("tb_top: tick_div_change: %0d copies left port %0d, the model drops %0d", tx_frames[Eg], Eg,
           m_counter(Eg, GFT_CNT_DROP(GFT_DROP_RESIDENCE)));
  check(m_counter(Eg, GFT_CNT_DROP(GFT_DROP_RESIDENCE)) == 1, "the model drops the old copy");
  check(tx_frames[Eg] == 1, $sformatf("%0d of 1 young copy left", tx_frames[Eg]));
  read_drop_counters();
endtask

// ------------------------------------------------------------------
// The end queue behind a FRER frame whose messages wait

// Every port but Victim (port 0) carries its own RECOVER stream of 64-byte frames at line rate to
// the next of those ports, so the good ends and commits of 2N - 2 contexts keep FRER's outcome lane busy.
// In each round Victim sends, on that slot grid, a 64-byte frame G of its own RECOVER stream, then
// three to six more of it at the shortest gap, then 5-byte runts every 12.8 cycles, then one more
// frame of the stream. Every frame must leave once, as the model has it, and every runt must
// count once as RX_RUNT and as DropRxError.
task automatic t_buf_end_queue_runts();
  localparam int Victim = 0;
  localparam int Rounds = 4;
  localparam int Runts = 40;
  localparam int RoundSlots = 22;
  localparam int Slots = 8 + Rounds * RoundSlots + 8;
  localparam int First = 100;
  int unsigned out_mask[NP];
  longint dmac[NP];
  longint sink, t0, runts0, errors0, runts1, errors1;
  int numbers[NP];
  int sent_runts, shown, bad;
  fl_watch = 1'b1;
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));
  sink = mac('h0200, 'h0000_f900);
  fdb_add(sink, 1, 0, 1'b1);
  for (int p = 0; p < NP; p++) begin
    int q;
    q = p == Victim ? NP - 1 : p == NP - 1 ? 1 : p + 1;
    out_mask[p] = 1 << q;
    dmac[p] = mac('h0200, 'h0000_f910 + p);
    fdb_add(dmac[p], 1, out_mask[p], 1'b1);
    stream_add(FlStream + p, dmac[p], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, p % 2);
    numbers[p] = 0;
  end
  apb_sync();
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts0);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors0);
  rx_gap_words[Victim] = 1;

  // the load on the slot grid
  t0 = cyc + 400;
  max_cycles = t0 + 60000;
  for (int p = 0; p < NP; p++) begin
    if (p == Victim) continue;
    for (int i = 0; i < Slots; i++) begin
      send(p, fl_frame(FlStream + p, First + i, dmac[p], mac('h0200, 'h0001_1000 + (p << 8)), vtag(7, 1), 64), 0,
           t0 + longint'($floor(i * FlSlotCycles)) - 4);
      numbers[p]++;
    end
  end

  // Victim's rounds
  sent_runts = 0;
  for (int r = 0; r < Rounds; r++) begin
    longint start;
    start = t0 + longint'($floor((8 + r * RoundSlots) * FlSlotCycles)) - 4;
    for (int k = 0; k < 4 + r; k++) begin
      send(Victim, fl_frame(FlStream + Victim, First + numbers[Victim], dmac[Victim], mac('h0200, 'h0001_1000), vtag(7, 1),
                            64), 0, start);
      numbers[Victim]++;
    end
    for (int k = 0; k < Runts; k++) begin
      int id;
      id = m_frame_copy(frame(sink, mac('h0200, 'h0001_10ff), -1, -1, 64));
      m_frame_set_len(id, 5);
      send(Victim, id, 0, start);
      sent_runts++;
    end
    send(Victim, fl_frame(FlStream + Victim, First + numbers[Victim], dmac[Victim], mac('h0200, 'h0001_1000), vtag(7, 1),
                          64), 0, start);
    numbers[Victim]++;
  end
  $display("tb_top: %s: %0d load frames a port from cycle %0d, %0d frames and %0d runts from port %0d", test_name,
           Slots, t0, numbers[Victim], sent_runts, Victim);
  while (cyc < t0 + longint'((Slots + 2) * FlSlotCycles)) begin
    idle(2000);
    $display("tb_top: %s: cycle %0d, %0d frames sent on port %0d", test_name, cyc, tx_frames[NP-1], NP - 1);
    fl_stop_early();
  end
  drain(20000);

  // every number once, the runts counted
  shown = 0;
  bad = 0;
  for (int p = 0; p < NP; p++)
    for (int i = 0; i < numbers[p]; i++) bad += fl_expect(FlStream + p, First + i, out_mask[p], 1, shown);
  check(bad == 0, $sformatf("%0d counts of numbers on the egress ports differ from once", bad));
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts1);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors1);
  $display("tb_top: %s: port %0d counted %0d runts and %0d DropRxError for %0d runts sent", test_name, Victim,
           runts1 - runts0, errors1 - errors0, sent_runts);
  check(runts1 - runts0 == sent_runts, $sformatf("RX_RUNT moved by %0d for %0d runts", runts1 - runts0, sent_runts));
  check(errors1 - errors0 == sent_runts, $sformatf("DropRxError moved by %0d for %0d runts", errors1 - errors0,
                                                   sent_runts));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_RX_RUNT));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_RX_ERROR)));
  fl_frer_counts(FlStream + Victim, numbers[Victim]);
  fl_frer_counts(FlStream + 1, numbers[1]);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Load on a ring of ports

// Every port outside skip carries its own RECOVER stream of 64-byte frames at line rate to the
// next such port, in a cut-through class, so that the good ends and commits of their contexts keep
// FRER's outcome lane busy. A port in skip neither sends nor receives the load.
function automatic void eq_load_setup(input int unsigned skip);
  int ring[$];
  for (int p = 0; p < NP; p++) if (!skip[p]) ring.push_back(p);
  foreach (ring[i]) begin
    longint dmac;
    dmac = mac('h0200, 'h0000_f910 + ring[i]);
    fdb_add(dmac, 1, 1 << ring[(i + 1) % ring.size()], 1'b1);
    stream_add(FlStream + ring[i], dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, ring[i] % 2);
  end
endfunction

task automatic eq_load_send(input int unsigned skip, input longint t0, input int slots, input int first);
  for (int p = 0; p < NP; p++) begin
    if (skip[p]) continue;
    for (int i = 0; i < slots; i++)
      send(p, fl_frame(FlStream + p, first + i, mac('h0200, 'h0000_f910 + p), mac('h0200, 'h0001_1000 + (p << 8)),
                       vtag(7, 1), 64), 0, t0 + longint'($floor(i * FlSlotCycles)) - 4);
  end
endtask

// Mismatches of the load's numbers, each expected once at the next port of the ring
function automatic int eq_load_check(input int unsigned skip, input int slots, input int first, inout int shown);
  int ring[$];
  int bad;
  bad = 0;
  for (int p = 0; p < NP; p++) if (!skip[p]) ring.push_back(p);
  foreach (ring[i])
    for (int k = 0; k < slots; k++)
      bad += fl_expect(FlStream + ring[i], first + k, 1 << ring[(i + 1) % ring.size()], 1, shown);
  return bad;
endfunction

// ------------------------------------------------------------------
// Bad frames at the shortest gap behind a long end stage

// The ports of eq_load and table commands in the background keep FRER's outcome lane busy, with
// cut-through off so that every done message commits there. In each round Victim sends a 64-byte frame G
// of its own RECOVER stream, K frames of 25 bytes with a bad FCS and no R-tag to an address with
// no destination, and three more 64-byte frames of the stream, each Start in the word after the
// previous Terminate. A bad frame takes 9 words, 23.04 cycles, and its header at byte 17 is taken
// two words before its end, so each carries a decision into the end queue behind G. Every good
// number must leave Out once, and every bad frame must count once as RX_RUNT and as DropRxError,
// because a length below 64 bytes is the first reason that matches.
task automatic t_buf_end_queue_gap();
  localparam int Victim = 0;
  localparam int Out = NP - 1;
  localparam int Good = 3;
  localparam int RoundSlots = 24;
  localparam int First = 100;
  int bad_frames[6] = '{4, 8, 12, 16, 20, 24};
  int slots, numbers, sent_bad, shown, bad;
  longint dmac, sink, t0, runts0, errors0, runts1, errors1;
  fl_watch = 1'b1;
  bring_up();
  basic_setup();
  eq_load_setup((1 << Victim) | (1 << Out));
  sink = mac('h0200, 'h0000_f900);
  fdb_add(sink, 1, 0, 1'b1);
  dmac = mac('h0200, 'h0000_f910 + Victim);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  stream_add(FlStream + Victim, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  apb_sync();
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts0);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors0);
  rx_gap_words[Victim] = 0;

  // Queue the load, then Victim's rounds on its slot grid
  slots = 8 + $size(bad_frames) * RoundSlots + 8;
  t0 = cyc + 400;
  max_cycles = t0 + 80000;
  eq_load_send((1 << Victim) | (1 << Out), t0, slots, First);
  numbers = 0;
  sent_bad = 0;
  foreach (bad_frames[r]) begin
    longint start;
    start = t0 + longint'($floor((8 + r * RoundSlots) * FlSlotCycles)) - 4;
    send(Victim, fl_frame(FlStream + Victim, First + numbers, dmac, mac('h0200, 'h0001_3000), vtag(7, 1), 64), 0,
         start);
    numbers++;
    for (int k = 0; k < bad_frames[r]; k++) begin
      int id;
      id = frame(sink, mac('h0200, 'h0001_30ff), -1, -1, 25);
      m_frame_bad_fcs(id);
      send(Victim, id, 0, start);
      sent_bad++;
    end
    for (int k = 0; k < Good; k++) begin
      send(Victim, fl_frame(FlStream + Victim, First + numbers, dmac, mac('h0200, 'h0001_3000), vtag(7, 1), 64), 0,
           start);
      numbers++;
    end
  end
  $display("tb_top: %s: %0d load frames a port from cycle %0d, %0d good and %0d bad frames from port %0d", test_name,
           slots, t0, numbers, sent_bad, Victim);
  fl_tables_start();
  while (cyc < t0 + longint'((slots + 2) * FlSlotCycles)) begin
    idle(2000);
    $display("tb_top: %s: cycle %0d, %0d frames sent on port %0d", test_name, cyc, tx_frames[Out], Out);
    fl_stop_early();
  end
  fl_tables_stop();
  drain(20000);

  // Check every good number once and every bad frame counted once
  shown = 0;
  bad = eq_load_check((1 << Victim) | (1 << Out), slots, First, shown);
  for (int i = 0; i < numbers; i++) bad += fl_expect(FlStream + Victim, First + i, 1 << Out, 1, shown);
  check(bad == 0, $sformatf("%0d counts of numbers on the egress ports differ from once", bad));
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts1);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors1);
  $display("tb_top: %s: port %0d counted %0d RX_RUNT and %0d DropRxError for %0d bad frames", test_name, Victim,
           runts1 - runts0, errors1 - errors0, sent_bad);
  check(runts1 - runts0 == sent_bad, $sformatf("RX_RUNT moved by %0d for %0d bad frames", runts1 - runts0, sent_bad));
  check(errors1 - errors0 == sent_bad, $sformatf("DropRxError moved by %0d for %0d bad frames", errors1 - errors0,
                                                 sent_bad));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_RX_FRAMES));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_RX_RUNT));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_RX_ERROR)));
  fl_frer_counts(FlStream + Victim, numbers);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Soft reset with ended frames in the end queue

// The ports of eq_load keep FRER's outcome lane busy. In each round Victim sends a 64-byte frame G
// of its RECOVER stream and six more behind it at the shortest gap, and Partner sends its copies
// of the same numbers 60 cycles behind. SOFT_RESET of Victim is written from 0 to 120 cycles after
// Victim's last word, while G's messages can still wait, and cleared once IN_RESET reads 1. No
// frame is being received on Victim at the write and none is queued for it, so every ended frame
// must come out as if no reset came: each number leaves Out once, Victim counts every frame in
// RX_FRAMES and none as DropSoftReset, and Partner's copies are judged as in the model. Fresh
// numbers after the last release must each pass once.
task automatic t_buf_reset_end_queue();
  localparam int Victim = 0;
  localparam int Partner = 1;
  localparam int Out = NP - 1;
  localparam int Burst = 7;
  localparam int RoundSlots = 30;
  localparam int First = 100;
  localparam int unsigned Skip = (1 << Victim) | (1 << Partner) | (1 << Out);
  int delays[5] = '{0, 10, 30, 60, 120};
  int slots, numbers, shown, bad;
  longint dmac, t0, soft_drops, rx_before, rx_after;
  fl_watch = 1'b1;
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));
  eq_load_setup(Skip);
  dmac = mac('h0200, 'h0000_f910 + Victim);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  stream_add(FlStream + Victim, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  apb_sync();
  read_raw_counter(Victim, GFT_CNT_RX_FRAMES, rx_before);
  rx_gap_words[Victim] = 0;
  rx_gap_words[Partner] = 0;
  rx_past_writes = 1'b1;
  // Let Victim's transmit pacing restart at each release, because nothing is sent on it
  tx_reset_window[Victim] = 1'b1;

  slots = 8 + ($size(delays) + 1) * RoundSlots + 8;
  t0 = cyc + 400;
  max_cycles = t0 + 100000;
  eq_load_send(Skip, t0, slots, First);
  numbers = 0;
  foreach (delays[r]) begin
    longint start, write_cyc, in_reset_cyc;
    int unsigned v;
    bit err;
    start = t0 + longint'($floor((8 + r * RoundSlots) * FlSlotCycles)) - 4;
    while (cyc < start - 10) @(posedge clk);

    // Send the burst on both paths
    for (int k = 0; k < Burst; k++) begin
      int id;
      id = fl_frame(FlStream + Victim, First + numbers + k, dmac, mac('h0200, 'h0001_4000), vtag(7, 1), 64);
      send(Victim, id, 0, start);
      send(Partner, id, 0, start + 60);
    end
    numbers += Burst;
    while (cyc < start + 2 || rx_busy[Victim]) @(posedge clk);

    // Reset Victim after its last word, and release it
    idle(delays[r]);
    write_cyc = cyc;
    wr(GFT_PORT_BASE(Victim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
    apb_sync();
    in_reset_cyc = -1;
    for (int i = 0; i < 2000; i++) begin
      rd_raw(GFT_PORT_BASE(Victim) + GFT_PORT_STATUS, v, err);
      if (!err && v[0]) begin
        in_reset_cyc = cyc;
        break;
      end
    end
    $display("tb_top: %s round %0d: SOFT_RESET written %0d cycles after port %0d's last word, IN_RESET read 1 %0d cycles later",
             test_name, r, delays[r], Victim, in_reset_cyc < 0 ? -1 : in_reset_cyc - write_cyc);
    check(in_reset_cyc >= 0, $sformatf("round %0d: port %0d reports IN_RESET", r, Victim));
    wr(GFT_PORT_BASE(Victim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
    apb_sync();
  end

  // Send fresh numbers on both paths after the last release
  begin
    longint start;
    start = cyc + 200;
    for (int k = 0; k < Burst; k++) begin
      int id;
      id = fl_frame(FlStream + Victim, First + numbers + k, dmac, mac('h0200, 'h0001_4000), vtag(7, 1), 64);
      send(Victim, id, 0, start);
      send(Partner, id, 0, start + 60);
    end
    numbers += Burst;
  end
  $display("tb_top: %s: %0d load frames a port from cycle %0d, %0d numbers on ports %0d and %0d", test_name, slots, t0,
           numbers, Victim, Partner);
  while (cyc < t0 + longint'((slots + 2) * FlSlotCycles)) begin
    idle(2000);
    $display("tb_top: %s: cycle %0d, %0d frames sent on port %0d", test_name, cyc, tx_frames[Out], Out);
    fl_stop_early();
  end
  rx_past_writes = 1'b0;
  drain(20000);
  tx_reset_window[Victim] = 1'b0;

  // Check every number once and every frame of Victim counted once
  shown = 0;
  bad = eq_load_check(Skip, slots, First, shown);
  for (int i = 0; i < numbers; i++) bad += fl_expect(FlStream + Victim, First + i, 1 << Out, 1, shown);
  check(bad == 0, $sformatf("%0d counts of numbers on the egress ports differ from once", bad));
  read_raw_counter(Victim, GFT_CNT_RX_FRAMES, rx_after);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_SOFT_RESET), soft_drops);
  $display("tb_top: %s: port %0d counted %0d of %0d frames in RX_FRAMES and %0d as DropSoftReset", test_name, Victim,
           rx_after - rx_before, numbers, soft_drops);
  check(rx_after - rx_before == numbers, $sformatf("RX_FRAMES of port %0d moved by %0d for %0d frames", Victim,
                                                   rx_after - rx_before, numbers));
  check(soft_drops == 0, $sformatf("port %0d counted %0d frames as DropSoftReset", Victim, soft_drops));
  rdc(GFT_PORT_BASE(Partner) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(Partner) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  fl_frer_counts(FlStream + Victim, numbers);
  apb_sync();
endtask
