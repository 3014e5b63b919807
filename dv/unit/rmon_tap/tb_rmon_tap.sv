// Counter tap unit test

module tb_rmon_tap;
  import gft_pkg::*;

  localparam int unsigned NumFrames = 3000;
  localparam int unsigned SentDepth = 4;
  localparam int unsigned FcsBytes = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_rmon_tap: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_rmon_tap: ERROR %s at %0t", what, $time);
    end
  endtask

  logic clear;
  logic take;
  gft_word_t word;
  logic [ClassW-1:0] tc;
  logic sent_valid;
  logic sent_cut;

  // Reports of the waiting tap and of the direct one
  typedef struct packed {
    logic              valid;
    logic [LenW-1:0]   len;
    gft_rx_err_e       err;
    logic              good;
    logic              bcast;
    logic              mcast;
    logic [ClassW-1:0] tc;
  } report_t;

  report_t wait_out;
  report_t direct_out;

  gft_rmon_tap #(
      .FcsBytes (FcsBytes),
      .WaitSent (1'b1),
      .SentDepth(SentDepth)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (take),
      .word      (word),
      .tc        (tc),
      .sent_valid(sent_valid),
      .sent_cut  (sent_cut),
      .end_valid (wait_out.valid),
      .end_len   (wait_out.len),
      .end_err   (wait_out.err),
      .end_good  (wait_out.good),
      .end_bcast (wait_out.bcast),
      .end_mcast (wait_out.mcast),
      .end_tc    (wait_out.tc)
  );

  gft_rmon_tap #(
      .FcsBytes(0)
  ) u_direct (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (take),
      .word      (word),
      .tc        (tc),
      .sent_valid(sent_valid),
      .sent_cut  (sent_cut),
      .end_valid (direct_out.valid),
      .end_len   (direct_out.len),
      .end_err   (direct_out.err),
      .end_good  (direct_out.good),
      .end_bcast (direct_out.bcast),
      .end_mcast (direct_out.mcast),
      .end_tc    (direct_out.tc)
  );

  // One frame as the tap sees it, with its fate on the wire
  typedef struct {
    byte unsigned bytes[$];
    logic bad;
    gft_rx_err_e err;
    logic [ClassW-1:0] tc;
    bit cut;
  } frame_t;

  report_t want_wait[$];
  report_t want_direct[$];
  int unsigned pending = 0;
  int unsigned reported_wait = 0;
  int unsigned cleared = 0;
  int unsigned cut_early = 0;
  int unsigned late_ends = 0;

  function automatic report_t expect_of(input frame_t f, input int unsigned fcs, input bit wire_cut);
    report_t r;
    bit ones;
    ones = 1;
    for (int i = 0; i < 6; i++) if (f.bytes[i] != 8'hff) ones = 0;
    r.valid = 1'b1;
    r.len = LenW'(f.bytes.size() + fcs);
    r.err = f.bad ? ((f.err == RxOk) ? RxCode : f.err) : RxOk;
    r.good = !f.bad && !wire_cut;
    r.bcast = ones;
    r.mcast = !ones && f.bytes[0][0];
    r.tc = f.tc;
    return r;
  endfunction

  function automatic frame_t new_frame();
    frame_t f;
    int unsigned len;
    int unsigned kind;
    len = ($urandom_range(9) == 0) ? $urandom_range(8, 2000) : $urandom_range(60, 200);
    kind = $urandom_range(2);
    for (int i = 0; i < len; i++) begin
      if (i < 6 && kind == 0) f.bytes.push_back(8'hff);
      else if (i == 0 && kind == 1) f.bytes.push_back(8'($urandom) | 8'h01);
      else if (i == 0) f.bytes.push_back(8'($urandom) & 8'hfe);
      else f.bytes.push_back(8'($urandom));
    end
    // A broadcast with one address byte changed is a multicast
    if (kind == 0 && $urandom_range(3) == 0) f.bytes[$urandom_range(1, 5)] = 8'hfe;
    f.bad = $urandom_range(5) == 0;
    f.err = f.bad ? gft_rx_err_e'($urandom_range(0, 6)) : RxOk;
    f.tc = ClassW'($urandom);
    f.cut = $urandom_range(4) == 0;
    return f;
  endfunction

  // Wire ends still owed, in order, with the cycle each is due
  typedef struct {
    int unsigned due;
    bit cut;
  } owed_t;

  owed_t owed[$];
  int unsigned now_cycle = 0;

  always @(posedge clk) now_cycle++;

  // Report owed wire ends when due
  task automatic send_ends();
    forever begin
      @(negedge clk);
      sent_valid = 1'b0;
      sent_cut = 1'b0;
      if (owed.size() != 0 && owed[0].due <= now_cycle) begin
        owed_t head;
        head = owed.pop_front();
        sent_valid = 1'b1;
        sent_cut = head.cut;
        pending--;
      end
    end
  endtask

  // Drive a frame's words with idle cycles between them. A frame cut on the
  // wire reports its end at a random word, ahead of its last word at the tap,
  // and one not owed an end never gets it.
  task automatic drive(input frame_t f, input bit owe = 1'b1);
    int unsigned words;
    int unsigned cut_at;
    words = (f.bytes.size() + 3) / 4;
    cut_at = $urandom_range(words - 1);
    if (f.cut) begin
      // The wire ends frames in order, so the earlier ones go first
      while (owed.size() != 0) @(negedge clk);
    end else begin
      while (pending >= SentDepth - 1) @(negedge clk);
    end
    want_direct.push_back(expect_of(f, 0, 1'b0));
    want_wait.push_back(expect_of(f, FcsBytes, f.cut));
    pending++;
    for (int w = 0; w < words; w++) begin
      repeat ($urandom_range(2)) begin
        @(negedge clk);
        take = 1'b0;
        word = gft_word_t'({$urandom, $urandom});
        tc = ClassW'($urandom);
      end
      @(negedge clk);
      take = 1'b1;
      word = '0;
      word.sof = w == 0;
      word.eof = w == words - 1;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < f.bytes.size()) begin
          word.keep[lane] = 1'b1;
          word.data[8*lane+:8] = f.bytes[4*w+lane];
        end else begin
          word.data[8*lane+:8] = 8'($urandom);
        end
      end
      if (w == words - 1) begin
        word.bad = f.bad;
        word.err = f.err;
      end
      tc = (w == 0) ? f.tc : ClassW'($urandom);
      if (f.cut && w == cut_at) begin
        owed.push_back('{due: now_cycle, cut: 1'b1});
        cut_early++;
      end
    end
    @(negedge clk);
    take = 1'b0;
    if (!f.cut && owe) owed.push_back('{due: now_cycle + $urandom_range(40), cut: 1'b0});
  endtask

  // Compare both taps' reports in order
  always @(posedge clk) begin
    if (rst_n && wait_out.valid) begin
      reported_wait++;
      if (want_wait.size() == 0) begin
        check(0, "waiting tap reported a frame not expected");
      end else begin
        report_t r;
        r = want_wait.pop_front();
        check(wait_out == r, $sformatf("waiting tap reported %p, want %p", wait_out, r));
      end
    end
    if (rst_n && direct_out.valid) begin
      if (want_direct.size() == 0) begin
        check(0, "direct tap reported a frame not expected");
      end else begin
        report_t r;
        r = want_direct.pop_front();
        check(direct_out == r, $sformatf("direct tap reported %p, want %p", direct_out, r));
      end
    end
  end

  initial begin
    clear = 1'b0;
    take = 1'b0;
    word = '0;
    tc = '0;
    sent_valid = 1'b0;
    sent_cut = 1'b0;
    repeat (5) @(posedge clk);
    #2 rst_n = 1'b1;

    fork
      send_ends();
    join_none

    $display("tb_rmon_tap: frames with wire ends before and after the tap");
    for (int n = 0; n < NumFrames; n++) begin
      drive(new_frame());
      if (n % 1000 == 999) $display("tb_rmon_tap: frame %0d of %0d", n + 1, NumFrames);
    end
    while (owed.size() != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    check(want_wait.size() == 0, $sformatf("%0d frames never reported", want_wait.size()));

    // A clear drops the frames still owed a wire end, as a soft reset does.
    // A wire end that arrives with the clear still counts its frame.
    $display("tb_rmon_tap: clear with frames owed a wire end");
    for (int round = 0; round < 60; round++) begin
      int unsigned held;
      bit late_end;
      frame_t f;
      late_end = $urandom_range(1);
      held = $urandom_range(1, SentDepth - 2);
      if (late_end) begin
        f = new_frame();
        f.cut = 1'b0;
        drive(f, 1'b0);
      end
      for (int i = 0; i < held; i++) begin
        f = new_frame();
        f.cut = 1'b0;
        drive(f, 1'b0);
        pending--;
      end
      repeat (3) @(negedge clk);
      if (late_end) begin
        owed.push_back('{due: now_cycle + 2, cut: 1'b0});
        repeat (2) @(negedge clk);
        late_ends++;
      end
      // A soft reset lasts at least the two register writes that set and clear it
      clear = 1'b1;
      repeat ($urandom_range(2, 6)) @(negedge clk);
      clear = 1'b0;
      repeat (held) void'(want_wait.pop_back());
      cleared += held;
      f = new_frame();
      drive(f);
      while (owed.size() != 0) @(negedge clk);
      repeat (5) @(negedge clk);
    end
    check(want_wait.size() == 0, $sformatf("%0d frames never reported after a clear",
                                           want_wait.size()));
    check(want_direct.size() == 0, $sformatf("%0d direct reports missing", want_direct.size()));
    check(cut_early > NumFrames / 10, "frames cut on the wire");
    check(late_ends > 10, "wire ends with the clear");

    $display("tb_rmon_tap: %0d frames reported, %0d cut on the wire, %0d cleared, %0d ended with the clear",
             reported_wait, cut_early, cleared, late_ends);
    $display("tb_rmon_tap: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_rmon_tap: failed");
    $finish;
  end

endmodule
