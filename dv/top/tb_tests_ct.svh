// Top-level tests of cut-through

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_ct(input string name, output bit known);
  known = 1'b1;
  case (name)
    "ct_latency": t_ct_latency();
    default: known = 1'b0;
  endcase
endtask

// Latency target from the receive delimiter to the transmit delimiter
localparam longint CtTargetNs = 1000;

// Send one frame alone and return the time from its delimiter in to its delimiter out
task automatic ct_measure(input int src, input int dst, input int id, output longint latency);
  int sent_before;
  sent_before = tx_frames[dst];
  apb_sync();
  send(src, id);
  drain(40000);
  check(tx_frames[dst] == sent_before + 1, $sformatf("one frame out of port %0d", dst));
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
