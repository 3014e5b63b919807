// Credit-based shaper tests

import "DPI-C" function int m_vb_tx_count(input int p);
import "DPI-C" function void m_vb_tx_entry(input int p, input int i, output int cls, output int len, output longint t);

task automatic run_test_shaper(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cbs_rate": t_cbs_rate();
    "cbs_two_classes": t_cbs_two_classes();
    "cbs_gate_hold": t_cbs_gate_hold();
    "cbs_idle_burst": t_cbs_idle_burst();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Credit-based shaper

// The driver call of the specification
function automatic void cbs_cfg(input int port, input int tc, input int unsigned idle_slope_kbps,
                                input int unsigned hi_credit);
  longint slope;
  slope = (longint'(idle_slope_kbps) * 65536 + 500000) / 1000000;
  wr(GFT_PORT_BASE(port) + GFT_CBS_HI_CREDIT(tc), hi_credit);
  wr(GFT_PORT_BASE(port) + GFT_CBS_SLOPE(tc), int'(slope));
endfunction

function automatic int cbs_slope(input int unsigned idle_slope_kbps);
  return int'((longint'(idle_slope_kbps) * 65536 + 500000) / 1000000);
endfunction

// Frames of one class on port p as the model matched them: start time and charge in bytes
longint cbs_t[$];
longint cbs_bytes[$];

task automatic cbs_collect(input int p, input int cls);
  cbs_t.delete();
  cbs_bytes.delete();
  for (int i = 0; i < m_vb_tx_count(p); i++) begin
    int c, len;
    longint t;
    m_vb_tx_entry(p, i, c, len, t);
    if (c == cls) begin
      cbs_t.push_back(t);
      cbs_bytes.push_back((len < 64 ? 64 : len) + 20);
    end
  end
endtask

// Open time of gate cls within [a, b] for a list that repeats every cycle_ns from s0: open from
// the start of each cycle for open_ns
function automatic longint open_time(input longint a, input longint b, input longint s0, input longint cycle_ns,
                                     input longint open_ns);
  longint sum, k0, k1;
  sum = 0;
  if (b <= a) return 0;
  k0 = (a - s0) / cycle_ns - 1;
  k1 = (b - s0) / cycle_ns + 1;
  for (longint k = k0; k <= k1; k++) begin
    longint lo, hi;
    lo = s0 + k * cycle_ns;
    hi = lo + open_ns;
    if (lo < a) lo = a;
    if (hi > b) hi = b;
    if (hi > lo) sum += hi - lo;
  end
  return sum;
endfunction

// The bounds of the specification over the frames collected. The upper bound holds over every
// interval. The lower bound is checked from the second frame to the last, while the class always
// has a frame waiting. With a gate list, only the open time of the class counts, from 16 us before
// the interval so that picks ahead of the first start are covered.
task automatic cbs_bounds(input string what, input int slope, input int hi_credit, input bit lower,
                          input longint s0 = 0, input longint cycle_ns = 0, input longint open_ns = 0);
  longint worst_over, worst_under, total;
  real rate;
  int n;
  n = cbs_t.size();
  check(n >= 10, $sformatf("%s: %0d frames of the shaped class", what, n));
  if (n < 10) return;
  worst_over = -(64'sd1 << 40);
  for (int i = 0; i < n; i++) begin
    longint sum;
    sum = 0;
    for (int j = i; j < n; j++) begin
      longint t, allowed;
      sum += cbs_bytes[j];
      t = cycle_ns > 0 ? open_time(cbs_t[i] - 16000, cbs_t[j], s0, cycle_ns, open_ns) : cbs_t[j] - cbs_t[i];
      allowed = hi_credit + longint'(slope) * t / 524288 + 8192;
      if (sum - allowed > worst_over) worst_over = sum - allowed;
    end
  end
  check(worst_over <= 0, $sformatf("%s: the bytes of an interval exceed the upper bound by %0d", what, worst_over));
  total = 0;
  for (int j = 1; j < n; j++) total += cbs_bytes[j];
  rate = 8.0 * (total - cbs_bytes[n-1]) / real'(cbs_t[n-1] - cbs_t[1]);
  $display("tb_top: %s: %0d frames, %0.1f Mb/s from the second start to the last, idle slope %0.1f Mb/s, largest excess over the upper bound %0d bytes",
           what, n, 1000.0 * rate, 1000.0 * slope / 65536.0, worst_over);
  if (lower) begin
    longint t, need;
    t = cycle_ns > 0 ? open_time(cbs_t[1], cbs_t[n-1], s0, cycle_ns, open_ns) : cbs_t[n-1] - cbs_t[1];
    need = longint'(slope) * t / 524288 - hi_credit - 8192;
    worst_under = need - (total - cbs_bytes[n-1]);
    check(worst_under <= 0, $sformatf("%s: %0d bytes over %0d ns, the lower bound is %0d", what, total - cbs_bytes[n-1],
                                      t, need));
  end
endtask

// One class to port Eg from port src: n frames of len bytes
task automatic class_frames(input int src, input int pcp, input int n, input int len, input longint start = 0);
  for (int i = 0; i < n; i++)
    send(src, frame(gate_dmac, mac('h0200, 'h0000_5100 + src), vtag(pcp, 1), -1, len), 0, start);
endtask

// A shaped class at 200 Mb/s over a long run, with best-effort traffic
task automatic t_cbs_rate();
  int slope;
  gate_setup();
  slope = cbs_slope(200000);
  cbs_cfg(Eg, 5, 200000, 4096);
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(5));
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_HI_CREDIT(5));
  apb_sync();
  class_frames(0, 5, 60, 600);
  class_frames(1, 0, 60, 1000);
  drain(200000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 200 Mb/s", slope, 4096, 1'b1);
endtask

// Two shaped classes and best-effort traffic: the higher one meets both bounds, the lower one the
// upper bound
task automatic t_cbs_two_classes();
  int slope6, slope5;
  gate_setup();
  slope6 = cbs_slope(300000);
  slope5 = cbs_slope(200000);
  cbs_cfg(Eg, 6, 300000, 4096);
  cbs_cfg(Eg, 5, 200000, 6000);
  // an idle slope above 65,536 is refused and leaves the register as it was
  wr(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(4), 65537);
  rdc(GFT_PORT_BASE(Eg) + GFT_CBS_SLOPE(4));
  apb_sync();
  class_frames(0, 6, 40, 1000);
  class_frames(1, 5, 40, 1000);
  class_frames(2, 0, 60, 1000);
  drain(200000);
  cbs_collect(Eg, 6);
  cbs_bounds("class 6 at 300 Mb/s", slope6, 4096, 1'b1);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 200 Mb/s", slope5, 6000, 1'b0);
endtask

// The credit is held while the gate of the class is closed, so only its open time earns credit
task automatic t_cbs_gate_hold();
  int slope;
  int unsigned ns;
  bit err;
  longint s0;
  gate_setup();
  slope = cbs_slope(400000);
  cbs_cfg(Eg, 5, 400000, 4096);
  // class 5 open for 40 us of every 200 us, every other class always
  gcl_write(Eg, 0, 'hff, 40000, OpSet);
  gcl_write(Eg, -1, 'hdf, 160000, OpSet);
  apb_sync();
  gcl_commit(Eg, 2, longint'(ptp_ns) + 20000, 200000, 0);
  gcl_wait_swap(Eg);
  rd_raw(GFT_GATE_BASE(Eg) + GFT_GCL_SWAP_NS, ns, err);
  s0 = ns;
  wait_ptp(s0 + 5000);
  max_cycles = 700000;
  class_frames(0, 5, 40, 1000);
  class_frames(1, 0, 40, 1000);
  drain(500000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 400 Mb/s behind a gate open 40 of 200 us", slope, 4096, 1'b1, s0, 200000, 40000);
endtask

// A shaped class waits while two ports keep a higher class busy; its burst afterwards is bounded
// by its high credit
task automatic t_cbs_idle_burst();
  int slope;
  gate_setup();
  slope = cbs_slope(400000);
  cbs_cfg(Eg, 5, 400000, 3000);
  apb_sync();
  class_frames(0, 6, 17, 1500);
  class_frames(2, 6, 17, 1500);
  class_frames(1, 5, 30, 1500, cyc + 800);
  drain(200000);
  cbs_collect(Eg, 5);
  cbs_bounds("class 5 at 400 Mb/s after waiting behind class 6", slope, 3000, 1'b0);
endtask
