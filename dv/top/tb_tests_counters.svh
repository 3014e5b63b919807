// Counter tests

import "DPI-C" function longint m_vb_stat(input int p, input int k);

// Port statistics block
localparam int unsigned VbStatsBase = 'h8000;
localparam int unsigned VbStatsCount = 64;

task automatic run_test_counters(input string name, output bit found);
  found = 1'b1;
  case (name)
    "port_stats": t_port_stats();
    "counters_mixed": t_counters_mixed(1'b0);
    "counters_stats": t_counters_mixed(1'b1);
    "counters_mm_ct": t_counters_mm_ct();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Port statistics of a known mix, counted from the stimulus

// Read one statistics counter, low word first
task automatic stat_read(input int p, input int k, output longint unsigned value);
  int unsigned lo, hi;
  bit err_lo, err_hi;
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_LO(k), lo, err_lo);
  rd_raw(GFT_STAT_BASE(p) + GFT_STAT_HI(k), hi, err_hi);
  check(!err_lo && !err_hi, $sformatf("statistics port %0d counter %0d read without error", p, k));
  value = {hi, lo};
endtask

task automatic stat_expect(input int p, input int k, input longint unsigned want, input string what);
  longint unsigned value;
  stat_read(p, k, value);
  check(value == want, $sformatf("port %0d %s: %0d, sent %0d", p, what, value, want));
endtask

task automatic t_port_stats();
  int in_port, out_port, id;
  longint src;
  bring_up();
  basic_setup();
  in_port = 1;
  out_port = 0;
  src = mac('h0200, 'h0000_0e00);
  apb_sync();

  // Broadcast, multicast and flooded unicast frames in three size bands
  $display("tb_top: port statistics of a known mix");
  for (int i = 0; i < 3; i++) send(in_port, frame(mac('hffff, 'hffff_ffff), src, -1, -1, 100));
  for (int i = 0; i < 2; i++) send(in_port, frame(mac('h0100, 'h5e00_0099), src, -1, -1, 300));
  for (int i = 0; i < 2; i++) send(in_port, frame(mac('h0200, 'h0000_7f00 + i), src, -1, -1, 1000));

  // A runt with a right FCS, one with a wrong FCS, and a frame with a wrong FCS
  send(in_port, frame(mac('h0200, 'h0000_7f10), src, -1, -1, 40));
  id = frame(mac('h0200, 'h0000_7f11), src, -1, -1, 40);
  m_frame_set_byte(id, 20, 'h5a);
  send(in_port, id);
  id = frame(mac('h0200, 'h0000_7f12), src, -1, -1, 200);
  m_frame_set_byte(id, 20, 'h5a);
  send(in_port, id);
  drain(40000);

  stat_expect(in_port, GFT_STAT_RX_BCAST, 3, "RX_BCAST");
  stat_expect(in_port, GFT_STAT_RX_MCAST, 2, "RX_MCAST");
  stat_expect(in_port, GFT_STAT_RX_UNDERSIZE, 1, "RX_UNDERSIZE");
  stat_expect(in_port, GFT_STAT_RX_FRAGMENTS, 1, "RX_FRAGMENTS");
  stat_expect(in_port, GFT_STAT_RX_BAND(1), 3, "RX_BAND_1");
  stat_expect(in_port, GFT_STAT_RX_BAND(2), 1, "RX_BAND_2 (wrong FCS)");
  stat_expect(in_port, GFT_STAT_RX_BAND(3), 2, "RX_BAND_3");
  stat_expect(in_port, GFT_STAT_RX_BAND(4), 2, "RX_BAND_4");
  stat_expect(in_port, GFT_STAT_RX_BAND(0), 0, "RX_BAND_0");
  stat_expect(out_port, GFT_STAT_TX_BCAST, 3, "TX_BCAST");
  stat_expect(out_port, GFT_STAT_TX_MCAST, 2, "TX_MCAST");
  stat_expect(out_port, GFT_STAT_TX_BAND(1), 3, "TX_BAND_1");
  stat_expect(out_port, GFT_STAT_TX_BAND(3), 2, "TX_BAND_3");
  stat_expect(out_port, GFT_STAT_TX_BAND(4), 2, "TX_BAND_4");
  stat_expect(out_port, GFT_STAT_RX_BCAST, 0, "RX_BCAST of the egress port");
  read_counters(in_port);
  read_counters(out_port);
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
// Merge sublayer and cut-through counts against the model

localparam int MmCtCount = 13;
localparam int unsigned MmCtStats[MmCtCount] = '{
    GFT_STAT_MM_TX_FRAGMENTS, GFT_STAT_MM_TX_HOLDS, GFT_STAT_MM_TX_ABANDONED, GFT_STAT_MM_RX_FRAGMENTS,
    GFT_STAT_MM_RX_REASSEMBLED, GFT_STAT_MM_RX_DELIMITER, GFT_STAT_MM_RX_COUNT, GFT_STAT_MM_RX_LOST_END,
    GFT_STAT_MM_RX_BAD_MPACKET, GFT_STAT_CT_SENT, GFT_STAT_CT_STOMPED, GFT_STAT_CT_TRUNCATED, GFT_STAT_CT_STORED
};

// Queue max SDU of the top class on port p, the other class of its register at the reset 1,518
function automatic void top_class_sdu(input int p, input int sdu);
  int c;
  c = NC - 1;
  wr(GFT_PORT_BASE(p) + GFT_PORT_MAX_SDU0 + 4 * (c / 2),
     c % 2 ? (sdu << GFT_PORT_MAX_SDU_ODD_SHIFT) | 1518 : (1518 << GFT_PORT_MAX_SDU_ODD_SHIFT) | sdu);
endfunction

// Read the merge sublayer and cut-through counts of every port as 64-bit values
task automatic read_mm_ct_stats();
  for (int p = 0; p <= NP; p++)
    for (int i = 0; i < MmCtCount; i++) begin
      rdc(GFT_STAT_BASE(p) + GFT_STAT_LO(MmCtStats[i]));
      rdc(GFT_STAT_BASE(p) + GFT_STAT_LO(MmCtStats[i]) + 4);
    end
  apb_sync();
endtask

// Received mPackets with every kind of fault on the port that preempts, preempted frames through
// the loop with a hold in every list cycle, then lone cut-through frames that leave good, stomped
// and truncated, and copies stored because their class is off for cut-through on their port. The
// counts of the merge sublayer and of cut-through are read on every port and compared with the
// model, whose receive counts follow the reassembly rules for each mPacket that a port takes.
task automatic t_counters_mm_ct();
  localparam int Cycle = 50000;
  localparam int HoldAt = 30000;
  localparam int CtStoredOut = NP > 5 ? 5 : 0;
  longint to_tx, to_far, s0, t_read, dmac_rx, dmac_ct, dmac_stored;
  int unsigned ns;
  bit err;
  int f, holds;
  max_cycles = 600000;
  pe_setup(64, to_tx, to_far);
  check(NP > 6 && CFG.merge_mask[PeTx], "the build has the ports of the test");

  // receive faults on the port that preempts
  dmac_rx = mac('h0200, 'h0000_e904);
  fdb_add(dmac_rx, 1, 1 << PeFar, 1'b1);
  f = 0;
  for (int fault = FaultNone; fault <= FaultCode; fault++) begin
    int id, ex, at;
    at = fault == FaultLostStart ? 0 : fault == FaultMissing ? 1 : 2;
    id = frame(dmac_rx, mac('h0200, 'h0000_e910 + fault), vtag(0, 1), -1, 1000);
    ex = frame(dmac_rx, mac('h0200, 'h0000_e920 + fault), vtag(7, 1), -1, 64);
    send_fragments(PeTx, id, f, '{300, 600}, ex, fault, at);
    f = (f + 1) % 4;
    id = frame(dmac_rx, mac('h0200, 'h0000_e930 + fault), vtag(0, 1), -1, 700);
    send_fragments(PeTx, id, f, '{200});
    f = (f + 1) % 4;
    drain(20000);
  end
  // a frame left open by the next first fragment
  begin
    int id;
    id = frame(dmac_rx, mac('h0200, 'h0000_e940), vtag(0, 1), -1, 800);
    send_fragments(PeTx, id, f, '{300, 600}, -1, FaultMissing, 2);
    f = (f + 1) % 4;
    id = frame(dmac_rx, mac('h0200, 'h0000_e941), vtag(0, 1), -1, 600);
    send_fragments(PeTx, id, f, '{200});
    f = (f + 1) % 4;
    drain(20000);
  end
  check(m_vb_stat(PeTx, GFT_STAT_MM_RX_REASSEMBLED) > 0 && m_vb_stat(PeTx, GFT_STAT_MM_RX_LOST_END) > 0,
        "the receive faults reach the model's reassembly");

  // preempted frames through the loop, with a hold in every cycle of the list
  gcl_write(PeTx, 0, 'hff, HoldAt, OpSet);
  gcl_write(PeTx, -1, 'hff, 8000, OpHold);
  gcl_write(PeTx, -1, 'hff, Cycle - HoldAt - 8000, OpRelease);
  apb_sync();
  gcl_commit(PeTx, 3, longint'(ptp_ns) + 10000, Cycle, 0);
  gcl_wait_swap(PeTx);
  rd_raw(GFT_GATE_BASE(PeTx) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  for (int i = 0; i < 8; i++) begin
    send(0, frame(to_tx, mac('h0200, 'h0000_e950), vtag(0, 2), -1, 1522));
    send(PeSrc, frame(to_tx, mac('h0200, 'h0000_e960), vtag(7, 2), -1, rnd(64, 300)), 0, cyc + 400 + 1300 * i);
  end
  drain(200000);
  check(mm_count(PeTx, 2) > 0, "frames were preempted on the loop");

  // lone cut-through frames: good, bad FCS, over the queue max SDU, and stored
  dmac_ct = mac('h0200, 'h0000_e976);
  dmac_stored = mac('h0200, 'h0000_e975);
  fdb_add(dmac_ct, 1, 1 << CtOut, 1'b1);
  fdb_add(dmac_stored, 1, 1 << CtStoredOut, 1'b1);
  top_class_sdu(CtOut, 300);
  top_class_sdu(CtStoredOut, 0);
  ct_enable(1 << (NC - 1));
  for (int i = 0; i < 4; i++) begin
    send(CtIn, frame(dmac_ct, mac('h0200, 'h0000_e980), vtag(7, 1), -1, 200 + 20 * i));
    drain(10000);
    idle(400);
  end
  begin
    int bad;
    bad = frame(dmac_ct, mac('h0200, 'h0000_e981), vtag(7, 1), -1, 250);
    m_frame_set_byte(bad, m_frame_len(bad) - 1, m_frame_byte(bad, m_frame_len(bad) - 1) ^ 'h5a);
    send(CtIn, bad);
    drain(10000);
    idle(400);
  end
  for (int i = 0; i < 2; i++) begin
    send(CtIn, frame(dmac_ct, mac('h0200, 'h0000_e982), vtag(7, 1), -1, 600 + 100 * i));
    drain(10000);
    idle(400);
  end
  for (int i = 0; i < 3; i++) begin
    send(CtIn, frame(dmac_stored, mac('h0200, 'h0000_e983), vtag(7, 1), -1, 300));
    drain(10000);
    idle(400);
  end
  check(m_vb_stat(CtOut, GFT_STAT_CT_SENT) == 4 && m_vb_stat(CtOut, GFT_STAT_CT_STOMPED) == 3 &&
        m_vb_stat(CtOut, GFT_STAT_CT_TRUNCATED) == 2 && m_vb_stat(CtStoredOut, GFT_STAT_CT_STORED) == 3,
        "the model counts every lone cut-through case of the test");

  // holds: one each time the hold entry starts; preemption goes off well away from a start, so
  // the count stays fixed while it is read
  while ((longint'(ptp_ns) - s0) % Cycle < HoldAt + 5000 || (longint'(ptp_ns) - s0) % Cycle > HoldAt + 15000)
    @(posedge clk);
  wr(GFT_PORT_BASE(PeTx) + GFT_PORT_PREEMPT, 1 << (NC - 1));
  apb_sync();
  t_read = longint'(ptp_ns);
  holds = int'((t_read - s0 - HoldAt) / Cycle) + 1;
  m_vb_stat_add(PeTx, GFT_STAT_MM_TX_HOLDS, holds);
  $display("tb_top: counters_mm_ct: %0d holds set by %0d ns", holds, t_read);
  read_mm_ct_stats();
endtask
