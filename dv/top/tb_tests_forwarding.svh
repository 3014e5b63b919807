// Forwarding and classification tests

import "DPI-C" function int m_fdb_fill_plan(input longint base, input int stride, input int vid, input int buckets);
import "DPI-C" function longint m_fdb_fill_mac(input int b, input int w);

import "DPI-C" function int m_fdb_bucket_of(input longint mac, input int vid, input int buckets);

task automatic run_test_forwarding(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fwd_unicast": t_fwd_unicast();
    "fwd_flood": t_fwd_flood();
    "fwd_learn_age": t_fwd_learn_age();
    "vlan_tags": t_vlan_tags();
    "fdb_age_full": t_fdb_age_full();
    "fdb_age_ct_headers": t_fdb_age_ct_headers();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Forwarding

function automatic void read_counters(input int p);
  for (int k = 0; k < 32; k++) begin
    if (k == 0 || k == 1 || k == 2 || k == 3 || (k >= 9 && k <= 12) || k == 17 || k == 18 || k == 19 ||
        k == 21 || k == 23 || k == 24)
      begin
        rdc(GFT_PORT_BASE(p) + GFT_COUNTER_LO(k));
        rdc(GFT_PORT_BASE(p) + GFT_COUNTER_HI(k));
      end
  end
endfunction

task automatic t_fwd_unicast();
  longint m1, m2, src;
  bring_up();
  basic_setup();
  m1 = mac('h0200, 'h0000_0a01);
  m2 = mac('h0200, 'h0000_0a02);
  src = mac('h0200, 'h0000_0b00);

  // static entry to port 3 (or the last port)
  fdb_add(m1, 1, 1 << (NP > 3 ? 3 : NP - 1), 1'b1);
  apb_sync();
  for (int i = 0; i < 6; i++) send(0, frame(m1, src + i, -1, -1, rnd(64, 400)), 0, cyc + i * 300);
  drain(20000);

  // learn m2 on port 2 from a flooded frame, then unicast to it
  send(NP > 2 ? 2 : 1, frame(mac('h0200, 'h0000_0cc0), m2, -1, -1, 100));
  drain(20000);
  for (int i = 0; i < 6; i++) send(NP > 5 ? 5 : 0, frame(m2, src + 16 + i, -1, -1, rnd(64, 400)), 0, cyc + i * 300);
  drain(20000);

  // an entry with the wrong VID does not match
  for (int i = 0; i < 3; i++) send(1, frame(m1, src + 32 + i, vtag(0, 1), -1, 80));
  drain(20000);
  for (int p = 0; p < NP; p++) read_counters(p);
endtask

task automatic t_fwd_flood();
  longint mc, src;
  bring_up();
  basic_setup(1'b1);
  mc = mac('h0100, 'h5e00_0001);
  src = mac('h0200, 'h0000_0d00);
  fdb_add(mc, 1, (1 << (NP - 1)) | 2 | (1 << NP), 1'b1);
  // broadcast, known multicast, unknown multicast, unknown unicast
  for (int i = 0; i < 4; i++) begin
    apb_sync();
    send(0, frame(mac('hffff, 'hffff_ffff), src, -1, -1, 64 + 30 * i), 0, cyc + i * 400);
    send(NP - 1, frame(mc, src + 1, -1, -1, 70 + 30 * i), 0, cyc + i * 400);
    send(1, frame(mac('h0100, 'h5e00_0077), src + 2, -1, -1, 90 + 30 * i), 0, cyc + i * 400);
    send(NP > 2 ? 2 : 0, frame(mac('h0200, 'h0000_7777 + i), src + 3, -1, -1, 120), 0, cyc + i * 400);
  end
  drain(40000);
  check(cpu_frames > 0, $sformatf("%0d frames extracted to the CPU", cpu_frames));
  // injected frames: directed and forwarded
  cpu_inject(frame(mac('h0200, 'h0000_0042), src + 5, -1, -1, 100), GFT_INJ_DIRECTED | (3 << GFT_INJ_TC_SHIFT) | 1);
  inject_gap_pct = 30;
  cpu_inject(frame(mac('hffff, 'hffff_ffff), src + 6, -1, -1, 300), 0);
  drain(20000);
  for (int p = 0; p <= NP; p++) read_counters(p);
endtask

task automatic t_fwd_learn_age();
  longint m2, m3, src;
  longint t_learn;
  int lp;
  bring_up();
  basic_setup();
  // one bucket every 32 cycles, the fastest aging, so a sweep is 32,768 cycles
  wr(GFT_SW_TICK, (32 << 16) | 1);
  m2 = mac('h0200, 'h0000_0e02);
  m3 = mac('h0200, 'h0000_0e03);
  src = mac('h0200, 'h0000_0f00);
  lp = NP > 2 ? 2 : 1;
  fdb_add(m3, 1, 1 << (NP - 1), 1'b1);
  apb_sync();
  send(lp, frame(mac('h0200, 'h0000_1234), m2, -1, -1, 64));
  t_learn = cyc;
  // well inside one sweep: unicast to the learned port
  idle(600);
  send(0, frame(m2, src, -1, -1, 64));
  send(0, frame(m3, src + 1, -1, -1, 64));
  // past two sweeps, each visit up to one tick late: m2 floods again, static m3 stays
  while (cyc < t_learn + 2 * 33 * 1024 + 400) @(posedge clk);
  send(0, frame(m2, src + 2, -1, -1, 64));
  send(0, frame(m3, src + 3, -1, -1, 64));
  drain(20000);
  // learning switched off: a new source is not learned
  wr(GFT_SW_FWD, (CFG.ct_delay << 8));
  wr(GFT_SW_TICK, 0);
  send(lp, frame(mac('h0200, 'h0000_1234), src + 9, -1, -1, 64));
  drain(20000);
  send(0, frame(src + 9, src + 4, -1, -1, 64));
  drain(20000);
endtask

// VLAN membership, push, pop and filtering, from the scapy-built pcap
task automatic t_vlan_tags();
  int first, count;
  int unsigned v;
  bring_up();
  for (int p = 0; p < NP; p++) wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  wr(GFT_PORT_BASE(0) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE | GFT_PORT_CTRL_INGRESS_FILTER);
  wr(GFT_PORT_BASE(0) + GFT_PORT_VLAN, 10 | (5 << 12));
  vlan_write(10, 'b0111, 'b0100);
  vlan_write(20, 'b1011, 'b1011);
  vlan_write(30, 'b1010, 'b0000);
  capture('b1110);
  first = m_pcap_load("dv/tests/cases/vlan_tags.pcap", count);
  check(count == 8, $sformatf("vlan_tags.pcap holds %0d frames", count));
  apb_sync();
  for (int i = 0; i < count; i++) send(0, first + i, 0, cyc + i * 400);
  drain(30000);
  dissect('b1110);
  rdc(GFT_PORT_BASE(0) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_VLAN)));
  read_counters(0);
endtask

// ------------------------------------------------------------------
// Aging at its fastest allowed rate over a table filled by learning

// Aging at its fastest setting: a visit every 32 cycles, however small AGE_PERIOD x TICK_DIV
localparam int AgeVisitMin = 32;

// Buckets of the FDB, and the ways of each that learning fills
localparam int FdbBuckets = CFG.fdb_entries / CFG.fdb_ways;
localparam int FdbWays = CFG.fdb_ways;

// Learned address k of the fill plan is way k mod ways of bucket k / ways, learned on port k mod N
function automatic longint fill_mac(input int k);
  return m_fdb_fill_mac(k / FdbWays, k % FdbWays);
endfunction

// Probe learned addresses from the port five above the one that learned them
task automatic age_probes(input int first, input int count, input int step);
  for (int i = first; i < first + count; i++) begin
    int k;
    // way 0 of every bucket is learned whatever static entries share the bucket
    k = ((i * step * 37) % FdbBuckets) * FdbWays;
    send((k + 5) % NP, frame(fill_mac(k), mac('h0200, 'h0000_d000 + i % NP), -1, -1, 64));
  end
endtask

task automatic t_fdb_age_full();
  int n, tried, extra, drops;
  int unsigned v;
  bit err;
  longint t_on, sweep;
  longint dst[NP];
  max_cycles = 700000;
  bring_up();
  basic_setup();
  wr(GFT_SW_TICK, 1);
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_c000 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
  end
  apb_sync();

  // pick every bucket's share of addresses, so that learning alone fills the whole table
  tried = m_fdb_fill_plan(mac('h0600, 'h1000_0000), 7919, 1, FdbBuckets);
  check(tried > 0, $sformatf("addresses found for every way of the %0d buckets (%0d tried)", FdbBuckets, tried));
  if (tried <= 0) return;

  // learn the ways of every bucket with aging off, slowly enough that the learning queue never
  // fills, because the model cannot know its occupancy; a static entry takes one way of its bucket
  n = FdbBuckets * FdbWays;
  t_on = cyc + 100;
  for (int k = 0; k < n; k++)
    send(k % NP, frame(dst[(k + 1) % NP], fill_mac(k), -1, -1, rnd(64, 120)), 0, t_on + (k / NP) * 120);
  drain(400000);
  $display("tb_top: fdb_age_full: %0d learning requests for %0d entries, %0d static", n, CFG.fdb_entries, NP);

  // the table is full, so every further new source is refused and counted
  extra = 8;
  for (int i = 0; i < extra; i++) begin
    longint m;
    m = m_fdb_fill_mac((i * 131) % FdbBuckets, FdbWays);
    send(i % NP, frame(dst[(i + 1) % NP], m, -1, -1, 64), 0, cyc + 20 + i * 120);
  end
  drain(20000);
  // the last way learned in each bucket with a static entry, and every extra address, is refused
  drops = NP + extra;
  rd_raw(GFT_SW_LEARN_DROPS, v, err);
  check(!err && int'(v) == drops, $sformatf("SW_LEARN_DROPS %0d after filling the table, %0d expected", v, drops));
  rdc(GFT_SW_LEARN_DROPS);

  // learning off, so that the probes' own sources are never looked up inside the aging band
  wr(GFT_SW_FWD, (CFG.ct_delay << 8));
  // learned addresses go unicast
  age_probes(0, 8, 7);
  drain(20000);
  // aging on at its fastest setting; within one sweep the entries stay, after two they are gone
  wr(GFT_SW_TICK, (1 << 16) | 1);
  apb_sync();
  t_on = cyc;
  sweep = longint'(AgeVisitMin) * FdbBuckets;
  while (cyc < t_on + sweep / 2) @(posedge clk);
  age_probes(8, 8, 5);
  while (cyc < t_on + 2 * sweep + 400) @(posedge clk);
  age_probes(16, 48, 5);
  drain(100000);
  $display("tb_top: fdb_age_full learned a full table of %0d entries, sweep %0d cycles at the fastest setting",
           CFG.fdb_entries, sweep);
  rdc(GFT_SW_LEARN_DROPS);
endtask

// ------------------------------------------------------------------
// Aging against cut-through headers

// Aging at its fastest setting, a visit every 32 cycles, while every port sends a cut-through
// frame every 203 cycles with the ports 4 cycles apart, so that their headers and learning
// requests fall over 32 cycles and drift against the visits. Sixteen addresses learned at the
// start are never refreshed. Probes to them must go unicast half a sweep later and must flood
// two sweeps later. The probes' buckets share no bucket with the frames' own addresses.
task automatic t_fdb_age_ct_headers();
  localparam int Probes = 16;
  localparam int Period = 203;
  localparam int Buckets = CFG.fdb_entries / CFG.fdb_ways;
  localparam longint Sweep = 32 * Buckets;
  longint dst[NP], src[NP], probe[Probes];
  bit used[Buckets];
  longint t_learn, t_end, base;
  longint probe_at[2];
  int rounds, found;
  max_cycles = 200000;
  bring_up();
  basic_setup();
  for (int b = 0; b < Buckets; b++) used[b] = 1'b0;
  for (int p = 0; p < NP; p++) begin
    dst[p] = mac('h0200, 'h0000_db00 + p);
    src[p] = mac('h0200, 'h0000_db40 + p);
    fdb_add(dst[p], 1, 1 << p, 1'b1);
    used[m_fdb_bucket_of(dst[p], 1, Buckets)] = 1'b1;
    used[m_fdb_bucket_of(src[p], 1, Buckets)] = 1'b1;
  end
  found = 0;
  for (int i = 0; found < Probes && i < 4096; i++) begin
    longint m;
    int b;
    m = mac('h0200, 'h0010_0000 + 97 * i);
    b = m_fdb_bucket_of(m, 1, Buckets);
    if (used[b]) continue;
    used[b] = 1'b1;
    probe[found++] = m;
  end
  check(found == Probes, $sformatf("%0d addresses in buckets of their own", found));
  ct_enable(1 << (NC - 1));
  wr(GFT_SW_TICK, (1 << 16) | 1);
  apb_sync();

  // learn the probe addresses, one frame each
  for (int k = 0; k < Probes; k++) send(k % NP, frame(dst[(k + 1) % NP], probe[k], -1, -1, 64), 0, cyc + 20 + 60 * (k / NP));
  t_learn = cyc;
  drain(2000);

  // cut-through frames from every port until two sweeps and a margin have passed, with the
  // probes queued in time order among them, half a sweep on and after two sweeps
  base = cyc + 50;
  t_end = t_learn + 2 * Sweep + 1000;
  rounds = int'((t_end - base) / Period);
  probe_at[0] = t_learn + Sweep / 2;
  probe_at[1] = t_learn + 2 * Sweep + 400;
  for (int p = 0; p < NP; p++) begin
    int next;
    next = 0;
    for (int k = 0; k < rounds; k++) begin
      longint at;
      at = base + k * Period + 4 * p;
      while (next < 2 && probe_at[next] <= at) begin
        for (int j = 0; j < Probes; j++)
          if ((j + 5) % NP == p) send(p, frame(probe[j], src[p], -1, -1, 64), 0, probe_at[next]);
        next++;
      end
      send(p, frame(dst[(p + 1) % NP], src[p], vtag(7, 1), -1, 64), 0, at);
    end
  end
  $display("tb_top: fdb_age_ct_headers: %0d cut-through frames per port, sweep %0d cycles, learned at cycle %0d",
           rounds, Sweep, t_learn);
  while (cyc < t_end) @(posedge clk);
  drain(40000);
  $display("tb_top: fdb_age_ct_headers: probes sent %0d and %0d cycles after learning", Sweep / 2, 2 * Sweep + 400);
  rdc(GFT_SW_LEARN_DROPS);
  apb_sync();
endtask
