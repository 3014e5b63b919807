// Cut-through egress unit test

module tb_ct_egress;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned Port = 1;
  localparam int unsigned Items = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_ct_egress: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_ct_egress: FAIL %s at %0t", what, $time);
    end
  endtask

  gft_port_cfg_t port_cfg;
  logic dec_valid;
  gft_decision_t dec;
  logic line_valid[Ports];
  gft_word_t line_word[Ports];
  logic line_slot[Ports];
  logic st_valid;
  logic st_ready;
  gft_word_t st_word;
  gft_edit_t st_edit;
  logic [LenW-1:0] st_len;
  logic out_valid;
  logic out_ready;
  gft_word_t out;
  gft_edit_t out_edit;
  logic [LenW-1:0] out_len;
  logic out_cut;
  logic ct_good;
  logic ct_stomp;
  logic ct_truncated;
  logic frer_valid;
  gft_ct_frer_t frer;
  logic copy_gone;
  logic drops_owed;
  logic drop_ev_valid;
  gft_drop_ev_t drop_ev;

  gft_ct_egress #(
      .CFG (CFG),
      .Port(Port)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_cfg    (port_cfg),
      .dec_valid   (dec_valid),
      .dec         (dec),
      .line_valid  (line_valid),
      .line_word   (line_word),
      .line_slot   (line_slot),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_word     (st_word),
      .st_edit     (st_edit),
      .st_len      (st_len),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out         (out),
      .out_edit    (out_edit),
      .out_len     (out_len),
      .out_cut     (out_cut),
      .ct_good     (ct_good),
      .ct_stomp    (ct_stomp),
      .ct_truncated(ct_truncated),
      .frer_valid  (frer_valid),
      .frer        (frer),
      .copy_gone   (copy_gone),
      .drops_owed  (drops_owed),
      .drop_ev_valid(drop_ev_valid),
      .drop_ev     (drop_ev)
  );

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  gft_ct_frer_t frer_log[$];

  // MAC model: a copy's Start leaves 2 to 7 cycles after its first word is
  // taken, unless a soft reset comes first
  longint unsigned start_due[$];
  int unsigned arms = 0;
  int unsigned starts = 0;
  int unsigned drops = 0;

  always @(posedge clk) begin
    copy_gone <= 1'b0;
    if (port_cfg.soft_reset) begin
      start_due.delete();
    end else begin
      if (out_valid && out_ready && out.sof && out_cut) begin
        longint unsigned due;
        due = cycle + $urandom_range(7, 2);
        if (start_due.size() > 0 && due <= start_due[$]) due = start_due[$] + 1;
        start_due.push_back(due);
      end
      if (start_due.size() > 0 && start_due[0] <= cycle + 1) begin
        copy_gone <= 1'b1;
        void'(start_due.pop_front());
      end
    end
  end

  // Count arms, Starts and drop events
  always @(posedge clk) begin
    if (rst_n) begin
      arms += (dec_valid && dec.ct_mask[Port]);
      starts += copy_gone;
      if (drop_ev_valid) begin
        drops++;
        check(drop_ev.port == PortW'(Port) && drop_ev.reason == DropSoftReset, "drop event of the port");
        check(port_cfg.soft_reset, "drop event inside the soft reset");
      end
    end
  end

  // Expected output frames, in order
  typedef struct {
    gft_word_t   words[$];
    gft_edit_t   edit;
    logic [LenW-1:0] len;
    logic        cut;
    logic        truncated;
    logic        frer;
    int unsigned ctx;
    logic        slot;
    int unsigned wait_cycles;
  } frame_t;

  frame_t expected[$];
  int unsigned cut_good = 0;
  int unsigned cut_stomp = 0;
  int unsigned cut_trunc = 0;
  int unsigned frer_want = 0;
  int unsigned seen_good = 0;
  int unsigned seen_stomp = 0;
  int unsigned seen_trunc = 0;
  int unsigned seen_frer = 0;
  int unsigned frames_out = 0;
  bit checking = 1'b1;

  // Random frame words on the context stream
  function automatic void make_words(input int unsigned bytes, input logic bad, ref gft_word_t words[$]);
    int unsigned left;
    gft_word_t w;
    words.delete();
    left = bytes;
    while (left > 0) begin
      w = '0;
      w.sof = (words.size() == 0);
      w.data = $urandom;
      w.eof = (left <= 4);
      w.keep = w.eof ? 4'((1 << left) - 1) : 4'hf;
      if (w.eof && bad) begin
        w.bad = 1'b1;
        w.err = gft_rx_err_e'($urandom_range(6, 1));
      end
      words.push_back(w);
      left = (left > 4) ? left - 4 : 0;
    end
  endfunction

  // Independent truncation rule: the line carries no FCS, and a copy ends with
  // the first word that takes it past its limit
  function automatic void cut_copy(input gft_word_t words[$], input int unsigned limit,
                                   ref gft_word_t copy[$], ref logic truncated);
    int unsigned total;
    copy.delete();
    truncated = 1'b0;
    total = 0;
    foreach (words[i]) begin
      gft_word_t w;
      w = words[i];
      total += w.eof ? $countones(w.keep) : 4;
      if (total > limit) begin
        truncated = 1'b1;
        w.eof = 1'b1;
        w.bad = 1'b1;
        if (!words[i].eof) w.keep = 4'hf;
        if (!words[i].bad) w.err = RxOversize;
        copy.push_back(w);
        break;
      end
      copy.push_back(w);
    end
  endfunction

  // Line drivers: one word every two or three cycles, as received
  gft_word_t line_queue[Ports][$];
  logic line_queue_slot[Ports][$];
  int unsigned pace[Ports];

  always @(posedge clk) begin
    for (int l = 0; l < Ports; l++) begin
      pace[l] = (pace[l] + 25) % 64;
      line_valid[l] <= 1'b0;
      if (pace[l] < 25 && line_queue[l].size() > 0) begin
        line_valid[l] <= 1'b1;
        line_word[l] <= line_queue[l].pop_front();
        line_slot[l] <= line_queue_slot[l].pop_front();
      end
    end
  end

  function automatic void queue_frame(input int unsigned l, input logic slot, input gft_word_t words[$]);
    foreach (words[i]) begin
      line_queue[l].push_back(words[i]);
      line_queue_slot[l].push_back(slot);
    end
  endfunction

  // Stored frames come from a queue with valid and ready
  frame_t stored_queue[$];
  int unsigned stored_index = 0;

  always @(posedge clk) begin
    if (st_valid && st_ready) begin
      stored_index++;
      if (stored_index == stored_queue[0].words.size()) begin
        void'(stored_queue.pop_front());
        stored_index = 0;
      end
    end
  end

  always_comb begin
    st_valid = stored_queue.size() > 0;
    st_word = st_valid ? stored_queue[0].words[stored_index] : '0;
    st_edit = st_valid ? stored_queue[0].edit : '0;
    st_len = st_valid ? stored_queue[0].len : '0;
  end

  // Cycle in which each line last showed a start, per slot
  longint unsigned last_sof[Ports][2];

  always @(posedge clk) begin
    for (int l = 0; l < Ports; l++) begin
      if (line_valid[l] && line_word[l].sof) last_sof[l][line_slot[l]] = cycle;
    end
  end

  // Editor side: take words at random
  always @(posedge clk) out_ready <= ($urandom_range(3) != 0);

  int unsigned out_index = 0;
  longint unsigned first_cycle;

  always @(posedge clk) begin
    if (rst_n && checking && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        check(1'b0, "word with no frame expected");
      end else begin
        frame_t f;
        f = expected[0];
        check(out == f.words[out_index], $sformatf("word %0d of %s frame %0d", out_index,
              f.cut ? "cut-through" : "stored", frames_out));
        if (out_index == 0) begin
          check(out_edit == f.edit, "edit of the first word");
          check(out_len == f.len, "length of the first word");
          check(out_cut == f.cut, "cut-through mark of the first word");
          if (f.cut) begin
            check(cycle >= last_sof[f.ctx][f.slot] + 1 + f.wait_cycles, $sformatf(
                  "copy left %0d cycles after its start on the line, wait %0d",
                  cycle - last_sof[f.ctx][f.slot], f.wait_cycles));
          end
        end
        out_index++;
        if (out.eof) begin
          check(out_index == f.words.size(), "frame length");
          void'(expected.pop_front());
          out_index = 0;
          frames_out++;
        end
      end
    end
    if (rst_n) begin
      seen_good += ct_good;
      seen_stomp += ct_stomp;
      seen_trunc += ct_truncated;
      if (frer_valid) begin
        seen_frer++;
        check(frer_log.size() > 0 && frer == frer_log[0], "FRER commit of the copy");
        if (frer_log.size() > 0) void'(frer_log.pop_front());
      end
    end
  end

  // One cut-through copy: arm, then let the frame reach the line. A length and a
  // limit, when given, replace the drawn ones.
  task automatic cut_through(input int unsigned l, input int unsigned fixed_bytes = 0,
                             input int unsigned fixed_limit = 0);
    gft_word_t words[$];
    gft_word_t other[$];
    frame_t f;
    logic slot;
    int unsigned limit;
    int unsigned bytes;
    logic bad;

    slot = 1'($urandom);
    bytes = $urandom_range(3) == 0 ? $urandom_range(1522, 64) : $urandom_range(200, 64);
    bad = ($urandom_range(5) == 0);
    make_words(bytes, bad, words);

    dec = '0;
    dec.ctx = CtxW'(l);
    dec.slot = slot;
    dec.tc = ClassW'($urandom_range(CFG.num_classes - 1));
    dec.dest = MaskW'(1) << Port;
    dec.ct_mask = dec.dest;
    dec.in_tagged = 1'($urandom);
    dec.untag = MaskW'($urandom);
    dec.pcp = 3'($urandom);
    dec.vid = VidW'($urandom);
    dec.rtag_op = gft_rtag_op_e'($urandom_range(2));
    dec.seq = SeqW'($urandom);
    dec.frer_role = gft_frer_role_e'($urandom_range(2));
    // Take the stream from bits already drawn, so the random sequence stays as it was
    dec.stream = StreamW'({dec.pcp, dec.vid});
    dec.max_sdu = ($urandom_range(3) == 0) ? LenW'($urandom_range(300, 60)) : '0;
    port_cfg.ct_max_sdu[dec.tc] = ($urandom_range(3) == 0) ? LenW'($urandom_range(400, 60)) : LenW'(1518);
    if (fixed_bytes != 0) begin
      make_words(fixed_bytes, 1'b0, words);
      dec.max_sdu = '0;
      port_cfg.ct_max_sdu[dec.tc] = LenW'(fixed_limit);
    end

    limit = port_cfg.ct_max_sdu[dec.tc];
    if (dec.max_sdu != 0 && dec.max_sdu < limit) limit = dec.max_sdu;
    f.cut = 1'b1;
    cut_copy(words, limit, f.words, f.truncated);
    f.edit = '0;
    f.edit.push = !dec.untag[Port];
    f.edit.pop = dec.in_tagged;
    f.edit.rtag_op = dec.rtag_op;
    f.edit.tci = {dec.pcp, 1'b0, dec.vid};
    f.edit.seq = dec.seq;
    f.edit.src_port = PortW'(l);
    f.edit.tc = dec.tc;
    f.len = LenW'(MaxFrameBytes);
    f.frer = dec.frer_role == FrerAccepted;

    // A frame of the other slot may still pass on the same line first, but
    // never one of the same slot, because the slots of a line alternate
    while (line_queue[l].size() > 0) begin
      @(posedge clk);
      #1;
    end
    if ($urandom_range(2) == 0) begin
      make_words($urandom_range(120, 64), 1'b0, other);
      queue_frame(l, !slot, other);
    end

    @(posedge clk);
    #1;
    dec_valid = 1'b1;
    @(posedge clk);
    #1;
    dec_valid = 1'b0;
    repeat ($urandom_range(6, 1)) @(posedge clk);
    #1;
    f.ctx = l;
    f.slot = slot;
    // Wire time of the removed bytes in whole cycles: 4 bytes 3, 6 bytes 4, 10 bytes 7
    f.wait_cycles = ((((f.edit.pop && !f.edit.push) ? 4 : 0) + ((dec.rtag_op == RtagStrip) ? 6 : 0)) *
                     80 + 124) / 125;
    while (line_queue[l].size() > 0) begin
      @(posedge clk);
      #1;
    end
    expected.push_back(f);
    queue_frame(l, slot, words);
    if (f.words[$].bad) cut_stomp++;
    else cut_good++;
    if (f.truncated) cut_trunc++;
    if (f.frer && !f.words[$].bad) begin
      frer_want++;
      frer_log.push_back('{ctx: CtxW'(l), slot: slot, seq: dec.seq, stream: dec.stream});
    end
    // The next copy may be armed once this one has passed its line
    while (line_queue[l].size() > 0) begin
      @(posedge clk);
      #1;
    end
    repeat (4) @(posedge clk);
    #1;
  endtask

  // One stored frame, given while no copy is on its way
  task automatic stored_frame();
    frame_t f;
    f.cut = 1'b0;
    make_words($urandom_range(300, 64), 1'b0, f.words);
    f.edit = '0;
    f.edit.tci = 16'($urandom);
    f.edit.stomp = 1'($urandom);
    f.len = LenW'(f.words.size() * 4);
    expected.push_back(f);
    stored_queue.push_back(f);
    while (stored_queue.size() > 0) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((expected.size() > 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    #1;
  endtask

  initial begin
    port_cfg = '0;
    for (int c = 0; c < MaxClasses; c++) port_cfg.ct_max_sdu[c] = LenW'(1518);
    dec_valid = 1'b0;
    dec = '0;
    for (int l = 0; l < Ports; l++) begin
      line_valid[l] = 1'b0;
      line_word[l] = '0;
      line_slot[l] = 1'b0;
      pace[l] = $urandom_range(63);
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;

    $display("tb_ct_egress: %0d copies and stored frames through port %0d", Items, Port);
    for (int n = 0; n < Items; n++) begin
      if ($urandom_range(2) == 0) begin
        stored_frame();
      end else begin
        cut_through($urandom_range(Ports - 1));
      end
      // Noise on the other lines, never armed here
      for (int l = 0; l < Ports; l++) begin
        if ($urandom_range(3) == 0 && line_queue[l].size() == 0) begin
          gft_word_t noise[$];
          make_words($urandom_range(100, 64), 1'b0, noise);
          queue_frame(l, 1'($urandom), noise);
        end
      end
    end
    drain();
    check(expected.size() == 0, $sformatf("%0d frames never left", expected.size()));

    // A copy that meets a stored frame still holding the mux is closed, stomped,
    // when its FIFO fills, and the rest of its frame is skipped
    $display("tb_ct_egress: copy held behind a long stored frame");
    begin
      frame_t f;
      frame_t s_frame;
      gft_word_t words[$];
      s_frame.cut = 1'b0;
      make_words(1200, 1'b0, s_frame.words);
      s_frame.edit = '0;
      s_frame.len = LenW'(1200);
      expected.push_back(s_frame);
      stored_queue.push_back(s_frame);
      repeat (20) @(posedge clk);
      #1;
      dec = '0;
      dec.ctx = 2;
      dec.slot = 1'b1;
      dec.dest = MaskW'(1) << Port;
      dec.ct_mask = dec.dest;
      dec.untag = '1;
      port_cfg.ct_max_sdu[0] = LenW'(1518);
      dec_valid = 1'b1;
      @(posedge clk);
      #1;
      dec_valid = 1'b0;
      make_words(400, 1'b0, words);
      f.cut = 1'b1;
      f.truncated = 1'b0;
      f.ctx = 2;
      f.slot = 1'b1;
      f.wait_cycles = 0;
      f.frer = 1'b0;
      f.edit = '0;
      f.edit.pop = 1'b0;
      f.edit.push = 1'b0;
      f.edit.src_port = PortW'(2);
      f.len = LenW'(MaxFrameBytes);
      for (int i = 0; i < 8; i++) f.words.push_back(words[i]);
      f.words.push_back('{eof: 1'b1, keep: 4'h1, bad: 1'b1, err: RxCode, default: '0});
      expected.push_back(f);
      cut_stomp++;
      wait (line_queue[2].size() == 0);
      queue_frame(2, 1'b1, words);
    end
    drain();
    check(expected.size() == 0, "stored frame and the closed copy left");

    // Soft reset in the middle of a long copy: the port drops it and starts clean
    $display("tb_ct_egress: soft reset in mid-copy");
    begin
      gft_word_t words[$];
      checking = 1'b0;
      dec = '0;
      dec.ctx = 0;
      dec.slot = 1'b0;
      dec.dest = MaskW'(1) << Port;
      dec.ct_mask = dec.dest;
      dec.untag = '1;
      dec_valid = 1'b1;
      @(posedge clk);
      #1;
      dec_valid = 1'b0;
      make_words(1000, 1'b0, words);
      for (int l = 0; l < Ports; l++) wait (line_queue[l].size() == 0);
      queue_frame(0, 1'b0, words);
      repeat (200) @(posedge clk);
      #1;
      port_cfg.soft_reset = 1'b1;
      repeat (10) @(posedge clk);
      #1;
      check(!out_valid, "no word in soft reset");
      port_cfg.soft_reset = 1'b0;
      wait (line_queue[0].size() == 0);
      repeat (10) @(posedge clk);
      #1;
      check(!out_valid, "the rest of the reset copy is not sent");
      expected.delete();
      out_index = 0;
      checking = 1'b1;
    end
    for (int n = 0; n < 40; n++) begin
      if ($urandom_range(1) == 0) stored_frame();
      else cut_through($urandom_range(Ports - 1));
    end
    drain();
    check(expected.size() == 0, "frames after the reset");

    // A copy armed while the one ahead of it is still on its line waits for the capture
    $display("tb_ct_egress: copies armed while the one ahead is captured");
    for (int n = 0; n < 20; n++) begin
      gft_word_t words[2][$];
      int unsigned lines[2];
      logic slots[2];
      lines[0] = n % Ports;
      lines[1] = (n + 1) % Ports;
      make_words($urandom_range(300, 100), 1'b0, words[0]);
      make_words($urandom_range(120, 64), 1'b0, words[1]);
      for (int k = 0; k < 2; k++) begin
        frame_t f;
        slots[k] = 1'($urandom);
        f.cut = 1'b1;
        f.truncated = 1'b0;
        f.words = words[k];
        f.ctx = lines[k];
        f.slot = slots[k];
        f.wait_cycles = 0;
        f.frer = 1'b0;
        f.edit = '0;
        f.edit.src_port = PortW'(lines[k]);
        f.len = LenW'(MaxFrameBytes);
        expected.push_back(f);
        cut_good++;
      end
      for (int k = 0; k < 2; k++) begin
        wait (line_queue[lines[k]].size() == 0);
        @(posedge clk);
        #1;
        dec = '0;
        dec.ctx = CtxW'(lines[k]);
        dec.slot = slots[k];
        dec.dest = MaskW'(1) << Port;
        dec.ct_mask = dec.dest;
        dec.untag = '1;
        port_cfg.ct_max_sdu[0] = LenW'(1518);
        dec_valid = 1'b1;
        @(posedge clk);
        #1;
        dec_valid = 1'b0;
        if (k == 0) begin
          queue_frame(lines[0], slots[0], words[0]);
          wait (line_queue[lines[0]].size() < 8);
        end
      end
      wait (line_queue[lines[0]].size() == 0);
      repeat (16) @(posedge clk);
      #1;
      queue_frame(lines[1], slots[1], words[1]);
      drain();
    end
    check(expected.size() == 0, "copies armed early left");

    // Soft reset over copies armed, captured, waiting and on their way to the
    // MAC: every copy whose Start has not left counts once as a drop
    $display("tb_ct_egress: soft reset over copies on their way");
    begin
      int unsigned rounds_dropped;
      int unsigned rounds_started;
      rounds_dropped = 0;
      rounds_started = 0;
      for (int n = 0; n < 80; n++) begin
        int unsigned arms_before;
        int unsigned starts_before;
        int unsigned drops_before;
        int unsigned copies;
        gft_word_t words[2][$];
        int unsigned lines[2];
        logic slots[2];

        // wait for quiet lines
        checking = 1'b0;
        for (int l = 0; l < Ports; l++) wait (line_queue[l].size() == 0);
        repeat (20) @(posedge clk);
        #1;
        arms_before = arms;
        starts_before = starts;
        drops_before = drops;

        // arm one or two copies, the second behind the first
        copies = $urandom_range(2, 1);
        for (int k = 0; k < copies; k++) begin
          lines[k] = (n + k) % Ports;
          slots[k] = 1'($urandom);
          make_words($urandom_range(200, 64), 1'b0, words[k]);
          dec = '0;
          dec.ctx = CtxW'(lines[k]);
          dec.slot = slots[k];
          dec.dest = MaskW'(1) << Port;
          dec.ct_mask = dec.dest;
          dec.untag = '1;
          port_cfg.ct_max_sdu[0] = LenW'(1518);
          dec_valid = 1'b1;
          @(posedge clk);
          #1;
          dec_valid = 1'b0;
          queue_frame(lines[k], slots[k], words[k]);
          repeat ($urandom_range(20, 1)) @(posedge clk);
          #1;
        end

        // reset at a random point of their way
        repeat ($urandom_range(120, 0)) @(posedge clk);
        #1;
        port_cfg.soft_reset = 1'b1;
        repeat (20) @(posedge clk);
        #1;
        check(!drops_owed, "drops counted within 20 cycles of the reset");
        check(drops - drops_before == (arms - arms_before) - (starts - starts_before), $sformatf(
              "round %0d: %0d drops for %0d copies armed, %0d started", n, drops - drops_before,
              arms - arms_before, starts - starts_before));
        if (drops != drops_before) rounds_dropped++;
        if (starts != starts_before) rounds_started++;

        // release and let the lines run dry
        port_cfg.soft_reset = 1'b0;
        for (int l = 0; l < Ports; l++) wait (line_queue[l].size() == 0);
        repeat (20) @(posedge clk);
        #1;
        expected.delete();
        out_index = 0;
        checking = 1'b1;
      end
      $display("tb_ct_egress: %0d of 80 resets dropped copies, %0d came after a Start", rounds_dropped,
               rounds_started);
      check(rounds_dropped > 10 && rounds_started > 10, "resets both before and after a copy's Start");
    end

    // Copies of 57 to 68 bytes at a limit one below, at and one above their length
    $display("tb_ct_egress: copies at their limit");
    begin
      int unsigned trunc_before;
      int unsigned over;
      trunc_before = seen_trunc;
      over = 0;
      for (int bytes = 57; bytes <= 68; bytes++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          cut_through($urandom_range(Ports - 1), bytes, bytes + delta);
          if (delta < 0) over++;
        end
      end
      drain();
      check(expected.size() == 0, "copies at their limit left");
      repeat (10) @(posedge clk);
      $display("tb_ct_egress: %0d of %0d copies at their limit truncated, %0d over it", seen_trunc - trunc_before,
               3 * 12, over);
      check(seen_trunc - trunc_before == over, $sformatf("%0d copies at their limit truncated, %0d are over it",
                                                         seen_trunc - trunc_before, over));
    end
    repeat (10) @(posedge clk);

    $display("tb_ct_egress: %0d frames out, copies good %0d, stomped %0d, truncated %0d, FRER commits %0d",
             frames_out, seen_good, seen_stomp, seen_trunc, seen_frer);
    check(seen_good >= cut_good && seen_stomp >= cut_stomp && seen_trunc == cut_trunc,
          "copy events counted");
    check(seen_frer == frer_want, "one FRER commit per good accepted copy");
    $display("tb_ct_egress: %0d copies armed, %0d started, %0d dropped in soft reset", arms, starts, drops);
    check(arms == starts + drops, "every armed copy started or dropped");
    check(cut_trunc > 10 && cut_stomp > 10 && cut_good > 100, "every kind of copy was sent");
    $display("tb_ct_egress: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ct_egress: failed");
    $finish;
  end

endmodule
