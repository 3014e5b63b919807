// CPU port tests

task automatic run_test_cpu(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cpu_inject_gaps": t_cpu_inject_gaps();
    "cpu_short_once": t_cpu_short_once();
    "cpu_short_counters": t_cpu_short_counters();
    "cpu_soft_reset": t_cpu_soft_reset();
    "cpu_pick_ahead": t_cpu_pick_ahead();
    "cpu_soft_reset_drops": t_cpu_soft_reset_drops();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// CPU injection with long tvalid pauses inside frames

task automatic t_cpu_inject_gaps();
  longint src;
  bring_up();
  basic_setup();
  src = mac('h0200, 'h0000_c000);
  for (int p = 0; p < NP; p++) fdb_add(mac('h0200, 'h0000_c100 + p), 1, 1 << p, 1'b1);
  apb_sync();
  // 2 us pauses every 50 words and around the first and last data words
  inject_pause_cycles = 160;
  inject_pause_every = 50;
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < NC; c++) begin
      int pcp, d, len;
      pcp = (c * 8 + NC - 1) / NC;
      d = (c + round) % NP;
      len = round == 0 ? 1500 : rnd(64, 1500);
      $display("tb_top: class %0d: forwarded frame of %0d bytes to port %0d", c, len, d);
      cpu_inject(frame(mac('h0200, 'h0000_c100 + d), src, vtag(pcp, 1), -1, len), 0);
      len = round == 0 ? 64 : rnd(64, 1500);
      $display("tb_top: class %0d: directed frame of %0d bytes to ports %0d and %0d", c, len, d, (d + 1) % NP);
      cpu_inject(frame(mac('h0200, 'h0000_c1ff), src, -1, -1, len), GFT_INJ_DIRECTED | (c << GFT_INJ_TC_SHIFT) |
                 (1 << d) | (1 << ((d + 1) % NP)));
    end
  // a broadcast to every port
  cpu_inject(frame(mac('hffff, 'hffff_ffff), src, -1, -1, 1200), 0);
  drain(60000);
  for (int p = 0; p <= NP; p++)
    for (int k = 0; k < 4; k++) begin
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
      rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
    end
  apb_sync();
endtask

// ------------------------------------------------------------------
// Short injected frames

// Short injected frames, directed and forwarded, are dropped and counted once each, in DropShort
// of the CPU port, and in no receive error counter
task automatic t_cpu_short_once();
  longint dmac, src, short_drops, error_drops, runts;
  int sent;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_c9b1);
  src = mac('h0200, 'h0000_c9b0);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  apb_sync();
  sent = tx_frames[Eg];

  // 59 and 56 bytes injected, then one of 60 that passes
  cpu_inject(frame(dmac, src, -1, -1, 63), GFT_INJ_DIRECTED | (1 << Eg));
  cpu_inject(frame(dmac, src + 1, -1, -1, 60), 0);
  cpu_inject(frame(dmac, src + 2, -1, -1, 64), 0);
  drain(20000);

  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT), short_drops);
  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_RX_ERROR), error_drops);
  read_raw_counter(CPU, GFT_CNT_RX_RUNT, runts);
  $display("tb_top: cpu_short_once: DropShort %0d, DropRxError %0d, RX_RUNT %0d", short_drops, error_drops, runts);
  check(short_drops == 2, $sformatf("DropShort of the CPU port is %0d, 2 expected", short_drops));
  check(error_drops == 0, $sformatf("DropRxError of the CPU port is %0d, 0 expected", error_drops));
  check(runts == 0, $sformatf("RX_RUNT of the CPU port is %0d, 0 expected", runts));
  check(m_counter(CPU, GFT_CNT_DROP(GFT_DROP_SHORT)) == 2, "the model counts 2 short injections");
  check(tx_frames[Eg] == sent + 1, $sformatf("%0d of 1 long injected frame left", tx_frames[Eg] - sent));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_SHORT)));
  rdc(GFT_PORT_BASE(CPU) + GFT_COUNTER_LO(GFT_CNT_RX_RUNT));
  apb_sync();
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
// Soft reset and disable of the CPU port

// Extraction handshakes, and the count at the latest tlast
longint cpu_ext_beats = 0;
longint cpu_ext_last_beats = 0;
always @(posedge clk)
  if (rst_n && m_tvalid === 1'b1 && m_tready === 1'b1) begin
    cpu_ext_beats++;
    if (m_tlast === 1'b1) cpu_ext_last_beats = cpu_ext_beats;
  end

// Check that no extraction word is offered and no injection word is taken for n cycles
task automatic cpu_port_quiet(input int n, input bit offered, input string when);
  int offers, takes;
  offers = 0;
  takes = 0;
  repeat (n) begin
    @(negedge clk);
    offers += m_tvalid === 1'b1;
    takes += s_tready === 1'b1;
  end
  $display("tb_top: cpu_soft_reset %s: m_tvalid high in %0d and s_tready high in %0d of %0d cycles", when, offers,
           takes, n);
  if (offered) check(offers == 0, $sformatf("%s: m_tvalid high in %0d of %0d cycles", when, offers, n));
  check(takes == 0, $sformatf("%s: s_tready high in %0d of %0d cycles", when, takes, n));
endtask

// A 1,500-byte frame to the CPU, taken with m_tready high in 30% of cycles, is 200 cycles into
// its extraction when the CPU port is put in soft reset. The packet must end with tlast on its
// next word, and while IN_RESET reads 1 no word may be offered or taken. Then the CPU port is
// disabled, which must also hold s_tready low, and after each release frames pass both ways
// again.
task automatic t_cpu_soft_reset();
  localparam int In = 0;
  int unsigned v;
  bit err;
  longint dmac, beats_at_write;
  int frames_at_write, waited;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_c5c0);
  fdb_add(dmac, 1, 1 << CPU, 1'b1);
  fdb_add(mac('h0200, 'h0000_c5c1), 1, 1 << Eg, 1'b1);
  apb_sync();
  extract_ready_pct = 30;

  // start the extraction of a long frame
  send(In, frame(dmac, mac('h0200, 'h0000_c5d0), -1, -1, 1500));
  waited = 0;
  while (cpu_ext_beats == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(cpu_ext_beats > 0, "the extraction starts");
  idle(200);

  // put the CPU port in soft reset 200 cycles into the extraction
  m_port_optional(CPU);
  frames_at_write = cpu_frames;
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  apb_sync();
  beats_at_write = cpu_ext_beats;
  $display("tb_top: cpu_soft_reset: %0d words extracted when the soft reset write completed", beats_at_write);

  // wait for IN_RESET, from then on nothing may pass
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(CPU) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], "the CPU port reports IN_RESET");
  $display("tb_top: cpu_soft_reset: IN_RESET reads 1 after %0d more words", cpu_ext_beats - beats_at_write);
  cpu_port_quiet(2000, 1'b1, "in soft reset");

  // The core takes the write a few cycles before it completes on APB, so the tlast may come
  // before the completion, and one word after the reset is allowed three more for the crossing.
  $display("tb_top: cpu_soft_reset: %0d more words up to tlast", cpu_ext_last_beats - beats_at_write);
  check(cpu_frames > frames_at_write && cpu_ext_last_beats - beats_at_write <= 4, $sformatf(
        "the packet in extraction ends with tlast %0d words after the soft reset", cpu_ext_last_beats - beats_at_write));
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(100);

  // pass frames both ways after the release
  cpu_inject(frame(mac('h0200, 'h0000_c5c1), mac('h0200, 'h0000_c5d1), -1, -1, 200), 0);
  send(In, frame(dmac, mac('h0200, 'h0000_c5d2), -1, -1, 300));
  drain(20000);

  // disable the CPU port, then enable it again
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, 0);
  apb_sync();
  idle(20);
  cpu_port_quiet(1000, 1'b0, "disabled");
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(100);
  cpu_inject(frame(mac('h0200, 'h0000_c5c1), mac('h0200, 'h0000_c5d3), -1, -1, 200), 0);
  drain(20000);
  read_counters(CPU);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Frames picked ahead of the frame on m_tdata

// Byte 11 of every extracted frame (the last source address byte), in order
int xtr_order[$];
int xtr_beat = 0;
longint xtr_taken = 0;
always @(posedge clk)
  if (rst_n && m_tvalid === 1'b1 && m_tready === 1'b1) begin
    if (xtr_beat == 5) xtr_order.push_back(int'(m_tdata[31:24]));
    xtr_beat = m_tlast === 1'b1 ? 0 : xtr_beat + 1;
    xtr_taken++;
  end

// Take exactly n more extraction words, then hold m_tready low
task automatic take_words(input longint n);
  longint target;
  target = xtr_taken + n;
  while (xtr_taken < target) begin
    @(negedge clk);
    // m_tready follows the setting at the next edge, which also takes the word on offer
    extract_ready_pct = (xtr_taken + 1 == target && m_tvalid === 1'b1 && m_tready === 1'b1) ? 0 : 100;
  end
  extract_ready_pct = 0;
endtask

// Six minimum frames of the lowest class wait for the CPU with m_tready low. Each round lets
// 0 to 17 words of the first one leave (three metadata words and 15 frame words), holds
// m_tready low again and sends one frame of the highest class. At most two of the low frames
// behind the one on m_tdata may leave before it.
task automatic t_cpu_pick_ahead();
  localparam int Low = 6;
  localparam int High = 'h80;
  longint dmac;
  int worst, worst_words, high_in;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0200, 'h0000_cae0);
  fdb_add(dmac, 1, 1 << CPU, 1'b1);
  apb_sync();
  high_in = NP > 1 ? 1 : 0;
  extract_ready_pct = 0;
  idle(10);
  worst = -1;
  worst_words = -1;

  for (int words = 0; words < 18; words++) begin
    int position, ahead, low;
    bit in_order;
    xtr_order.delete();

    // queue the low frames behind a stalled m_tready
    for (int i = 0; i < Low; i++) send(0, frame(dmac, mac('h0200, 'h0000_cc00 + i), vtag(0, 1), -1, 64));
    while (rx_busy[0]) @(posedge clk);
    idle(1500);

    // let part of the first frame out, then add the high frame
    take_words(words);
    idle(200);
    send(high_in, frame(dmac, mac('h0200, 'h0000_cd00 + High), vtag(7, 1), -1, 64));
    while (rx_busy[high_in]) @(posedge clk);
    idle(1500);

    // release m_tready and find the high frame in the extracted order
    extract_ready_pct = 100;
    drain(20000);
    extract_ready_pct = 0;
    position = -1;
    in_order = 1'b1;
    foreach (xtr_order[k]) if (xtr_order[k] == High) position = k;
    low = 0;
    foreach (xtr_order[k])
      if (xtr_order[k] != High) begin
        in_order &= xtr_order[k] == low;
        low++;
      end
    ahead = position - 1;
    $display("tb_top: cpu_pick_ahead: %0d words taken, high frame extracted after %0d low frames", words, position);
    check(xtr_order.size() == Low + 1 && position >= 1, $sformatf(
          "%0d words taken: %0d of %0d frames extracted, high frame at %0d", words, xtr_order.size(), Low + 1,
          position));
    check(in_order, $sformatf("%0d words taken: low frames extracted in their order", words));
    check(ahead <= 2, $sformatf("%0d words taken: %0d frames picked ahead of the frame on m_tdata, at most 2", words,
                                ahead));
    if (ahead > worst) begin
      worst = ahead;
      worst_words = words;
    end
  end

  extract_ready_pct = 100;
  $display("tb_top: cpu_pick_ahead: at most %0d frames picked ahead, first with %0d words taken", worst, worst_words);
  read_counters(CPU);
  apb_sync();
endtask

// ------------------------------------------------------------------
// Copies dropped by a soft reset of the CPU port

// Eight trapped frames of 100 to 300 bytes from random ports wait for the CPU with m_tready low,
// after 4 to 12 words of the first have been taken. The CPU port is put in soft reset and
// m_tready goes high. The packet in extraction ends with tlast, and every other copy queued
// before the reset is dropped and counted once as DropSoftReset at the CPU port. Only the
// packet being sent is exempt, so the count is the copies the model holds less the packets
// extracted. After the release the next trapped frame is the only one extracted.
task automatic t_cpu_soft_reset_drops();
  localparam int Frames = 8;
  localparam int Late = 'h80;
  int unsigned v;
  bit err;
  longint dmac, drops, drops_before;
  int queued, frames_at_reset, extracted, words;
  bring_up();
  basic_setup(1'b1);
  dmac = mac('h0180, 'hc200_0004);
  extract_ready_pct = 0;
  apb_sync();
  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SOFT_RESET), drops_before);

  // trap frames from random ports
  for (int i = 0; i < Frames; i++) begin
    int src, len;
    src = rnd(0, NP - 1);
    len = rnd(100, 300);
    $display("tb_top: cpu_soft_reset_drops: trapped frame %0d of %0d bytes from port %0d", i, len, src);
    send(src, frame(dmac, mac('h0200, 'h0000_cb00 + i), -1, -1, len));
  end
  while (1) begin
    bit busy;
    busy = 1'b0;
    for (int p = 0; p < NP; p++) busy |= rx_busy[p];
    if (!busy) break;
    @(posedge clk);
  end
  idle(1500);
  queued = m_outstanding(CPU);
  check(queued == Frames, $sformatf("the model holds %0d copies for the CPU port, %0d expected", queued, Frames));

  // start the first extraction, then hold m_tready low again
  xtr_order.delete();
  words = rnd(4, 12);
  take_words(words);
  idle(200);
  check(m_tvalid === 1'b1, "the next word of the packet in extraction is offered");

  // reset the CPU port and raise m_tready
  m_port_optional(CPU);
  frames_at_reset = cpu_frames;
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_SOFT_RESET);
  apb_sync();
  extract_ready_pct = 100;
  for (int i = 0; i < 2000; i++) begin
    rd_raw(GFT_PORT_BASE(CPU) + GFT_PORT_STATUS, v, err);
    if (!err && v[0]) break;
  end
  check(!err && v[0], "the CPU port reports IN_RESET");
  idle(200);
  extracted = cpu_frames - frames_at_reset;
  $display("tb_top: cpu_soft_reset_drops: %0d words taken before the reset, %0d packets ended after it", words,
           extracted);
  check(extracted == 1, $sformatf("%0d packets ended after the reset, the packet in extraction expected", extracted));

  // release, and look for stale copies ahead of a new trapped frame
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  apb_sync();
  idle(2000);
  send(0, frame(dmac, mac('h0200, 'h0000_cb00 + Late), -1, -1, 120));
  drain(20000);
  $display("tb_top: cpu_soft_reset_drops: %0d packets extracted in all, %0d after the release", xtr_order.size(),
           cpu_frames - frames_at_reset - extracted);
  check(cpu_frames - frames_at_reset - extracted == 1 && xtr_order.size() > 0 && xtr_order[$] == Late, $sformatf(
        "only the new trapped frame is extracted after the release, %0d packets", cpu_frames - frames_at_reset -
        extracted));

  // count every copy not extracted, once
  read_raw_counter(CPU, GFT_CNT_DROP(GFT_DROP_SOFT_RESET), drops);
  $display("tb_top: cpu_soft_reset_drops: DropSoftReset of the CPU port %0d, %0d expected", drops - drops_before,
           queued - extracted);
  check(drops - drops_before == queued - extracted, $sformatf(
        "DropSoftReset of the CPU port counts %0d, %0d copies queued less %0d extracted expected", drops - drops_before,
        queued, extracted));
  m_drop_add(CPU, GFT_DROP_SOFT_RESET, queued - extracted);
endtask
