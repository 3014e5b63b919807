// Frame editor unit test

module tb_frame_editor;
  import gft_pkg::*;

  localparam int unsigned MinOut = 60;
  localparam int unsigned MinEdit = 22;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "tb_frame_editor: watchdog expired");
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tb_frame_editor: error: %s", what);
    end
  endtask

  // Design under test
  gft_port_cfg_t port_cfg;
  logic in_valid;
  logic in_ready;
  gft_word_t in_word;
  gft_edit_t in_edit;
  logic [LenW-1:0] in_len;
  logic in_cut;
  logic out_valid;
  logic out_ready;
  gft_word_t out_word;
  gft_edit_t out_edit;
  logic [LenW-1:0] out_len;

  gft_frame_editor #(
      .Port(0)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_cfg (port_cfg),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in       (in_word),
      .in_edit  (in_edit),
      .in_len   (in_len),
      .in_cut   (in_cut),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out_word),
      .out_edit (out_edit),
      .out_len  (out_len)
  );

  // One frame with its instructions and expected result
  class frame_c;
    byte unsigned bytes[$];
    byte unsigned expect_bytes[$];
    gft_edit_t edit;
    bit cut;
    logic bad;
    gft_rx_err_e err;
  endclass

  // Reference edit, written from the rules of the frame editor
  function automatic void model(frame_c f);
    byte unsigned mid[$];
    byte unsigned result[$];
    bit in_vlan;
    bit mid_vlan;
    logic [15:0] tci;
    int unsigned at;
    int unsigned from;
    result = f.bytes;
    if (f.bytes.size() >= MinEdit) begin
      in_vlan = f.bytes[12] == 8'h81 && f.bytes[13] == 8'h00;
      // VLAN pop then push
      from = f.edit.pop ? 16 : 12;
      mid = f.bytes[0:11];
      // A rewrite (pop and push) keeps the DEI of the popped tag
      tci = f.edit.tci;
      if (f.edit.push && f.edit.pop) tci[12] = f.bytes[14][4];
      if (f.edit.push) begin
        mid.push_back(8'h81);
        mid.push_back(8'h00);
        mid.push_back(tci[15:8]);
        mid.push_back(tci[7:0]);
      end
      for (int unsigned i = from; i < f.bytes.size(); i++) mid.push_back(f.bytes[i]);
      // R-tag behind the tag of the edited frame, else behind the source
      mid_vlan = f.edit.push || (in_vlan && !f.edit.pop);
      at = mid_vlan ? 16 : 12;
      result = mid;
      if (f.edit.rtag_op == RtagInsert) begin
        result = mid[0:at-1];
        result.push_back(8'hf1);
        result.push_back(8'hc1);
        result.push_back(8'h00);
        result.push_back(8'h00);
        result.push_back(f.edit.seq[15:8]);
        result.push_back(f.edit.seq[7:0]);
        for (int unsigned i = at; i < mid.size(); i++) result.push_back(mid[i]);
      end else if (f.edit.rtag_op == RtagStrip && mid[at] == 8'hf1 && mid[at+1] == 8'hc1) begin
        result = mid[0:at-1];
        for (int unsigned i = at + 6; i < mid.size(); i++) result.push_back(mid[i]);
      end
    end
    while (result.size() < MinOut) result.push_back(8'h00);
    f.expect_bytes = result;
  endfunction

  // Build a frame for one combination
  function automatic frame_c make_frame(int unsigned len, int unsigned combo);
    frame_c f;
    bit vlan;
    bit rtag;
    int unsigned at;
    f = new();
    for (int unsigned i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    vlan = combo[0];
    rtag = combo[1];
    f.edit = '0;
    f.edit.push = combo[2];
    f.edit.pop = combo[3];
    unique case ((combo >> 4) % 3)
      0: f.edit.rtag_op = RtagKeep;
      1: f.edit.rtag_op = RtagInsert;
      default: f.edit.rtag_op = RtagStrip;
    endcase
    f.edit.tci = 16'($urandom);
    f.edit.seq = 16'($urandom);
    f.edit.ts_req = 1'($urandom);
    f.edit.src_port = PortW'($urandom);
    f.edit.stamp = '{sec: 48'($urandom), ns: 30'($urandom)};
    f.edit.stomp = ($urandom_range(99) < 5);
    if (len >= 14 && vlan) begin
      f.bytes[12] = 8'h81;
      f.bytes[13] = 8'h00;
    end else if (len >= 14 && f.bytes[12] == 8'h81) begin
      f.bytes[12] = 8'h80;
    end
    // The R-tag sits where the input frame would carry it
    at = vlan ? 16 : 12;
    if (len >= at + 2) begin
      if (rtag) begin
        f.bytes[at]   = 8'hf1;
        f.bytes[at+1] = 8'hc1;
      end else if (f.bytes[at] == 8'hf1) begin
        f.bytes[at] = 8'hf0;
      end
    end
    // Sometimes an R-tag EtherType at the other position only
    if (!rtag && len >= 22 && $urandom_range(3) == 0) begin
      at = vlan ? 12 : 16;
      if (!(vlan && at == 12)) begin
        f.bytes[at]   = 8'hf1;
        f.bytes[at+1] = 8'hc1;
      end
    end
    f.bad = ($urandom_range(99) < 8);
    f.err = f.bad ? gft_rx_err_e'($urandom_range(1, 6)) : RxOk;
    // Mark half of the frames whose edits agree with their tags as cut-through copies
    f.cut = (f.edit.pop == vlan) && (f.edit.rtag_op != RtagStrip || rtag) && $urandom_range(1);
    model(f);
    return f;
  endfunction

  // Source and scoreboard
  frame_c send_q[$];
  frame_c expect_q[$];
  frame_c current;
  int unsigned send_pos;
  int unsigned in_valid_pct = 100;
  int unsigned out_ready_pct = 100;
  bit soft_reset = 1'b0;

  byte unsigned got_bytes[$];
  gft_edit_t got_edit;
  logic [LenW-1:0] got_len;
  bit in_frame = 1'b0;
  int unsigned frames_done = 0;
  longint unsigned first_out_cycle = 0;
  longint unsigned last_out_cycle = 0;
  longint unsigned first_in_cycle = 0;
  bit first_in_seen = 1'b0;
  bit first_out_seen = 1'b0;

  assign port_cfg = '{soft_reset: soft_reset, default: '0};

  // Drive words, holding each until it is taken
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      in_valid <= 1'b0;
      current = null;
    end else begin
      if (in_valid && in_ready) begin
        if (!first_in_seen) begin
          first_in_seen  = 1'b1;
          first_in_cycle = cycle;
        end
        send_pos += 4;
        if (send_pos >= current.bytes.size()) current = null;
      end
      if (!(in_valid && !in_ready)) begin
        if (current == null && send_q.size() != 0) begin
          current  = send_q.pop_front();
          send_pos = 0;
          expect_q.push_back(current);
        end
        if (current != null && $urandom_range(99) < in_valid_pct) begin
          int unsigned left;
          gft_word_t   w;
          left = current.bytes.size() - send_pos;
          w = '0;
          w.sof = send_pos == 0;
          w.eof = left <= 4;
          for (int unsigned lane = 0; lane < 4; lane++) begin
            if (lane < left) begin
              w.keep[lane] = 1'b1;
              w.data[8*lane+:8] = current.bytes[send_pos+lane];
            end
          end
          w.bad = w.eof ? current.bad : 1'b0;
          w.err = w.eof ? current.err : RxOk;
          in_word  <= w;
          in_edit  <= w.sof ? current.edit : gft_edit_t'($urandom);
          in_len   <= w.sof ? LenW'(current.bytes.size()) : LenW'($urandom);
          in_cut   <= w.sof ? current.cut : 1'($urandom);
          in_valid <= 1'b1;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Collect and compare output frames
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      out_ready <= 1'b0;
      in_frame = 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        if (!first_out_seen) begin
          first_out_seen  = 1'b1;
          first_out_cycle = cycle;
        end
        last_out_cycle = cycle;
        check(out_word.sof == !in_frame, "sof only on the first word");
        if (!in_frame) begin
          got_bytes.delete();
          got_edit = out_edit;
          got_len  = out_len;
          in_frame = 1'b1;
        end
        check(out_word.eof || out_word.keep == 4'b1111, "full keep inside a frame");
        for (int unsigned lane = 0; lane < 4; lane++) begin
          if (out_word.keep[lane]) got_bytes.push_back(out_word.data[8*lane+:8]);
        end
        if (out_word.eof) begin
          frame_c f;
          in_frame = 1'b0;
          if (expect_q.size() == 0) begin
            check(1'b0, "output frame with nothing expected");
          end else begin
            f = expect_q.pop_front();
            check(got_bytes == f.expect_bytes, $sformatf(
                  "frame %0d bytes (got %0d, expected %0d, push %0d pop %0d rtag %0d)",
                  frames_done,
                  got_bytes.size(),
                  f.expect_bytes.size(),
                  f.edit.push,
                  f.edit.pop,
                  f.edit.rtag_op
                  ));
            check(32'(got_len) == f.expect_bytes.size(), $sformatf(
                  "frame %0d out_len %0d, expected %0d", frames_done, got_len, f.expect_bytes.size()
                  ));
            check(got_edit == f.edit, $sformatf("frame %0d edit passed", frames_done));
            check(out_word.bad == (f.bad || f.edit.stomp), $sformatf("frame %0d bad", frames_done));
            check(!f.bad || out_word.err == f.err, $sformatf("frame %0d err", frames_done));
          end
          frames_done++;
        end
      end
      out_ready <= ($urandom_range(99) < out_ready_pct);
    end
  end

  // Output words stay put while stalled
  property out_stable;
    @(posedge clk) disable iff (!rst_n || soft_reset)
      out_valid && !out_ready |=> out_valid && $stable(
        out_word
    );
  endproperty
  assert property (out_stable)
  else failed++;

  task automatic wait_drained(int unsigned limit);
    int unsigned n = 0;
    while ((send_q.size() != 0 || expect_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(send_q.size() == 0 && expect_q.size() == 0, "all frames came out");
  endtask

  int unsigned combo_next = 0;

  task automatic queue_frames(int unsigned count, int unsigned min_len, int unsigned max_len);
    for (int unsigned n = 0; n < count; n++) begin
      send_q.push_back(make_frame($urandom_range(max_len, min_len), combo_next % 48));
      combo_next++;
    end
  endtask

  initial begin
    longint unsigned words;
    longint unsigned start;
    longint unsigned spent;
    longint unsigned bound;
    longint unsigned longest;
    void'($urandom(20261));
    in_valid = 1'b0;
    in_word  = '0;
    in_edit  = '0;
    in_len   = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Every combination on short and long frames, both sides throttled
    $display("tb_frame_editor: every combination, random backpressure");
    in_valid_pct  = 70;
    out_ready_pct = 60;
    queue_frames(96, 60, 120);
    queue_frames(96, 121, 2000);
    wait_drained(2_000_000);
    $display("tb_frame_editor: %0d frames, %0d checks passed", frames_done, passed);

    // Rewrite of a received tag, priority-tagged and with DEI set
    $display("tb_frame_editor: tag rewrite keeps the received DEI");
    in_valid_pct  = 100;
    out_ready_pct = 100;
    for (int unsigned n = 0; n < 8; n++) begin
      frame_c f;
      f = make_frame(76 + 4 * n, 32'b1101 | (32'(n[2]) << 1) | ((n % 3) << 4));
      f.bytes[14] = (n[0] ? 8'hd0 : 8'hc0) | 8'(n[2]);
      f.bytes[15] = n[1] ? 8'h00 : 8'h2a;
      f.edit.tci = 16'hc00a;
      model(f);
      check({f.expect_bytes[14], f.expect_bytes[15]} == (n[0] ? 16'hd00a : 16'hc00a), $sformatf(
            "rewrite %0d: model gives TCI %02x%02x", n, f.expect_bytes[14], f.expect_bytes[15]));
      send_q.push_back(f);
    end
    wait_drained(20_000);

    // Short frames and padding
    $display("tb_frame_editor: short frames and padding");
    queue_frames(96, 14, 70);
    wait_drained(200_000);

    // Throughput with no backpressure
    $display("tb_frame_editor: throughput");
    wait (!in_valid && !out_valid);
    repeat (4) @(posedge clk);
    in_valid_pct = 100;
    out_ready_pct = 100;
    first_in_seen = 1'b0;
    first_out_seen = 1'b0;
    words = 0;
    bound = 0;
    for (int unsigned n = 0; n < 64; n++) begin
      frame_c f;
      f = make_frame($urandom_range(300, 60), n % 48);
      send_q.push_back(f);
      longest = (f.bytes.size() > f.expect_bytes.size()) ? f.bytes.size() : f.expect_bytes.size();
      bound += (longest + 3) / 4 + 2;
      words += (f.bytes.size() + 3) / 4;
    end
    start = cycle;
    wait_drained(100_000);
    spent = last_out_cycle - first_in_cycle + 1;
    $display("tb_frame_editor: %0d input words in %0d cycles, first word out after %0d cycles",
             words, spent, first_out_cycle - first_in_cycle);
    check(spent <= bound + 16, $sformatf(
          "throughput: %0d cycles against a bound of %0d", spent, bound + 16));
    check(first_out_cycle - first_in_cycle <= 8, "first word latency");

    // Soft reset in mid-frame, then clean frames
    $display("tb_frame_editor: soft reset mid-frame");
    in_valid_pct  = 80;
    out_ready_pct = 80;
    queue_frames(4, 400, 800);
    repeat (150) @(negedge clk);
    soft_reset = 1'b1;
    send_q.delete();
    expect_q.delete();
    repeat (6) @(negedge clk);
    soft_reset = 1'b0;
    check(!out_valid, "output empty after soft reset");
    queue_frames(48, 60, 300);
    wait_drained(200_000);

    repeat (10) @(posedge clk);
    $display("tb_frame_editor: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_frame_editor: %0d checks failed", failed);
    $finish;
  end

endmodule
