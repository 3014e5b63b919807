// Tests of single faults

task automatic run_test_faults(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cpu_short_counters": t_cpu_short_counters();
    "reset_power_on": t_reset_power_on();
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
