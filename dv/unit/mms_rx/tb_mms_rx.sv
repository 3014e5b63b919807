// Merge sublayer receiver unit test

module tb_mms_rx;
  import gft_pkg::*;

  localparam int unsigned NumFrames = 1200;
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned MinBytes = MinFrameBytes - 4;
  localparam int unsigned MaxBytes = MaxFrameBytes - 4;
  localparam int unsigned SureBytes = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_mms_rx: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_mms_rx: ERROR %s", what);
    end
  endtask

  logic in_valid;
  gft_mac_word_t in_word;
  gft_ptp_time_t in_stamp;
  logic soft_reset;
  logic exp_valid;
  gft_word_t exp;
  gft_ptp_time_t exp_stamp;
  logic pre_valid;
  gft_word_t pre;
  gft_ptp_time_t pre_stamp;
  logic [5:0] stat_ev;

  gft_mms_rx u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in       (in_word),
      .in_stamp (in_stamp),
      .soft_reset(soft_reset),
      .exp_valid(exp_valid),
      .exp      (exp),
      .exp_stamp(exp_stamp),
      .pre_valid(pre_valid),
      .pre      (pre),
      .pre_stamp(pre_stamp),
      .stat_ev  (stat_ev)
  );

  localparam logic [7:0] StartCode[4] = '{DelimStart0, DelimStart1, DelimStart2, DelimStart3};
  localparam logic [7:0] ContCode[4] = '{DelimCont0, DelimCont1, DelimCont2, DelimCont3};

  // One MAC frame as the sublayer receives it
  // Expected frame: exact, or closed by an error and possibly absent
  class frame_c;
    byte unsigned bytes[$];
    logic bad;
    gft_rx_err_e err;
    gft_ptp_time_t stamp;
    bit flexible;
    bit may_be_absent;
    bit lost;
  endclass

  class packet_c;
    logic [7:0] delim;
    byte unsigned bytes[$];
    logic bad;
    gft_rx_err_e err;
    logic mcrc;
    gft_ptp_time_t stamp;
    frame_c lost_frame;
  endclass


  frame_c expected_exp[$];
  frame_c expected_pre[$];
  localparam int LostMax = 7;
  int lost_held = 0;
  int lost_over = 0;
  int over_before = 0;
  packet_c packets[$];

  int unsigned stats_final = 0;
  int unsigned stats_runt = 0;
  int unsigned stats_fragment = 0;
  int unsigned stats_oversize = 0;
  int unsigned stats_express = 0;
  int unsigned stats_dropped = 0;
  int unsigned stats_cont = 0;

  // Statistics events: fragment, reassembled, delimiter, fragment count,
  // lost end and bad mPacket
  localparam int unsigned NumEvents = 6;
  localparam string EventName[NumEvents] = '{
      "fragments received",
      "frames reassembled",
      "delimiter errors",
      "fragment count errors",
      "lost end errors",
      "bad mPacket errors"
  };
  int unsigned want_ev[NumEvents];
  int unsigned got_ev[NumEvents];

  // Reference reassembly over whole mPackets
  bit model_open = 0;
  int model_frame = 0;
  int model_next = 0;
  byte unsigned model_bytes[$];
  int model_before = 0;
  gft_ptp_time_t model_stamp;

  function automatic void model_close(input gft_rx_err_e err, input int sure);
    frame_c f;
    f = new();
    f.bytes = model_bytes;
    f.bad = 1'b1;
    f.err = err;
    f.stamp = model_stamp;
    f.flexible = 1;
    f.may_be_absent = sure < int'(SureBytes);
    expected_pre.push_back(f);
    model_open = 0;
    if ($test$plusargs("debug"))
      $display("tb_mms_rx: close %0d bytes %s", f.bytes.size(), err.name());
    stats_fragment++;
  endfunction

  function automatic void model_packet(input packet_c p);
    frame_c f;
    int code;
    bit is_start;
    if ($test$plusargs("debug")) begin
      $display(
          "tb_mms_rx: packet %h %0d bytes first %h bad %0d mcrc %0d, open %0d frame %0d next %0d",
          p.delim, p.bytes.size(), p.bytes[0], p.bad, p.mcrc, model_open, model_frame, model_next);
    end
    if (!(p.delim inside {StartCode[0], StartCode[1], StartCode[2], StartCode[3],
                          ContCode[0], ContCode[1], ContCode[2], ContCode[3]})) begin
      f = new();
      f.bytes = p.bytes;
      f.bad = p.bad;
      f.err = p.err;
      f.stamp = p.stamp;
      f.flexible = 0;
      expected_exp.push_back(f);
      stats_express++;
      return;
    end
    code = -1;
    for (int i = 0; i < 4; i++) begin
      if (p.delim == StartCode[i]) code = i;
    end
    is_start = code >= 0;
    if (code >= 0) begin
      if (model_open) begin
        model_close(RxFragment, model_bytes.size());
        want_ev[4]++;
      end
      model_open  = 1;
      model_frame = code;
      model_next  = 0;
      model_bytes = p.bytes;
      model_stamp = p.stamp;
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (p.delim == ContCode[i]) code = i;
      end
      // A lost start comes out as one empty bad word
      if (!model_open) begin
        f = new();
        f.bad = 1'b1;
        f.err = RxFragment;
        f.stamp = p.stamp;
        f.flexible = 0;
        f.lost = 1;
        p.lost_frame = f;
        expected_pre.push_back(f);
        stats_dropped++;
        want_ev[2]++;
        return;
      end
      if (code != model_frame || p.bytes[0] != StartCode[model_next]) begin
        model_close(RxFragment, model_bytes.size());
        want_ev[(code != model_frame) ? 2 : 3]++;
        return;
      end
      for (int i = 1; i < p.bytes.size(); i++) model_bytes.push_back(p.bytes[i]);
      stats_cont++;
    end
    if (model_bytes.size() > int'(MaxBytes)) begin
      while (model_bytes.size() > int'(MaxBytes)) void'(model_bytes.pop_back());
      stats_oversize++;
      model_close(RxFragment, model_bytes.size() - 8);
      want_ev[5]++;
    end else if (p.bad) begin
      model_close(RxFragment, model_bytes.size() - 8);
      want_ev[5]++;
    end else if (p.mcrc) begin
      model_next = (code >= 0 && p.delim == StartCode[code]) ? 0 : (model_next + 1) % 4;
      if (!is_start) want_ev[0]++;
    end else begin
      if (!is_start) want_ev[0]++;
      if (!is_start && model_bytes.size() >= int'(MinBytes)) want_ev[1]++;
      f = new();
      f.bytes = model_bytes;
      f.bad = model_bytes.size() < int'(MinBytes);
      f.err = f.bad ? RxRunt : RxOk;
      f.stamp = model_stamp;
      f.flexible = 0;
      expected_pre.push_back(f);
      model_open = 0;
      if (f.bad) stats_runt++;
      else stats_final++;
    end
  endfunction

  function automatic packet_c new_packet(input logic [7:0] delim);
    packet_c p;
    p = new();
    p.delim = delim;
    p.bad = 1'b0;
    p.err = RxOk;
    p.mcrc = 1'b0;
    p.stamp = {16'($urandom), $urandom, 30'($urandom)};
    return p;
  endfunction

  // Random express frame
  function automatic packet_c express_frame();
    packet_c p;
    p = new_packet(DelimExpress);
    repeat ($urandom_range(60, 300)) p.bytes.push_back(8'($urandom));
    if ($urandom_range(5) == 0) begin
      p.bad = 1'b1;
      p.err = RxFcs;
    end
    return p;
  endfunction

  // Cut one preemptable frame into mPackets and damage some
  task automatic queue_frame(input int frame_index);
    byte unsigned payload[$];
    int length;
    int pieces;
    int cut[$];
    int at;
    int pick;
    packet_c p;
    packet_c list[$];
    pick = $urandom_range(99);
    if (pick < 10) length = $urandom_range(1, 59);
    else if (pick < 20) length = $urandom_range(1900, 2100);
    else length = $urandom_range(60, 600);
    repeat (length) payload.push_back(8'($urandom));
    pieces = $urandom_range(1, 5);
    if (pieces > length) pieces = length;
    for (int i = 1; i < pieces; i++) cut.push_back($urandom_range(1, length - 1));
    cut.sort();
    cut.push_front(0);
    cut.push_back(length);
    for (int i = 0; i < pieces; i++) begin
      if (i == 0) begin
        p = new_packet(StartCode[frame_index%4]);
      end else begin
        p = new_packet(ContCode[frame_index%4]);
        p.bytes.push_back(StartCode[(i-1)%4]);
      end
      for (int b = cut[i]; b < cut[i+1]; b++) p.bytes.push_back(payload[b]);
      p.mcrc = i != pieces - 1;
      list.push_back(p);
    end

    // Damage: one kind at most per frame
    pick = $urandom_range(99);
    at   = $urandom_range(list.size() - 1);
    if (pick < 6 && at > 0) begin
      list[at].delim = ContCode[(frame_index+1)%4];
    end else if (pick < 12 && at > 0) begin
      list[at].bytes[0] = StartCode[($urandom_range(1, 3)+at-1)%4];
    end else if (pick < 18) begin
      list[at].bad  = 1'b1;
      list[at].mcrc = 1'b0;
      list[at].err  = ($urandom_range(1)) ? RxFcs : RxAbort;
    end else if (pick < 24) begin
      list.delete(at);
    end else if (pick < 28) begin
      p = new_packet(ContCode[$urandom_range(3)]);
      p.bytes.push_back(StartCode[0]);
      repeat ($urandom_range(1, 80)) p.bytes.push_back(8'($urandom));
      p.mcrc = $urandom_range(1);
      list.push_front(p);
    end

    // Interleave express frames
    foreach (list[i]) begin
      if ($urandom_range(3) == 0) packets.push_back(express_frame());
      packets.push_back(list[i]);
    end
  endtask

  // Drive one MAC frame, with the idle cycles the MAC always leaves
  task automatic drive_packet(input packet_c p);
    int words;
    words = (p.bytes.size() + 3) / 4;
    for (int w = 0; w < words; w++) begin
      repeat ($urandom_range(
          2
      )) begin
        @(negedge clk);
        in_valid = 1'b0;
        in_word  = gft_mac_word_t'({$urandom, $urandom});
      end
      @(negedge clk);
      in_valid = 1'b1;
      in_word = '0;
      in_word.delim = p.delim;
      in_word.word.sof = w == 0;
      in_word.word.eof = w == words - 1;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < p.bytes.size()) begin
          in_word.word.keep[lane] = 1'b1;
          in_word.word.data[8*lane+:8] = p.bytes[4*w+lane];
        end else begin
          in_word.word.data[8*lane+:8] = 8'($urandom);
        end
      end
      if (w == words - 1) begin
        in_word.word.bad = p.bad;
        in_word.word.err = p.err;
        in_word.mcrc = p.mcrc;
      end
      in_stamp = (w == 0) ? p.stamp : {16'($urandom), $urandom, 30'($urandom)};
    end
    // The receiver holds at most LostMax empty frames of lost starts
    if (p.lost_frame != null) begin
      if (lost_held >= LostMax) begin
        p.lost_frame.may_be_absent = 1;
        lost_over++;
      end else begin
        lost_held++;
      end
    end
    // The MAC leaves at least two idle cycles between frames
    repeat ($urandom_range(
        2, 5
    )) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_word  = gft_mac_word_t'({$urandom, $urandom});
    end
  endtask

  // Collect the two output streams
  byte unsigned got_exp[$];
  byte unsigned got_pre[$];
  gft_ptp_time_t got_exp_stamp;
  gft_ptp_time_t got_pre_stamp;
  bit exp_open = 0;
  bit pre_open = 0;

  function automatic bit same_bytes(input byte unsigned a[$], input byte unsigned b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function automatic bit is_prefix(input byte unsigned part[$], input byte unsigned whole[$]);
    if (part.size() > whole.size() || part.size() == 0) return 0;
    foreach (part[i]) if (part[i] != whole[i]) return 0;
    return 1;
  endfunction

  task automatic compare_exp(input gft_word_t last);
    frame_c f;
    if (expected_exp.size() == 0) begin
      check(0, "express frame not expected");
      return;
    end
    f = expected_exp.pop_front();
    check(same_bytes(got_exp, f.bytes), $sformatf(
          "express bytes differ (%0d, want %0d)", got_exp.size(), f.bytes.size()));
    check(last.bad == f.bad && last.err == f.err, "express status differs");
    check(got_exp_stamp == f.stamp, "express stamp differs");
  endtask

  // The empty frame of a lost start can leave behind frames that started
  // while it was held, and carries the stamp of the latest lost start
  task automatic compare_pre(input gft_word_t last);
    frame_c f;
    if (last.sof && last.keep == 4'b0000 && last.err == RxFragment && got_pre.size() == 0) begin
      int found;
      bit stamp_ok;
      found = -1;
      stamp_ok = 0;
      foreach (expected_pre[i]) begin
        if (expected_pre[i].lost && !expected_pre[i].may_be_absent && found < 0) found = i;
        if (expected_pre[i].lost && expected_pre[i].stamp == got_pre_stamp) stamp_ok = 1;
      end
      check(found >= 0, "empty frame of a lost start not expected");
      lost_held--;
      check(stamp_ok, "empty frame with the stamp of no lost start held");
      if (found >= 0) expected_pre.delete(found);
      return;
    end
    forever begin
      int next;
      next = -1;
      foreach (expected_pre[i]) begin
        if (next < 0 && !expected_pre[i].lost) next = i;
      end
      if (next < 0) begin
        check(0, $sformatf("preemptable frame of %0d bytes not expected", got_pre.size()));
        return;
      end
      f = expected_pre[next];
      expected_pre.delete(next);
      if (f.flexible) begin
        if (last.bad && last.err == f.err && is_prefix(
                got_pre, f.bytes
            ) && got_pre_stamp == f.stamp) begin
          check(1, "");
          return;
        end
        if (f.may_be_absent) continue;
        check(0, $sformatf(
              "frame closed by %s wrong (%0d of %0d bytes, err %s)",
              f.err.name(),
              got_pre.size(),
              f.bytes.size(),
              last.err.name()
              ));
        return;
      end
      check(same_bytes(got_pre, f.bytes), $sformatf(
            "preemptable bytes differ (%0d, want %0d)", got_pre.size(), f.bytes.size()));
      check(last.bad == f.bad && last.err == f.err, $sformatf(
            "preemptable status %0d %s, want %0d %s", last.bad, last.err.name(), f.bad, f.err.name()
            ));
      check(got_pre_stamp == f.stamp, "preemptable stamp differs");
      return;
    end
  endtask

  // Input word that ended an mPacket in the cycle before
  bit in_end_q = 0;
  bit lost_check_on = 0;
  int lost_seen = 0;

  always @(posedge clk) in_end_q <= in_valid && in_word.word.eof;

  // A lost start is held until the ingress writer can take it: LostGap cycles after the last
  // preemptable frame end, where the writer's close bound is two wheels or three rounds of the
  // contexts and 4 cycles, whichever is larger, and LostGap is that and 2, at least 53
  localparam int WheelRound = 2 * gft_wheel_slots(GftCfgBuild);
  localparam int GrantRound = 3 * gft_num_ctx(GftCfgBuild);
  localparam int CloseBound = ((WheelRound > GrantRound) ? WheelRound : GrantRound) + 4;
  localparam int LostGap = (CloseBound + 2 > 53) ? CloseBound + 2 : 53;
  bit in_first_q = 0;
  bit in_open_q = 0;
  int pre_gap = LostGap;

  always @(posedge clk) begin
    in_first_q <= in_valid && in_word.word.sof;
    if (in_valid && in_word.word.sof) in_open_q <= !in_word.word.eof;
    else if (in_valid && in_word.word.eof) in_open_q <= 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NumEvents; k++) got_ev[k] += int'(stat_ev[k]);
    end
    // Check that a lost start leaves with the last word of its continuation
    if (rst_n && pre_valid && lost_check_on && pre.sof && pre.eof && pre.keep == 4'b0000
        && pre.err == RxFragment) begin
      lost_seen++;
      check(pre_gap >= LostGap && !pre_open, $sformatf(
            "lost start sent %0d cycles after the last frame end%s", pre_gap,
            pre_open ? ", inside a frame" : ""));
    end
    if (rst_n && pre_valid && pre.eof) pre_gap = 0;
    else pre_gap++;
    if (rst_n && exp_valid) begin
      if (exp.sof) begin
        check(!exp_open, "express start inside a frame");
        got_exp.delete();
        got_exp_stamp = exp_stamp;
        exp_open = 1;
      end
      for (int lane = 0; lane < 4; lane++)
      if (exp.keep[lane]) got_exp.push_back(exp.data[8*lane+:8]);
      if (exp.eof) begin
        exp_open = 0;
        compare_exp(exp);
      end
    end
    if (rst_n && pre_valid) begin
      if ($test$plusargs("debug") && (pre.sof || pre.eof)) begin
        $display("tb_mms_rx: pre word sof %0d eof %0d keep %b err %s after %0d bytes", pre.sof,
                 pre.eof, pre.keep, pre.err.name(), got_pre.size());
      end
      if (pre.sof) begin
        check(!pre_open, "preemptable start inside a frame");
        got_pre.delete();
        got_pre_stamp = pre_stamp;
        pre_open = 1;
      end else if (!pre_open) begin
        check(0, "preemptable word outside a frame");
      end
      if (!pre.eof && pre.keep != 4'b1111) check(0, "partial preemptable word inside a frame");
      for (int lane = 0; lane < 4; lane++)
      if (pre.keep[lane]) got_pre.push_back(pre.data[8*lane+:8]);
      if (pre.eof && pre_open) begin
        pre_open = 0;
        compare_pre(pre);
      end
    end
  end

  initial begin
    in_valid = 1'b0;
    in_word  = '0;
    in_stamp = '0;
    soft_reset = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_mms_rx: express frames alone");
    for (int n = 0; n < 50; n++) packets.push_back(express_frame());
    $display("tb_mms_rx: fragment sequences with errors and express frames between");
    for (int n = 0; n < NumFrames; n++) queue_frame(n);
    // Close the last frame with a stray start
    packets.push_back(new_packet(StartCode[0]));
    packets[$].bytes.push_back(8'h00);
    packets[$].mcrc = 1'b1;

    foreach (packets[i]) model_packet(packets[i]);
    foreach (packets[i]) begin
      drive_packet(packets[i]);
      if (i % 500 == 0) $display("tb_mms_rx: packet %0d of %0d", i, packets.size());
    end
    // Let the held empty frames of lost starts leave
    repeat (8 * LostGap) @(negedge clk);

    // A soft reset drops a suspended reassembly with RxAbort, and a
    // continuation after the release is a lost start
    $display("tb_mms_rx: soft reset with a reassembly open");
    for (int round = 0; round < 20; round++) begin
      packet_c p;
      frame_c f;
      p = new_packet(StartCode[round%4]);
      repeat ($urandom_range(120, 400)) p.bytes.push_back(8'($urandom));
      p.mcrc = 1'b1;
      model_packet(p);
      drive_packet(p);
      if (model_open) begin
        f = new();
        f.bytes = model_bytes;
        f.bad = 1'b1;
        f.err = RxAbort;
        f.stamp = model_stamp;
        f.flexible = 1;
        f.may_be_absent = 0;
        expected_pre.push_back(f);
        model_open = 0;
      end
      @(negedge clk);
      soft_reset = 1'b1;
      repeat ($urandom_range(2, 6)) @(negedge clk);
      soft_reset = 1'b0;
      repeat (3) @(negedge clk);
      p = new_packet(ContCode[round%4]);
      p.bytes.push_back(StartCode[0]);
      repeat ($urandom_range(60, 100)) p.bytes.push_back(8'($urandom));
      model_packet(p);
      drive_packet(p);
    end
    repeat (8 * LostGap) @(negedge clk);

    // A first fragment with a bad check value and then its continuation,
    // at 16 phases of the continuation's start
    $display("tb_mms_rx: bad first fragment, then its continuation");
    over_before = lost_over;
    lost_check_on = 1;
    for (int round = 0; round < 16; round++) begin
      packet_c p;
      p = new_packet(StartCode[round%4]);
      repeat (400) p.bytes.push_back(8'($urandom));
      p.bad = 1'b1;
      p.err = RxFcs;
      model_packet(p);
      drive_packet(p);
      repeat (round) @(negedge clk);
      p = new_packet(ContCode[round%4]);
      p.bytes.push_back(StartCode[0]);
      repeat ($urandom_range(60, 400)) p.bytes.push_back(8'($urandom));
      model_packet(p);
      drive_packet(p);
    end
    repeat (2 * LostGap) @(negedge clk);

    // A short lost start right behind a bad frame, and a whole frame right
    // behind that, which leaves first while the empty frame is held
    $display("tb_mms_rx: short lost start right behind a bad frame, then a whole frame");
    for (int round = 0; round < 16; round++) begin
      packet_c p;
      p = new_packet(StartCode[round%4]);
      repeat ($urandom_range(60, 120)) p.bytes.push_back(8'($urandom));
      p.bad = 1'b1;
      p.err = RxFcs;
      model_packet(p);
      drive_packet(p);
      p = new_packet(ContCode[round%4]);
      p.bytes.push_back(StartCode[0]);
      repeat ($urandom_range(1, 8)) p.bytes.push_back(8'($urandom));
      model_packet(p);
      drive_packet(p);
      p = new_packet(StartCode[(round+1)%4]);
      repeat ($urandom_range(60, 120)) p.bytes.push_back(8'($urandom));
      model_packet(p);
      drive_packet(p);
    end
    repeat ((LostMax + 1) * LostGap) @(negedge clk);
    lost_check_on = 0;
    check(lost_seen + lost_over - over_before == 32, $sformatf(
          "%0d lost starts of 32 passed, %0d found the held empty frames full", lost_seen,
          lost_over - over_before));

    while (expected_pre.size() != 0 && expected_pre[0].may_be_absent)
    void'(expected_pre.pop_front());
    for (int i = expected_pre.size() - 1; i >= 0; i--) begin
      if (expected_pre[i].lost && expected_pre[i].may_be_absent) expected_pre.delete(i);
    end
    $display("tb_mms_rx: %0d lost starts found %0d empty frames held and passed no frame",
             lost_over, LostMax);
    check(expected_exp.size() == 0, $sformatf("%0d express frames missing", expected_exp.size()));
    check(expected_pre.size() == 0, $sformatf("%0d preemptable frames missing", expected_pre.size()
          ));
    for (int k = 0; k < NumEvents; k++) begin
      $display("tb_mms_rx: %0d %s, %0d expected", got_ev[k], EventName[k], want_ev[k]);
      check(got_ev[k] == want_ev[k], $sformatf("%s counted %0d, expected %0d", EventName[k],
                                               got_ev[k], want_ev[k]));
      check(want_ev[k] != 0, $sformatf("no %s drawn", EventName[k]));
    end
    $display(
        "tb_mms_rx: %0d express, %0d whole, %0d runt, %0d fragment errors, %0d oversize, %0d continuations, %0d stray",
        stats_express, stats_final, stats_runt, stats_fragment, stats_oversize, stats_cont,
        stats_dropped);
    $display("tb_mms_rx: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_mms_rx: failed");
    $finish;
  end

endmodule
