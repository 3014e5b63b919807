// Express starts behind a preemptable pick

task automatic run_test_late_start(input string name, output bit found);
  found = 1'b1;
  case (name)
    "pe_late_start": t_pe_late_start(1'b0);
    "pe_late_start_list": t_pe_late_start(1'b1);
    default: found = 1'b0;
  endcase
endtask

localparam int LsTx = NP > 6 ? 5 : 0;
localparam int LsPre = 1;
localparam int LsEx = 2;
localparam int LsPairs = 36;
localparam longint LsLead = 400;
localparam longint LsPickWait = 50;
localparam longint LsGap = 128;
localparam longint LsSlack = 45;
localparam longint LsOpen = 6000;
localparam longint LsCycle = 8000;
localparam longint LsPitch = 3 * LsCycle;

// One pair as sent: lengths, the aimed offset of the last words and margin to the last fitting
// pick, and the measured ends of both receptions
typedef struct {
  longint base;
  int len_pre;
  int len_ex;
  longint offset;
  longint ahead;
  longint end_pre;
  longint end_ex;
} ls_pair_t;

ls_pair_t ls_pairs[$];
longint ls_dmac;

function automatic longint ls_wire(input int len);
  int edited;
  edited = len - 4 < 64 ? 64 : len - 4;
  return longint'(8 + edited) * 8;
endfunction

// Receive words of a frame of len bytes, Start and delimiter words included
function automatic int ls_words(input int len);
  return 2 + (len + 3) / 4 + (len % 4 == 0 ? 1 : 0);
endfunction

// Cycle at which to offer a frame of len bytes so that its last word comes at t_end
function automatic longint ls_start_cycle(input longint t_end, input int len);
  longint t_start;
  t_start = t_end - longint'(ls_words(len) - 1) * 32;
  return cyc + (2 * (t_start - longint'(ptp_ns)) + 24) / 25;
endfunction

// Send one frame alone on the idle port and return the delay from its last word to its Start
task automatic ls_alone(input int src, input int cls, input int len, output longint delay);
  int n0;
  n0 = wl_kind.size();
  send(src, frame(ls_dmac, mac('h0200, 'h0000_c600 + src), vtag(class_pcp(cls), 1), -1, len));
  drain(20000);
  delay = -1;
  if (wl_kind.size() == n0 + 1) delay = wl_start[n0] - rx_end_ptp[src];
  check(delay > 0, $sformatf("a class %0d frame of %0d bytes left port %0d alone", cls, len, LsTx));
  $display("tb_top: %s: class %0d frame of %0d bytes alone starts %0d ns after its last word", test_name, cls, len,
           delay);
endtask

// Each pair sends a class 0 frame of 420 to 500 bytes from port 1 and a class 1 frame of 64 to
// 100 bytes from port 2 whose last word comes 0 to 120 ns later. With MIN_FRAG 256 the class 0
// frame is never split, so whichever goes first runs whole.
//
// The ports show neither the pick nor the merge sublayer. The delay from a frame's last word to
// its queue is taken from the same frame class sent alone on the idle port, which also includes
// that frame's own delay from pick to wire, so the bounds are loose by up to 400 ns. The express
// frame is picked by its queue time plus four cycles, because no express pick is made in the
// cycle a preemptable mPacket starts and the three after. The class 0 frame counts in its
// projected first byte only when it had begun in the merge sublayer by then, which the test
// knows for certain only when its Start was on the wire before the express frame's last word.
// Otherwise the express frame must start by the pick plus 400 ns and the class 0 frame after it.
//
// With with_list set, port Tx opens class 1 for 6 of every 8 us, and each express frame is
// queued so that it fits at its latest pick with 100 to 400 ns to spare, so under the unchanged
// list it must leave in that window.
task automatic t_pe_late_start(input bit with_list);
  longint lat_ex, lat_pre, s0;
  int late, held, judged, sent_pre, sent_ex;
  int unsigned all;
  seed = seed_start(with_list ? 4620 : 4610);
  bring_up();
  basic_setup();
  m_strict_gates(1);
  ends_rules_on();
  check(CFG.merge_mask[LsTx] && NC >= 2, $sformatf("port %0d is merge capable and the build has two classes", LsTx));
  ls_dmac = mac('h0200, 'h0000_c605);
  fdb_add(ls_dmac, 1, 1 << LsTx, 1'b1);
  preempt_cfg(LsTx, 1 << 1, 256);
  mm_set_min_frag(LsTx, 256);
  apb_sync();
  wl_port = LsTx;
  all = (1 << NC) - 1;
  $display("tb_top: %s: port %0d, express class 1, MIN_FRAG 256, %s", test_name, LsTx,
           with_list ? "class 1 open 6 us of every 8 us" : "no list");

  // measure each kind of frame alone
  lat_ex = 0;
  lat_pre = 0;
  for (int i = 0; i < 8; i++) begin
    longint d;
    ls_alone(LsEx, 1, 64 + i * 36 / 7, d);
    if (d > lat_ex) lat_ex = d;
  end
  for (int i = 0; i < 6; i++) begin
    longint d;
    ls_alone(LsPre, 0, 420 + i * 16, d);
    if (d > lat_pre) lat_pre = d;
  end
  $display("tb_top: %s: longest delay alone %0d ns express, %0d ns preemptable", test_name, lat_ex, lat_pre);

  // commit a list of two entries that never changes
  if (with_list) begin
    int unsigned ns;
    bit err;
    gcl_write(LsTx, 0, all, LsOpen, OpSet);
    gcl_write(LsTx, -1, all & ~(1 << 1), LsCycle - LsOpen, OpSet);
    apb_sync();
    gcl_commit(LsTx, 2, longint'(ptp_ns) + 10000, LsCycle, 0);
    gcl_wait_swap(LsTx);
    rd_raw(GFT_GATE_BASE(LsTx) + GFT_GCL_SWAP_NS, ns, err);
    s0 = ns;
  end else s0 = longint'(ptp_ns) + 10000;

  // send the pairs, one every three list cycles
  sent_pre = rx_frames[LsPre];
  sent_ex = rx_frames[LsEx];
  max_cycles = cyc + (LsPairs + 4) * LsPitch * 2 / 25 + 200000;
  for (int j = 0; j < LsPairs; j++) begin
    ls_pair_t pr;
    longint close, end_ex;
    pr.base = s0 + ((longint'(ptp_ns) + 8000 - s0) / LsCycle + 1) * LsCycle;
    pr.len_pre = rnd(420, 500);
    pr.len_ex = rnd(64, 100);
    pr.offset = rnd(0, 120);
    pr.ahead = rnd(100, 400);
    close = pr.base + LsOpen;
    end_ex = close - LsLead - ls_wire(pr.len_ex) - 25 - pr.ahead - lat_ex - LsPickWait;
    wait_ptp(end_ex - longint'(ls_words(pr.len_pre)) * 32 - 1000);
    send(LsPre, frame(ls_dmac, mac('h0200, 'h0000_c610), vtag(class_pcp(0), 1), -1, pr.len_pre), 0,
         ls_start_cycle(end_ex - pr.offset, pr.len_pre));
    send(LsEx, frame(ls_dmac, mac('h0200, 'h0000_c620), vtag(class_pcp(1), 1), -1, pr.len_ex), 0,
         ls_start_cycle(end_ex, pr.len_ex));
    sent_pre++;
    sent_ex++;
    while (rx_frames[LsPre] < sent_pre || rx_frames[LsEx] < sent_ex || rx_busy[LsPre] || rx_busy[LsEx])
      @(posedge clk);
    pr.end_pre = rx_end_ptp[LsPre];
    pr.end_ex = rx_end_ptp[LsEx];
    ls_pairs.push_back(pr);
    wait_ptp(pr.base + 2 * LsCycle);
  end
  drain(40000);

  // judge each pair from the wire log
  late = 0;
  held = 0;
  judged = 0;
  foreach (ls_pairs[j]) begin
    ls_pair_t pr;
    int e, p;
    longint bound_ex, bound_pre, close;
    bit fits;
    pr = ls_pairs[j];
    close = pr.base + LsOpen;
    e = -1;
    p = -1;
    for (int i = 0; i < wl_kind.size(); i++)
      if (wl_start[i] >= pr.base - 4000 && wl_start[i] < pr.base + 2 * LsCycle) begin
        if (wl_kind[i] == 1 && e < 0) e = i;
        if (wl_kind[i] != 1 && p < 0) p = i;
      end
    check(e >= 0 && p >= 0, $sformatf("pair %0d: both frames left port %0d", j, LsTx));
    if (e < 0 || p < 0) continue;

    // bound the express frame by its projected first byte
    bound_ex = pr.end_ex + lat_ex + LsPickWait + LsLead;
    if (wl_start[p] < pr.end_ex && wl_end[p] + LsGap > bound_ex) bound_ex = wl_end[p] + LsGap;
    fits = !with_list || pr.end_ex + lat_ex + LsPickWait + LsLead + ls_wire(pr.len_ex) + 25 <= close;
    $display("tb_top: %s pair %0d: class 0 frame of %0d bytes ends %0d ns, express frame of %0d bytes %0d ns later; %s",
             test_name, j, pr.len_pre, pr.end_pre, pr.len_ex, pr.end_ex - pr.end_pre, $sformatf(
             "express from %0d ns (bound %0d ns), class 0 from %0d to %0d ns", wl_start[e], bound_ex, wl_start[p],
             wl_end[p]));
    check(wl_start[e] <= bound_ex + LsSlack, $sformatf(
          "pair %0d: the express frame starts at %0d ns, %0d ns after its projected first byte %0d ns", j, wl_start[e],
          wl_start[e] - bound_ex, bound_ex));
    if (wl_start[e] > bound_ex + LsSlack) late++;

    // bound the class 0 frame behind it, moved by the span of the express frame
    if (e < p) begin
      bound_pre = pr.end_pre + lat_pre + LsLead + (wl_end[e] - wl_start[e]) + LsGap;
      if (wl_end[e] + LsGap > bound_pre) bound_pre = wl_end[e] + LsGap;
      check(wl_start[p] <= bound_pre + LsSlack, $sformatf(
            "pair %0d: the class 0 frame starts at %0d ns, %0d ns after its bound %0d ns", j, wl_start[p],
            wl_start[p] - bound_pre, bound_pre));
    end

    // keep an express frame that fit at its pick in its window
    if (with_list && fits) begin
      judged++;
      if (wl_end[e] > close) held++;
      check(wl_end[e] <= close, $sformatf(
            "pair %0d: the express frame fit %0d ns ahead of its latest pick but left at %0d ns, after its close %0d ns",
            j, pr.ahead, wl_start[e], close));
    end else if (with_list)
      $display("tb_top: %s pair %0d: not judged for its window, the last word came too late to be sure of the fit",
               test_name, j);
  end
  $display("tb_top: %s: %0d of %0d express frames late%s", test_name, late, ls_pairs.size(), with_list ? $sformatf(
           ", %0d of %0d that fit at their pick held over the close", held, judged) : "");
  if (with_list) check(judged >= LsPairs * 3 / 4, $sformatf("%0d of %0d pairs judged for their window", judged,
                                                             LsPairs));
  check(tx_early_ends[LsTx] == 0, $sformatf("%0d frames ended with Error words", tx_early_ends[LsTx]));
  check(mm_errors() == 0, "mPacket checks");
endtask
