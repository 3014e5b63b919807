// Traffic and line rate tests

task automatic run_test_traffic(input string name, output bit found);
  found = 1'b1;
  case (name)
    "loopback": t_loopback();
    "acceptance": t_acceptance();
    "rx_errors": t_rx_errors();
    "line_rate": t_line_rate();
    "min_frames": t_min_frames();
    "driver_calls": t_driver_calls();
    "line_rate_large": t_line_rate_uniform();
    "line_rate_b2b": t_line_rate_b2b();
    "rx_runt_behind": t_rx_runt_behind();
    "rx_short_counts": t_rx_short_counts();
    "rx_preamble_any": t_rx_preamble_any();
    default: found = 1'b0;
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
// Receive errors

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
// Back to back at line rate

// Each port first multicasts to the next two ports and then sends to the next one only, so every
// egress queue builds a backlog of Burst frames and keeps it while input and output run at the
// same rate. From its second frame on every port must send at exactly the minimum gap.
task automatic t_line_rate_b2b();
  localparam int Burst = 3;
  int n;
  int lens[$];
  longint group;
  bring_up();
  basic_setup();
  group = mac('h0300, 'h0000_5100);
  for (int p = 0; p < NP; p++) begin
    fdb_add(mac('h0200, 'h0000_5000 + p), 1, 1 << p, 1'b1);
    fdb_add(group + p, 1, (1 << ((p + 1) % NP)) | (1 << ((p + 2) % NP)), 1'b1);
  end
  n = 40;
  // a long frame first, so that the short ones behind it arrive before the queue runs dry
  for (int i = 0; i < n; i++) lens.push_back(i % 4 == 0 ? 1522 : i % 4 == 1 ? 64 : rnd(64, 1522));
  apb_sync();

  // send the same lengths from every port at the same time
  for (int i = 0; i < n; i++)
    for (int p = 0; p < NP; p++) begin
      longint d;
      d = i < Burst ? group + p : mac('h0200, 'h0000_5000 + (p + 1) % NP);
      send(p, frame(d, mac('h0200, 'h0000_6000 + p), -1, -1, lens[i]), 0, cyc + 50);
    end
  drain(150000);
  read_drop_counters();

  // check the gaps and the rate of every port
  for (int p = 0; p < NP; p++) begin
    real rate;
    rate = 8.0 * tx_wire_bytes[p] / real'(tx_last_ptp[p] - tx_first_ptp[p] + 12 * 8);
    $display("tb_top: line_rate_b2b port %0d sent %0d frames, %0d at the minimum gap, %0.2f Mb/s", p, tx_frames[p],
             tx_backtoback[p], 1000.0 * rate);
    check(tx_frames[p] == n + Burst, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n + Burst));
    for (int i = 1; i < tx_gap_extra[p].size(); i++)
      if (tx_gap_extra[p][i] != 0) $display("tb_top: port %0d frame %0d after a gap %0d bytes over the minimum", p, i,
                                            tx_gap_extra[p][i]);
    check(tx_backtoback[p] == tx_frames[p] - 1, $sformatf(
          "port %0d sent %0d of %0d frames after the first at the minimum gap", p, tx_backtoback[p], tx_frames[p] - 1));
    check(rate > 0.9995 && rate < 1.0005, $sformatf("port %0d sent at %0.2f Mb/s, not 1,000", p, 1000.0 * rate));
  end
endtask

// ------------------------------------------------------------------
// Runts and short orphans behind other frames

// Good frames of 64 to 67, 100, 300, 1,000 and 1,522 bytes, each followed at the minimum gap by
// a runt of 63 down to 5 bytes and then by another good frame. Every good frame must leave, and
// each runt counts once in RX_RUNT and DropRxError.
task automatic t_rx_runt_behind();
  int goods[8] = '{64, 65, 66, 67, 100, 300, 1000, 1522};
  int runts[6] = '{63, 60, 44, 24, 12, 5};
  longint dmac, runt_count, drops, runt0, drops0;
  int n, sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_dc01);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  read_raw_counter(0, GFT_CNT_RX_RUNT, runt0);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops0);
  n = 0;
  sent = 0;
  foreach (goods[g])
    foreach (runts[r]) begin
      send(0, frame(dmac, mac('h0200, 'h0000_dc10 + g), -1, -1, goods[g]));
      send(0, frame(dmac, mac('h0200, 'h0000_dc20 + r), -1, -1, runts[r]));
      send(0, frame(dmac, mac('h0200, 'h0000_dc30 + r), -1, -1, goods[(g + r) % 5]));
      n++;
      sent += 2;
    end
  drain(40000);
  read_raw_counter(0, GFT_CNT_RX_RUNT, runt_count);
  read_raw_counter(0, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops);
  $display("tb_top: rx_runt_behind: %0d runts, RX_RUNT %0d, DropRxError %0d, %0d of %0d good frames left", n,
           runt_count - runt0, drops - drops0, tx_frames[Eg], sent);
  check(runt_count - runt0 == n, $sformatf("RX_RUNT counted %0d of %0d runts", runt_count - runt0, n));
  check(drops - drops0 == n, $sformatf("DropRxError counted %0d of %0d runts", drops - drops0, n));
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d good frames left", tx_frames[Eg], sent));
  read_counters(0);
  apb_sync();
  check_cells("after the runts");
endtask

// ------------------------------------------------------------------
// Frames that end in their first bytes or in the preamble, and preambles that are not 0x55

// Read a counter of port p and check how far it moved from its value before
task automatic counter_moved(input int p, input int k, input longint earlier, input longint expected,
                             input string what);
  longint now;
  read_raw_counter(p, k, now);
  $display("tb_top: %s: port %0d counter %0d moved by %0d, expected %0d", test_name, p, k, now - earlier, expected);
  check(now - earlier == expected, $sformatf("%s: counter %0d moved by %0d, expected %0d", what, k, now - earlier,
                                            expected));
endtask

// On port 0, each followed by a good frame 400 cycles later: frames of 0 to 4 bytes with a
// Terminate (RxRunt), 100-byte frames with an Error code in byte 0 to 4 (RxCode), and 100-byte
// frames with an Error or Idle code in lanes 1 to 3 of the Start word or lanes 0 to 2 of the
// preamble word (RxCode, the rest of the frame ignored). Each bad frame counts once in its error
// counter and in DropRxError, and every good frame leaves.
task automatic t_rx_short_counts();
  localparam int In = 0;
  longint dmac, runt0, code0, drop0, frames0;
  int goods, runts, codes;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_e501);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  read_raw_counter(In, GFT_CNT_RX_RUNT, runt0);
  read_raw_counter(In, GFT_CNT_RX_CODE, code0);
  read_raw_counter(In, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drop0);
  read_raw_counter(In, GFT_CNT_RX_FRAMES, frames0);
  goods = 0;
  runts = 0;
  codes = 0;

  // send runts of 0 to 4 bytes
  for (int len = 0; len <= 4; len++) begin
    int id;
    id = m_frame_copy(frame(dmac, mac('h0200, 'h0000_e510), -1, -1, 64));
    m_frame_set_len(id, len);
    send(In, id, 0, cyc + 20);
    send(In, frame(dmac, mac('h0200, 'h0000_e511), -1, -1, 64), 0, cyc + 400);
    runts++;
    goods++;
    drain(4000);
  end

  // send an Error code in byte 0 to 4; the model sees the bytes before it
  for (int b = 0; b <= 4; b++) begin
    int id, seen;
    id = frame(dmac, mac('h0200, 'h0000_e520), -1, -1, 100);
    seen = m_frame_copy(id);
    m_frame_set_len(seen, b);
    send_marred(In, id, RxfCode, b, -1, 0, 1'b0, seen, cyc + 20);
    send(In, frame(dmac, mac('h0200, 'h0000_e521), -1, -1, 64), 0, cyc + 400);
    codes++;
    goods++;
    drain(4000);
  end

  // send an Error or Idle code in preamble byte 1 to 6; the model sees a frame of no bytes
  for (int k = 0; k < 12; k++) begin
    int id, seen;
    id = frame(dmac, mac('h0200, 'h0000_e530), -1, -1, 100);
    seen = m_frame_copy(id);
    m_frame_set_len(seen, 0);
    send_marred(In, id, RxfCode, -1, 1 + k % 6, k < 6 ? 'hfe : 'h07, 1'b1, seen, cyc + 20);
    send(In, frame(dmac, mac('h0200, 'h0000_e531), -1, -1, 64), 0, cyc + 400);
    codes++;
    goods++;
    drain(4000);
  end

  // check the counts
  $display("tb_top: rx_short_counts: %0d runts, %0d code ends, %0d good frames, %0d left port %0d", runts, codes,
           goods, tx_frames[Eg], Eg);
  check(tx_frames[Eg] == goods, $sformatf("%0d of %0d good frames left", tx_frames[Eg], goods));
  counter_moved(In, GFT_CNT_RX_RUNT, runt0, runts, "RX_RUNT");
  counter_moved(In, GFT_CNT_RX_CODE, code0, codes, "RX_CODE");
  counter_moved(In, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drop0, runts + codes, "DropRxError");
  counter_moved(In, GFT_CNT_RX_FRAMES, frames0, goods, "RX_FRAMES");
  read_counters(In);
  apb_sync();
endtask

// Good 100-byte frames on port 0 with one preamble byte, 1 to 6, other than 0x55. The preamble
// is not checked, so every frame is forwarded and counted good.
task automatic t_rx_preamble_any();
  localparam int In = 0;
  int unsigned values[6] = '{'h00, 'hd5, 'h54, 'hff, 'haa, 'h5d};
  longint dmac, frames0;
  int sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_e601);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  read_raw_counter(In, GFT_CNT_RX_FRAMES, frames0);
  sent = 0;

  // send every value in every preamble byte
  for (int b = 1; b <= 6; b++)
    foreach (values[v]) begin
      send_marred(In, frame(dmac, mac('h0200, 'h0000_e610 + b), -1, -1, 100), 0, -1, b, values[v], 1'b0, -1,
                  cyc + 20);
      sent++;
      drain(3000);
    end
  $display("tb_top: rx_preamble_any: %0d frames with a changed preamble byte, %0d left port %0d", sent, tx_frames[Eg],
           Eg);
  check(tx_frames[Eg] == sent, $sformatf("%0d of %0d frames left", tx_frames[Eg], sent));
  counter_moved(In, GFT_CNT_RX_FRAMES, frames0, sent, "RX_FRAMES");
  read_counters(In);
  apb_sync();
endtask
