// Top-level tests of cut-through

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_ct(input string name, output bit known);
  known = 1'b1;
  case (name)
    "ct_latency": t_ct_latency();
    "ct_line_rate": t_ct_line_rate();
    default: known = 1'b0;
  endcase
endtask

// Latency target from the receive delimiter to the transmit delimiter
localparam longint CtTargetNs = 1000;

// Count the copies each port sends by cut-through. The port counters do not
// yet take the cut-through events, so the switch's own pulses are watched.
int ct_sent[NP];

always @(posedge clk) begin
  for (int p = 0; p < NP; p++) if (dut.ct_good[p]) ct_sent[p]++;
end

// Send one frame alone and return the time from its delimiter in to its delimiter out
task automatic ct_measure(input int src, input int dst, input int id, output longint latency);
  int sent_before;
  int cut_before;
  sent_before = tx_frames[dst];
  cut_before = ct_sent[dst];
  apb_sync();
  send(src, id);
  drain(40000);
  check(tx_frames[dst] == sent_before + 1, $sformatf("one frame out of port %0d", dst));
  check(ct_sent[dst] == cut_before + 1, $sformatf("the frame to port %0d cut through", dst));
  latency = tx_sfd_ptp[dst] - rx_last_ptp[src];
endtask

// Express frames with the gate open and the egress idle, with and without edits
task automatic t_ct_latency();
  int src;
  int src_push;
  int dst;
  int all;
  int lengths[2] = '{64, 1522};
  longint dmac;
  longint dmac_split;
  longint dmac_recover;
  longint smac;
  longint worst;
  int seq;

  bring_up();
  basic_setup();
  src = 0;
  dst = 1;
  src_push = 2;
  all = (1 << NP) - 1;
  dmac = mac('h0200, 'h0000_0c01);
  dmac_split = mac('h0200, 'h0000_0c02);
  dmac_recover = mac('h0200, 'h0000_0c03);
  smac = mac('h0200, 'h0000_0d00);

  // Every class cuts through, with the build's reset delay
  wr(GFT_SW_FWD, GFT_SW_FWD_LEARN_EN | (CFG.ct_delay << GFT_SW_FWD_CT_DELAY_SHIFT) | 'hff);
  // VLAN 2 leaves tagged, and port src_push takes untagged frames into it
  vlan_write(2, all, 0);
  wr(GFT_PORT_BASE(src_push) + GFT_PORT_VLAN, 2);
  fdb_add(dmac, 1, 1 << dst, 1'b1);
  fdb_add(dmac, 2, 1 << dst, 1'b1);
  fdb_add(dmac_split, 1, 1 << dst, 1'b1);
  fdb_add(dmac_recover, 1, 1 << dst, 1'b1);
  stream_add(21, dmac_split, 1, 0, GFT_FRER_MODE_SPLIT, CFG.frer_history, 0, 1 << dst);
  stream_add(22, dmac_recover, 1, 0, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  apb_sync();
  idle(200);

  worst = 0;
  seq = 100;
  foreach (lengths[i]) begin
    int len;
    longint latency[5];
    string names[5] = '{"no edits", "tag removed", "tag pushed", "R-tag inserted", "R-tag removed"};
    len = lengths[i];
    $display("tb_top: ct_latency, %0d-byte frames from port %0d to port %0d", len, src, dst);
    ct_measure(src, dst, frame(dmac, smac, -1, -1, len), latency[0]);
    ct_measure(src, dst, frame(dmac, smac, vtag(0, 1), -1, len), latency[1]);
    // Leave room for the bytes that the edits add
    ct_measure(src_push, dst, frame(dmac, smac + 1, -1, -1, (len > 1518) ? 1518 : len), latency[2]);
    ct_measure(src, dst, frame(dmac_split, smac, -1, -1, (len > 1516) ? 1516 : len), latency[3]);
    ct_measure(src, dst, frame(dmac_recover, smac, -1, seq, len), latency[4]);
    seq++;
    foreach (latency[k]) begin
      $display("tb_top: ct_latency %0d bytes, %s: %0d ns from delimiter in to delimiter out", len, names[k],
               latency[k]);
      check(latency[k] <= CtTargetNs, $sformatf("%0d-byte frame, %s: latency %0d ns within %0d ns", len, names[k],
            latency[k], CtTargetNs));
      if (latency[k] > worst) worst = latency[k];
    end
  end
  $display("tb_top: ct_latency worst %0d ns on the %0d-port build", worst, NP);
endtask

// Line rate on every port with a cut-through class mixed into uniform traffic
task automatic t_ct_line_rate();
  int n;
  int ct_class;
  int cut;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_5100 + p), 1, 1 << p, 1'b1);
  // PCP 7 maps to the top class, which alone cuts through
  ct_class = 7 * CFG.num_classes / 8;
  wr(GFT_SW_FWD, GFT_SW_FWD_LEARN_EN | (CFG.ct_delay << GFT_SW_FWD_CT_DELAY_SHIFT) | (1 << ct_class));
  n = 60;
  m_set_latency_bound(5000 + 8 * (8 + 1522));
  for (int p = 0; p < NP; p++) begin
    int d;
    d = (p + 1) % NP;
    for (int i = 0; i < n; i++) begin
      int len;
      int pcp;
      len = i % 4 == 0 ? 64 : i % 4 == 1 ? 1522 : rnd(64, 1522);
      pcp = i % 3 == 0 ? 7 : 0;
      apb_sync();
      send(p, frame(mac('h0200, 'h0000_5100 + d), mac('h0200, 'h0000_6100 + p), vtag(pcp, 1), -1, len), 0, cyc + 50);
    end
  end
  drain(400000);
  cut = 0;
  for (int p = 0; p < NP; p++) begin
    check(tx_frames[p] == n, $sformatf("port %0d sent %0d of %0d frames", p, tx_frames[p], n));
    cut += ct_sent[p];
  end
  $display("tb_top: ct_line_rate %0d of %0d frames cut through", cut, n * NP);
  check(cut > 0, "some frames of the cut-through class cut through");
endtask
