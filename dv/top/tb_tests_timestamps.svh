// Timestamp and gPTP tests

task automatic run_test_timestamps(input string name, output bit found);
  found = 1'b1;
  case (name)
    "timestamps": t_timestamps();
    "ptp_rtag": t_ptp_rtag();
    "ts_fifo_soft_reset": t_ts_fifo_soft_reset();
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
