// Timestamp and gPTP tests

task automatic run_test_timestamps(input string name, output bit found);
  found = 1'b1;
  case (name)
    "timestamps": t_timestamps();
    "ptp_rtag": t_ptp_rtag();
    "ts_fifo_soft_reset": t_ts_fifo_soft_reset();
    "time_seconds_wrap": t_time_seconds_wrap();
    "gcl_commit_wide_time": t_gcl_commit_wide_time();
    "time_load_pps": t_time_load_pps();
    default: found = 1'b0;
  endcase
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
// Timestamp FIFOs across a port soft reset

// Port 1 fills both FIFOs past their depth, so OVERFLOW is set in each, and is then put in soft
// reset. The FIFOs are held in reset, so IRQ_TS drops the port's bits and every pop, in reset
// and after the release, finds them empty. A new message then stamps as usual.
task automatic t_ts_fifo_soft_reset();
  localparam int Port = 1;
  int unsigned v;
  bit err;
  int seq;
  bring_up();
  basic_setup();
  apb_sync();
  seq = 'h200;

  // fill both FIFOs of the port past their depth
  for (int i = 0; i < CFG.ts_fifo_depth + 2; i++) send(Port, ptp_frame(Port, 0, seq++));
  for (int i = 0; i < CFG.ts_fifo_depth + 2; i++)
    cpu_inject(ptp_frame(NP, 1, seq++), GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << Port));
  drain(30000);
  $display("tb_top: ts_fifo_soft_reset: the model holds %0d receive and %0d transmit entries", m_ts_count(Port, 0),
           m_ts_count(Port, 1));
  check(m_ts_count(Port, 0) == CFG.ts_fifo_depth && m_ts_count(Port, 1) == CFG.ts_fifo_depth,
        "both FIFOs of the model are full");
  rdc(GFT_IRQ_TS);

  // put the port in soft reset
  tx_reset_window[Port] = 1'b1;
  wr(GFT_PORT_BASE(Port) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(Port) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], $sformatf("port %0d reports IN_RESET", Port));
  rdc(GFT_IRQ_TS);
  ts_pop_check(Port, 1'b0);
  ts_pop_check(Port, 1'b1);

  // release it, and pop the FIFOs empty again
  wr(GFT_PORT_BASE(Port) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(200);
  tx_reset_window[Port] = 1'b0;
  rdc(GFT_IRQ_TS);
  ts_pop_check(Port, 1'b0);
  ts_pop_check(Port, 1'b1);

  // stamp a new message in each direction
  send(Port, ptp_frame(Port, 0, seq++));
  cpu_inject(ptp_frame(NP, 1, seq++), GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << Port));
  drain(30000);
  rdc(GFT_IRQ_TS);
  ts_pop_all(Port, 1'b0);
  ts_pop_all(Port, 1'b1);
  rdc(GFT_IRQ_TS);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Time base at the ends of the 48-bit seconds

localparam longint unsigned TwSecMask = (64'd1 << 48) - 1;
localparam longint TwSlack = 13;

// Cycle and testbench time of every pps pulse
longint pps_cyc[$];
longint pps_ptp[$];
always @(posedge clk)
  if (rst_n && pps === 1'b1) begin
    pps_cyc.push_back(cyc);
    pps_ptp.push_back(longint'(ptp_ns));
  end

// Testbench times between which the loaded time took effect: from the start of the TB_CTRL
// write to STEP_DONE, or one instant when a later event pins it
longint tw_from, tw_to;

// Cycles of the last load's TB_CTRL write (psel to pready) and of its STEP_DONE
longint tw_write_c0, tw_write_c1, tw_done_c;

// Cycles of the last TB_TIME_NS read (psel to pready) and the time it gave
longint tw_read_c0, tw_read_c1;
longint unsigned tw_read_sec;
longint tw_read_ns;

// Load sec and ns and wait for STEP_DONE
task automatic tw_load(input longint unsigned sec, input int unsigned ns_in);
  int n0;
  longint c_write;
  wr(GFT_IRQ_ENABLE, GFT_IRQ_STEP_DONE);
  wr(GFT_TB_LOAD_SEC_LO, sec[31:0]);
  wr(GFT_TB_LOAD_SEC_HI, sec[47:32]);
  wr(GFT_TB_LOAD_NS, ns_in);
  apb_sync();
  n0 = pps_cyc.size();
  c_write = cyc;
  tw_from = longint'(ptp_ns);
  wr(GFT_TB_CTRL, GFT_TB_CTRL_LOAD);
  apb_sync();
  tw_write_c0 = apb_c0;
  tw_write_c1 = apb_c1;
  while (irq !== 1'b1 && cyc < c_write + 20000) @(posedge clk);
  tw_to = longint'(ptp_ns);
  tw_done_c = cyc;
  check(irq === 1'b1, "the load raises STEP_DONE");
  idle(8);
  check(pps_cyc.size() > n0, "the load gives a pps pulse");
  $display("tb_top: %s: load of %0d s %0d ns written from cycle %0d, STEP_DONE %0d cycles later, pps %0d cycles later",
           test_name, sec, ns_in, c_write, (tw_to - tw_from) * 2 / 25, pps_cyc.size() > n0 ? pps_cyc[n0] - c_write : -1);
  wr(GFT_IRQ_STATUS, GFT_IRQ_STEP_DONE);
  wr(GFT_IRQ_ENABLE, 0);
  apb_sync();
endtask

// Nanoseconds from the load time sec0 s ns0 ns to sec s ns ns, the seconds taken modulo 2^48
function automatic longint tw_since(input longint unsigned sec0, input longint ns0, input longint unsigned sec,
                                    input longint ns);
  longint unsigned d;
  longint ds;
  d = (sec - sec0) & TwSecMask;
  ds = d > (TwSecMask >> 1) ? longint'(d) - longint'(TwSecMask) - 1 : longint'(d);
  return ds * 1000000000 + ns - ns0;
endfunction

// Seconds of the time rel ns after the load time sec0 s ns0 ns
function automatic longint unsigned tw_sec_at(input longint unsigned sec0, input longint ns0, input longint rel);
  return (sec0 + longint'((ns0 + rel) / 1000000000)) & TwSecMask;
endfunction

// Judge a time that the design gives for the testbench times t0 to t1, as sec s ns ns
function automatic void tw_judge(input longint unsigned sec0, input longint ns0, input longint unsigned sec,
                                 input longint ns, input longint t0, input longint t1, input string what);
  longint rel, least, most;
  rel = tw_since(sec0, ns0, sec, ns);
  least = t0 - tw_to - TwSlack;
  most = t1 - tw_from + TwSlack;
  $display("tb_top: %s: %s %0d s %0d ns, %0d ns after the load, %0d to %0d expected", test_name, what, sec, ns, rel,
           least, most);
  check(rel >= least && rel <= most, $sformatf("%s %0d s %0d ns, %0d ns after the load, %0d to %0d expected", what, sec,
                                               ns, rel, least, most));
  if (tw_sec_at(sec0, ns0, least) == tw_sec_at(sec0, ns0, most))
    check(sec == tw_sec_at(sec0, ns0, least), $sformatf("%s: the seconds read %0d, %0d expected", what, sec, tw_sec_at(
          sec0, ns0, least)));
endfunction

// Read the time and judge it
task automatic tw_read(input longint unsigned sec0, input longint ns0, input string when);
  int unsigned lo, hi, ns;
  bit err;
  longint t0, t1;
  t0 = longint'(ptp_ns);
  rd_raw(GFT_TB_TIME_NS, ns, err);
  t1 = longint'(ptp_ns);
  tw_read_c0 = apb_c0;
  tw_read_c1 = apb_c1;
  rd_raw(GFT_TB_TIME_SEC_LO, lo, err);
  rd_raw(GFT_TB_TIME_SEC_HI, hi, err);
  check(!err, $sformatf("the time is read %s", when));
  tw_read_sec = {hi[15:0], lo};
  tw_read_ns = ns;
  tw_judge(sec0, ns0, {hi[15:0], lo}, ns, t0, t1, $sformatf("the time %s reads", when));
endtask

// Pop one timestamp and judge its stamp, taking the model's stamp on the testbench's time
task automatic tw_pop(input int p, input bit tx, input longint unsigned sec0, input longint ns0, output longint rel);
  int unsigned v, lo, hi, ns;
  bit err;
  int valid, ovf, seq, msg;
  longint stamp;
  string dir;
  dir = tx ? "transmit" : "receive";
  rel = 0;
  rd_raw(GFT_PORT_BASE(p) + (tx ? GFT_TS_TX_POP : GFT_TS_RX_POP), v, err);
  m_ts_pop(p, tx, valid, ovf, seq, msg, stamp);
  check(!err && v[31] && valid && v[15:0] == seq[15:0] && v[19:16] == msg[3:0], $sformatf(
        "port %0d %s pop %08h, model valid %0d type %0d seq %0d", p, dir, v, valid, msg, seq));
  if (err || !v[31] || !valid) return;
  rd_raw(GFT_PORT_BASE(p) + (tx ? GFT_TS_TX_SEC_LO : GFT_TS_RX_SEC_LO), lo, err);
  rd_raw(GFT_PORT_BASE(p) + (tx ? GFT_TS_TX_SEC_HI : GFT_TS_RX_SEC_HI), hi, err);
  rd_raw(GFT_PORT_BASE(p) + (tx ? GFT_TS_TX_NS : GFT_TS_RX_NS), ns, err);
  rel = tw_since(sec0, ns0, {hi[15:0], lo}, ns);
  tw_judge(sec0, ns0, {hi[15:0], lo}, ns, stamp, stamp, $sformatf("port %0d %s stamp", p, dir));
endtask

// A load of 2^48 - 1 s and 999,990,000 ns carries out of the last second 10 us later, and the
// seconds count on from 0. The pps pulse of the carry pins the testbench time of the load, and
// must come 10 us after the time took the loaded value. Three gPTP messages are received
// before, across and after the carry, and an injection is captured after it. Extraction is
// held off, so the trapped copies wait at the CPU port and are left there.
task automatic t_time_seconds_wrap();
  localparam longint unsigned Sec0 = (64'd1 << 48) - 1;
  localparam longint Ns0 = 999990000;
  localparam int In = 1;
  localparam int Out = 2;
  longint c_write, rel, last_rel;
  int n0, seq;
  bring_up();
  basic_setup(1'b1);
  extract_ready_pct = 0;
  apb_sync();
  seq = 'h300;
  tw_load(Sec0, Ns0);
  n0 = pps_cyc.size();
  tw_read(Sec0, Ns0, "after the load");

  // send messages with their delimiters 3 us and 500 ns before the carry and 3 us after it
  c_write = cyc - (longint'(ptp_ns) - tw_from) * 2 / 25;
  send(In, ptp_frame(In, 0, seq++), 0, c_write + 560);
  send(In, ptp_frame(In, 1, seq++), 0, c_write + 760);
  send(In, ptp_frame(In, 2, seq++), 0, c_write + 1040);
  wait_ptp(tw_to + 10000 + 200);
  check(pps_cyc.size() > n0, "the carry out of the last second gives a pps pulse");
  if (pps_cyc.size() > n0) begin
    longint t_carry;
    t_carry = pps_ptp[n0];
    $display("tb_top: %s: carry pps %0d ns after the TB_CTRL write, %0d to %0d expected", test_name, t_carry - tw_from,
             10000 - TwSlack, tw_to - tw_from + 10000 + TwSlack);
    check(t_carry >= tw_from + 10000 - TwSlack && t_carry <= tw_to + 10000 + TwSlack, $sformatf(
          "the carry pps comes %0d ns after the TB_CTRL write, 10 us after the loaded time took effect", t_carry -
          tw_from));
    tw_from = t_carry - 10000;
    tw_to = t_carry - 10000;
  end
  tw_read(Sec0, Ns0, "after the carry");
  while (rx_busy[In]) @(posedge clk);
  idle(400);
  m_port_optional(CPU);

  // pop the receive stamps, in order
  last_rel = 0;
  for (int i = 0; i < 3; i++) begin
    tw_pop(In, 1'b0, Sec0, Ns0, rel);
    if (i > 0) check(rel > last_rel, $sformatf("receive stamp %0d comes after the one before it", i));
    last_rel = rel;
  end

  // capture an injection after the carry
  cpu_inject(ptp_frame(NP, 0, seq++), GFT_INJ_DIRECTED | GFT_INJ_TS_REQ | (1 << Out));
  drain(20000);
  tw_pop(Out, 1'b1, Sec0, Ns0, rel);

  // read the time again later
  idle(4000);
  tw_read(Sec0, Ns0, "later");
  check(pps_cyc.size() == n0 + 1, $sformatf("%0d pps pulses after the load's, 1 expected", pps_cyc.size() - n0));
endtask

// The time is loaded to 10,000,000,000 s, above 2^63 ns, and two port engines commit a one-entry
// list with a 100 us cycle, one with its base at 0 s and one at 9,999,999,999 s. Both bases have
// passed, so each is advanced by the smallest whole number of cycles that puts it at or after
// the resolution plus 2,000 ns, and both must swap within one cycle of the commit with the
// swap time of that rule and the gates of the entry.
task automatic t_gcl_commit_wide_time();
  localparam longint unsigned Sec0 = 64'd10000000000;
  localparam int unsigned Cycle = 100000;
  localparam int unsigned Gates = 1;
  longint unsigned bases[2] = '{64'd0, 64'd9999999999};
  int engines[2];
  longint t_start[2], t_end[2], t_seen[2];
  int unsigned status[2];
  bit swapped[2];
  longint limit;
  engines = '{1, NP - 1};
  bring_up();
  basic_setup();
  tw_load(Sec0, 0);
  tw_read(Sec0, 0, "after the load");
  foreach (engines[k]) gcl_write(engines[k], 0, Gates, Cycle, OpSet);
  apb_sync();

  // commit both, timing each access
  foreach (engines[k]) begin
    int unsigned g;
    g = GFT_GATE_BASE(engines[k]);
    wr(g + GFT_GCL_LEN, 1);
    wr(g + GFT_GCL_BASE_SEC_LO, bases[k][31:0]);
    wr(g + GFT_GCL_BASE_SEC_HI, bases[k][47:32]);
    wr(g + GFT_GCL_BASE_NS, 0);
    wr(g + GFT_GCL_CYCLE, Cycle);
    wr(g + GFT_GCL_EXT, 0);
    apb_sync();
    t_start[k] = longint'(ptp_ns);
    wr(g + GFT_GCL_COMMIT, 1);
    apb_sync();
    t_end[k] = longint'(ptp_ns);
    swapped[k] = 1'b0;
  end

  // poll both until the latest swap the rule allows, and 50 us more
  limit = t_end[1] + 3000 + Cycle + 50000;
  while (longint'(ptp_ns) < limit && !(swapped[0] && swapped[1]))
    foreach (engines[k])
      if (!swapped[k]) begin
        bit err;
        rd_raw(GFT_GATE_BASE(engines[k]) + GFT_GCL_STATUS, status[k], err);
        if (!err && (status[k] & GFT_GCL_STATUS_SWAPPED)) begin
          swapped[k] = 1'b1;
          t_seen[k] = longint'(ptp_ns);
        end
      end

  foreach (engines[k]) begin
    int unsigned g, lo, hi, ns, state;
    bit err;
    longint rel, phase;
    g = GFT_GATE_BASE(engines[k]);
    rd_raw(g + GFT_GCL_STATUS, status[k], err);
    rd_raw(g + GFT_GCL_GATE_STATE, state, err);
    $display("tb_top: %s: engine %0d with base %0d s: status %0h, gates %0h, %0d us after the commit", test_name,
             engines[k], bases[k], status[k], state, (longint'(ptp_ns) - t_end[k]) / 1000);
    check(swapped[k], $sformatf("engine %0d with base %0d s swaps within one cycle of its commit", engines[k],
                                bases[k]));
    check(status[k] == (GFT_GCL_STATUS_SWAPPED | GFT_GCL_STATUS_ACTIVE), $sformatf(
          "engine %0d status %0h, SWAPPED and ACTIVE expected", engines[k], status[k]));
    check(state == Gates, $sformatf("engine %0d gates %0h, %0h expected", engines[k], state, Gates));
    if (!swapped[k]) continue;
    rd_raw(g + GFT_GCL_SWAP_SEC_LO, lo, err);
    rd_raw(g + GFT_GCL_SWAP_SEC_HI, hi, err);
    rd_raw(g + GFT_GCL_SWAP_NS, ns, err);
    // the base is a whole second and the cycle divides a second
    phase = longint'(ns) % Cycle;
    rel = tw_since(Sec0, 0, {hi[15:0], lo}, ns);
    $display("tb_top: %s: engine %0d swap time %0d s %0d ns, %0d ns into a cycle", test_name, engines[k], {hi[15:0], lo},
             ns, phase);
    check(rel >= t_start[k] - tw_to + 2000 - TwSlack && rel < t_end[k] - tw_from + 3000 + Cycle + TwSlack, $sformatf(
          "engine %0d swap time %0d ns after the load, %0d to %0d expected", engines[k], rel, t_start[k] - tw_to + 2000,
          t_end[k] - tw_from + 3000 + Cycle));
    check(phase < 13, $sformatf("engine %0d swap time %0d ns after a whole cycle from its base, under 13 expected",
                                engines[k], phase));
    check(t_seen[k] - tw_from >= rel - TwSlack, $sformatf("engine %0d reports its swap before its swap time",
                                                           engines[k]));
  end
endtask

// A load of 5 s 999,990,000 ns is a step by its difference from the time in the cycle in which
// the TB_CTRL write takes effect, so the time reaches 6 s exactly 800 cycles after that cycle,
// however long the step stays pending. That cycle lies within the write and is placed by each
// time read since. The pps of the load must come at the apply, before STEP_DONE, and that of the
// carry exactly 800 cycles after the write took effect.
task automatic t_time_load_pps();
  localparam longint unsigned Sec0 = 5;
  localparam longint Ns0 = 999990000;
  localparam longint CarryCycles = 800;
  int n0;
  int unsigned status;
  bit err;
  longint first, last, pps_load, pps_carry;
  bring_up();
  basic_setup();
  n0 = pps_cyc.size();

  // load, and check that STEP_BUSY is clear once STEP_DONE is seen
  tw_load(Sec0, Ns0);
  rd_raw(GFT_TB_STATUS, status, err);
  check(!err && (status & GFT_TB_STATUS_STEP_BUSY) == 0, $sformatf("TB_STATUS %0h after STEP_DONE, STEP_BUSY clear",
                                                                    status));
  first = tw_write_c0;
  last = tw_write_c1;
  $display("tb_top: %s: TB_CTRL write in cycles %0d to %0d, STEP_DONE in cycle %0d", test_name, tw_write_c0,
           tw_write_c1, tw_done_c);

  // check the pps of the load, which the apply gives
  pps_load = pps_cyc.size() > n0 ? pps_cyc[n0] : -1;
  check(pps_load >= tw_write_c0 && pps_load <= tw_done_c, $sformatf(
        "the pps of the load in cycle %0d, %0d to %0d expected (the write to STEP_DONE)", pps_load, tw_write_c0,
        tw_done_c));
  if (pps_load >= 0 && last > pps_load) last = pps_load;

  // read the time, and let it place the cycle of the write's effect
  tw_read(Sec0, Ns0, "after the load");
  tw_narrow_load(Sec0, Ns0, "after the load", first, last);
  wait_ptp(tw_to + 10000 + 200);
  tw_read(Sec0, Ns0, "after the carry");
  tw_narrow_load(Sec0, Ns0, "after the carry", first, last);
  check(first <= last, "the reads of the time agree with the write on the cycle of the load's effect");

  // the carry must come exactly 800 cycles after that cycle
  check(pps_cyc.size() == n0 + 2, $sformatf("%0d pps pulses, 2 expected", pps_cyc.size() - n0));
  if (pps_cyc.size() != n0 + 2 || first > last) return;
  pps_carry = pps_cyc[n0+1];
  $display("tb_top: %s: pps of the carry %0d cycles after that of the load, %0d to %0d expected", test_name,
           pps_carry - pps_load, first + CarryCycles - pps_load, last + CarryCycles - pps_load);
  check(pps_carry >= first + CarryCycles && pps_carry <= last + CarryCycles, $sformatf(
        "the pps pulses of the load and of the carry are %0d cycles apart, %0d to %0d expected", pps_carry - pps_load,
        first + CarryCycles - pps_load, last + CarryCycles - pps_load));
endtask

// Narrow the cycles first to last in which the load of sec0 s ns0 ns took effect by the last time
// read. The read gives the time of one cycle within its access, which must be a whole number of
// 12.5 ns cycles after the loaded time. The 1 ns allowed covers the rounding to whole ns.
task automatic tw_narrow_load(input longint unsigned sec0, input longint ns0, input string when,
                              inout longint first, inout longint last);
  longint rel, cycles;
  rel = tw_since(sec0, ns0, tw_read_sec, tw_read_ns);
  cycles = (2 * rel + 12) / 25;
  check(rel >= 0 && 2 * rel >= 25 * cycles - 2 && 2 * rel <= 25 * cycles + 2, $sformatf(
        "the time %s is %0d ns after the load, a whole number of cycles expected", when, rel));
  if (tw_read_c0 - cycles > first) first = tw_read_c0 - cycles;
  if (tw_read_c1 - cycles < last) last = tw_read_c1 - cycles;
  $display("tb_top: %s: the time %s read in cycles %0d to %0d, %0d cycles after the load took effect in %0d to %0d",
           test_name, when, tw_read_c0, tw_read_c1, cycles, first, last);
endtask
