// Top-level tests of FRER under full load

// Run one of the tests of this file; returns 0 for a name it does not know
task automatic run_test_frer_load(input string name, output bit known);
  known = 1'b1;
  case (name)
    "frer_load_pairs": t_frer_load(1'b1);
    "frer_load_single": t_frer_load(1'b0);
    "frer_runt_flood": t_frer_runt_flood(1'b0);
    "frer_runt_flood_shortest": t_frer_runt_flood(1'b1);
    "frer_commits_wait": t_frer_commits_wait();
    "frer_stray_ahead": t_frer_stray_ahead();
    "frer_aside_load": t_frer_aside_load();
    "frer_records_end_queue": t_frer_records_end_queue();
    default: known = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Egress count of every recovered number

// First stream row of these tests, and the 64-byte frame period at 25 words in 64 cycles
localparam int FlStream = 200 % CFG.num_streams;
localparam real FlSlotCycles = 21.0 * 64.0 / 25.0;

// Stream and number of each frame built by these tests, by its unique id: stream in bits 23:16
// and number in bits 15:0. Counts seen whole and good per egress port in bits 31:24.
int fl_key_of_uid[int];
int fl_seen[int];
int fl_stomped = 0;
bit fl_watch = 1'b0;
// R-tag numbers of the good frames seen on each port while watching
int fl_rtags[NP][$];
bit fl_tables_on = 1'b0;
bit fl_tables_done = 1'b1;

function automatic int fl_frame(input int stream, input int seq, input longint dmac, input longint smac,
                                input int vlan, input int len);
  int id;
  id = frame(dmac, smac, vlan, seq & 'hffff, len);
  fl_key_of_uid[uid-1] = (stream << 16) | (seq & 'hffff);
  return id;
endfunction

function automatic logic [31:0] fl_crc_byte(input logic [31:0] r, input logic [7:0] b);
  r = r ^ {24'h0, b};
  for (int i = 0; i < 8; i++) r = r[0] ? (r >> 1) ^ 32'hedb8_8320 : r >> 1;
  return r;
endfunction

// Decode every frame on the wire on its own, apart from the model, and count the numbers of the
// frames these tests built. A good frame leaves the CRC register at the standard residue.
for (genvar gp = 0; gp < NP; gp++) begin : g_frer_load_mon
  int state = 0;
  int count = 0;
  logic [31:0] crc;
  logic [7:0] head[40];

  always @(posedge clk) begin
    if (!rst_n || !fl_watch) state = 0;
    else if (tx_valid[gp] === 1'b1) begin
      logic [31:0] d;
      logic [3:0] c;
      d = tx_data[gp];
      c = tx_ctrl[gp];
      case (state)
        0: if (c == 4'h1 && d == 32'h5555_55fb) state = 1;
        1: begin
          state = c == 4'h0 && d == 32'hd555_5555 ? 2 : 0;
          count = 0;
          crc = '1;
        end
        default: begin
          for (int k = 0; k < 4; k++) begin
            if (state != 2) continue;
            if (!c[k]) begin
              crc = fl_crc_byte(crc, d[8*k+:8]);
              if (count < 40) head[count] = d[8*k+:8];
              count++;
            end else begin
              if (d[8*k+:8] == 8'hfd && count >= 24) fl_frame_seen(gp, head, count, crc == 32'hdebb_20e3);
              state = 0;
            end
          end
        end
      endcase
    end
  end
end

function automatic void fl_frame_seen(input int p, input logic [7:0] head[40], input int count, input bit good);
  int o, id;
  o = 12;
  if (head[o] == 8'h81 && head[o+1] == 8'h00) o += 4;
  if (head[o] == 8'hf1 && head[o+1] == 8'hc1) begin
    if (good) fl_rtags[p].push_back({head[o+4], head[o+5]});
    o += 6;
  end
  if (count < o + 6) return;
  id = {head[o+2], head[o+3], head[o+4], head[o+5]};
  if (!fl_key_of_uid.exists(id)) return;
  if (!good) fl_stomped++;
  else fl_seen[(p<<24)|fl_key_of_uid[id]]++;
endfunction

// Count from now the frames built with fl_frame, for tests in files included before this one
function automatic void fl_watch_start();
  fl_watch = 1'b1;
  fl_seen.delete();
  foreach (fl_rtags[p]) fl_rtags[p].delete();
endfunction

function automatic int fl_rtag_count(input int p);
  return fl_rtags[p].size();
endfunction

function automatic int fl_rtag(input int p, input int i);
  return fl_rtags[p][i];
endfunction

function automatic int fl_count(input int p, input int stream, input int seq);
  int key;
  key = (p << 24) | (stream << 16) | (seq & 'hffff);
  return fl_seen.exists(key) ? fl_seen[key] : 0;
endfunction

// Compare the counts of one number on the ports of a mask; returns the number of mismatches
function automatic int fl_expect(input int stream, input int seq, input int unsigned ports, input int want,
                                 inout int shown);
  int bad;
  bad = 0;
  for (int p = 0; p < NP; p++) begin
    int got;
    if (!ports[p]) continue;
    got = fl_count(p, stream, seq);
    if (got == want) continue;
    bad++;
    if (shown < 8)
      $display("tb_top: %s: number %0d of stream %0d left port %0d %0d times, %0d expected", test_name, seq, stream,
               p, got, want);
    shown++;
  end
  return bad;
endfunction

// End a run that has already failed many checks within 2,000 cycles, through the watchdog,
// rather than drain a switch that has stopped
function automatic void fl_stop_early();
  if (n_fail + m_errors() <= 20 || max_cycles <= cyc + 2000) return;
  $display("tb_top: %s: %0d checks failed, ending the run", test_name, n_fail + m_errors());
  max_cycles = cyc + 2000;
endfunction

// ------------------------------------------------------------------
// Set-up helpers

// Queue max SDU of class c on port q, in bytes
task automatic fl_queue_sdu(input int q, input int c, input int bytes);
  int unsigned addr, v;
  bit err;
  addr = GFT_PORT_BASE(q) + GFT_PORT_MAX_SDU0 + 4 * (c / 2);
  rd_raw(addr, v, err);
  check(!err, $sformatf("port %0d PORT_MAX_SDU read", q));
  if (c % 2) v = (v & 32'h0000_ffff) | (bytes << GFT_PORT_MAX_SDU_ODD_SHIFT);
  else v = (v & 32'hffff_0000) | bytes;
  wr(addr, v);
  rdc(addr);
endtask

// Table commands in the background: VLAN rows and static FDB entries that no frame uses
task automatic fl_tables_start();
  fl_tables_on = 1'b1;
  fl_tables_done = 1'b0;
  rx_past_writes = 1'b1;
  fork
    begin
      int j;
      j = 0;
      while (fl_tables_on) begin
        if (j % 2) fdb_add(mac('h0400, 'h0000_0000 + j), 1, 0, 1'b1);
        else vlan_write(2 + (j / 2) % 8, (1 << NP) - 1, 0);
        apb_sync();
        idle(200);
        j++;
      end
      $display("tb_top: %s: %0d table commands in the background", test_name, j);
      fl_tables_done = 1'b1;
    end
  join_none
endtask

task automatic fl_tables_stop();
  fl_tables_on = 1'b0;
  while (!fl_tables_done) @(posedge clk);
  apb_sync();
  rx_past_writes = 1'b0;
endtask

// Runts back to back from cycle t0 on port p for a span of cycles, and the count added to n.
// Runts of 24 to 30 bytes carry the R-tag of the port's own RECOVER stream to a sink port whose
// queue max SDU of the class is 0, so no runt cuts through and nothing of them leaves. With
// tiny_pct above 0, that share of the runts are of 5 to 8 bytes instead, which still make a
// header event each and come closer together.
task automatic fl_runts(input int p, input longint t0, input longint span, inout int n, input int tiny_pct = 0);
  longint dmac;
  longint t;
  dmac = mac('h0200, 'h0000_f200 + p);
  t = 0;
  while (t < span) begin
    if (rnd(0, 99) < tiny_pct) begin
      // 4 words and a gap of 2 or 3
      send(p, frame(dmac, mac('h0200, 'h0000_f280 + p), -1, -1, rnd(5, 8)), 0, t0);
      t += 16;
    end else begin
      // 9 or 10 words and a gap of 2 or 3
      send(p, frame(dmac, mac('h0200, 'h0000_f280 + p), -1, (n + 1000 * p) & 'hffff, rnd(24, 30)), 0, t0);
      t += 28;
    end
    n++;
  end
endtask

// Runts at the shortest gap from cycle t0 on port p for a span of cycles, and the count added to
// n. A runt of no bytes is a Start word, a preamble word and a Terminate word, and with the two
// Idle words of the gap it takes 5 receive words, 12.8 cycles. One runt in 16 is instead 18 bytes
// long, just long enough to carry the R-tag of the port's RECOVER stream.
task automatic fl_runts_shortest(input int p, input longint t0, input longint span, inout int n);
  longint dmac;
  real t;
  dmac = mac('h0200, 'h0000_f200 + p);
  t = 0.0;
  while (t < span) begin
    int id;
    if (n % 16 == 15) begin
      // 7 words and a gap of 2 or 3
      id = m_frame_copy(frame(dmac, mac('h0200, 'h0000_f280 + p), -1, (n + 1000 * p) & 'hffff, 64));
      m_frame_set_len(id, 18);
      t += 9.5 * 64.0 / 25.0;
    end else begin
      id = m_frame_copy(frame(dmac, mac('h0200, 'h0000_f280 + p), -1, -1, 64));
      m_frame_set_len(id, 0);
      t += 5.0 * 64.0 / 25.0;
    end
    send(p, id, 0, t0);
    n++;
  end
endtask

task automatic fl_runt_streams(input int unsigned ports, input int first_stream, input int sink);
  for (int p = 0; p < NP; p++) begin
    if (!ports[p]) continue;
    fdb_add(mac('h0200, 'h0000_f200 + p), 1, 1 << sink, 1'b1);
    stream_add(first_stream + p, mac('h0200, 'h0000_f200 + p), 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  fl_queue_sdu(sink, NC - 1, 0);
endtask

// ------------------------------------------------------------------
// Line rate on every port

import "DPI-C" function longint m_expected_wire_bytes(input int p);

// Time by which an egress port may send a stream later than it arrived, in ns. The first copy
// of an idle port cuts through, and the last copy may instead be stored: it waits for its whole
// 64-byte frame, the ingress close bound of Buffer admission (2W + 3 (2N + 1) + 4 cycles), an
// end wait of Lanes and waits (16 cycles for every 6 message members, 2N + 2 of them) and the
// 400 ns from a pick to the wire of Guard band.
function automatic real fl_span_allowance_ns();
  int wheel, close_bound, end_wait;
  wheel = 1;
  while (wheel < 2 * NP) wheel *= 2;
  close_bound = 2 * wheel + 3 * (2 * NP + 1) + 4;
  end_wait = 16 * ((2 * NP + 2 + 5) / 6);
  return FlSlotCycles * 12.5 + (close_bound + end_wait) * 12.5 + 400.0;
endfunction

// Read the FRER counters of a stream and compare passed with the count the test expects and
// discarded, rogue and lost with the model. The out-of-order count is printed only. A number
// that one path brings late commits either before or after the next number of the other path,
// depending on whether that copy cut through, which the model cannot know under load.
task automatic fl_frer_counts(input int stream, input int passed);
  longint v[7];
  for (int c = 0; c < 7; c++) begin
    int unsigned lo, hi;
    bit err;
    tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(stream, c));
    apb_sync();
    rd_raw(GFT_TBL_DATA(0), lo, err);
    rd_raw(GFT_TBL_DATA(1), hi, err);
    v[c] = {hi, lo};
  end
  $display("tb_top: %s: stream %0d passed %0d, discarded %0d, out of order %0d, rogue %0d, lost %0d (model %0d %0d %0d %0d %0d)",
           test_name, stream, v[0], v[1], v[2], v[3], v[4], m_frer_counter(stream, 0), m_frer_counter(stream, 1),
           m_frer_counter(stream, 2), m_frer_counter(stream, 3), m_frer_counter(stream, 4));
  check(v[0] == passed && m_frer_counter(stream, 0) == passed, $sformatf(
        "stream %0d passed %0d numbers, model %0d, %0d expected", stream, v[0], m_frer_counter(stream, 0), passed));
  foreach (v[c])
    if (c == 1 || c == 3 || c == 4)
      check(v[c] == m_frer_counter(stream, c), $sformatf("stream %0d FRER counter %0d is %0d, model %0d", stream, c,
                                                         v[c], m_frer_counter(stream, c)));
endtask

// With two paths, pair k takes ports 2k and 2k+1 as the paths of stream FlStream + k, and its
// recovered frames go to both ports of the next pair, so every port receives and sends one frame
// a slot. Each path loses 10% of the numbers at random, a lost frame leaving its slot idle, and
// path B runs 0, 0.5 or 1.5 slots behind path A. The half slot keeps two numbers of a stream from
// arriving together. With one path, every port carries a stream of its own with no loss, so every
// copy is accepted, passes and commits, and its frames go to the next port. Every copy is in a
// cut-through class, with the VLAN tag and (on every other stream) the R-tag removed, while table
// commands and learning run. The ports' frames share one slot grid, so the good ends of every
// port context reach FRER's outcome lane within a few cycles of each other in every slot, and
// every egress must be as busy as the model's copies make it over the slots they came in.
task automatic t_frer_load(input bit two_paths);
  localparam int Slots = 240;
  localparam int First = 500;
  int streams, loss_pct, shown, bad, both_lost_all, delivered_all;
  longint ct_sent_all;
  real allowance;
  int unsigned out_mask[NP];
  int path_a[NP];
  int path_b[NP];
  bit lost_a[NP][Slots];
  bit lost_b[NP][Slots];
  // skew of path B in half slots
  int skew[NP];
  int delivered[NP];
  int source[NP];
  longint dmac[NP];
  longint t0;
  fl_watch = 1'b1;
  check(NP >= 8, $sformatf("%s needs 8 ports or more", test_name));
  if (NP < 8) return;
  bring_up();
  basic_setup();
  streams = two_paths ? NP / 2 : NP;
  loss_pct = two_paths ? 10 : 0;
  ct_enable(1 << (NC - 1));
  for (int k = 0; k < streams; k++) begin
    dmac[k] = mac('h0200, 'h0000_f100 + k);
    if (two_paths) begin
      path_a[k] = 2 * k;
      path_b[k] = 2 * k + 1;
      out_mask[k] = 3 << (2 * ((k + 1) % streams));
      skew[k] = k % 3 == 0 ? 0 : k % 3 == 1 ? 1 : 3;
    end else begin
      path_a[k] = k;
      path_b[k] = -1;
      out_mask[k] = 1 << ((k + 1) % NP);
      skew[k] = 0;
    end
    for (int q = 0; q < NP; q++) if (out_mask[k][q]) source[q] = k;
    fdb_add(dmac[k], 1, out_mask[k], 1'b1);
    stream_add(FlStream + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, k % 2);
  end
  // keeping pace: every copy ends within 4 us of the end of its reception
  m_set_latency_bound(4000);
  apb_sync();

  // draw the losses and queue the paths of every stream
  t0 = cyc + 400;
  max_cycles = t0 + 60000;
  both_lost_all = 0;
  for (int k = 0; k < streams; k++) begin
    delivered[k] = 0;
    for (int i = 0; i < Slots; i++) begin
      int id;
      lost_a[k][i] = rnd(0, 99) < loss_pct;
      lost_b[k][i] = two_paths ? rnd(0, 99) < loss_pct : 1'b1;
      if (lost_a[k][i] && lost_b[k][i]) both_lost_all++;
      else delivered[k]++;
      id = fl_frame(FlStream + k, First + i, dmac[k], mac('h0200, 'h0001_0000 + (k << 8) + i % 32), vtag(7, 1),
                    64);
      if (!lost_a[k][i]) send(path_a[k], id, 0, t0 + longint'($floor(i * FlSlotCycles)) - 4);
      if (!lost_b[k][i])
        send(path_b[k], id, 0, t0 + longint'($floor((i + skew[k] / 2.0) * FlSlotCycles)) - 4);
    end
  end
  $display("tb_top: %s: %0d streams of %0d slots from cycle %0d, %0d numbers lost on every path", test_name,
           streams, Slots, t0, both_lost_all);
  fl_tables_start();
  while (cyc < t0 + longint'((Slots + 2) * FlSlotCycles)) begin
    idle(2000);
    $display("tb_top: %s: cycle %0d, %0d frames sent on port 0 and %0d on port %0d", test_name, cyc, tx_frames[0],
             tx_frames[NP-1], NP - 1);
    fl_stop_early();
  end
  fl_tables_stop();
  drain(15000);

  // every number once on each of its ports, unless lost on every path
  shown = 0;
  bad = 0;
  delivered_all = 0;
  ct_sent_all = 0;
  for (int k = 0; k < streams; k++)
    for (int i = 0; i < Slots; i++)
      bad += fl_expect(FlStream + k, First + i, out_mask[k], lost_a[k][i] && lost_b[k][i] ? 0 : 1, shown);
  for (int k = 0; k < streams; k++) delivered_all += delivered[k];
  check(bad == 0, $sformatf("%0d counts of numbers on the egress ports differ from once, or none when lost", bad));
  check(fl_stomped == 0, $sformatf("%0d copies of the test's frames left stomped", fl_stomped));

  // every egress keeps up with its stream: all of its frames within the slots they came in
  allowance = fl_span_allowance_ns();
  for (int q = 0; q < NP; q++) begin
    int k;
    longint span_in, span_out, wire_model;
    real busy_in, busy_out;
    k = source[q];
    span_in = longint'($floor((Slots + skew[k] / 2.0) * FlSlotCycles * 12.5));
    span_out = tx_last_ptp[q] - tx_first_ptp[q];
    wire_model = m_expected_wire_bytes(q);
    busy_in = 8.0 * wire_model / real'(span_in);
    busy_out = 8.0 * tx_wire_bytes[q] / real'(span_out + 96);
    $display("tb_top: %s: port %0d sent %0d frames (stream %0d delivered %0d) in %0d ns, %0.1f Mb/s", test_name, q,
             tx_frames[q], FlStream + k, delivered[k], span_out, 8000.0 * tx_wire_bytes[q] / real'(span_out + 96));
    $display("tb_top: %s: port %0d busy %0.4f of its time, the model's copies %0.4f of the slots, at least %0.4f",
             test_name, q, busy_out, busy_in, busy_in * span_in / (span_in + allowance));
    check(tx_frames[q] == delivered[k], $sformatf("port %0d sent %0d frames, %0d expected", q, tx_frames[q],
                                                  delivered[k]));
    check(span_out <= span_in + 2000, $sformatf("port %0d took %0d ns for slots of %0d ns", q, span_out, span_in));
    check(tx_wire_bytes[q] == wire_model, $sformatf("port %0d sent %0d wire bytes, the model's copies %0d", q,
                                                    tx_wire_bytes[q], wire_model));
    check(busy_out >= busy_in * span_in / (span_in + allowance), $sformatf(
          "port %0d busy %0.4f of its time, below %0.4f of the model's copies over %0d ns and %0.1f ns allowed", q,
          busy_out, busy_in, span_in, allowance));
  end

  // cut-through counts: no copy stomped, and how many cut through
  for (int q = 0; q < NP; q++) begin
    longint sent, stomped, stored;
    stat_raw(q, GFT_STAT_CT_SENT, sent);
    stat_raw(q, GFT_STAT_CT_STOMPED, stomped);
    stat_raw(q, GFT_STAT_CT_STORED, stored);
    $display("tb_top: %s: port %0d CT_SENT %0d, CT_STORED %0d, CT_STOMPED %0d", test_name, q, sent, stored, stomped);
    check(stomped == 0, $sformatf("port %0d stomped %0d cut-through copies", q, stomped));
    ct_sent_all += sent;
  end
  $display("tb_top: %s: %0d of %0d copies cut through", test_name, ct_sent_all, (two_paths ? 2 : 1) * delivered_all);
  for (int k = 0; k < streams; k++) fl_frer_counts(FlStream + k, delivered[k]);
  $display("tb_top: %s: %0d numbers delivered, %0d lost on every path", test_name, delivered_all, both_lost_all);
endtask

// ------------------------------------------------------------------
// Runts on 13 ports against two-path traffic

// Ports 0 to 12 receive runts of RECOVER streams with R-tags back to back, or with shortest set
// runts at the shortest gap, which make a header every 12.8 cycles on each of them. Ports 13 to
// 15 carry three streams on two paths each, every port alternating path A of its own stream with
// path B of the stream of the port before it, at line rate with 10% loss on each path. Stream j
// leaves on port j, which is idle apart from it, by cut-through. Every number must leave once
// unless it was lost on both paths.
task automatic t_frer_runt_flood(input bit shortest);
  localparam int MaxSlots = 240;
  localparam int LossPct = 10;
  localparam int RuntPorts = 13;
  localparam int Sink = 3;
  int slots, first, shown, bad, runts, progress;
  bit lost_a[3][MaxSlots / 2];
  bit lost_b[3][MaxSlots / 2];
  int delivered[3];
  longint dmac[3];
  longint t0, span;
  fl_watch = 1'b1;
  check(NP >= 16, $sformatf("%s needs 16 ports", test_name));
  if (NP < 16) return;
  slots = shortest ? 120 : MaxSlots;
  first = shortest ? 900 : 700;
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));
  for (int j = 0; j < 3; j++) begin
    dmac[j] = mac('h0200, 'h0000_f140 + j);
    fdb_add(dmac[j], 1, 1 << j, 1'b1);
    stream_add(FlStream + j, dmac[j], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  fl_runt_streams((1 << RuntPorts) - 1, FlStream + 8, Sink);
  m_set_latency_bound(4000);
  apb_sync();

  t0 = cyc + 400;
  max_cycles = t0 + 60000;
  runts = 0;
  span = longint'((slots + 8) * FlSlotCycles);
  for (int p = 0; p < RuntPorts; p++)
    if (shortest) fl_runts_shortest(p, t0 - 200, span, runts);
    else fl_runts(p, t0 - 200, span, runts);
  for (int i = 0; i < slots / 2; i++)
    for (int j = 0; j < 3; j++) begin
      int id;
      lost_a[j][i] = rnd(0, 99) < LossPct;
      lost_b[j][i] = rnd(0, 99) < LossPct;
      id = fl_frame(FlStream + j, first + i, dmac[j], mac('h0200, 'h0001_4000 + (j << 8) + i % 32), vtag(7, 1), 64);
      if (!lost_a[j][i]) send(13 + j, id, 0, t0 + longint'($floor(2 * i * FlSlotCycles)) - 4);
      if (!lost_b[j][i]) send(13 + (j + 1) % 3, id, 0, t0 + longint'($floor((2 * i + 1) * FlSlotCycles)) - 4);
    end
  $display("tb_top: %s: %0d runts on ports 0 to %0d, three streams of %0d numbers from cycle %0d", test_name, runts,
           RuntPorts - 1, slots / 2, t0);
  fl_tables_start();
  progress = 0;
  while (cyc < t0 + span) begin
    int sent;
    idle(2000);
    sent = tx_frames[0] + tx_frames[1] + tx_frames[2];
    $display("tb_top: %s: cycle %0d, %0d, %0d and %0d frames sent on ports 0 to 2", test_name, cyc, tx_frames[0],
             tx_frames[1], tx_frames[2]);
    fl_stop_early();

    // end a run whose streams have stopped, because its writers' assertions then fire every cycle
    check(sent > progress, $sformatf("no frame left ports 0 to 2 in the 2,000 cycles to cycle %0d", cyc));
    if (sent <= progress) begin
      $display("tb_top: %s: the streams have stopped, ending the run", test_name);
      max_cycles = cyc + 200;
    end
    progress = sent;
  end
  fl_tables_stop();
  drain(15000);

  // every number once unless lost on both paths, and nothing of the runts
  shown = 0;
  bad = 0;
  for (int j = 0; j < 3; j++) begin
    delivered[j] = 0;
    for (int i = 0; i < slots / 2; i++) begin
      int want;
      want = lost_a[j][i] && lost_b[j][i] ? 0 : 1;
      delivered[j] += want;
      bad += fl_expect(FlStream + j, first + i, 1 << j, want, shown);
    end
    check(tx_frames[j] == delivered[j], $sformatf("port %0d sent %0d frames, %0d expected", j, tx_frames[j],
                                                  delivered[j]));
  end
  check(bad == 0, $sformatf("%0d good numbers did not leave exactly once", bad));
  check(fl_stomped == 0, $sformatf("%0d copies of the good frames left stomped", fl_stomped));
  for (int p = 3; p < RuntPorts; p++)
    check(tx_frames[p] == 0, $sformatf("port %0d sent %0d frames, runts must not leave", p, tx_frames[p]));
  for (int j = 0; j < 3; j++) fl_frer_counts(FlStream + j, delivered[j]);
  $display("tb_top: %s: %0d runts, %0d numbers delivered", test_name, runts, delivered[0] + delivered[1] + delivered[2]);
endtask

// ------------------------------------------------------------------
// Two commits of one context waiting through a header burst

// Three 140-byte frames of three RECOVER streams arrive back to back on CtIn, each truncated by a
// cell limit of 1 while its copy cuts through good to its own idle port with CT_DELAY at 64 and
// both tags removed. Each record is held aside for its cut-through commit, and the first and
// third frames share a frame slot of the context, so both commits are reported while runts
// arrive back to back on the 14 other ports, three in four of 5 to 8 bytes and the rest of 24 to
// 30 bytes with R-tags of RECOVER streams. The other path brings each number inside the wait, or
// after it in the last round. A commit that is lost lets the record run out and the parked copy
// pass too.
task automatic t_frer_commits_wait();
  localparam int PathOther = 1;
  localparam int Rounds = 4;
  localparam int Sink = 3;
  int out[3];
  int other_at[Rounds] = '{200, 260, 330, 1500};
  int unsigned burst_ports;
  longint dmac[3];
  int shown, bad, runts;
  fl_watch = 1'b1;
  check(NP >= 8, "frer_commits_wait needs 8 ports or more");
  if (NP < 8) return;
  out = '{CtOut, 4, 5};
  bring_up();
  basic_setup();
  for (int k = 0; k < 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_f160 + k);
    fdb_add(dmac[k], 1, 1 << out[k], 1'b1);
    stream_add(FlStream + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  burst_ports = ((1 << NP) - 1) & ~((1 << CtIn) | (1 << PathOther));
  fl_runt_streams(burst_ports, FlStream + 8, Sink);
  wr(GFT_PORT_BASE(CtIn) + GFT_PORT_CELL_LIMIT, 1);
  ct_enable(1 << (NC - 1));
  vf_ct_delay_64();
  max_cycles = cyc + 40000;
  runts = 0;
  shown = 0;
  bad = 0;
  for (int round = 0; round < Rounds; round++) begin
    int ids[3];
    int first;
    longint t0;
    first = 800 + 10 * round;
    for (int k = 0; k < 3; k++)
      ids[k] = fl_frame(FlStream + k, first, dmac[k], mac('h0200, 'h0000_f16f), vtag(7, 1), 140);
    apb_sync();
    t0 = cyc + 100;

    // the burst from before the first header to past the last wait
    for (int p = 0; p < NP; p++)
      if (burst_ports[p]) fl_runts(p, t0 - 60, 1100, runts, 75);
    for (int k = 0; k < 3; k++) send(CtIn, ids[k], 0, t0);
    for (int k = 0; k < 3; k++) send(PathOther, ids[k], 0, t0 + other_at[round]);
    drain(40000);
    for (int k = 0; k < 3; k++) bad += fl_expect(FlStream + k, first, 1 << out[k], 1, shown);
    $display("tb_top: frer_commits_wait round %0d: other path %0d cycles behind, %0d runts so far, %0d counts wrong",
             round, other_at[round], runts, bad);
  end
  check(bad == 0, $sformatf("%0d numbers did not leave exactly once", bad));
  check(fl_stomped == 0, $sformatf("%0d copies of the test's frames left stomped", fl_stomped));
  for (int k = 0; k < 3; k++) fl_frer_counts(FlStream + k, Rounds);
endtask

// ------------------------------------------------------------------
// A stray number far ahead under both rules of ROGUE_AHEAD

// A RECOVER stream runs on two paths to Eg, path B holding back its copies of the last three
// numbers. Then one frame on path A carries a number d ahead of R, path B sends its three late
// copies, and the next ten numbers come on both paths. With ROGUE_AHEAD clear a stray number
// with d below 32,768 - L is new, passes and restarts the window, so the late copies and the next
// numbers are behind it and rogue, and from 32,768 - L on it is rogue. At d = 32,767 a restart
// would put the late copies ahead of the new window, and they would pass a second time. With
// ROGUE_AHEAD set (IEEE 802.1CB) the stray frame is rogue and the next numbers pass. The expected deliveries and
// rogue counts follow from Recovery state, and the row must read back ROGUE_AHEAD as written.
task automatic t_frer_stray_ahead();
  localparam int Run = 10;
  localparam int Late = 3;
  int rules[4];
  int ahead[4];
  longint dmac;
  int shown, bad;
  rules = '{0, 1, 0, 0};
  ahead = '{1000, 1000, 32767, 32767 - CFG.frer_history};
  fl_watch = 1'b1;
  bring_up();
  basic_setup();
  dmac = mac('h0200, 'h0000_f180);
  fdb_add(dmac, 1, 1 << Eg, 1'b1);
  shown = 0;
  bad = 0;
  for (int round = 0; round < 4; round++) begin
    int stream, base, stray, rule;
    bit restart;
    longint t0;
    longint rogue;
    int ids[Run];
    int unsigned lo, hi;
    bit err;
    rule = rules[round];
    stream = FlStream + 30 + round;
    base = 3000 + 5000 * round;
    stray = (base + Run - 1 + ahead[round]) & 'hffff;
    restart = rule == 0 && ahead[round] < 32768 - CFG.frer_history;
    stream_add(stream, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
    // write the row again with ROGUE_AHEAD (bit 31 of the third data word) as the round asks
    tbl_cmd(GFT_TBL_FRER, GFT_OP_WRITE, stream, GFT_FRER_MODE_RECOVER | (CFG.frer_history << 19), 0, rule << 31);
    tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, stream);
    rdc(GFT_TBL_DATA(2));
    apb_sync();

    // a running stream, the stray frame, path B's late copies, then the next numbers
    t0 = cyc + 100;
    for (int i = 0; i < Run; i++) begin
      ids[i] = fl_frame(stream, base + i, dmac, mac('h0200, 'h0000_f18f), vtag(7, 1), rnd(64, 200));
      send(PathA, ids[i], 0, t0 + 300 * i);
      if (i < Run - Late) send(PathB, ids[i], 0, t0 + 300 * i + 100);
    end
    send(PathA, fl_frame(stream, stray, dmac, mac('h0200, 'h0000_f18f), vtag(7, 1), 100), 0, t0 + 300 * Run);
    for (int i = Run - Late; i < Run; i++) send(PathB, ids[i], 0, t0 + 300 * Run + 200);
    for (int i = Run; i < 2 * Run; i++) begin
      int id;
      id = fl_frame(stream, base + i, dmac, mac('h0200, 'h0000_f18f), vtag(7, 1), rnd(64, 200));
      send(PathA, id, 0, t0 + 300 * (i + 2));
      send(PathB, id, 0, t0 + 300 * (i + 2) + 100);
    end
    drain(40000);

    // every number of the running stream once, and the rule decides the rest
    for (int i = 0; i < 2 * Run; i++) begin
      int want;
      want = i < Run || !restart ? 1 : 0;
      bad += fl_expect(stream, base + i, 1 << Eg, want, shown);
      check(m_frer_delivered(stream, base + i) == want, $sformatf(
            "round %0d: the model delivers %0d %0d times, %0d expected", round, base + i,
            m_frer_delivered(stream, base + i), want));
    end
    bad += fl_expect(stream, stray, 1 << Eg, restart ? 1 : 0, shown);
    check(m_frer_delivered(stream, stray) == (restart ? 1 : 0), $sformatf(
          "round %0d: the model delivers the stray number %0d times", round, m_frer_delivered(stream, stray)));
    fl_frer_counts(stream, restart ? Run + 1 : 2 * Run);
    tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(stream, GFT_FRER_CNT_ROGUE));
    apb_sync();
    rd_raw(GFT_TBL_DATA(0), lo, err);
    rd_raw(GFT_TBL_DATA(1), hi, err);
    rogue = {hi, lo};
    // after a restart the late copies and both copies of each later number are rogue
    check(rogue == (restart ? 2 * Run + Late : 1), $sformatf("round %0d: rogue count %0d, %0d expected", round, rogue,
                                                            restart ? 2 * Run + Late : 1));
    $display("tb_top: frer_stray_ahead round %0d: ROGUE_AHEAD %0d, stray %0d ahead, %0s, %0d frames left port %0d", round,
             rule, ahead[round], restart ? "restart" : "rogue", tx_frames[Eg], Eg);
  end
  check(bad == 0, $sformatf("%0d numbers left a wrong number of times", bad));
endtask

// ------------------------------------------------------------------
// Seven records aside behind a load burst

// Seven 64-byte frames of RECOVER streams S0 to S6 come back to back on CtIn behind a burst in
// which every other port but CtOut, Out2 and PathA sends 64-byte frames of its own RECOVER stream
// at line rate, in a class without cut-through, ending with the frame of S0. Each stream Sk cuts
// through to one of the three idle ports in turn. Its stream max SDU is 40 bytes, so its stored
// frame is dropped at its end, its cut-through copy is stomped, and its record is kept aside for
// the whole wait. The burst delays the close of the frame of S0, and the six behind it close on
// an idle switch. The wait of a kept record counts from the frame's last word, so six places are
// enough. Three frames of streams T0 to T2 then follow on CtIn, each cutting through good, and
// each must pass. Afterwards the max SDU of S0 to S6 is cleared, and the first load port brings
// their seven numbers, which must leave once each.
task automatic t_frer_aside_load();
  localparam int Kept = 7;
  localparam int Burst = 24;
  localparam int Out2 = 7;
  int unsigned load_ports;
  int load_list[$];
  int out[3];
  longint dmac[Kept + 3];
  longint dmac_load[NP];
  int ids[Kept];
  int shown, bad, other;
  longint t0, t_last;
  fl_watch = 1'b1;
  check(NP >= 8, $sformatf("%s needs 8 ports or more", test_name));
  if (NP < 8) return;
  out = '{CtOut, Out2, PathA};
  bring_up();
  basic_setup();
  ct_enable(1 << (NC - 1));

  // streams S0 to S6 and T0 to T2 of CtIn, and a load stream a port in a ring over the load ports
  for (int k = 0; k < Kept + 3; k++) begin
    dmac[k] = mac('h0200, 'h0000_f1a0 + k);
    fdb_add(dmac[k], 1, 1 << out[k % 3], 1'b1);
    stream_add(FlStream + 40 + k, dmac[k], 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history, 0, 0, 1'b0,
               k < Kept ? 40 : 0);
  end
  load_ports = ((1 << NP) - 1) & ~((1 << CtIn) | (1 << CtOut) | (1 << Out2) | (1 << PathA));
  for (int p = 0; p < NP; p++) if (load_ports[p]) load_list.push_back(p);
  foreach (load_list[i]) begin
    int p;
    p = load_list[i];
    dmac_load[p] = mac('h0200, 'h0000_f1b0 + p);
    fdb_add(dmac_load[p], 1, 1 << load_list[(i + 1) % load_list.size()], 1'b1);
    stream_add((FlStream + 50 + i) % CFG.num_streams, dmac_load[p], 1, NC - 2, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  end
  apb_sync();

  // the load burst, ending together with the frame of S0, and the rest of CtIn's frames behind it
  t0 = cyc + 200;
  foreach (load_list[i])
    for (int k = 0; k < Burst; k++)
      send(load_list[i], fl_frame((FlStream + 50 + i) % CFG.num_streams, 100 + k, dmac_load[load_list[i]],
                                  mac('h0200, 'h0000_f1c0 + load_list[i]), vtag(7, 1), 64), 0,
           t0 + longint'($floor(k * FlSlotCycles)));
  for (int k = 0; k < Kept; k++) begin
    ids[k] = fl_frame(FlStream + 40 + k, 300, dmac[k], mac('h0200, 'h0000_f1af), vtag(7, 1), 64);
    send(CtIn, ids[k], 0, t0 + longint'($floor((Burst - 1) * FlSlotCycles)));
  end
  t_last = t0 + longint'($floor((Burst - 1 + Kept) * FlSlotCycles));
  for (int k = Kept; k < Kept + 3; k++)
    send(CtIn, fl_frame(FlStream + 40 + k, 300, dmac[k], mac('h0200, 'h0000_f1af), vtag(7, 1), 64), 0,
         t_last + 60 * (k - Kept));
  $display("tb_top: %s: a burst of %0d frames on %0d ports from cycle %0d, %0d kept frames and 3 good ones on port %0d",
           test_name, Burst, load_list.size(), t0, Kept, CtIn);
  drain(20000);

  // T0 to T2 pass, and S0 to S6 leave only stomped
  shown = 0;
  bad = 0;
  for (int k = 0; k < Kept + 3; k++) bad += fl_expect(FlStream + 40 + k, 300, 1 << out[k % 3], k < Kept ? 0 : 1, shown);
  $display("tb_top: %s: %0d stomped copies of the kept frames", test_name, fl_stomped);
  check(fl_stomped == Kept, $sformatf("%0d stomped copies of the kept frames, %0d expected", fl_stomped, Kept));

  // the other path of S0 to S6 once every record has been released
  other = load_list[0];
  for (int k = 0; k < Kept; k++) tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, FlStream + 40 + k, 1 << 16);
  apb_sync();
  t0 = cyc + 100;
  for (int k = 0; k < Kept; k++) send(other, ids[k], 0, t0 + 200 * k);
  drain(20000);
  for (int k = 0; k < Kept; k++) bad += fl_expect(FlStream + 40 + k, 300, 1 << out[k % 3], 1, shown);
  check(bad == 0, $sformatf("%0d numbers of CtIn's streams left a wrong number of times", bad));
  check(fl_stomped == Kept, $sformatf("%0d more copies left stomped", fl_stomped - Kept));
  for (int k = 0; k < Kept + 3; k++) fl_frer_counts(FlStream + 40 + k, 1);
endtask

// ------------------------------------------------------------------
// Records in flight behind a long end stage

// The ports of eq_load and table commands in the background keep FRER's outcome lane busy, with
// cut-through off so that every done message commits there, and the end and done messages of a
// frame of Victim wait in the lane. In each round Victim sends a 64-byte frame G of its own RECOVER
// stream, K runts of 25 bytes with R-tags of the stream and a bad FCS, and M more 64-byte frames,
// each Start in the word after the previous Terminate. The runts carry numbers behind the window.
// Each takes a record at its header and, ending bad behind G, holds it until its end is taken. The
// good frames come 48.64 cycles apart, faster than two waits in the lane, so the ended frames pile
// up behind G. Every good number must leave Out once, as the model has it, and none may be
// discarded for want of a record.
task automatic t_frer_records_end_queue();
  localparam int Victim = 0;
  localparam int Out = NP - 1;
  localparam int RoundSlots = 32;
  localparam int First = 100;
  int runts[6] = '{0, 4, 8, 16, 0, 8};
  int good[6] = '{8, 6, 6, 6, 24, 24};
  int slots, numbers, sent_runts, shown, bad;
  longint dmac, t0, runts0, errors0, runts1, errors1, duplicates, rogues;
  fl_watch = 1'b1;
  bring_up();
  basic_setup();
  eq_load_setup((1 << Victim) | (1 << Out));
  dmac = mac('h0200, 'h0000_f910 + Victim);
  fdb_add(dmac, 1, 1 << Out, 1'b1);
  stream_add(FlStream + Victim, dmac, 1, NC - 1, GFT_FRER_MODE_RECOVER, CFG.frer_history);
  apb_sync();
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts0);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors0);
  rx_gap_words[Victim] = 0;

  // Queue the load, then Victim's rounds on its slot grid
  slots = 8 + $size(runts) * RoundSlots + 8;
  t0 = cyc + 400;
  max_cycles = t0 + 80000;
  eq_load_send((1 << Victim) | (1 << Out), t0, slots, First);
  numbers = 0;
  sent_runts = 0;
  foreach (runts[r]) begin
    longint start;
    start = t0 + longint'($floor((8 + r * RoundSlots) * FlSlotCycles)) - 4;
    send(Victim, fl_frame(FlStream + Victim, First + numbers, dmac, mac('h0200, 'h0001_2000), vtag(7, 1), 64), 0,
         start);
    numbers++;
    for (int k = 0; k < runts[r]; k++) begin
      int id;
      id = frame(dmac, mac('h0200, 'h0001_20ff), -1, (First + numbers - 200 + k) & 'hffff, 25);
      m_frame_bad_fcs(id);
      send(Victim, id, 0, start);
      sent_runts++;
    end
    for (int k = 0; k < good[r]; k++) begin
      send(Victim, fl_frame(FlStream + Victim, First + numbers, dmac, mac('h0200, 'h0001_2000), vtag(7, 1), 64), 0,
           start);
      numbers++;
    end
  end
  $display("tb_top: %s: %0d load frames a port from cycle %0d, %0d good frames and %0d runts from port %0d", test_name,
           slots, t0, numbers, sent_runts, Victim);
  fl_tables_start();
  while (cyc < t0 + longint'((slots + 2) * FlSlotCycles)) begin
    idle(2000);
    $display("tb_top: %s: cycle %0d, %0d frames sent on port %0d", test_name, cyc, tx_frames[Out], Out);
    fl_stop_early();
  end
  fl_tables_stop();
  drain(20000);

  // Check every good number once, no new number discarded and every runt counted
  shown = 0;
  bad = eq_load_check((1 << Victim) | (1 << Out), slots, First, shown);
  for (int i = 0; i < numbers; i++) bad += fl_expect(FlStream + Victim, First + i, 1 << Out, 1, shown);
  check(bad == 0, $sformatf("%0d counts of numbers on the egress ports differ from once", bad));
  read_raw_counter(Victim, GFT_CNT_RX_RUNT, runts1);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_RX_ERROR), errors1);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE), duplicates);
  read_raw_counter(Victim, GFT_CNT_DROP(GFT_DROP_FRER_ROGUE), rogues);
  $display("tb_top: %s: port %0d counted %0d runts, %0d DropRxError, %0d DropFrerDuplicate and %0d DropFrerRogue",
           test_name, Victim, runts1 - runts0, errors1 - errors0, duplicates, rogues);
  check(runts1 - runts0 == sent_runts, $sformatf("RX_RUNT moved by %0d for %0d runts", runts1 - runts0, sent_runts));
  check(errors1 - errors0 == sent_runts, $sformatf("DropRxError moved by %0d for %0d runts", errors1 - errors0,
                                                   sent_runts));
  check(duplicates == 0, $sformatf("%0d good frames of port %0d discarded as DropFrerDuplicate", duplicates, Victim));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_DUPLICATE)));
  rdc(GFT_PORT_BASE(Victim) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_FRER_ROGUE)));
  fl_frer_counts(FlStream + Victim, numbers);
  apb_sync();
endtask
