// Coverage closure tests

import "DPI-C" function void m_drop_add(input int p, input int r, input int n);

// Ports of these tests
localparam int CovIn = 0;
localparam int CovOut = 1;
localparam int CovVictim = NP > 3 ? 2 : 1;
localparam int CovFar = NP > 3 ? 3 : 2;
localparam int CovFeed = NP > 4 ? 4 : 0;
localparam int CovOther = NP > 5 ? 5 : 0;

task automatic run_test_coverage(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_reset_idle": t_cov_reset_idle();
    "cov_tx_pcp": t_cov_tx_pcp();
    "cov_cpu_short": t_cov_cpu_short();
    "cov_cpu_stall": t_cov_cpu_stall();
    "cov_reset_port": t_cov_reset_port();
    "cov_reset_apb": t_cov_reset_apb();
    "cov_reset_core": t_cov_reset_core();
    "cov_mm_checks": t_cov_mm_checks();
    "cov_ct_merge": t_cov_ct_merge();
    "cov_frer_timer": t_cov_frer_timer();
    "cov_ct_runt": t_cov_ct_runt();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Resets of an idle switch

// presetn and then rst_n asserted alone with no frame moving, and a frame through after each
task automatic t_cov_reset_idle();
  longint dmac;
  bit moving;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_c9d1);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);

  // presetn alone
  moving = 1'b0;
  for (int p = 0; p < NP; p++) moving |= rx_busy[p] || tx_in_frame[p];
  check(!moving, "no frame moving at presetn");
  @(posedge pclk);
  presetn = 1'b0;
  repeat (12) @(posedge pclk);
  presetn = 1'b1;
  first_access_after_reset("presetn");
  rdc(GFT_SW_FWD);
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);
  check(tx_frames[Eg] == 2, $sformatf("%0d of 2 frames left port %0d across presetn", tx_frames[Eg], Eg));

  // rst_n alone, just after an edge as in the other reset tests
  moving = 1'b0;
  for (int p = 0; p < NP; p++) moving |= rx_busy[p] || tx_in_frame[p];
  check(!moving, "no frame moving at rst_n");
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  rst_n = 1'b1;
  m_reset_core(cyc);
  @(posedge pclk);
  first_access_after_reset("rst_n");

  // the switch comes back empty and forwards again
  bring_up();
  basic_setup();
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  send(0, frame(dmac, mac('h0200, 'h0000_c9d0), -1, -1, 100));
  drain(20000);
  check(tx_frames[Eg] == 3, $sformatf("%0d of 3 frames left port %0d", tx_frames[Eg], Eg));
endtask

// ------------------------------------------------------------------
// Extraction stream held still while m_tready is low

bit cov_axi_watch = 1'b0;
int cov_axi_errors = 0;
int cov_axi_stalls = 0;
bit cov_axi_held = 1'b0;
logic [31:0] cov_axi_data;
logic [3:0] cov_axi_keep;
logic cov_axi_last;

always @(posedge clk) begin
  if (!rst_n || !cov_axi_watch) cov_axi_held = 1'b0;
  else begin
    if (cov_axi_held && (m_tvalid !== 1'b1 || m_tdata !== cov_axi_data || m_tkeep !== cov_axi_keep ||
                         m_tlast !== cov_axi_last)) begin
      cov_axi_errors++;
      if (cov_axi_errors <= 3) check(1'b0, "extraction word changed while m_tready was low");
    end
    cov_axi_held = m_tvalid === 1'b1 && m_tready !== 1'b1;
    if (cov_axi_held) cov_axi_stalls++;
    cov_axi_data = m_tdata;
    cov_axi_keep = m_tkeep;
    cov_axi_last = m_tlast;
  end
end

// ------------------------------------------------------------------
// Tagged frames of every PCP sent out of a tagged port

task automatic t_cov_tx_pcp();
  longint dmac;
  int sent;
  bring_up();
  basic_setup();
  // VLAN 9 tagged on every port
  vlan_write(9, (1 << NP) - 1, 0);
  dmac = mac('h0200, 'h0000_c901);
  fdb_add(dmac, 9, 1 << CovOut, 1'b1);
  capture(1 << CovOut);
  apb_sync();
  sent = tx_frames[CovOut];

  // send one frame of each PCP, spaced so that none waits
  for (int pcp = 0; pcp < 8; pcp++)
    send(CovIn, frame(dmac, mac('h0200, 'h0000_c900 + pcp), vtag(pcp, 9), -1, 100 + 20 * pcp), 0, cyc + pcp * 500);
  drain(30000);
  check(tx_frames[CovOut] == sent + 8, $sformatf("%0d of 8 tagged frames left port %0d", tx_frames[CovOut] - sent,
                                                 CovOut));
  dissect(1 << CovOut);
endtask

// ------------------------------------------------------------------
// Injected frames under 60 bytes are dropped at the CPU port

task automatic t_cov_cpu_short();
  longint dmac, src;
  int sent, lens[5];
  int unsigned directed;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_c9a1);
  src = mac('h0200, 'h0000_c9a0);
  fdb_add(dmac, 1, 1 << CovOut, 1'b1);
  apb_sync();
  sent = tx_frames[CovOut];
  directed = GFT_INJ_DIRECTED | (2 << GFT_INJ_TC_SHIFT) | (1 << CovOut);

  // lengths with FCS: 56 and 59 bytes injected are short, 60 and 61 pass
  lens = '{60, 63, 64, 65, 62};
  for (int i = 0; i < 4; i++) cpu_inject(frame(dmac, src + i, -1, -1, lens[i]), directed);
  // a short frame to be forwarded is dropped as well
  cpu_inject(frame(dmac, src + 8, -1, -1, lens[4]), 0);
  cpu_inject(frame(dmac, src + 9, -1, -1, 80), 0);
  drain(20000);

  check(m_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT)) == 3, $sformatf(
        "the model counts %0d short injections, 3 sent", m_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT))));
  check(tx_frames[CovOut] == sent + 3, $sformatf("%0d of 3 injected frames left port %0d", tx_frames[CovOut] - sent,
                                                 CovOut));
  begin
    longint short_drops, error_drops, runts;
    read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT), short_drops);
    read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_RX_ERROR), error_drops);
    read_raw_counter(CPU, GFT_CNT_RX_RUNT, runts);
    $display("tb_top: cov_cpu_short: CPU port counts DropShort %0d, DropRxError %0d, RX_RUNT %0d", short_drops,
             error_drops, runts);
  end
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SHORT)));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_HI(GFT_CNT_DROP(GFT_DROP_SHORT)));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_RX_ERROR)));
  rdc(GFT_PORT_BASE(CovOut) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SHORT)));
  apb_sync();
endtask

// ------------------------------------------------------------------
// Extraction under heavy backpressure

task automatic t_cov_cpu_stall();
  longint dmac;
  int got;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_c9b1);
  fdb_add(dmac, 1, 1 << CPU, 1'b1);
  apb_sync();
  got = cpu_frames;
  cov_axi_watch = 1'b1;
  extract_ready_pct = 20;

  // frames of every class from four ports, faster than the CPU takes them
  for (int i = 0; i < 24; i++)
    send(i % 4, frame(dmac, mac('h0200, 'h0000_c9b0 + i), vtag(i % 8, 1), -1, rnd(64, 900)), 0, cyc + (i / 4) * 400);
  drain(200000);
  extract_ready_pct = 100;
  cov_axi_watch = 1'b0;
  $display("tb_top: cov_cpu_stall: %0d frames extracted, %0d stalled cycles", cpu_frames - got, cov_axi_stalls);
  check(cpu_frames == got + 24, $sformatf("%0d of 24 frames extracted", cpu_frames - got));
  check(cov_axi_stalls > 100, $sformatf("the extraction stream was held for %0d cycles", cov_axi_stalls));
  check(cov_axi_errors == 0, "extraction words held still while stalled");
endtask

// ------------------------------------------------------------------
// Resets against traffic

// Long frames of the reset tests: into CovVictim to CovFar, and into CovFeed to CovVictim
longint cov_to_far = 0;
longint cov_to_victim = 0;
int cov_uid = 0;

task automatic cov_reset_setup();
  bring_up();
  basic_setup();
  cov_to_far = mac('h0200, 'h0000_caf3);
  cov_to_victim = mac('h0200, 'h0000_caf2);
  fdb_add(cov_to_far, 1, 1 << CovFar, 1'b1);
  fdb_add(cov_to_victim, 1, 1 << CovVictim, 1'b1);
  apb_sync();
endtask

// Receive a long frame on port p and wait until it is well inside the frame
task automatic cov_rx_long(input int p, input longint dmac);
  int received;
  received = rx_frames[p];
  send(p, frame(dmac, mac('h0200, 'h0000_cb00 + cov_uid++), -1, -1, 1500));
  while (rx_frames[p] == received) @(posedge clk);
  idle(200);
endtask

// Send a long frame out of port p from CovFeed and wait until it is on the wire with the receive
// ports idle
task automatic cov_tx_long(input int p);
  send(CovFeed, frame(p == CovVictim ? cov_to_victim : cov_to_far, mac('h0200, 'h0000_cc00 + cov_uid++), -1, -1,
                      1500));
  wait_on_wire(p);
  idle(100);
endtask

function automatic bit cov_rx_idle();
  for (int p = 0; p < NP; p++) if (rx_busy[p]) return 1'b0;
  return 1'b1;
endfunction

// Soft reset of CovVictim with the given traffic on it, then a frame each way through it
task automatic cov_port_round(input bit rx_traffic, input bit tx_traffic);
  int unsigned v;
  bit err;
  int far_sent, aborts, victim_sent;
  longint drops_before, aborts_rx;
  read_raw_counter(CovVictim, GFT_CNT_DROP(GFT_DROP_SOFT_RESET), drops_before);
  read_raw_counter(CovVictim, GFT_CNT_RX_ABORT, aborts_rx);
  far_sent = tx_frames[CovFar];
  victim_sent = tx_frames[CovVictim];
  aborts = tx_aborts[CovVictim];
  if (tx_traffic) cov_tx_long(CovVictim);
  if (rx_traffic) cov_rx_long(CovVictim, cov_to_far);
  check(tx_in_frame[CovVictim] == tx_traffic && rx_busy[CovVictim] == rx_traffic, $sformatf(
        "port %0d receives %0b and sends %0b before the reset", CovVictim, rx_busy[CovVictim], tx_in_frame[CovVictim]));

  // reset the port and wait for IN_RESET
  tx_reset_window[CovVictim] = 1'b1;
  m_port_optional(CovVictim);
  wr(GFT_PORT_BASE(CovVictim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(CovVictim) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], $sformatf("port %0d reports IN_RESET", CovVictim));
  while (rx_busy[CovVictim]) @(posedge clk);
  idle(400);

  // the frame received is dropped and counted, the frame sent ends with an Error word
  begin
    longint drops, rx_aborted;
    read_raw_counter(CovVictim, GFT_CNT_DROP(GFT_DROP_SOFT_RESET), drops);
    read_raw_counter(CovVictim, GFT_CNT_RX_ABORT, rx_aborted);
    $display("tb_top: cov_reset_port: receive %0b send %0b: DropSoftReset %0d, RX_ABORT %0d", rx_traffic, tx_traffic,
             drops - drops_before, rx_aborted - aborts_rx);
    check(rx_aborted - aborts_rx == longint'(rx_traffic), $sformatf(
          "port %0d counts %0d frames ended with RxAbort, %0d expected", CovVictim, rx_aborted - aborts_rx, rx_traffic));
    // the frame on the wire is not a drop
    check(drops - drops_before == longint'(rx_traffic), $sformatf("port %0d counts %0d drops for the reset, %0d expected",
                                                                  CovVictim, drops - drops_before, rx_traffic));
    m_drop_add(CovVictim, GFT_DROP_SOFT_RESET, int'(rx_traffic));
  end
  check(tx_frames[CovFar] == far_sent, $sformatf("no copy of the aborted frame left port %0d", CovFar));
  check(tx_aborts[CovVictim] == aborts + int'(tx_traffic), $sformatf(
        "port %0d ended %0d frames with Error words", CovVictim, tx_aborts[CovVictim] - aborts));
  check(tx_frames[CovVictim] == victim_sent, $sformatf("no frame completed on port %0d", CovVictim));
  rdc(GFT_PORT_BASE(CovVictim) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SOFT_RESET)));
  rdc(GFT_PORT_BASE(CovVictim) + GFT_COUNTER_LO(GFT_CNT_TX_FRAMES));

  // release and send a frame each way
  m_inflight_optional();
  wr(GFT_PORT_BASE(CovVictim) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(2000);
  tx_reset_window[CovVictim] = 1'b0;
  far_sent = tx_frames[CovFar];
  victim_sent = tx_frames[CovVictim];
  send(CovVictim, frame(cov_to_far, mac('h0200, 'h0000_cd00 + cov_uid++), -1, -1, 300));
  send(CovFeed, frame(cov_to_victim, mac('h0200, 'h0000_cd00 + cov_uid++), -1, -1, 300));
  drain(40000);
  check(tx_frames[CovFar] == far_sent + 1 && tx_frames[CovVictim] == victim_sent + 1, $sformatf(
        "a frame each way through port %0d after the reset", CovVictim));
endtask

task automatic t_cov_reset_port();
  int unsigned free0, v;
  bit err;
  cov_reset_setup();
  rd_raw(GFT_SW_FREE_CELLS, free0, err);
  for (int round = 0; round < 4; round++) cov_port_round(round[0], round[1]);
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && v == free0, $sformatf("%0d free cells after the resets, %0d before", v, free0));
endtask

// presetn alone with traffic: every frame still arrives
task automatic t_cov_reset_apb();
  cov_reset_setup();
  for (int round = 1; round < 4; round++) begin
    int far_sent, victim_sent;
    far_sent = tx_frames[CovFar];
    victim_sent = tx_frames[CovVictim];
    if (round[1]) cov_tx_long(CovVictim);
    if (round[0]) cov_rx_long(CovVictim, cov_to_far);
    check(tx_in_frame[CovVictim] == round[1] && rx_busy[CovVictim] == round[0], $sformatf(
          "round %0d: traffic as planned at presetn", round));
    apb_sync();
    @(posedge pclk);
    presetn = 1'b0;
    repeat (12) @(posedge pclk);
    presetn = 1'b1;
    first_access_after_reset("presetn");
    rdc(GFT_PORT_BASE(CovVictim) + GFT_PORT_CTRL);
    rdc(GFT_SW_FWD);
    drain(40000);
    check(tx_frames[CovFar] == far_sent + int'(round[0]) && tx_frames[CovVictim] == victim_sent + int'(round[1]),
          $sformatf("round %0d: every frame arrived across presetn", round));
  end
endtask

// rst_n alone with traffic: the switch comes back empty and forwards again
task automatic t_cov_reset_core();
  for (int round = 1; round < 4; round++) begin
    int far_sent;
    cov_reset_setup();
    if (round[1]) cov_tx_long(CovFar);
    if (round[0]) cov_rx_long(CovVictim, cov_to_far);
    check(tx_in_frame[CovFar] == round[1] && rx_busy[CovVictim] == round[0], $sformatf(
          "round %0d: traffic as planned at rst_n", round));
    if (!round[0]) check(cov_rx_idle(), $sformatf("round %0d: every receive port idle at rst_n", round));
    for (int p = 0; p < NP; p++) tx_reset_window[p] = 1'b1;
    m_inflight_optional();
    for (int p = 0; p <= NP; p++) m_port_optional(p);
    // Assert rst_n just after an edge, because its asynchronous clear of tx_valid in the same step
    // as an edge would race the monitors
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    m_reset_core(cyc);
    @(posedge pclk);
    first_access_after_reset("rst_n");
    while (!cov_rx_idle()) @(posedge clk);
    idle(200);
    for (int p = 0; p < NP; p++) tx_reset_window[p] = 1'b0;

    // the registers are back at reset and a frame goes through
    bring_up();
    rdc(GFT_PORT_BASE(CovVictim) + GFT_PORT_CTRL);
    rdc(GFT_PORT_BASE(CovFar) + GFT_COUNTER_LO(GFT_CNT_TX_FRAMES));
    cov_reset_setup();
    far_sent = tx_frames[CovFar];
    send(CovVictim, frame(cov_to_far, mac('h0200, 'h0000_ce00 + round), -1, -1, 200));
    drain(40000);
    check(tx_frames[CovFar] == far_sent + 1, $sformatf("round %0d: a frame through after rst_n", round));
  end
endtask

// ------------------------------------------------------------------
// Check values on a merge-capable receive port: a first fragment with a bad check value, and an
// express frame that carries the check value of a non-final mPacket

task automatic t_cov_mm_checks();
  localparam int Rx = 1;
  localparam int Out = NP > 4 ? 4 : 0;
  longint dmac, fragments0, fragments1, drops0, drops1, fcs0, fcs1;
  int id, len, sent, f;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_cf04);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  apb_sync();
  check(CFG.merge_mask[Rx], "the receiving port is merge capable");
  sent = tx_frames[Out];
  f = 0;

  // a first fragment with a bad check value and its one continuation: two reassembly errors,
  // each a frame counted as RxFragment and DropRxError, at phases of the receive words 5 cycles apart
  for (int round = 0; round < 16; round++) begin
    read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments0);
    read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops0);
    sent = tx_frames[Out];
    idle(round * 5);
    id = frame(dmac, mac('h0200, 'h0000_cf10), vtag(0, 1), -1, 800);
    send_fragments(Rx, id, f, '{400}, -1, FaultBadCheck, 0);
    f = (f + 1) % 4;
    id = frame(dmac, mac('h0200, 'h0000_cf11), vtag(0, 1), -1, 600);
    send_fragments(Rx, id, f, '{300});
    f = (f + 1) % 4;
    drain(20000);
    read_raw_counter(Rx, GFT_CNT_RX_FRAGMENT, fragments1);
    read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops1);
    $display("tb_top: cov_mm_checks: round %0d: RX_FRAGMENT %0d, DropRxError %0d after the bad first fragment",
             round, fragments1 - fragments0, drops1 - drops0);
    check(fragments1 - fragments0 == 2, $sformatf(
          "round %0d: a bad first fragment and its continuation count %0d RxFragment, 2 expected", round,
          fragments1 - fragments0));
    check(drops1 - drops0 == 2, $sformatf(
          "round %0d: a bad first fragment and its continuation draw %0d DropRxError, 2 expected", round,
          drops1 - drops0));
    check(tx_frames[Out] == sent + 1, $sformatf("round %0d: %0d of 1 reassembled frame left port %0d", round,
                                                tx_frames[Out] - sent, Out));
  end

  // an express frame whose FCS has the non-final form is a frame with a bad FCS
  sent = tx_frames[Out];
  fcs0 = m_counter(Rx, GFT_CNT_RX_FCS);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops0);
  id = frame(dmac, mac('h0200, 'h0000_cf12), vtag(7, 1), -1, 300);
  len = m_frame_len(id);
  m_frame_set_byte(id, len - 4, m_frame_byte(id, len - 4) ^ 'hff);
  m_frame_set_byte(id, len - 3, m_frame_byte(id, len - 3) ^ 'hff);
  send(Rx, id);
  send(Rx, frame(dmac, mac('h0200, 'h0000_cf13), vtag(7, 1), -1, 300));
  drain(20000);
  fcs1 = m_counter(Rx, GFT_CNT_RX_FCS);
  read_raw_counter(Rx, GFT_CNT_DROP(GFT_DROP_RX_ERROR), drops1);
  check(fcs1 == fcs0 + 1, $sformatf("the model counts %0d FCS errors for the frame", fcs1 - fcs0));
  check(drops1 - drops0 == 1, $sformatf("the frame draws %0d DropRxError, 1 expected", drops1 - drops0));
  check(tx_frames[Out] == sent + 1, $sformatf("%0d of 1 good express frame left port %0d", tx_frames[Out] - sent, Out));
  // the model does not count reassembly drops, so only the FCS counter is compared with it
  rdc(GFT_PORT_BASE(Rx) + GFT_COUNTER_LO(GFT_CNT_RX_FCS));
  apb_sync();
  check(mm_errors() == 0, "mPacket checks");
endtask

// ------------------------------------------------------------------
// Cut-through to a merge-capable port: a stomped copy, and a copy ended by a soft reset of the
// egress port

task automatic t_cov_ct_merge();
  localparam int Out = 1;
  longint dmac;
  int id, sent, aborts;
  int unsigned free0, v;
  bit err;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_d901);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  ct_enable(1 << (NC - 1));
  apb_sync();
  check(CFG.merge_mask[Out], "the egress port is merge capable");
  rd_raw(GFT_SW_FREE_CELLS, free0, err);

  // a frame with a bad FCS cuts through and leaves stomped, a good one behind it
  sent = tx_frames[Out];
  id = frame(dmac, mac('h0200, 'h0000_d900), vtag(7, 1), -1, 600);
  m_frame_bad_fcs(id);
  send(CovIn, id);
  drain(20000);
  send(CovIn, frame(dmac, mac('h0200, 'h0000_d902), vtag(7, 1), -1, 200));
  drain(20000);
  check(tx_frames[Out] == sent + 2, $sformatf("%0d of 2 copies left port %0d", tx_frames[Out] - sent, Out));
  rdc(GFT_PORT_BASE(CovIn) + GFT_COUNTER_LO(GFT_CNT_RX_FCS));

  // a long frame cuts through, and the egress port is reset while the copy is on the wire
  aborts = tx_aborts[Out];
  sent = tx_frames[Out];
  send(CovIn, frame(dmac, mac('h0200, 'h0000_d903), vtag(7, 1), -1, 1500));
  wait_on_wire(Out);
  check(rx_busy[CovIn], "the copy started while its frame was received");
  idle(100);
  tx_reset_window[Out] = 1'b1;
  m_port_optional(Out);
  wr(GFT_PORT_BASE(Out) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  apb_sync();
  idle(2000);
  m_inflight_optional();
  wr(GFT_PORT_BASE(Out) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  drain(40000);
  tx_reset_window[Out] = 1'b0;
  check(tx_aborts[Out] == aborts + 1, $sformatf("port %0d ended %0d copies with Error words, 1 expected", Out,
                                                tx_aborts[Out] - aborts));
  check(tx_frames[Out] == sent, $sformatf("%0d copies of the reset frame left port %0d whole", tx_frames[Out] - sent,
                                          Out));

  // the port forwards again and every cell is free
  sent = tx_frames[Out];
  send(CovIn, frame(dmac, mac('h0200, 'h0000_d904), vtag(7, 1), -1, 400));
  drain(20000);
  check(tx_frames[Out] == sent + 1, $sformatf("a copy through port %0d after the reset", Out));
  rd_raw(GFT_SW_FREE_CELLS, v, err);
  check(!err && v == free0, $sformatf("%0d free cells after the drain, %0d before the test", v, free0));
endtask

// ------------------------------------------------------------------
// FRER reset timer: a RECOVER stream that passes nothing for its reset time returns to take-any

task automatic t_cov_frer_timer();
  localparam int Stream = 11;
  localparam int ResetTicks = 40;
  localparam int TickDiv = 'h50;
  longint dmac, counters[7];
  int sent;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_da01);
  fdb_add(dmac, 1, 1 << CovOut, 1'b1);
  stream_add(Stream, dmac, 1, 5, GFT_FRER_MODE_RECOVER, 8, ResetTicks, 0, 1'b0);
  apb_sync();
  sent = tx_frames[CovOut];

  // numbers 100 to 103 pass, then nothing for one and a half reset times
  for (int i = 0; i < 4; i++)
    send(CovIn, frame(dmac, mac('h0200, 'h0000_da00), vtag(5, 1), 100 + i, 200), 0, cyc + i * 300);
  drain(20000);
  idle(ResetTicks * TickDiv / 2);
  frer_stats(Stream, counters);
  check(m_frer_counter(Stream, 5) == 1, $sformatf("the model counts %0d timer resets", m_frer_counter(Stream, 5)));

  // far ahead of the window, which passes only in take-any
  send(CovIn, frame(dmac, mac('h0200, 'h0000_da00), vtag(5, 1), 5000, 200));
  send(CovIn, frame(dmac, mac('h0200, 'h0000_da00), vtag(5, 1), 5001, 200), 0, cyc + 300);
  drain(20000);
  check(tx_frames[CovOut] == sent + 6, $sformatf("%0d of 6 frames passed recovery", tx_frames[CovOut] - sent));
  check(m_frer_counter(Stream, 0) == 6 && m_frer_counter(Stream, 3) == 0, "the model passes the number after the reset");
endtask

// ------------------------------------------------------------------
// Cut-through copies of a runt and of an oversize frame leave stomped, and neither as a runt
// nor over 2,000 bytes

task automatic t_cov_ct_runt();
  localparam int Out = Eg;
  longint dmac;
  int sent, lens[3], outs[3];
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_db06);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  ct_enable(1 << (NC - 1));
  // let class 7 of the egress port carry frames up to 2,047 bytes
  wr(GFT_PORT_BASE(Out) + GFT_PORT_MAX_SDU0 + 4 * ((NC - 1) / 2), (NC - 1) % 2 ?
     (2047 << GFT_PORT_MAX_SDU_ODD_SHIFT) | 1518 : (1518 << GFT_PORT_MAX_SDU_ODD_SHIFT) | 2047);
  rdc(GFT_PORT_BASE(Out) + GFT_PORT_MAX_SDU0 + 4 * ((NC - 1) / 2));
  apb_sync();
  sent = tx_frames[Out];

  // a runt, an oversize frame and a good frame, each alone on the port. The copies leave
  // untagged, the runt's padded to 64 bytes and the oversize one ended at 2,000 bytes.
  lens = '{60, 2044, 200};
  outs = '{64, 2000, 196};
  for (int i = 0; i < 3; i++) begin
    int n;
    n = tx_log_len[Out].size();
    send(CovIn, frame(dmac, mac('h0200, 'h0000_db00 + i), vtag(7, 1), -1, lens[i]));
    drain(20000);
    $display("tb_top: cov_ct_runt: %0d-byte frame in, %0d copies out, last %0d bytes", lens[i],
             tx_log_len[Out].size() - n, tx_log_len[Out].size() > 0 ? tx_log_len[Out][$] : 0);
    check(tx_log_len[Out].size() == n + 1 && tx_log_len[Out][n] == outs[i], $sformatf(
          "a copy of %0d bytes left port %0d", outs[i], Out));
  end
  check(tx_frames[Out] == sent + 3, $sformatf("%0d of 3 copies left port %0d", tx_frames[Out] - sent, Out));
  rdc(GFT_PORT_BASE(CovIn) + GFT_COUNTER_LO(GFT_CNT_RX_RUNT));
  rdc(GFT_PORT_BASE(CovIn) + GFT_COUNTER_LO(GFT_CNT_RX_OVERSIZE));
  apb_sync();
endtask
