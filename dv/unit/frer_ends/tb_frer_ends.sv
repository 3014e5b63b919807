// FRER end protocol unit test

module tb_frer_ends;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned PathA = 0;
  localparam int unsigned PathB = 1;
  localparam int unsigned Stream = 3;
  localparam int unsigned FrameGap = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "tb_frer_ends: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_frer_ends: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Design: FRER and the writer of path B's context

  gft_now_t now;
  gft_port_cfg_t port_cfg;
  logic req_valid;
  gft_frer_req_t req;
  gft_frer_rsp_t rsp;
  logic end_valid[NumCtx];
  logic end_ready[NumCtx];
  gft_frer_end_t end_msg[NumCtx];
  logic end_urgent[NumCtx];
  logic verdict_valid;
  gft_frer_verdict_t verdict;
  logic done_valid[NumCtx];
  logic done_ready[NumCtx];
  gft_frer_done_t done_msg[NumCtx];
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;
  logic dec_valid;
  gft_decision_t dec;

  logic in_valid;
  gft_word_t in_word;
  logic alloc_valid;
  gft_alloc_req_t alloc_req;
  gft_alloc_rsp_t alloc_rsp;
  logic wr_valid;
  logic ft_valid;
  logic enq_valid;
  gft_enq_req_t enq_req;
  logic enq_rsp_valid;
  gft_enq_rsp_t enq_rsp;
  logic ref_dec_valid;
  logic drop_ev_valid;
  gft_drop_ev_t drop_ev;
  logic charge_valid;
  logic idle;

  // Path A's context has no writer; the test drives its messages
  logic a_end_valid;
  gft_frer_end_t a_end_msg;
  logic a_done_valid;
  gft_frer_done_t a_done_msg;
  logic b_end_valid;
  logic b_end_urgent;
  gft_frer_end_t b_end_msg;
  logic b_done_valid;
  gft_frer_done_t b_done_msg;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      end_valid[c] = 1'b0;
      end_msg[c] = '0;
      end_urgent[c] = 1'b0;
      done_valid[c] = 1'b0;
      done_msg[c] = '0;
    end
    end_valid[PathA] = a_end_valid;
    end_msg[PathA] = a_end_msg;
    done_valid[PathA] = a_done_valid;
    done_msg[PathA] = a_done_msg;
    end_valid[PathB] = b_end_valid;
    end_msg[PathB] = b_end_msg;
    end_urgent[PathB] = b_end_urgent;
    done_valid[PathB] = b_done_valid;
    done_msg[PathB] = b_done_msg;
  end

  gft_frer #(
      .CFG(CFG)
  ) u_frer (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .req_valid    (req_valid),
      .req          (req),
      .rsp          (rsp),
      .end_valid    (end_valid),
      .end_ready    (end_ready),
      .end_msg      (end_msg),
      .end_urgent   (end_urgent),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_msg     (done_msg),
      .dec_valid    (dec_valid),
      .dec          (dec),
      .cut_valid    (1'b0),
      .cut_ready    (),
      .cut_msg      ('0),
      .cut_waiting_valid('{default: '{default: 1'b0}}),
      .cut_waiting  ('{default: '{default: '0}}),
      .latent_error (),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  gft_ing_writer #(
      .CFG(CFG),
      .Ctx(PathB)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in           (in_word),
      .in_stamp     ('0),
      .in_ready     (),
      .in_shed      (1'b0),
      .dec_valid    (dec_valid),
      .dec          (dec),
      .held_copies  (),
      .now          (now),
      .port_cfg     (port_cfg),
      .alloc_valid  (alloc_valid),
      .alloc_req    (alloc_req),
      .alloc_ready  (1'b1),
      .alloc_rsp    (alloc_rsp),
      .spare_keep   (),
      .spare_take   (),
      .spare_ok     (1'b1),
      .wr_valid     (wr_valid),
      .wr_cell      (),
      .wr_beat      (),
      .wr_data      (),
      .wr_ack       (1'b1),
      .ft_valid     (ft_valid),
      .ft_wr        (),
      .ft_ready     (1'b1),
      .enq_valid    (enq_valid),
      .enq_req      (enq_req),
      .enq_ready    (1'b1),
      .enq_rsp_valid(enq_rsp_valid),
      .enq_rsp      (enq_rsp),
      .end_valid    (b_end_valid),
      .end_msg      (b_end_msg),
      .end_ready    (end_ready[PathB]),
      .end_urgent   (b_end_urgent),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .done_valid   (b_done_valid),
      .done_msg     (b_done_msg),
      .done_ready   (done_ready[PathB]),
      .ref_dec_valid(ref_dec_valid),
      .ref_dec_frame(),
      .ref_dec_ready(1'b1),
      .drop_ev_valid(drop_ev_valid),
      .drop_ev      (drop_ev),
      .charge_valid (charge_valid),
      .charge       (),
      .charge_ready (1'b1),
      .idle         (idle)
  );

  // ---------------------------------------------------------------------
  // Buffer stand-ins: every cell granted, every copy admitted

  logic [CellW-1:0] next_cell;

  always_comb begin
    alloc_rsp = '0;
    alloc_rsp.ok = 1'b1;
    alloc_rsp.cell_id = next_cell;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_cell <= '0;
      enq_rsp_valid <= 1'b0;
      enq_rsp <= '0;
    end else begin
      if (alloc_valid && !alloc_req.charge) next_cell <= next_cell + 1'b1;
      enq_rsp_valid <= enq_valid;
      enq_rsp.ctx <= enq_req.ctx;
      enq_rsp.admitted <= enq_req.dest;
      enq_rsp.reason <= DropNone;
    end
  end

  // ---------------------------------------------------------------------
  // Monitors

  logic [MaskW-1:0] enqueued[$];
  gft_drop_e dropped[$];
  longint unsigned drop_cycle[$];

  always @(posedge clk) begin
    if (rst_n && enq_valid) enqueued.push_back(enq_req.dest);
    if (rst_n && drop_ev_valid) begin
      dropped.push_back(drop_ev.reason);
      drop_cycle.push_back(cycle);
    end
  end

  // ---------------------------------------------------------------------
  // Drivers

  semaphore header_port = new(1);
  longint unsigned last_header = 0;
  bit b_slot = 1'b0;

  // Words of path B come every third cycle, or at line rate (five words in
  // 13 cycles) with the header after four words
  bit line_rate = 1'b0;
  bit a_slot = 1'b0;

  task automatic table_op(input gft_tbl_op_e op, input int unsigned index,
                          input logic [TblDataW-1:0] data, output gft_tbl_rsp_t answer);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req.op = op;
    tbl_req.index = 16'(index);
    tbl_req.data = data;
    forever begin
      #1;
      if (tbl_req_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
    repeat (FrerLatency - 1) @(posedge clk);
    @(negedge clk);
    answer = tbl_rsp;
  endtask

  task automatic counter(input int unsigned c, output longint unsigned value);
    gft_tbl_rsp_t answer;
    table_op(TblRead, 16'h8000 + Stream * 8 + c, '0, answer);
    value = answer.data[63:0];
  endtask

  // Send a header to FRER and broadcast the frame's decision from its answer
  task automatic header(input int unsigned ctx, input bit slot, input bit frer,
                        input bit [15:0] seq, input logic [MaskW-1:0] dest,
                        output gft_frer_rsp_t answer);
    header_port.get(1);
    @(negedge clk);
    while (cycle < last_header + 2) @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.ctx = CtxW'(ctx);
    req.slot = slot;
    req.port = PortW'(ctx);
    req.stream_valid = frer;
    req.stream = StreamW'(Stream);
    req.rtag = frer;
    req.seq = seq;
    last_header = cycle;
    @(negedge clk);
    req_valid = 1'b0;
    repeat (FrerLatency - 1) @(posedge clk);
    @(negedge clk);
    answer = rsp;
    dec_valid = 1'b1;
    dec = '0;
    dec.ctx = CtxW'(ctx);
    dec.slot = slot;
    dec.drop = answer.drop;
    dec.reason = answer.reason;
    dec.dest = dest;
    dec.seq = seq;
    dec.stream = StreamW'(Stream);
    dec.frer_role = answer.role;
    @(negedge clk);
    dec_valid = 1'b0;
    header_port.put(1);
  endtask

  // Receive one frame of 16 words on path B, with a bad FCS when asked
  task automatic b_frame(input bit frer, input bit [15:0] seq, input logic [MaskW-1:0] dest,
                         input bit bad_fcs = 1'b0);
    gft_frer_rsp_t answer;
    bit slot;
    slot = b_slot;
    b_slot = !b_slot;
    fork
      begin
        for (int unsigned w = 0; w < 16; w++) begin
          @(negedge clk);
          in_valid = 1'b1;
          in_word = '0;
          in_word.sof = (w == 0);
          in_word.eof = (w == 15);
          in_word.keep = 4'hf;
          in_word.data = 32'(w);
          if (w == 15 && bad_fcs) in_word.err = RxFcs;
          @(negedge clk);
          in_valid = 1'b0;
          if (!line_rate || (w % 5 == 1) || (w % 5 >= 3)) @(negedge clk);
        end
      end
      begin
        repeat (line_rate ? 10 : 24) @(posedge clk);
        header(PathB, slot, frer, seq, dest, answer);
      end
    join
    repeat (FrameGap) @(posedge clk);
  endtask

  task automatic a_end(input bit slot, input bit good);
    @(negedge clk);
    a_end_valid = 1'b1;
    a_end_msg = '0;
    a_end_msg.ctx = CtxW'(PathA);
    a_end_msg.slot = slot;
    a_end_msg.good = good;
    forever begin
      #1;
      if (end_ready[PathA]) break;
      @(negedge clk);
      if (a_end_msg.elapsed != '1) a_end_msg.elapsed++;
    end
    @(negedge clk);
    a_end_valid = 1'b0;
  endtask

  task automatic a_done(input bit slot);
    @(negedge clk);
    a_done_valid = 1'b1;
    a_done_msg = '0;
    a_done_msg.ctx = CtxW'(PathA);
    a_done_msg.slot = slot;
    a_done_msg.admitted = 1'b1;
    forever begin
      #1;
      if (done_ready[PathA]) break;
      @(negedge clk);
    end
    @(negedge clk);
    a_done_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (200) @(posedge clk);
  endtask

  // Check that each end of path B counts the cycles since its frame's last
  // word, up to 511
  longint unsigned b_last_word[2];
  bit b_word_slot = 1'b0;
  int unsigned b_elapsed_checks = 0;
  int unsigned b_elapsed_longest = 0;

  always @(posedge clk) begin
    if (rst_n && in_valid && in_word.eof) begin
      b_last_word[b_word_slot] = cycle;
      b_word_slot = !b_word_slot;
    end
    if (rst_n && b_end_valid && end_ready[PathB]) begin
      longint unsigned gone;
      gone = cycle - b_last_word[b_end_msg.slot];
      if (gone > 511) gone = 511;
      check(64'(b_end_msg.elapsed) == gone, $sformatf(
            "path B end of slot %0d says %0d cycles since its last word, want %0d",
            b_end_msg.slot, b_end_msg.elapsed, gone));
      b_elapsed_checks++;
      if (32'(gone) > b_elapsed_longest) b_elapsed_longest = 32'(gone);
    end
  end

  function automatic logic [MaskW-1:0] bit_of(int unsigned n);
    return MaskW'(1) << n;
  endfunction

  // ---------------------------------------------------------------------
  // Cases

  // A parked copy with one frame behind it waits for its accepted copy
  task automatic case_held();
    gft_frer_rsp_t answer;
    longint unsigned passed;
    $display("tb_frer_ends: parked end held while one frame follows");
    enqueued.delete();
    dropped.delete();
    header(PathA, a_slot, 1'b1, 16'd5, bit_of(0), answer);
    check(answer.role == FrerAccepted, "path A copy of 5 accepted");
    b_frame(1'b1, 16'd5, bit_of(1));
    b_frame(1'b0, 16'd0, bit_of(2));
    settle();
    check(enqueued.size() == 0 && dropped.size() == 0, $sformatf(
          "nothing leaves path B while its parked copy waits, %0d enqueued, %0d dropped",
          enqueued.size(), dropped.size()));
    a_end(a_slot, 1'b0);
    a_slot = !a_slot;
    settle();
    check(enqueued.size() == 2, $sformatf("%0d of 2 frames enqueued", enqueued.size()));
    if (enqueued.size() == 2) begin
      check(enqueued[0] == bit_of(1) && enqueued[1] == bit_of(2),
            "parked copy passes after path A failed, then the frame behind it");
    end
    check(dropped.size() == 0, "no frame dropped");
    counter(0, passed);
    check(passed == 1, $sformatf("passed %0d, want 1", passed));
  endtask

  // A second frame behind a parked end makes it urgent: the parked copy is
  // discarded and every frame behind it is kept
  task automatic case_crowded(input bit [15:0] seq);
    gft_frer_rsp_t answer;
    longint unsigned passed;
    longint unsigned discarded;
    longint unsigned a_end_at;
    $display("tb_frer_ends: parked end given up when a second frame follows");
    enqueued.delete();
    dropped.delete();
    drop_cycle.delete();
    header(PathA, a_slot, 1'b1, seq, bit_of(0), answer);
    check(answer.role == FrerAccepted, $sformatf("path A copy of %0d accepted", seq));
    b_frame(1'b1, seq, bit_of(1));
    for (int unsigned n = 0; n < 5; n++) b_frame(1'b0, 16'd0, bit_of(2 + n));
    settle();
    a_end_at = cycle;
    a_end(a_slot, 1'b1);
    a_done(a_slot);
    a_slot = !a_slot;
    settle();
    check(dropped.size() == 1, $sformatf("%0d frames dropped, want the parked copy", dropped.size()));
    if (dropped.size() >= 1) begin
      check(dropped[0] == DropFrerDuplicate, $sformatf("parked copy dropped as %s", dropped[0].name()));
      check(drop_cycle[0] < a_end_at, "parked copy dropped before path A's end");
    end
    check(enqueued.size() == 5, $sformatf("%0d of 5 frames behind the parked copy enqueued",
                                          enqueued.size()));
    for (int unsigned n = 0; n < 5 && n < enqueued.size(); n++) begin
      check(enqueued[n] == bit_of(2 + n), $sformatf(
            "frame %0d enqueued with destination %0h, want %0h", n, enqueued[n], bit_of(2 + n)));
    end
    counter(0, passed);
    counter(1, discarded);
    check(passed == longint'(seq - 4), $sformatf("passed %0d, want %0d", passed, seq - 4));
    check(discarded == longint'(seq - 5), $sformatf("discarded %0d, want %0d", discarded, seq - 5));
    check(idle, "writer idle at the end");
  endtask

  // Path B's copies of numbers that path A delivered, and of a number
  // behind the window, end bad. They are dropped as receive errors and
  // counted in no FRER counter, and good copies of the same numbers are.
  task automatic case_corrupt_copies(input bit [15:0] seq);
    gft_frer_rsp_t answer;
    longint unsigned at_start[4];
    longint unsigned at_end[4];
    $display("tb_frer_ends: path B copies end bad");
    enqueued.delete();
    dropped.delete();
    for (int unsigned c = 0; c < 4; c++) counter(c, at_start[c]);
    header(PathA, a_slot, 1'b1, seq, bit_of(0), answer);
    check(answer.role == FrerAccepted, $sformatf("path A copy of %0d accepted", seq));
    a_end(a_slot, 1'b1);
    a_done(a_slot);
    a_slot = !a_slot;

    // Corrupt copies of the delivered number and of one far behind
    b_frame(1'b1, seq, bit_of(1), 1'b1);
    b_frame(1'b1, seq - 16'd10, bit_of(1), 1'b1);
    settle();
    check(enqueued.size() == 0, $sformatf("%0d corrupt copies enqueued", enqueued.size()));
    check(dropped.size() == 2, $sformatf("%0d of 2 corrupt copies dropped", dropped.size()));
    foreach (dropped[i]) begin
      check(dropped[i] == DropRxError, $sformatf("corrupt copy %0d dropped as %s", i,
                                                 dropped[i].name()));
    end
    for (int unsigned c = 0; c < 4; c++) counter(c, at_end[c]);
    check(at_end[0] == at_start[0] + 1, $sformatf("passed moved by %0d, want 1",
                                                   at_end[0] - at_start[0]));
    check(at_end[1] == at_start[1], $sformatf("discarded moved by %0d for a corrupt copy",
                                               at_end[1] - at_start[1]));
    check(at_end[3] == at_start[3], $sformatf("rogue moved by %0d for a corrupt copy",
                                               at_end[3] - at_start[3]));

    // Good copies of the same numbers are counted
    dropped.delete();
    b_frame(1'b1, seq, bit_of(1));
    b_frame(1'b1, seq - 16'd10, bit_of(1));
    settle();
    check(dropped.size() == 2 && dropped[0] == DropFrerDuplicate && dropped[1] == DropFrerRogue,
          $sformatf("%0d good copies dropped, as duplicate and rogue", dropped.size()));
    for (int unsigned c = 0; c < 4; c++) counter(c, at_end[c]);
    check(at_end[1] == at_start[1] + 1, $sformatf("discarded moved by %0d, want 1",
                                                   at_end[1] - at_start[1]));
    check(at_end[3] == at_start[3] + 1, $sformatf("rogue moved by %0d, want 1",
                                                   at_end[3] - at_start[3]));
    check(idle, "writer idle at the end");
  endtask

  // A parked end held for longer than the count reaches is taken with 511
  task automatic case_held_long(input bit [15:0] seq);
    gft_frer_rsp_t answer;
    longint unsigned at_start;
    longint unsigned at_end;
    $display("tb_frer_ends: parked end held past the largest elapsed count");
    enqueued.delete();
    dropped.delete();
    counter(0, at_start);
    header(PathA, a_slot, 1'b1, seq, bit_of(0), answer);
    check(answer.role == FrerAccepted, $sformatf("path A copy of %0d accepted", seq));
    b_frame(1'b1, seq, bit_of(1));
    repeat (600) @(posedge clk);
    check(enqueued.size() == 0, "parked copy held while path A's copy is pending");
    a_end(a_slot, 1'b0);
    a_slot = !a_slot;
    settle();
    check(enqueued.size() == 1 && enqueued[0] == bit_of(1), $sformatf(
          "parked copy passes after path A failed, %0d enqueued", enqueued.size()));
    counter(0, at_end);
    check(at_end == at_start + 1, $sformatf("passed moved by %0d, want 1", at_end - at_start));
    check(b_elapsed_longest == 511, $sformatf("longest elapsed count %0d, want 511",
                                              b_elapsed_longest));
    check(idle, "writer idle at the end");
  endtask

  initial begin
    gft_tbl_rsp_t answer;
    logic [TblDataW-1:0] data;
    now = '0;
    port_cfg = '0;
    port_cfg.enable = 1'b1;
    req_valid = 1'b0;
    req = '0;
    dec_valid = 1'b0;
    dec = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    in_valid = 1'b0;
    in_word = '0;
    a_end_valid = 1'b0;
    a_end_msg = '0;
    a_done_valid = 1'b0;
    a_done_msg = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Stream 3 recovers with a history of 2, no reset time
    $display("tb_frer_ends: stream setup");
    data = '0;
    data[1:0] = 2'd3;
    data[25:19] = 7'd2;
    table_op(TblWrite, Stream, data, answer);
    check(!answer.err, "row write");

    case_held();
    case_crowded(16'd6);
    line_rate = 1'b1;
    $display("tb_frer_ends: path B at line rate, early headers");
    case_crowded(16'd7);
    case_corrupt_copies(16'd8);
    case_held_long(16'd12);
    $display("tb_frer_ends: %0d path B ends checked for their elapsed count, the longest %0d",
             b_elapsed_checks, b_elapsed_longest);
    check(b_elapsed_checks > 0, "path B ends checked");

    $display("tb_frer_ends: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_frer_ends: failed");
    $finish;
  end

endmodule
