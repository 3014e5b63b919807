// Gate list tests

task automatic run_test_gates(input string name, output bit found);
  found = 1'b1;
  case (name)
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
    "step_short_lists": t_step_short_lists();
    "gate_list_1024": t_gate_list_1024();
    "swap_on_wire": t_swap_on_wire();
    "step_on_wire": t_step_on_wire();
    "stream_gate_step": t_stream_gate_step();
    "gate_entry_short": t_gate_entry_short(1'b1);
    "gate_remainder": t_gate_entry_short(1'b0);
    "gcl_readback": t_gcl_readback();
    "gate_ext_below_cycle": t_gate_ext(1);
    "gate_ext_at_cycle": t_gate_ext_at_cycle();
    "gcl_ext_below_cycle": t_gcl_ext(1'b0);
    "gcl_ext_at_cycle": t_gcl_ext(1'b1);
    "time_load_wide": t_time_load_wide();
    "gcl_read_cleared": t_gcl_read_cleared();
    "gcl_swap_after_step": t_gcl_swap_after_step();
    default: found = 1'b0;
  endcase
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

// Steps while ports 0 and 1 run lists of 100 ns entries half an entry apart
task automatic t_step_short_lists();
  longint base;
  gate_setup();
  for (int p = 0; p < 2; p++) begin
    for (int j = 0; j < 4; j++) gcl_write(p, (j == 0) ? 0 : -1, (j % 2 == 0) ? 'h7f : 'hff, 100, OpSet);
  end
  apb_sync();
  base = longint'(ptp_ns) + 20000;
  gcl_commit(0, 4, base, 400, 0);
  gcl_commit(1, 4, base + 50, 400, 0);
  gcl_wait_swap(0);
  gcl_wait_swap(1);
  apb_sync();
  idle(200);
  ptp_step(1000);
  idle(300);
  ptp_step(-1000);
  idle(300);
  ptp_step(50);
  idle(300);
  check_time();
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
// Gate entries shorter than 100 ns

// A list with entries of 40 to 90 ns (or of 100 to 150 ns when short is clear), long entries,
// and a last entry that the cycle boundary cuts to 53 ns. Each GATE_STATE read is sampled at a
// point of the access that depends on the phase of pclk against clk. For each phase the test
// finds the offset into the access that explains the most reads, allowing one cycle for the
// clock crossing and one for the change, and every read must agree with the model's timeline
// there. A change late by three cycles shows as a read that no offset explains, one late by
// less than two cycles may not.
task automatic t_gate_entry_short(input bit short);
  localparam int Span = 320;
  localparam int Jitter = 25;
  localparam int Reads = 600;
  // not a multiple of 100 ns, so that reads of each clock phase drift through the cycle
  localparam int Cycle = 4013;
  localparam int Phases = 5;
  int late_short, late_long, agreed;
  int classes[Reads];
  longint t0s[Reads];
  int unsigned vals[Reads];
  bit ok[Reads][Span];
  int longest;
  int unsigned swap_ns;
  bit err;
  longint s0;
  int intervals[9];
  int starts[10];
  int unsigned gates[9] = '{'hff, 'h7f, 'h80, 'hfe, 'h01, 'h0f, 'hf0, 'h33, 'h55};
  gate_setup();
  m_strict_gates(1);
  // the first eight entries end at 3,960 ns, so the cycle cuts the last one to 53 ns
  if (short) intervals = '{40, 60, 70, 90, 1700, 600, 600, 800, 80};
  else intervals = '{100, 100, 120, 150, 1700, 600, 600, 590, 80};
  starts[0] = 0;
  for (int i = 0; i < 9; i++) begin
    gcl_write(Eg, i == 0 ? 0 : -1, gates[i], intervals[i], OpSet);
    starts[i+1] = starts[i] + intervals[i];
  end
  apb_sync();
  gcl_commit(Eg, 9, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, swap_ns, err);
  s0 = swap_ns;

  // class 0 frames that fit only the 1,700 ns entry, with strict gates
  late_short = 0;
  late_long = 0;
  agreed = 0;
  for (int i = 0; i < 6; i++) send(0, frame(gate_dmac, mac('h0200, 'h0000_0100), vtag(0, 1), -1, 64), 0, cyc + i * 300);

  // sample the gates
  longest = 0;
  for (int r = 0; r < Reads; r++) begin
    int unsigned v;
    longint t0, t1;
    idle(rnd(0, 7));
    // rd_raw starts on a rising edge of pclk, which comes back to the same core clock phase
    // every 100 ns
    classes[r] = (int'($realtime) % 100) / 20;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    t1 = longint'(ptp_ns);
    check(!err, "GATE_STATE read");
    t0s[r] = t0;
    vals[r] = v & 'hffff;
    if (t1 - t0 > longest) longest = int'(t1 - t0);
    for (int d = 0; d < Span; d++) ok[r][d] = (m_gate_now(Eg, t0 - 13 + d) & 'hffff) == vals[r];
  end
  check(longest + 26 < Span, $sformatf("reads of up to %0d ns fit the span searched", longest));

  // Each phase of the APB clock against the core clock has its own fixed sampling point, so
  // find for each phase the offset into the access that explains the most of its reads.
  for (int k = 0; k < Phases; k++) begin
    int count, best, best_offset;
    count = 0;
    for (int r = 0; r < Reads; r++) count += int'(classes[r] == k);
    best = -1;
    best_offset = 0;
    for (int offset = 0; offset + Jitter < Span; offset++) begin
      int agree;
      agree = 0;
      for (int r = 0; r < Reads; r++)
        if (classes[r] == k) begin
          bit any;
          any = 1'b0;
          for (int j = 0; j <= Jitter; j++) any |= ok[r][offset+j];
          agree += int'(any);
        end
      if (agree > best) begin
        best = agree;
        best_offset = offset - 13;
      end
    end
    $display("tb_top: %s: phase %0d: %0d of %0d reads agree with the model sampled %0d to %0d ns into the access",
             test_name, k, best, count, best_offset, best_offset + Jitter);
    agreed += best;
    // show the reads that disagree, and count them by the length of the entry before the change
    for (int r = 0; r < Reads; r++)
      if (classes[r] == k) begin
        bit any;
        longint t, phase;
        int i, previous;
        any = 1'b0;
        for (int j = 0; j <= Jitter; j++) any |= ok[r][best_offset+13+j];
        if (any) continue;
        t = t0s[r] + best_offset;
        phase = (t - s0) % Cycle;
        $display("tb_top: read at %0d ns (%0d ns into the cycle) shows %04h, model %04h to %04h", t, phase, vals[r],
                 m_gate_now(Eg, t), m_gate_now(Eg, t + Jitter));
        i = 0;
        while (i < 8 && starts[i+1] <= phase + Jitter) i++;
        previous = i == 0 ? Cycle - starts[8] : intervals[i-1];
        if (previous < 100) late_short++;
        else late_long++;
      end
  end
  $display("tb_top: %s: %0d reads disagree near a change after an entry under 100 ns, %0d near one after a longer entry",
           test_name, late_short, late_long);
  check(agreed == Reads, $sformatf("%0d of %0d reads agree with the model's changes within one cycle", agreed, Reads));
  drain(20000);
  check(tx_frames[Eg] == 6, $sformatf("%0d of 6 frames left in the 1,700 ns entry", tx_frames[Eg]));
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

// ------------------------------------------------------------------
// Extension near the cycle time

// An extension just below the new list's cycle time of 6 us: the change time falls 2.5 us into
// an old cycle, so that cycle never starts and the closed end of the previous one is held until
// the change time. The gate state, strict gates and every frame follow the model.
task automatic t_gate_ext(input bit below);
  localparam longint Cycle = 10000;
  longint s0, change, ext;
  int unsigned ns;
  int unsigned mask;
  int good;
  bit err;
  longint read_from[$], read_to[$];
  int unsigned read_value[$];
  gate_setup();
  m_strict_gates(1);
  mask = (1 << NC) - 1;
  ext = below ? 6000 - 1 : Cycle;

  // old list: every class for 5 us, then all but class 0
  gcl_write(Eg, 0, mask, 5000, OpSet);
  gcl_write(Eg, -1, mask & ~1, 5000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  apb_sync();
  gate_traffic(40, 300, 64, 300);

  // new list: class 0 closed for 3 us, then every class for 3 us
  gcl_write(Eg, 0, mask & ~1, 3000, OpSet);
  gcl_write(Eg, -1, mask, 3000, OpSet);
  apb_sync();
  change = s0 + ((longint'(ptp_ns) - s0) / Cycle + 2) * Cycle + 2500;
  wait_ptp(change - 6000);
  gcl_commit(Eg, 2, change, 6000, int'(ext));
  $display("tb_top: gate_ext: extension %0d ns, change time %0d ns, 2,500 ns into an old cycle", ext, change);

  // poll the gate state across the held stretch, and judge the reads once the model has the swap
  // time. The swap is awaited from just before the change time, because the strict gate check
  // needs the new list in the model before any word is sent under it.
  while (longint'(ptp_ns) < change - 400) begin
    int unsigned v;
    longint t0;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    read_from.push_back(t0);
    read_to.push_back(longint'(ptp_ns));
    read_value.push_back(err ? 32'hffff_ffff : v);
  end
  gcl_wait_swap(Eg);
  good = 0;
  foreach (read_value[i]) begin
    int a, b;
    a = m_gate_now(Eg, read_from[i] - 13) & mask;
    b = m_gate_now(Eg, read_to[i] + 13) & mask;
    if (read_value[i] != 32'hffff_ffff && ((read_value[i] & mask) == a || (read_value[i] & mask) == b)) good++;
    else
      check(1'b0, $sformatf("GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", read_value[i],
                            read_from[i], read_to[i], a, b));
  end
  check(good == read_value.size(), $sformatf("gate state agreed on %0d of %0d reads", good, read_value.size()));

  // the new list after the swap
  for (int i = 0; i < 40; i++) begin
    int unsigned v;
    longint t0;
    int a, b;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    a = m_gate_now(Eg, t0 - 13) & mask;
    b = m_gate_now(Eg, longint'(ptp_ns) + 13) & mask;
    check(!err && ((v & mask) == a || (v & mask) == b), $sformatf(
          "GATE_STATE %04h after the swap between %0d and %0d ns, model %04h to %04h", v, t0, longint'(ptp_ns), a, b));
  end
  drain(60000);
  check(tx_frames[Eg] == 80, $sformatf("%0d of 80 frames left", tx_frames[Eg]));
endtask

// A commit whose extension equals or exceeds its cycle time is refused with PSLVERR, nothing is
// pending, and the running list goes on under traffic
task automatic t_gate_ext_at_cycle();
  localparam longint Cycle = 10000;
  int unsigned mask, v;
  bit err;
  gate_setup();
  m_strict_gates(1);
  mask = (1 << NC) - 1;
  gcl_write(Eg, 0, mask, 5000, OpSet);
  gcl_write(Eg, -1, mask & ~1, 5000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 6000, Cycle, 0);
  gcl_wait_swap(Eg);
  apb_sync();
  gate_traffic(30, 300, 64, 300);

  // extensions of the cycle time and 1 ns more
  for (int extra = 0; extra < 2; extra++) begin
    gcl_write(Eg, 0, mask & ~1, 3000, OpSet);
    gcl_write(Eg, -1, mask, 3000, OpSet);
    apb_sync();
    gcl_commit(Eg, 2, longint'(ptp_ns) + 8000, 6000, 6000 + extra);
    apb_sync();
    check(apb_err, $sformatf("a commit with an extension of %0d ns and a cycle of 6,000 ns ends with PSLVERR",
                             6000 + extra));
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_STATUS, v, err);
    check(!err && !(v & GFT_GCL_STATUS_PENDING), $sformatf("GCL_STATUS %0h shows no commit pending", v));
    $display("tb_top: gate_ext_at_cycle: extension %0d ns refused, status %0h", 6000 + extra, v);
  end

  // the old list still runs
  for (int i = 0; i < 60; i++) begin
    longint t0;
    int a, b;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    a = m_gate_now(Eg, t0 - 13) & mask;
    b = m_gate_now(Eg, longint'(ptp_ns) + 13) & mask;
    check(!err && ((v & mask) == a || (v & mask) == b), $sformatf(
          "GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", v, t0, longint'(ptp_ns), a, b));
  end
  drain(60000);
  check(tx_frames[Eg] == 60, $sformatf("%0d of 60 frames left", tx_frames[Eg]));
endtask

// ------------------------------------------------------------------
// Extension at the limit: one below the cycle time runs as specified, the cycle time itself is
// refused by the commit

// Samples of GCL_GATE_STATE with the times around each read, compared with the model once it
// knows of the swap
longint gate_sample_t0[$];
longint gate_sample_t1[$];
int unsigned gate_sample_v[$];

task automatic gate_state_sample(input longint t);
  while (longint'(ptp_ns) < t) begin
    int unsigned v;
    bit err;
    longint t0;
    t0 = longint'(ptp_ns);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_GATE_STATE, v, err);
    gate_sample_t0.push_back(t0);
    gate_sample_t1.push_back(longint'(ptp_ns));
    gate_sample_v.push_back(err ? 'hffff_ffff : v & 'hffff);
  end
endtask

// A read straddling one change may show either side
function automatic void gate_state_compare(input string when);
  int good;
  good = 0;
  foreach (gate_sample_v[i]) begin
    int a, b;
    a = m_gate_now(Eg, gate_sample_t0[i] - 13);
    b = m_gate_now(Eg, gate_sample_t1[i] + 13);
    if (gate_sample_v[i] == a || gate_sample_v[i] == b) good++;
    else if (i - good < 5)
      check(1'b0, $sformatf("GATE_STATE %04h between %0d and %0d ns, model %04h to %04h", gate_sample_v[i],
                           gate_sample_t0[i], gate_sample_t1[i], a, b));
  end
  check(good == gate_sample_v.size() && good > 20, $sformatf("gate state agreed on %0d of %0d reads %s", good,
                                                            gate_sample_v.size(), when));
  gate_sample_t0.delete();
  gate_sample_t1.delete();
  gate_sample_v.delete();
endfunction

task automatic t_gcl_ext(input bit at_cycle);
  int unsigned lo, hi, ns, v;
  bit err;
  longint s0, base;
  gate_setup();

  // old list of 16 us
  gcl_write(Eg, 0, 'h81, 4000, OpSet);
  gcl_write(Eg, -1, 'h82, 4000, OpSet);
  gcl_write(Eg, -1, 'h84, 4000, OpSet);
  gcl_write(Eg, -1, 'hfe, 4000, OpSet);
  apb_sync();
  gcl_commit(Eg, 4, longint'(ptp_ns) + 10000, 16000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  apb_sync();
  gate_traffic(60, 300, 64, 300);

  // new list of 10 us, its change time 9,998 ns into an old cycle
  two_entry_list(Eg, 5000, 5000);
  apb_sync();
  base = s0 + ((longint'(ptp_ns) - s0) / 16000 + 4) * 16000 + 9998;
  if (at_cycle) begin
    $display("tb_top: gcl_ext_at_cycle: commits with the extension at and above the cycle time");
    gcl_commit(Eg, 2, base, 10000, 10000);
    apb_sync();
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_STATUS, v, err);
    check(!err && (v & GFT_GCL_STATUS_PENDING) == 0, $sformatf("GCL_STATUS %0h after a refused commit", v));
    wr(GFT_GATE_BASE(Eg) + GFT_GCL_EXT, 'hffff_ffff);
    wr(GFT_GATE_BASE(Eg) + GFT_GCL_COMMIT, 1);
    apb_sync();
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_STATUS, v, err);
    check(!err && (v & GFT_GCL_STATUS_PENDING) == 0, $sformatf("GCL_STATUS %0h after a refused commit", v));
  end else begin
    $display("tb_top: gcl_ext_below_cycle: extension of 9,999 ns on a cycle of 10,000 ns, change time at %0d",
             base);
    gcl_commit(Eg, 2, base, 10000, 9999);
  end

  // follow the gate state through the held end of the old list, the swap and two new cycles
  gate_state_sample(base + 20000);
  if (!at_cycle) gcl_wait_swap(Eg);
  gate_state_compare("around the change time");
  drain(60000);
  check(tx_frames[Eg] == 120, $sformatf("%0d of 120 frames left", tx_frames[Eg]));
endtask

// ------------------------------------------------------------------
// Loads of the time base beyond 2^64 ns

// Load a time, wait for STEP_DONE and read the time back twice, the second time after the
// nanoseconds have carried into the next second when near is set. The time read must be the
// load plus the cycles since, between the write and STEP_DONE for the start.
task automatic time_load_check(input longint unsigned sec, input int unsigned ns_in, input bit near);
  int unsigned lo, hi, ns;
  bit err;
  longint c_write, c_done;
  wr(GFT_IRQ_ENABLE, GFT_IRQ_STEP_DONE);
  wr(GFT_TB_LOAD_SEC_LO, sec[31:0]);
  wr(GFT_TB_LOAD_SEC_HI, sec[47:32]);
  wr(GFT_TB_LOAD_NS, ns_in);
  apb_sync();
  c_write = cyc;
  wr(GFT_TB_CTRL, GFT_TB_CTRL_LOAD);
  apb_sync();
  while (irq !== 1'b1 && cyc < c_write + 20000) @(posedge clk);
  c_done = cyc;
  check(irq === 1'b1, "the load raises STEP_DONE");
  wr(GFT_IRQ_STATUS, GFT_IRQ_STEP_DONE);
  wr(GFT_IRQ_ENABLE, 0);
  apb_sync();

  // read the time now, and after the next second for a load near its end
  for (int k = 0; k < 2; k++) begin
    longint c0, c1, sec_diff, diff, least, most;
    if (k == 1) idle(near ? 1000 : 100);
    c0 = cyc;
    rd_raw(GFT_TB_TIME_NS, ns, err);
    c1 = cyc;
    rd_raw(GFT_TB_TIME_SEC_LO, lo, err);
    rd_raw(GFT_TB_TIME_SEC_HI, hi, err);
    sec_diff = longint'({hi[15:0], lo}) - longint'(sec);
    least = longint'(real'(c0 - c_done) * 12.5) - 13;
    most = longint'(real'(c1 - c_write) * 12.5) + 13;
    diff = sec_diff > -1000 && sec_diff < 1000 ? sec_diff * 1000000000 + longint'(ns) - longint'(ns_in) : -1;
    $display("tb_top: time_load_wide: load %0d s %0d ns, read %0d s %0d ns, %0d ns later, %0d to %0d expected", sec,
             ns_in, {hi[15:0], lo}, ns, diff, least, most);
    check(!err && diff >= least && diff <= most, $sformatf("load of %0d s %0d ns reads %0d s %0d ns", sec, ns_in,
                                                           {hi[15:0], lo}, ns));
  end
endtask

// Loads of 18,446,744,073 s 999,990,000 ns, just past 2^64 ns after 10 us, and of 2^40 s. The
// time base keeps 48-bit seconds, so both read back as loaded plus the time since.
task automatic t_time_load_wide();
  bring_up();
  basic_setup();
  time_load_check(64'd18446744073, 999990000, 1'b1);
  time_load_check(64'd1 << 40, 0, 1'b0);
endtask

// ------------------------------------------------------------------
// Gate lists cleared by rst_n

// Both banks of engine Eg and the admin bank of the stream gate engine hold entries when rst_n
// is asserted. Every engine loses its lists, so every entry reads as zero after the release, and
// after the first swap the admin bank, which no write has reached since, reads as zero too.
task automatic t_gcl_read_cleared();
  int unsigned g1[6] = '{'h0081, 'h00ff, 'h0042, 'h0018, 'h00c3, 'h0001};
  int unsigned i1[6] = '{11000, 12000, 13000, 14000, 15000, 16000};
  int unsigned o1[6] = '{OpHold, OpRelease, OpSet, OpHold, OpRelease, OpSet};
  int unsigned g2[6] = '{'h00f0, 'h000f, 'h0ff0, 'h0f0f, 'h3c3c, 'h00aa};
  int unsigned i2[6] = '{21000, 22000, 23000, 24000, 25000, 26000};
  int unsigned o2[6] = '{OpSet, OpHold, OpRelease, OpSet, OpHold, OpRelease};
  int unsigned zero[6] = '{0, 0, 0, 0, 0, 0};
  int unsigned g3[6];
  gate_setup();

  // fill both banks of engine Eg, and the stream gate engine's admin bank
  foreach (g1[i]) g1[i] &= (1 << NC) - 1;
  foreach (g3[i]) g3[i] = g2[i] & ((1 << CFG.stream_gates) - 1);
  foreach (g2[i]) g2[i] &= (1 << NC) - 1;
  for (int i = 0; i < 6; i++) gcl_write(Eg, i == 0 ? 0 : -1, g1[i], i1[i], o1[i]);
  apb_sync();
  gcl_commit(Eg, 6, longint'(ptp_ns) + 20000, 200000, 0);
  gcl_wait_swap(Eg);
  for (int i = 0; i < 6; i++) gcl_write(Eg, i == 0 ? 0 : -1, g2[i], i2[i], o2[i]);
  for (int i = 0; i < 6; i++) gcl_write(NP, i == 0 ? 0 : -1, g3[i], i2[i], o2[i]);
  apb_sync();
  gcl_read_check(Eg, 0, 6, g2, i2, o2, "engine Eg before rst_n");
  gcl_read_check(NP, 0, 6, g3, i2, o2, "stream gate engine before rst_n");

  // assert rst_n alone, away from the clock edge
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  rst_n = 1'b1;
  m_reset_core(cyc);
  @(posedge pclk);
  first_access_after_reset("rst_n");
  bring_up();
  basic_setup();
  apb_sync();

  // read every entry as zero
  gcl_read_check(Eg, 0, 6, zero, zero, zero, "engine Eg after rst_n");
  gcl_read_check(NP, 0, 6, zero, zero, zero, "stream gate engine after rst_n");

  // swap once, which leaves the other bank, never written since, in the admin bank
  for (int i = 0; i < 3; i++) gcl_write(Eg, i == 0 ? 0 : -1, 'hff >> i, 30000, OpSet);
  apb_sync();
  gcl_commit(Eg, 3, longint'(ptp_ns) + 20000, 90000, 0);
  gcl_wait_swap(Eg);
  gcl_read_check(Eg, 0, 6, zero, zero, zero, "engine Eg after its first swap");
endtask

// ------------------------------------------------------------------
// A forward step past a pending change time

// A commit with its base 500 us ahead, then a step of 0.6, 1.3 or 2 ms forward. The lists swap in
// the step's cycle, so the swap time is that cycle's time after the step, past the base.
task automatic t_gcl_swap_after_step();
  longint deltas[3] = '{600000, 1300000, 2000000};
  gate_setup();
  foreach (deltas[k]) begin
    longint base, earlier;
    int unsigned lo, hi, ns;
    bit err;
    longint swap;
    two_entry_list(Eg, 40000, 60000);
    apb_sync();
    base = longint'(ptp_ns) + 500000;
    gcl_commit(Eg, 2, base, 100000, 0);
    apb_sync();
    idle(100);
    earlier = longint'(ptp_ns);
    ptp_step(deltas[k]);
    gcl_wait_swap(Eg);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_SEC_LO, lo, err);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_SEC_HI, hi, err);
    rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
    swap = longint'({hi[15:0], lo}) * 1000000000 + ns;
    $display("tb_top: gcl_swap_after_step: base %0d ns, step of %0d ns at %0d ns, swap time %0d ns", base, deltas[k],
             earlier, swap);
    check(swap >= earlier + deltas[k] && swap >= base, $sformatf(
          "step of %0d ns past the base %0d ns: swap time %0d ns, the step came at %0d ns", deltas[k], base, swap,
          earlier + deltas[k]));
  end
endtask
