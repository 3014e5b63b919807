// Tests of single faults

task automatic run_test_faults(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cpu_short_counters": t_cpu_short_counters();
    "reset_power_on": t_reset_power_on();
    "gcl_ext_below_cycle": t_gcl_ext(1'b0);
    "pe_rx_short_orphan": t_pe_rx_short_orphan();
    "gcl_ext_at_cycle": t_gcl_ext(1'b1);
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Short injections are counted once, as DropShort, and never as RX_RUNT

task automatic t_cpu_short_counters();
  longint dmac, src, runts, shorts;
  int unsigned directed;
  int out, sent;
  bring_up();
  basic_setup(1'b1);
  out = NP > 1 ? 1 : 0;
  dmac = mac('h0200, 'h0000_ca01);
  src = mac('h0200, 'h0000_ca00);
  fdb_add(dmac, 1, 1 << out, 1'b1);
  apb_sync();
  sent = tx_frames[out];
  directed = GFT_INJ_DIRECTED | (1 << GFT_INJ_TC_SHIFT) | (1 << out);

  // inject 40, 56 and 59 bytes (short), then 60 bytes, directed and forwarded
  $display("tb_top: cpu_short_counters: three short and one minimum injection of each kind");
  for (int kind = 0; kind < 2; kind++) begin
    int lens[4] = '{44, 60, 63, 64};
    for (int i = 0; i < 4; i++)
      cpu_inject(frame(dmac, src + 4 * kind + i, -1, -1, lens[i]), kind == 0 ? directed : 0);
  end
  drain(20000);
  check(tx_frames[out] == sent + 2, $sformatf("%0d of 2 minimum injections left port %0d", tx_frames[out] - sent,
                                              out));

  // the model counts only the drops
  check(m_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT)) == 6, "the model counts six DropShort");
  check(m_counter(CPU, GFT_CNT_RX_RUNT) == 0, "the model counts no RX_RUNT on the CPU port");
  read_raw_counter(CPU, GFT_CNT_RX_RUNT, runts);
  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT), shorts);
  $display("tb_top: cpu_short_counters: RX_RUNT %0d, DropShort %0d", runts, shorts);
  for (int k = 0; k < 32; k++)
    if (k == GFT_CNT_RX_FRAMES || k == GFT_CNT_RX_RUNT || k == GFT_CNT_DROP(GFT_DROP_SHORT) ||
        k == GFT_CNT_DROP(GFT_DROP_RX_ERROR)) begin
      rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(k));
      rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_HI(k));
    end
  apb_sync();
endtask

// ------------------------------------------------------------------
// Power-on reset: rst_n and presetn low from time zero with the clocks running, so that no
// reset flop sees a falling edge

bit power_on_low = 1'b0;
int power_on_falls = 0;

initial power_on_low = rst_n === 1'b0 && presetn === 1'b0;
always @(negedge rst_n) power_on_falls++;

task automatic t_reset_power_on();
  longint dmac;
  int unsigned v;
  bit err;
  int out;
  check(power_on_low && power_on_falls == 0, $sformatf(
        "both resets low from time zero, %0d falling edges of rst_n", power_on_falls));
  check(cyc_rst > 0 && cyc_rst < 20, $sformatf("rst_n released at cycle %0d", cyc_rst));
  bring_up();
  basic_setup();
  out = NP - 1;

  // add an FDB entry right after the VLAN row of the set-up, then read the row back
  $display("tb_top: reset_power_on: table accesses from cycle %0d after the release", cyc - cyc_rst);
  dmac = mac('h0200, 'h0000_cb01);
  fdb_add(dmac, 1, 1 << out, 1'b1);
  tbl_cmd(GFT_TBL_VLAN, GFT_OP_READ, 1);
  rdc(GFT_TBL_DATA(0));
  rdc(GFT_TBL_DATA(1));
  apb_sync();

  // send a frame through both tables
  send(0, frame(dmac, mac('h0200, 'h0000_cb00), -1, -1, 200));
  drain(20000);
  rd_raw(GFT_TBL_STATUS, v, err);
  check(!err && v == 0, $sformatf("TBL_STATUS %0h after the accesses", v));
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
// A continuation with no reassembly open, shorter than a minimum frame, right behind a start
// mPacket that ends bad. Both discarded reassemblies are counted, and a good frame behind
// them is delivered.

task automatic t_pe_rx_short_orphan();
  longint dmac, fragments, drops, fragments_before, drops_before;
  int f, rounds, Rx, Out;
  int whole[$];
  // the first merge-capable port receives, and the next port sends the good frames on
  Rx = 0;
  while (Rx < NP - 1 && !CFG.merge_mask[Rx]) Rx++;
  Out = (Rx + 1) % NP;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_e804);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  apb_sync();
  check(CFG.merge_mask[Rx], "the receiving port is merge capable");
  read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments_before);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops_before);
  f = 0;
  rounds = 0;

  // continuations of 1 to 56 bytes after the fragment count, each behind a bad start of its
  // own length
  for (int n = 1; n <= 56; n += 5) begin
    int id, start, orphan;
    for (int k = 0; k < 2; k++) begin
      int len;
      len = k == 0 ? 300 : 60;
      id = frame(dmac, mac('h0200, 'h0000_e900 + n), vtag(0, 1), -1, len + 200);
      start = mm_build(id, -1, 0, len, 0, 1);
      orphan = mm_build(id, 0, len, n, 0, 0);
      send(Rx, start, 0, 0, -1, mm_smd_s(f));
      m_mm_rx(Rx, 2, f, -1, 2);
      send(Rx, orphan, 0, 0, -1, mm_smd_c((f + 1) % 4));
      m_mm_rx(Rx, 3, (f + 1) % 4, 0, 1);
      f = (f + 2) % 4;
      rounds++;
      // the second one is followed at once by a good preemptable frame in one mPacket
      if (k == 1) begin
        send_fragments(Rx, frame(dmac, mac('h0200, 'h0000_eb00 + n), vtag(0, 1), -1, 80), f, whole);
        f = (f + 1) % 4;
      end
    end
    // a good frame behind them
    send(Rx, frame(dmac, mac('h0200, 'h0000_ea00 + n), vtag(0, 1), -1, 100));
    drain(20000);
  end
  $display("tb_top: pe_rx_short_orphan: %0d bad starts, each followed by a short continuation", rounds);

  read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops);
  $display("tb_top: pe_rx_short_orphan: RX_FRAGMENT %0d, DropRxError %0d", fragments - fragments_before,
           drops - drops_before);
  check(fragments - fragments_before == 2 * rounds, $sformatf(
        "RX_FRAGMENT counted %0d reassemblies discarded, %0d sent", fragments - fragments_before, 2 * rounds));
  check(drops - drops_before == 2 * rounds, $sformatf("DropRxError counted %0d frames, %0d sent",
                                                      drops - drops_before, 2 * rounds));
  check(mm_errors() == 0, "mPacket checks");
endtask
