// CPU port unit test

module tb_cpu_port;
  import gft_pkg::*;

  localparam int unsigned NumPackets = 600;
  localparam int unsigned NumResets = 6;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned MinBytes = MinFrameBytes - 4;
  localparam int unsigned MaxBytes = MaxFrameBytes - 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_cpu_port: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_cpu_port: ERROR %s", what);
    end
  endtask

  // Time broadcast
  gft_now_t now;

  always @(posedge clk) begin
    now.ptp.ns  <= now.ptp.ns + 30'd13;
    now.ptp.sec <= now.ptp.sec + 48'(now.ptp.ns[29]);
  end

  logic [31:0] s_tdata;
  logic [3:0] s_tkeep;
  logic s_tlast;
  logic s_tvalid;
  logic s_tready;
  logic inj_valid;
  logic inj_ready;
  gft_word_t inj;
  gft_cpu_meta_t inj_meta;
  gft_ptp_time_t inj_stamp;
  logic xtr_valid;
  logic xtr_ready;
  gft_word_t xtr;
  gft_edit_t xtr_edit;
  logic [LenW-1:0] xtr_len;
  logic [31:0] m_tdata;
  logic [3:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready;
  gft_port_cfg_t port_cfg;
  logic sent_valid;
  gft_word_t sent;
  logic [ClassW-1:0] sent_tc;
  logic drop_ev_valid;
  gft_drop_ev_t drop_ev;

  gft_cpu_port u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (now),
      .port_cfg (port_cfg),
      .s_tdata  (s_tdata),
      .s_tkeep  (s_tkeep),
      .s_tlast  (s_tlast),
      .s_tvalid (s_tvalid),
      .s_tready (s_tready),
      .inj_valid(inj_valid),
      .inj_ready(inj_ready),
      .inj      (inj),
      .inj_meta (inj_meta),
      .inj_stamp(inj_stamp),
      .xtr_valid(xtr_valid),
      .xtr_ready(xtr_ready),
      .xtr      (xtr),
      .xtr_edit (xtr_edit),
      .xtr_len  (xtr_len),
      .m_tdata  (m_tdata),
      .m_tkeep  (m_tkeep),
      .m_tlast  (m_tlast),
      .m_tvalid (m_tvalid),
      .m_tready (m_tready),
      .sent_valid(sent_valid),
      .sent      (sent),
      .sent_tc   (sent_tc),
      .drop_ev_valid(drop_ev_valid),
      .drop_ev      (drop_ev)
  );

  // Expected injected frame
  class frame_c;
    byte unsigned bytes[$];
    logic bad;
    gft_rx_err_e err;
    gft_cpu_meta_t meta;
    gft_ptp_time_t stamp;
  endclass

  // Expected extraction beat
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
  } beat_t;

  frame_c expected_inj[$];
  beat_t expected_xtr[$];
  bit in_reset = 1;
  int reset_epoch = 0;
  int unsigned stats_frames = 0;
  int unsigned stats_runt = 0;
  int unsigned stats_oversize = 0;
  int unsigned stats_empty = 0;
  int unsigned stats_extracted = 0;

  // Injection master: one packet, metadata first, with tvalid gaps
  task automatic inject_packet();
    frame_c f;
    int length;
    int pick;
    logic [31:0] meta_word;
    byte unsigned bytes[$];
    int beats;
    bit null_last;
    int epoch;
    pick = $urandom_range(99);
    if (pick < 5) length = 0;
    else if (pick < 20) length = $urandom_range(1, MinBytes - 1);
    else if (pick < 30) length = $urandom_range(MaxBytes - 8, MaxBytes + 100);
    else length = $urandom_range(MinBytes, 300);
    repeat (length) bytes.push_back(8'($urandom));
    meta_word = $urandom;
    null_last = length > 0 && length % 4 == 0 && $urandom_range(3) == 0;

    if (length > 0) begin
      f = new();
      for (int i = 0; i < length && i < int'(MaxBytes); i++) f.bytes.push_back(bytes[i]);
      f.err = (length < int'(MinBytes)) ? RxRunt : (length > int'(MaxBytes)) ? RxOversize : RxOk;
      f.bad = f.err != RxOk;
      f.meta.directed = meta_word[31];
      f.meta.ts_req = meta_word[24];
      f.meta.tc = meta_word[22:20];
      f.meta.dest = meta_word[16:0];
      expected_inj.push_back(f);
      if (f.err == RxRunt) stats_runt++;
      else if (f.err == RxOversize) stats_oversize++;
      else stats_frames++;
    end else begin
      stats_empty++;
    end

    beats = (length + 3) / 4 + (null_last ? 1 : 0);
    epoch = reset_epoch;
    for (int b = -1; b < beats; b++) begin
      if ($urandom_range(3) == 0) begin
        s_tvalid = 1'b0;
        s_tdata  = $urandom;
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
      if (in_reset || epoch != reset_epoch) begin
        s_tvalid = 1'b0;
        wait (!in_reset);
        return;
      end
      s_tvalid = 1'b1;
      s_tlast  = b == beats - 1;
      s_tkeep  = '0;
      s_tdata  = $urandom;
      if (b < 0) begin
        s_tdata = meta_word;
        s_tkeep = 4'b1111;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (4 * b + lane < length) begin
            s_tkeep[lane] = 1'b1;
            s_tdata[8*lane+:8] = bytes[4*b+lane];
          end
        end
      end
      // Wait for the handshake
      do begin
        @(posedge clk);
        if (in_reset) begin
          @(negedge clk);
          s_tvalid = 1'b0;
          wait (!in_reset);
          return;
        end
      end while (!s_tready);
      if (b == 0 && f != null) f.stamp = now.ptp;
      @(negedge clk);
    end
    s_tvalid = 1'b0;
    s_tlast  = 1'b0;
  endtask

  // Extraction source: one frame with its edit, valid held until taken
  task automatic extract_frame(input int fixed_length = 0);
    int length;
    int words;
    gft_edit_t edit;
    byte unsigned bytes[$];
    beat_t b;
    int epoch;
    length = ($urandom_range(3) == 0) ? $urandom_range(1, 2000) : $urandom_range(1, 200);
    if (fixed_length != 0) length = fixed_length;
    repeat (length) bytes.push_back(8'($urandom));
    edit = gft_edit_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    words = (length + 3) / 4;
    b = '{data: {6'd0, edit.trap, 3'd0, edit.src_port, 5'd0, 11'(length)}, keep: 4'hf, last: 0};
    expected_xtr.push_back(b);
    b = '{data: edit.stamp.sec[31:0], keep: 4'hf, last: 0};
    expected_xtr.push_back(b);
    b = '{data: {2'b00, edit.stamp.ns}, keep: 4'hf, last: 0};
    expected_xtr.push_back(b);
    for (int w = 0; w < words; w++) begin
      b = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < length) begin
          b.keep[lane] = 1'b1;
          b.data[8*lane+:8] = bytes[4*w+lane];
        end
      end
      b.last = w == words - 1;
      expected_xtr.push_back(b);
    end
    epoch = reset_epoch;
    for (int w = 0; w < words; w++) begin
      if ($urandom_range(3) == 0) begin
        xtr_valid = 1'b0;
        xtr = gft_word_t'({$urandom, $urandom});
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
      if (in_reset || epoch != reset_epoch) begin
        xtr_valid = 1'b0;
        wait (!in_reset);
        return;
      end
      xtr_valid = 1'b1;
      xtr = '0;
      xtr.sof = w == 0;
      xtr.eof = w == words - 1;
      xtr.data = $urandom;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < length) begin
          xtr.keep[lane] = 1'b1;
          xtr.data[8*lane+:8] = bytes[4*w+lane];
        end
      end
      xtr_edit = (w == 0) ? edit : gft_edit_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      xtr_len  = (w == 0) ? LenW'(length) : LenW'($urandom);
      do begin
        @(posedge clk);
        if (in_reset) begin
          @(negedge clk);
          xtr_valid = 1'b0;
          wait (!in_reset);
          return;
        end
      end while (!xtr_ready);
      @(negedge clk);
    end
    xtr_valid = 1'b0;
    stats_extracted++;
  endtask

  // Consumers with random stalls, or m_tready held low or high
  bit m_hold = 0;
  bit m_full = 0;

  always @(negedge clk) begin
    inj_ready <= $urandom_range(3) != 0;
    m_tready  <= !m_hold && (m_full || $urandom_range(2) != 0);
  end

  // Count transfers in the first cycle out of reset
  int unsigned since_reset = 0;
  int unsigned first_cycle_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else begin
      since_reset <= since_reset + 1;
      if (since_reset == 0 && s_tvalid && s_tready) first_cycle_beats++;
    end
  end

  // Check injection output
  byte unsigned got_bytes[$];
  bit got_open = 0;
  gft_cpu_meta_t got_meta;
  gft_ptp_time_t got_stamp;

  always @(posedge clk) begin
    frame_c f;
    if (!rst_n) begin
      check(!s_tready, "tready high in reset");
      check(!m_tvalid, "extraction valid in reset");
      got_open = 0;
    end else if (inj_valid && inj_ready) begin
      if (inj.sof) begin
        check(!got_open, "injected frame starts inside a frame");
        got_bytes.delete();
        got_meta  = inj_meta;
        got_stamp = inj_stamp;
        got_open  = 1;
      end else if (!got_open) begin
        check(0, "injected word outside a frame");
      end
      for (int lane = 0; lane < 4; lane++)
      if (inj.keep[lane]) got_bytes.push_back(inj.data[8*lane+:8]);
      if (inj.eof && got_open) begin
        got_open = 0;
        if (expected_inj.size() == 0) begin
          check(0, "injected frame not expected");
        end else begin
          f = expected_inj.pop_front();
          check(got_bytes == f.bytes, $sformatf(
                "injected bytes differ (%0d, want %0d)", got_bytes.size(), f.bytes.size()));
          check(inj.bad == f.bad && inj.err == f.err, $sformatf(
                "injected status %0d %s, want %0d %s", inj.bad, inj.err.name(), f.bad, f.err.name()
                ));
          check(got_meta == f.meta, "injected metadata differs");
          check(got_stamp == f.stamp, "injected stamp differs");
        end
      end
    end
  end

  // Check extraction output
  bit xtr_unchecked = 0;
  int unsigned m_beats = 0;

  always @(posedge clk) begin
    beat_t b;
    if (rst_n && m_tvalid && m_tready) m_beats++;
    if (rst_n && m_tvalid && m_tready && !xtr_unchecked) begin
      if (expected_xtr.size() == 0) begin
        check(0, "extraction beat not expected");
      end else begin
        b = expected_xtr.pop_front();
        check({m_tdata, m_tkeep, m_tlast} == b, $sformatf(
              "extraction beat %h %b %0d, want %h %b %0d",
              m_tdata,
              m_tkeep,
              m_tlast,
              b.data,
              b.keep,
              b.last
              ));
      end
    end
  end

  // Traffic in both directions until the next reset
  task automatic run_traffic(input int packets);
    fork
      begin
        for (int n = 0; n < packets; n++) inject_packet();
      end
      begin
        for (int n = 0; n < packets / 2; n++) extract_frame();
      end
    join
  endtask

  // Drop the frames a reset cuts off
  task automatic apply_reset();
    @(negedge clk);
    in_reset = 1;
    reset_epoch++;
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    xtr_valid = 1'b0;
    repeat ($urandom_range(2, 5)) @(negedge clk);
    expected_inj.delete();
    expected_xtr.delete();
    in_reset = 0;
    // Offer the first beat in the first cycle out of reset
    rst_n = 1'b1;
  endtask

  // Port behaviour while in soft reset or disabled
  int unsigned halt_ready = 0;
  int unsigned reset_beats = 0;
  int unsigned reset_last_at = 0;
  int unsigned reset_late = 0;
  int unsigned reset_sent_ends = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((port_cfg.soft_reset || !port_cfg.enable) && s_tready) halt_ready++;
      if (sent_valid) begin
        check(m_tvalid && m_tready && sent.data == m_tdata && sent.keep == m_tkeep,
              "counted word is not the word on m_*");
      end
      if (port_cfg.soft_reset) begin
        if (sent_valid && sent.eof) reset_sent_ends++;
        if (reset_last_at != 0 && m_tvalid) reset_late++;
        if (m_tvalid && m_tready) begin
          reset_beats++;
          if (m_tlast && reset_last_at == 0) reset_last_at = reset_beats;
        end
      end
    end
  end

  // Frames that end on xtr_*, packets that begin on m_*, and drop events
  int unsigned xtr_frames = 0;
  int unsigned m_packets = 0;
  int unsigned drops = 0;
  bit m_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_open = 0;
    end else begin
      if (xtr_valid && xtr_ready && xtr.eof) xtr_frames++;
      if (m_tvalid && m_tready) begin
        if (!m_open) m_packets++;
        m_open = !m_tlast;
      end
      if (drop_ev_valid) begin
        drops++;
        check(drop_ev.port == PortW'(gft_cpu_port(GftCfgBuild)) && drop_ev.reason == DropSoftReset,
              $sformatf("drop counted as %s at port %0d", drop_ev.reason.name(), drop_ev.port));
      end
    end
  end

  task automatic clear_tallies();
    xtr_frames = 0;
    m_packets = 0;
    drops = 0;
  endtask

  // Offer one injection beat and wait for it to be taken
  task automatic send_beat(input logic [31:0] data, input logic [3:0] keep, input logic last,
                           output gft_ptp_time_t stamp);
    s_tvalid = 1'b1;
    s_tdata  = data;
    s_tkeep  = keep;
    s_tlast  = last;
    do @(posedge clk); while (!s_tready);
    stamp = now.ptp;
    @(negedge clk);
    s_tvalid = 1'b0;
    s_tlast  = 1'b0;
  endtask

  // Soft reset in the middle of an injection and of a 1,500-byte extraction
  task automatic soft_reset_phase();
    frame_c f;
    logic [31:0] meta_word;
    logic [31:0] data;
    logic [31:0] rest[4];
    gft_ptp_time_t stamp;
    bit source_done;
    int unsigned start_beats;
    xtr_unchecked = 1;
    expected_xtr.delete();
    source_done = 0;
    fork
      begin
        extract_frame(1500);
        source_done = 1;
      end
    join_none

    // Ten data beats of an injection, which the reset must end as aborted
    f = new();
    meta_word = $urandom;
    f.meta.directed = meta_word[31];
    f.meta.ts_req = meta_word[24];
    f.meta.tc = meta_word[22:20];
    f.meta.dest = meta_word[16:0];
    f.bad = 1'b1;
    f.err = RxAbort;
    send_beat(meta_word, 4'b1111, 1'b0, stamp);
    for (int b = 0; b < 10; b++) begin
      data = $urandom;
      for (int lane = 0; lane < 4; lane++) f.bytes.push_back(data[8*lane+:8]);
      send_beat(data, 4'b1111, 1'b0, stamp);
      if (b == 0) f.stamp = stamp;
    end
    expected_inj.push_back(f);
    foreach (rest[b]) rest[b] = $urandom;

    // Cut the extraction 60 words in
    start_beats = m_beats;
    wait (m_beats >= start_beats + 60);
    @(negedge clk);
    port_cfg.soft_reset = 1'b1;
    s_tvalid = 1'b1;
    s_tdata = rest[0];
    s_tkeep = 4'b1111;
    s_tlast = 1'b0;
    repeat (600) @(negedge clk);
    $display("tb_cpu_port: %0d words left in soft reset, tlast on word %0d", reset_beats,
             reset_last_at);
    check(reset_last_at == 1 || reset_last_at == 2, $sformatf(
          "packet in extraction ends on word %0d of the soft reset, 1 or 2 expected", reset_last_at));
    check(reset_late == 0, $sformatf("m_tvalid high in %0d cycles after the cut", reset_late));
    check(source_done, "the cut frame was not taken from the extraction stream");
    check(reset_sent_ends == 0, "the cut frame was counted as sent");
    port_cfg.soft_reset = 1'b0;

    // Disabled, the port takes no beat either
    port_cfg.enable = 1'b0;
    repeat (50) @(negedge clk);
    check(halt_ready == 0, $sformatf("s_tready high in %0d cycles of soft reset or disable",
                                     halt_ready));
    port_cfg.enable = 1'b1;

    // The rest of the cut packet is dropped, and the next one is taken whole
    foreach (rest[b]) send_beat(rest[b], 4'b1111, b == 3, stamp);
    expected_xtr.delete();
    xtr_unchecked = 0;
    run_traffic(40);
  endtask

  // Eight frames wait behind m_tready held low when the soft reset comes.
  // The packet on offer ends with tlast on the word after it, and each of
  // the seven frames behind it is dropped and counted once.
  task automatic soft_reset_drop_phase();
    bit source_done;
    bit offered;
    int unsigned drops_held;
    int unsigned lengths[8];
    xtr_unchecked = 1;
    expected_xtr.delete();
    m_hold = 1;
    m_full = 1;
    repeat (2) @(negedge clk);
    check(!m_tvalid && !m_open, "no packet open before the phase");
    clear_tallies();
    foreach (lengths[k]) lengths[k] = $urandom_range(100, 300);
    source_done = 0;
    fork
      begin
        foreach (lengths[k]) extract_frame(lengths[k]);
        source_done = 1;
      end
    join_none
    repeat (200) @(negedge clk);
    offered = m_tvalid;
    check(offered && m_tdata[LenW-1:0] == LenW'(lengths[0]), "the first frame's length word is on offer");
    reset_beats = 0;
    reset_last_at = 0;
    reset_late = 0;
    port_cfg.soft_reset = 1'b1;
    @(negedge clk);
    m_hold = 0;
    for (int n = 0; n < 5000 && !source_done; n++) @(negedge clk);
    repeat (20) @(negedge clk);
    $display("tb_cpu_port: %0d of 8 frames taken from xtr_*, %0d packet on m_* ending on word %0d, %0d dropped",
             xtr_frames, m_packets, reset_last_at, drops);
    check(source_done && xtr_frames == 8, $sformatf("%0d of 8 frames taken in soft reset", xtr_frames));
    check(reset_last_at == 2 && m_packets == 1, $sformatf(
          "%0d packets on m_*, tlast on word %0d of the soft reset, 2 expected", m_packets, reset_last_at));
    check(reset_late == 0, $sformatf("m_tvalid high in %0d cycles after the cut", reset_late));
    check(drops == 7, $sformatf("%0d of 7 frames behind the cut one counted as DropSoftReset", drops));
    drops_held = drops;
    port_cfg.soft_reset = 1'b0;
    m_full = 0;
    repeat (20) @(negedge clk);
    check(drops == drops_held, "no drop counted after the release");
  endtask

  // Soft resets at random times in extraction traffic with stalls. Every
  // frame that ends on xtr_* either begins on m_* or is counted once.
  task automatic soft_reset_tally_phase(input int rounds);
    int unsigned frames_total = 0;
    int unsigned drops_total = 0;
    xtr_unchecked = 1;
    expected_xtr.delete();
    for (int r = 0; r < rounds; r++) begin
      bit source_done;
      int frames;
      clear_tallies();
      frames = $urandom_range(1, 6);
      source_done = 0;
      fork
        begin
          for (int n = 0; n < frames; n++) extract_frame();
          source_done = 1;
        end
      join_none
      repeat ($urandom_range(0, 400)) @(negedge clk);
      port_cfg.soft_reset = 1'b1;
      repeat ($urandom_range(1, 300)) @(negedge clk);
      port_cfg.soft_reset = 1'b0;
      for (int n = 0; n < 100_000 && !source_done; n++) @(negedge clk);
      repeat (300) @(negedge clk);
      check(source_done && !m_tvalid && !m_open, $sformatf("round %0d did not settle", r));
      check(xtr_frames == frames && xtr_frames == m_packets + drops, $sformatf(
            "round %0d: %0d of %0d frames taken, %0d packets on m_* and %0d dropped",
            r, xtr_frames, frames, m_packets, drops));
      frames_total += xtr_frames;
      drops_total += drops;
    end
    $display("tb_cpu_port: %0d soft resets, %0d frames, %0d counted as dropped", rounds, frames_total,
             drops_total);
    check(drops_total != 0, "soft resets dropped frames");
    expected_xtr.delete();
    xtr_unchecked = 0;
  endtask

  initial begin
    now = '0;
    port_cfg = '0;
    port_cfg.enable = 1'b1;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tvalid = 1'b0;
    xtr_valid = 1'b0;
    xtr = '0;
    xtr_edit = '0;
    xtr_len = '0;
    inj_ready = 1'b0;
    m_tready = 1'b0;

    // Hold a beat offered through reset: it must not be taken
    s_tvalid = 1'b1;
    s_tdata = 32'h8000_0001;
    s_tkeep = 4'b1111;
    s_tlast = 1'b1;
    repeat (5) @(negedge clk);
    s_tvalid = 1'b0;
    in_reset = 0;
    rst_n = 1'b1;

    $display("tb_cpu_port: injection and extraction with stalls");
    run_traffic(NumPackets);
    for (int r = 0; r < NumResets; r++) begin
      $display("tb_cpu_port: reset %0d in mid traffic", r);
      fork
        run_traffic(NumPackets);
        begin
          repeat ($urandom_range(200, 3000)) @(negedge clk);
          apply_reset();
        end
      join_any
      wait fork;
      run_traffic(20);
    end
    check(drops == 0, $sformatf("%0d drops counted before any soft reset", drops));
    $display("tb_cpu_port: soft reset and disable");
    soft_reset_phase();
    check(drops == 0, $sformatf("%0d drops counted for the one frame, which was cut", drops));
    $display("tb_cpu_port: soft reset drops behind a held m_tready");
    soft_reset_drop_phase();
    $display("tb_cpu_port: soft resets at random times");
    soft_reset_tally_phase(60);
    run_traffic(40);
    repeat (50) @(negedge clk);
    check(expected_inj.size() == 0, $sformatf("%0d injected frames missing", expected_inj.size()));
    check(expected_xtr.size() == 0, $sformatf("%0d extraction beats missing", expected_xtr.size()));
    check(first_cycle_beats != 0, "no beat taken in the first cycle after a reset");
    $display("tb_cpu_port: %0d beats taken in the first cycle after a reset", first_cycle_beats);
    $display("tb_cpu_port: %0d frames, %0d runts, %0d oversize, %0d empty, %0d extracted",
             stats_frames, stats_runt, stats_oversize, stats_empty, stats_extracted);
    $display("tb_cpu_port: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_cpu_port: failed");
    $finish;
  end

endmodule
