// Merge sublayer transmit unit test

module tb_mms_tx;
  import gft_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "tb_mms_tx: watchdog expired");
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tb_mms_tx: error at cycle %0d: %s", cycle, what);
    end
  endtask

  // Time base: 12.5 ns a cycle, or the increment that ptp_adjust writes for
  // rate_ppm, in units of 2^-32 ns
  localparam longint NominalIncr = 64'd53_687_091_200;
  localparam int rate_list[2] = '{1000, -1000};
  int rate_ppm = 0;
  logic [31:0] now_frac = '0;
  gft_now_t now;
  always @(posedge clk) begin
    longint incr;
    logic [32:0] frac_sum;
    cycle <= cycle + 1;
    if (rate_ppm == 0) begin
      now.lin <= now.lin + (cycle[0] ? 64'd13 : 64'd12);
    end else begin
      incr = NominalIncr + (NominalIncr * rate_ppm + 500_000) / 1_000_000;
      frac_sum = {1'b0, now_frac} + {1'b0, incr[31:0]};
      now_frac <= frac_sum[31:0];
      now.lin <= now.lin + 64'(incr[63:32]) + 64'(frac_sum[32]);
    end
  end

  // Time base nanoseconds that pass while the wire sends for nominal_ns
  function automatic longint wire_ns_at_rate(longint nominal_ns);
    return nominal_ns + (nominal_ns * rate_ppm) / 1_000_000;
  endfunction

  // Wire codes and the fragment format, written out from the specification
  localparam byte unsigned Sfd = 8'hd5;
  localparam byte unsigned StartCode[4] = '{8'he6, 8'h4c, 8'h7f, 8'hb3};
  localparam byte unsigned ContCode[4] = '{8'h61, 8'h52, 8'h9e, 8'h2a};
  localparam logic [31:0] MaskXor = 32'h0000_ffff;

  // Design under test: the merge sublayer ahead of a MAC
  gft_port_cfg_t port_cfg;
  logic soft_reset = 1'b0;
  logic [1:0] min_code = 2'd0;
  logic hold = 1'b0;
  logic [1:0] abort = 2'b00;
  logic [1:0] abort_in;
  logic close_abort = 1'b0;
  assign abort_in = abort | {close_abort, 1'b0};

  // Close of the preemptable frame's gate, far ahead unless a case sets it
  logic [31:0] pre_until_ns;
  bit until_far = 1'b1;
  logic [31:0] until_set = '0;
  assign pre_until_ns = until_far ? now.lin[31:0] + 32'h4000_0000 : until_set;

  // Gates of the classes: every class closes at the close above, or only
  // near_class when a case names one, and a gate is shut once its close has
  // passed
  int near_class = -1;
  gft_gate_status_t gate;
  always_comb begin
    gate = '0;
    gate.open = '1;
    for (int c = 0; c < MaxClasses; c++) begin
      if (near_class < 0 || c == near_class) begin
        gate.open_until[c] = pre_until_ns;
        gate.open[c] = until_far || $signed(until_set - now.lin[31:0]) > 0;
      end else begin
        gate.open_until[c] = now.lin[31:0] + 32'h4000_0000;
      end
    end
  end

  assign port_cfg = '{
          soft_reset: soft_reset,
          preempt_en: 1'b1,
          min_frag: min_code,
          express_mask: 8'h80,
          default: '0
      };

  logic exp_valid;
  logic exp_ready;
  gft_word_t exp_word;
  gft_edit_t exp_edit;
  logic pre_valid;
  logic pre_ready;
  gft_word_t pre_word;
  gft_edit_t pre_edit;
  logic [LenW-1:0] pre_len;
  logic mac_valid;
  logic mac_ready;
  gft_word_t mac_word;
  gft_edit_t mac_edit;
  logic [7:0] mac_delim;
  logic mac_abort;
  logic pre_active;
  logic [31:0] pre_frag_end_ns;
  logic [31:0] pre_fin_ns;
  logic [1:0] cut;
  logic frag_sent;
  logic hold_start;
  logic abandon;
  logic pre_end_valid;
  logic pre_end_cut;
  logic exp_due = 1'b0;
  logic pre_sending;
  logic pre_begin;
  logic [31:0] tx_data;
  logic [3:0] tx_ctrl;
  logic tx_valid;
  logic ts_valid;
  gft_ts_entry_t ts;
  logic tx_start;
  logic free_valid;
  logic [31:0] free_ns;
  logic exp_end_valid;
  logic exp_end_cut;
  logic term_sent;

  gft_mms_tx dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .port_cfg       (port_cfg),
      .gate           (gate),
      .hold           (hold),
      .abort          (abort_in),
      .line_free_ns   (free_ns),
      .pre_until_ns   (pre_until_ns),
      .exp_due        (exp_due),
      .pre_withhold   ('0),
      .tx_slot        (tx_valid),
      .term_sent      (term_sent),
      .exp_valid      (exp_valid),
      .exp_ready      (exp_ready),
      .exp            (exp_word),
      .exp_edit       (exp_edit),
      .pre_valid      (pre_valid),
      .pre_ready      (pre_ready),
      .pre            (pre_word),
      .pre_edit       (pre_edit),
      .pre_len        (pre_len),
      .out_valid      (mac_valid),
      .out_ready      (mac_ready),
      .out            (mac_word),
      .out_edit       (mac_edit),
      .out_delim      (mac_delim),
      .mac_abort      (mac_abort),
      .pre_active     (pre_active),
      .pre_frag_end_ns(pre_frag_end_ns),
      .pre_fin_ns     (pre_fin_ns),
      .cut            (cut),
      .hold_start     (hold_start),
      .abandon        (abandon),
      .pre_end_valid  (pre_end_valid),
      .pre_end_cut    (pre_end_cut),
      .pre_sending    (pre_sending),
      .pre_begin      (pre_begin)
  );

  gft_mac_tx #(
      .AppendFcs(1'b0)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .port_cfg     (port_cfg),
      .in_valid     (mac_valid),
      .in_ready     (mac_ready),
      .in           (mac_word),
      .in_edit      (mac_edit),
      .in_delim     (mac_delim),
      .abort        (mac_abort),
      .withhold     (1'b0),
      .tx_data      (tx_data),
      .tx_ctrl      (tx_ctrl),
      .tx_valid     (tx_valid),
      .ts_valid     (ts_valid),
      .ts           (ts),
      .tx_start     (tx_start),
      .tx_withheld  (),
      .tx_pre_start (),
      .tx_free_valid(free_valid),
      .tx_free_ns   (free_ns),
      .exp_end_valid(exp_end_valid),
      .exp_end_cut  (exp_end_cut),
      .term_sent    (term_sent),
      .cont_sent    (frag_sent)
  );

  // Reference CRC-32, bit at a time
  function automatic logic [31:0] crc32_ref(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  class frame_c;
    byte unsigned bytes[$];
    int unsigned id;
    logic [ClassW-1:0] tc;
    int unsigned ends[$];
    bit cut;
    bit abandoned;
    bit lost;
    // MIN_FRAG in bytes when the frame's first word was taken
    int unsigned min;
  endclass

  int unsigned min_bytes;
  assign min_bytes = 64 * (int'(min_code) + 1);

  int unsigned frame_ids = 0;

  function automatic frame_c make_frame(int unsigned length);
    frame_c f = new();
    for (int unsigned i = 0; i < length; i++) f.bytes.push_back(8'($urandom));
    f.id = frame_ids++;
    f.tc = '0;
    return f;
  endfunction

  // Sources: one frame stream per context, frame bytes without the FCS
  frame_c exp_send_q[$];
  frame_c pre_send_q[$];
  frame_c exp_expect_q[$];
  frame_c pre_expect_q[$];
  frame_c exp_current;
  frame_c pre_current;
  int unsigned exp_pos;
  int unsigned pre_pos;
  int unsigned exp_gap_pct = 80;
  int unsigned pre_gap_pct = 20;

  function automatic gft_word_t word_of(frame_c f, int unsigned pos);
    gft_word_t   w;
    int unsigned left;
    left = f.bytes.size() - pos;
    w = '0;
    w.sof = pos == 0;
    w.eof = left <= 4;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (lane < left) begin
        w.keep[lane] = 1'b1;
        w.data[8*lane+:8] = f.bytes[pos+lane];
      end else begin
        w.data[8*lane+:8] = 8'($urandom);
      end
    end
    w.err = RxOk;
    return w;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      exp_valid <= 1'b0;
      exp_current = null;
    end else begin
      if (exp_valid && exp_ready) begin
        exp_pos += 4;
        if (exp_pos >= exp_current.bytes.size()) exp_current = null;
      end
      if (!(exp_valid && !exp_ready)) begin
        exp_valid <= 1'b0;
        if (exp_current == null && exp_send_q.size() != 0 && $urandom_range(
                99
            ) >= exp_gap_pct) begin
          exp_current = exp_send_q.pop_front();
          exp_pos = 0;
          exp_expect_q.push_back(exp_current);
        end
        if (exp_current != null) begin
          exp_word  <= word_of(exp_current, exp_pos);
          exp_edit  <= (exp_pos == 0) ? '0 : gft_edit_t'({$urandom, $urandom, $urandom, $urandom});
          exp_valid <= 1'b1;
        end
      end
    end
  end

  // Close a frame that the merge sublayer has ended while it is still being
  // sent, at its next word, as the egress reader does. Ends come in frame
  // order, so an end beyond the frames that have left belongs to it.
  int unsigned pre_src_left = 0;
  int unsigned pre_src_ends = 0;
  int unsigned pre_src_closed = 0;
  bit pre_stall = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || soft_reset) pre_src_ends = 0;
    else if (pre_end_valid) pre_src_ends++;
  end

  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      pre_valid <= 1'b0;
      pre_current = null;
      pre_src_left = 0;
    end else begin
      if (pre_valid && pre_ready) begin
        pre_pos += 4;
        if (pre_word.eof) begin
          pre_src_left++;
          pre_current = null;
        end
      end
      if (!(pre_valid && !pre_ready)) begin
        pre_valid <= 1'b0;
        if (!pre_stall && pre_current == null && pre_send_q.size() != 0 && $urandom_range(
                99
            ) >= pre_gap_pct) begin
          pre_current = pre_send_q.pop_front();
          pre_pos = 0;
          pre_expect_q.push_back(pre_current);
        end
        if (pre_current != null && !pre_stall) begin
          pre_word  <= word_of(pre_current, pre_pos);
          pre_edit  <= '{tc: pre_current.tc, default: '0};
          pre_len   <= LenW'(pre_current.bytes.size());
          pre_valid <= 1'b1;
          if (pre_pos != 0 && pre_src_ends > pre_src_left) begin
            pre_word <= '{sof: 1'b0, eof: 1'b1, keep: 4'b1111, data: '0, bad: 1'b1, err: RxOk};
            pre_src_closed++;
          end
        end
      end
    end
  end

  // Express words inside the merge sublayer: taken at the input, not yet
  // passed on, and one FCS word more for each frame
  int exp_inside = 0;
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      exp_inside <= 0;
    end else begin
      exp_inside <= exp_inside + ((exp_valid && exp_ready) ? (exp_word.eof ? 2 : 1) : 0) -
          ((mac_valid && mac_ready && mac_delim == Sfd) ? 1 : 0);
    end
  end

  // Split model: where each preemptable frame must end its mPackets, from the
  // words taken and whether an express frame waited or hold was set then
  frame_c model_frame;
  int unsigned model_taken;
  int unsigned model_start;
  int unsigned model_header;
  bit model_in_packet = 1'b0;
  bit model_draining = 1'b0;
  int unsigned model_cuts = 0;
  int unsigned model_abandons = 0;
  // A frame whose words are all taken and whose last word the MAC has not
  // taken yet, which an abort still cuts at the MAC
  frame_c model_tail = null;

  always @(posedge clk) begin
    bit stop;
    int unsigned bytes;
    if (!rst_n || soft_reset) begin
      model_frame = null;
      model_tail = null;
      model_in_packet = 1'b0;
      model_draining = 1'b0;
    end else begin
      stop = exp_valid || exp_inside != 0 || hold;
      if (pre_valid && pre_ready) begin
        bytes = $countones(pre_word.keep);
        if (model_draining) begin
          if (pre_word.eof) model_draining = 1'b0;
        end else begin
          if (pre_word.sof) begin
            model_frame = pre_current;
            model_frame.min = min_bytes;
            model_taken = 0;
            model_start = 0;
            model_header = 0;
            model_in_packet = 1'b1;
          end else if (!model_in_packet) begin
            model_start = model_taken;
            model_header = 1;
            model_in_packet = 1'b1;
          end
          model_taken += bytes;
          if (pre_word.eof) begin
            model_in_packet = 1'b0;
            model_tail = model_frame;
            model_frame = null;
          end else if (stop && model_header + model_taken - model_start + 4 >= model_frame.min &&
                       1 + model_frame.bytes.size() - model_taken + 4 >= model_frame.min) begin
            model_frame.ends.push_back(model_taken);
            model_in_packet = 1'b0;
          end
        end
      end

      if (mac_valid && mac_ready && mac_word.eof && mac_delim != Sfd) model_tail = null;

      // An abort ends the mPacket on the way, or abandons a suspended frame
      if (abort_in[1] && model_frame == null && model_tail != null) begin
        model_tail.cut = 1'b1;
        model_cuts++;
        model_tail = null;
      end else if (abort_in[1] && model_frame != null) begin
        if (model_in_packet) begin
          model_frame.cut = 1'b1;
          model_cuts++;
        end else begin
          model_frame.abandoned = 1'b1;
          model_abandons++;
        end
        model_frame = null;
        model_in_packet = 1'b0;
        model_draining = 1'b1;
      end
    end
  end

  // The MAC reports a Start only for express frames, and pre_active drops
  // between two preemptable frames
  bit start_flagged = 1'b0;
  bit pre_active_q = 1'b0;
  int unsigned pre_active_falls = 0;
  int unsigned start_checks = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (pre_active_q && !pre_active) pre_active_falls++;
      pre_active_q <= pre_active;
    end
  end

  // Wire decoder
  typedef enum {
    DecIdle,
    DecPreamble,
    DecData
  } dec_state_e;
  dec_state_e dec = DecIdle;
  byte unsigned dec_bytes[$];
  byte unsigned dec_delim;
  bit dec_open = 1'b0;
  int unsigned dec_number = 0;
  int unsigned dec_count = 0;
  int unsigned dec_offset = 0;
  byte unsigned dec_frame[$];
  int unsigned express_seen = 0;
  int unsigned preempt_seen = 0;
  int unsigned preempt_whole = 0;
  int unsigned split_seen = 0;
  int unsigned continuations_seen = 0;
  int unsigned errors_seen = 0;
  int unsigned cut_seen = 0;
  int unsigned abandon_seen = 0;
  int unsigned abandon_expected = 0;
  int unsigned express_aborts = 0;
  bit express_cut_expected = 1'b0;
  int unsigned pre_starts = 0;
  int unsigned pre_begins = 0;
  int unsigned express_at_pre_start = 0;

  // Count the starts and resumes announced to the scheduler
  always @(posedge clk) if (rst_n && !soft_reset && pre_begin) pre_begins++;
  bit last_final = 1'b0;

  // Latest last byte reported while each preemptable mPacket is on the
  // wire, up to the MAC's take of its last word. The figure is registered,
  // so it is paired with the pipeline state of the cycle before.
  typedef struct {
    logic [31:0] t;
    logic [31:0] fin;
    bit single;
  } fin_sample_t;
  fin_sample_t fin_samples[$];
  bit fin_single_q = 1'b0;
  bit fin_last_taken = 1'b0;
  int unsigned fin_checks = 0;
  int unsigned fin_near_checks = 0;
  int fin_over_min = 1_000_000;
  int fin_over_max = -1_000_000;
  logic [31:0] last_byte_end = '0;

  // The scheduler ends an mPacket this far ahead of its close, one cycle
  // after it registers the figure, and an mPacket that ends this far ahead
  // of its close is never ended
  localparam int AbortLeadNs = 200;
  localparam int FitMarginNs = 25;

  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      fin_single_q <= 1'b0;
    end else begin
      fin_single_q <= int'(dut.stage_ends) + int'(dut.frag_valid && dut.frag_word.eof) +
          int'(dut.frag_in_packet) <= 1 && !dut.stop;
    end
  end
  int unsigned reset_at_terminate = 0;
  logic [31:0] pre_end_ns = '0;

  // End of the latest wire word of a preemptable mPacket (Start, preamble,
  // data or Error) while a late swap is judged
  bit swap_watch = 1'b0;
  bit start_abort_ok = 1'b0;
  int unsigned start_errors = 0;
  bit pre_wire_any = 1'b0;
  logic [31:0] pre_wire_last = '0;

  function automatic void note_pre_word(logic [31:0] at_ns);
    if (!swap_watch) return;
    pre_wire_any  = 1'b1;
    pre_wire_last = at_ns + 32'd32;
  endfunction

  function automatic bit is_start(byte unsigned d);
    foreach (StartCode[i]) if (StartCode[i] == d) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_cont(byte unsigned d);
    foreach (ContCode[i]) if (ContCode[i] == d) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned number_of(byte unsigned d);
    for (int i = 0; i < 4; i++) if (StartCode[i] == d || ContCode[i] == d) return i;
    return 0;
  endfunction

  // Drop the preemptable frame at the head of the expected list when the
  // test cut or abandoned it
  task automatic close_stranded(input string why);
    frame_c f;
    if (!dec_open) return;
    dec_open = 1'b0;
    if (pre_expect_q.size() == 0) begin
      check(1'b0, {"stranded reassembly with nothing expected: ", why});
      return;
    end
    f = pre_expect_q.pop_front();
    check(f.cut || f.abandoned || f.lost, $sformatf("frame %0d left unfinished (%s)", f.id, why));
    if (f.abandoned) abandon_seen++;
    // A frame ended after its first mPacket went whole counts as abandoned
    if (!f.lost) abandon_expected++;
  endtask

  // A frame ended before its first mPacket reached the wire leaves nothing
  // there. Skip such frames at the head of the expected list when a new
  // first mPacket does not match them.
  int unsigned withdrawn_seen = 0;
  int unsigned near_close_unsent = 0;

  function automatic bit prefix_of(byte unsigned seen[$], byte unsigned bytes[$]);
    if (seen.size() > bytes.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != bytes[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic skip_withdrawn(byte unsigned seen[$]);
    while (!dec_open && pre_expect_q.size() > 1 &&
           (pre_expect_q[0].cut || pre_expect_q[0].abandoned) &&
           !prefix_of(seen, pre_expect_q[0].bytes)) begin
      void'(pre_expect_q.pop_front());
      withdrawn_seen++;
    end
  endtask

  // MIN_FRAG of the frame at the head of the expected list
  function automatic int unsigned open_min();
    if (pre_expect_q.size() != 0 && pre_expect_q[0].min != 0) return pre_expect_q[0].min;
    return min_bytes;
  endfunction

  task automatic end_mpacket(bit aborted);
    byte unsigned body[$];
    logic [31:0] check_value;
    logic [31:0] crc;
    bit final_packet;
    frame_c f;
    int unsigned size;

    size = dec_bytes.size();

    // An Error word ends an mPacket of a frame that was cut
    if (aborted) begin
      errors_seen++;
      if (soft_reset) return;
      if (dec_delim == Sfd) begin
        check(express_cut_expected || soft_reset, "express frame ended by an Error word");
        express_aborts++;
        express_cut_expected = 1'b0;
        if (exp_expect_q.size() != 0) void'(exp_expect_q.pop_front());
      end else begin
        if (is_start(dec_delim)) begin
          close_stranded("cut start");
          skip_withdrawn(dec_bytes);
          check(number_of(dec_delim) == dec_number, $sformatf(
                "frame number %0d, expected %0d", number_of(dec_delim), dec_number));
          dec_number = (number_of(dec_delim) + 1) % 4;
          if (pre_expect_q.size() != 0) begin
            f = pre_expect_q.pop_front();
            check(f.cut || f.lost, $sformatf("frame %0d cut in its first mPacket", f.id));
          end
        end else begin
          if (pre_expect_q.size() != 0) begin
            check(pre_expect_q[0].cut || pre_expect_q[0].lost, $sformatf(
                  "frame %0d cut in a continuation", pre_expect_q[0].id));
          end
          dec_open = 1'b1;
          close_stranded("cut continuation");
        end
        cut_seen++;
      end
      return;
    end

    check(size >= 5, "mPacket holds a check value");
    if (size < 5) return;
    body = dec_bytes[0:size-5];
    check_value = {dec_bytes[size-1], dec_bytes[size-2], dec_bytes[size-3], dec_bytes[size-4]};
    crc = crc32_ref(body);

    // Express frame
    if (dec_delim == Sfd) begin
      express_seen++;
      check(check_value == crc, "express FCS");
      if (exp_expect_q.size() == 0) begin
        check(1'b0, "express frame with nothing sent");
        return;
      end
      f = exp_expect_q.pop_front();
      check(body == f.bytes, $sformatf("express frame %0d bytes", f.id));
      return;
    end

    check(check_value == crc || check_value == (crc ^ MaskXor), "mPacket check value");
    final_packet = check_value == crc;
    last_final = final_packet;

    if (is_start(dec_delim)) begin
      // A new frame: an open reassembly must have been abandoned
      close_stranded("new start");
      skip_withdrawn(body);
      preempt_seen++;
      check(number_of(dec_delim) == dec_number, $sformatf(
            "frame number %0d, expected %0d", number_of(dec_delim), dec_number));
      dec_number = (number_of(dec_delim) + 1) % 4;
      dec_open   = 1'b1;
      dec_count  = 0;
      dec_offset = 0;
      dec_frame  = body;
    end else if (is_cont(dec_delim)) begin
      continuations_seen++;
      check(dec_open, "continuation with no frame open");
      if (!dec_open) return;
      check(number_of(dec_delim) == (dec_number + 3) % 4, "continuation frame number");
      check(body.size() >= 1 && body[0] == StartCode[dec_count], $sformatf(
            "fragment count byte %h, expected %h", body[0], StartCode[dec_count]));
      dec_count = (dec_count + 1) % 4;
      check(size >= open_min(), $sformatf("continuation of %0d bytes under %0d", size, open_min()));
      body.delete(0);
      dec_frame = {dec_frame, body};
    end else begin
      check(1'b0, $sformatf("unknown delimiter %h", dec_delim));
      return;
    end

    if (pre_expect_q.size() == 0) begin
      check(1'b0, "preemptable mPacket with nothing sent");
      return;
    end
    f = pre_expect_q[0];

    if (!final_packet) begin
      // A non-final mPacket ends where the split model says
      split_seen++;
      check(size >= f.min, $sformatf("fragment of %0d bytes under %0d", size, f.min));
      check(dec_frame.size() % 4 == 0, "fragment ends after a multiple of four bytes");
      check(1 + f.bytes.size() - dec_frame.size() + 4 >= f.min,
            "remainder reaches the minimum");
      if (f.ends.size() != 0) begin
        check(f.ends[0] == dec_frame.size(), $sformatf(
              "frame %0d split after %0d bytes, expected %0d", f.id, dec_frame.size(), f.ends[0]));
        void'(f.ends.pop_front());
      end else begin
        check(1'b0, $sformatf("frame %0d split after %0d bytes unexpectedly", f.id, dec_frame.size()
              ));
      end
    end else begin
      void'(pre_expect_q.pop_front());
      dec_open = 1'b0;
      preempt_whole++;
      check(dec_frame == f.bytes, $sformatf("frame %0d reassembled bytes", f.id));
      check(f.ends.size() == 0, $sformatf("frame %0d missed a split", f.id));
      check(!f.cut && !f.abandoned, $sformatf("frame %0d completed after its abort", f.id));
    end
  endtask

  // Hold timing: the last preemptable mPacket ends within (2 x MIN_FRAG + 32)
  // x 8 ns of the hold, and none starts after that until the release
  longint unsigned hold_since = 0;
  bit hold_seen = 1'b0;
  int unsigned hold_checks = 0;
  int unsigned hold_rises = 0;
  bit in_preempt = 1'b0;

  function automatic longint unsigned hold_limit_cycles();
    return ((2 * min_bytes + 32) * 8 * 2 + 24) / 25;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_seen <= 1'b0;
    end else begin
      if (hold && !hold_seen) begin
        hold_since <= cycle;
        hold_rises++;
      end
      hold_seen <= hold;
    end
  end

  // Express start against the reported fragment end
  logic [31:0] frag_end_bound;
  logic [31:0] start_ns;
  bit frag_end_armed = 1'b0;
  int unsigned frag_end_checks = 0;

  always @(posedge clk) begin
    if (rst_n && !soft_reset) begin
      if (!frag_end_armed && exp_valid && exp_word.sof && in_preempt && dec == DecData) begin
        frag_end_bound <= pre_frag_end_ns;
        frag_end_armed <= 1'b1;
      end
    end else begin
      frag_end_armed <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      fin_samples.delete();
    end else if (dec == DecData && in_preempt && !fin_last_taken) begin
      fin_sample_t e;
      e.t = now.lin[31:0];
      e.fin = pre_fin_ns;
      e.single = fin_single_q;
      fin_samples.push_back(e);
    end
    if (rst_n && mac_valid && mac_ready && mac_word.eof && mac_delim != Sfd) fin_last_taken = 1'b1;
    if (rst_n && tx_valid) begin
      unique case (dec)
        DecIdle: begin
          if (tx_ctrl == 4'b0001 && tx_data[7:0] == CodeStart) begin
            dec = DecPreamble;
            start_ns = now.lin[31:0];
            start_flagged = tx_start;
          end else begin
            check(tx_ctrl == 4'b1111 && (tx_data == {4{CodeIdle}} || tx_data == {4{CodeError}}),
                  "Idle between mPackets");
          end
        end
        DecPreamble: begin
          if (tx_ctrl == 4'b1111 && tx_data == {4{CodeError}}) begin
            // Only a soft reset or an abort ends an mPacket before its delimiter
            check(soft_reset || start_abort_ok, "Error word in place of the preamble");
            if (!soft_reset) start_errors++;
            errors_seen++;
            note_pre_word(now.lin[31:0]);
            dec = DecIdle;
          end else begin
            check(tx_ctrl == 4'b0000 && tx_data[23:0] == 24'h555555, "preamble");
            dec_delim = tx_data[31:24];
            if (dec_delim != Sfd) note_pre_word(now.lin[31:0]);
            dec_bytes.delete();
            fin_samples.delete();
            fin_last_taken = 1'b0;
            dec = DecData;
            start_checks++;
            check(start_flagged == (dec_delim == Sfd), $sformatf(
                  "tx_start %0d for delimiter %h", start_flagged, dec_delim));
            in_preempt = dec_delim != Sfd;
            if (in_preempt) begin
              pre_starts++;
              express_at_pre_start = express_seen;
            end
            if (in_preempt && hold && hold_seen && cycle - hold_since > hold_limit_cycles()) begin
              check(1'b0, "preemptable mPacket started long after the hold");
            end
            if (!in_preempt && frag_end_armed) begin
              frag_end_checks++;
              check($signed(start_ns - frag_end_bound) <= 0, $sformatf(
                    "express start %0d ns after the reported fragment end",
                    $signed(
                        start_ns - frag_end_bound
                    )
                    ));
              frag_end_armed <= 1'b0;
            end
          end
        end
        default: begin
          if (in_preempt) note_pre_word(now.lin[31:0]);
          for (int lane = 0; lane < 4; lane++) begin
            if (dec == DecData) begin
              if (!tx_ctrl[lane]) begin
                dec_bytes.push_back(tx_data[8*lane+:8]);
                last_byte_end = now.lin[31:0] + 32'(8 * (lane + 1));
              end else begin
                if (in_preempt && hold && hold_seen) begin
                  hold_checks++;
                  check(cycle - hold_since <= hold_limit_cycles(), $sformatf(
                        "preemptable mPacket ended %0d cycles after the hold, limit %0d",
                        cycle - hold_since,
                        hold_limit_cycles()
                        ));
                end
                if (in_preempt && tx_data[8*lane+:8] == CodeTerminate) pre_end_ns = now.lin[31:0];
                end_mpacket(tx_data[8*lane+:8] != CodeTerminate);
                // Every figure reported while the mPacket ran covers its
                // last byte, or lies beyond the reach of the abort lead
                if (in_preempt && tx_data[8*lane+:8] == CodeTerminate) begin
                  fin_checks++;
                  foreach (fin_samples[i]) begin
                    int over;
                    over = $signed(fin_samples[i].fin - last_byte_end);
                    check(over >= 0 || $signed(
                          fin_samples[i].fin - fin_samples[i].t - 32'(AbortLeadNs + 13)) >= 0,
                          $sformatf("mPacket ended %0d ns after its reported latest end", -over));
                    if (last_final && fin_samples[i].single && $signed(
                            last_byte_end - fin_samples[i].t - 32'(AbortLeadNs + 13 + FitMarginNs)
                        ) <= 0) begin
                      fin_near_checks++;
                      if (over < fin_over_min) fin_over_min = over;
                      if (over > fin_over_max) fin_over_max = over;
                      check(over <= FitMarginNs, $sformatf(
                            "reported latest end %0d ns after the last byte", over));
                    end
                  end
                end
                fin_samples.delete();
                dec = DecIdle;
              end
            end
          end
        end
      endcase
    end
  end

  // Preemptable frame ends reported by the merge sublayer
  int unsigned pre_good_ends = 0;
  int unsigned pre_cut_ends = 0;
  always @(posedge clk) begin
    if (rst_n && pre_end_valid) begin
      if (pre_end_cut) pre_cut_ends++;
      else pre_good_ends++;
    end
  end

  // Express frame ends reported by the MAC, outside soft resets
  int unsigned exp_good_ends = 0;
  int unsigned exp_cut_ends = 0;
  always @(posedge clk) begin
    if (rst_n && exp_end_valid) begin
      if (exp_end_cut) exp_cut_ends++;
      else exp_good_ends++;
    end
  end

  // Counter events against the decoder and the model
  int unsigned frag_sent_count = 0;
  int unsigned hold_start_count = 0;
  int unsigned abandon_count = 0;
  int unsigned cut_count = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      frag_sent_count += frag_sent;
      hold_start_count += hold_start;
      abandon_count += abandon;
      cut_count += cut[1];
    end
  end

  // A release next to a boundary: drop hold in the cycle before, in or after
  // the take of the word that completes an allowed boundary
  int release_offset = 0;
  int release_offset_list[6] = '{0, -1, 1, 0, 1, 0};
  bit release_armed = 1'b0;
  int unsigned releases_at_boundary = 0;

  always @(negedge clk) begin
    int unsigned after;
    if (release_armed && hold && model_frame != null && model_in_packet && pre_valid) begin
      after = model_taken + 4;
      if (model_header + after - model_start + 4 >= min_bytes + 4 * (release_offset < 0) &&
          1 + model_frame.bytes.size() - after + 4 >= min_bytes && !pre_word.eof) begin
        if (release_offset <= 0 && pre_ready) begin
          hold = 1'b0;
          release_armed = 1'b0;
          releases_at_boundary++;
        end else if (release_offset > 0 && pre_ready) begin
          @(negedge clk);
          hold = 1'b0;
          release_armed = 1'b0;
          releases_at_boundary++;
        end
      end
    end
  end

  // The scheduler's rule for the preemptable mPacket on the wire, judged
  // from the reported figure alone: end it once its gate is shut, or once
  // the close is within the abort lead and before the figure
  bit close_armed = 1'b0;
  bit byte_watch = 1'b0;
  bit close_fired = 1'b0;
  bit close_active_q = 1'b0;
  logic [31:0] close_fin_q = '0;
  logic [31:0] wire_last_end = '0;
  bit wire_any = 1'b0;

  always @(posedge clk) begin
    bit judge;
    if (!rst_n || soft_reset) begin
      close_abort <= 1'b0;
      close_fired = 1'b0;
      close_active_q <= 1'b0;
    end else begin
      judge = close_armed && pre_active && close_active_q && !close_fired &&
          ($signed(now.lin[31:0] - until_set) >= 0 ||
           ($signed(until_set - close_fin_q) < 0 &&
            $signed(until_set - now.lin[31:0] - 32'(AbortLeadNs)) < 0));
      close_abort <= judge;
      if (judge) close_fired = 1'b1;
      if (close_active_q && !pre_active) close_fired = 1'b0;
      close_fin_q <= pre_fin_ns;
      close_active_q <= pre_active;
    end
  end

  // End of the latest wire byte while a close is judged: a data lane, a
  // whole Start, preamble or Error word, but not a Terminate
  always @(posedge clk) begin
    logic [31:0] word_end;
    bit has_byte;
    if (rst_n && tx_valid && (close_armed || byte_watch)) begin
      has_byte = 1'b0;
      word_end = '0;
      if (tx_ctrl == 4'b1111 && tx_data == {4{CodeError}}) begin
        has_byte = 1'b1;
        word_end = now.lin[31:0] + 32'd32;
      end else if (tx_ctrl[0] && tx_data[7:0] == CodeStart) begin
        has_byte = 1'b1;
        word_end = now.lin[31:0] + 32'd32;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (!tx_ctrl[lane]) begin
            has_byte = 1'b1;
            word_end = now.lin[31:0] + 32'(8 * (lane + 1));
          end
        end
      end
      if (has_byte) begin
        wire_any = 1'b1;
        wire_last_end = word_end;
      end
    end
  end

  // Judge a late close of each preemptable mPacket. The expected end is the
  // Start plus the mPacket's wire time at the rate of the time base. The
  // mPacket is a whole frame, or the continuation of a frame split by a
  // hold. No byte may be on the wire after the close, and an mPacket that
  // ends 40 ns or more before it is never ended early.
  task automatic late_closes(int first_delta, int last_delta, int delta_step, int unsigned min_len,
                             int unsigned max_len, int unsigned min_cut);
    min_code = 2'd0;
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    begin
      int unsigned late_cut;
      int unsigned late_whole;
      int unsigned fit_whole;
      int unsigned cases;
      late_cut = 0;
      late_whole = 0;
      fit_whole = 0;
      cases = 0;
      for (int variant = 0; variant < 2; variant++) begin
        for (int delta = first_delta; delta <= last_delta; delta += delta_step) begin
          int unsigned length;
          int unsigned size;
          int unsigned starts;
          int unsigned cuts;
          longint unsigned end_ns;
          longint unsigned show_ns;
          logic [31:0] start_at;

          length = min_len + 4 * $urandom_range(0, (max_len - min_len) / 4) + (cases % 4);
          cases++;
          starts = pre_starts;
          queue_preempt(1, length, length);
          size = length + 4;
          if (variant == 1) begin
            // Split the frame early and resume it at once
            wait (model_frame != null && model_taken > 80);
            @(negedge clk);
            hold = 1'b1;
            wait (model_frame == null || !model_in_packet);
            check(model_frame != null, "late close: the frame was split");
            size = 1 + length - model_taken + 4;
            starts++;
            @(negedge clk);
            hold = 1'b0;
          end

          // Find the Start of the mPacket to judge
          wait (pre_starts == starts + 1);
          start_at = start_ns;
          end_ns   = longint'(start_at) + wire_ns_at_rate(8 * (8 + size));

          // Show the close 400 to 800 ns ahead
          show_ns  = end_ns - delta - $urandom_range(400, 800);
          while ($signed(32'(show_ns) - now.lin[31:0]) > 0) @(negedge clk);
          until_set = 32'(end_ns - delta);
          until_far = 1'b0;
          wire_any = 1'b0;
          cuts = model_cuts;
          close_armed = 1'b1;

          // Judge until the line is quiet past the close
          wait (!pre_active && dec == DecIdle);
          while ($signed(until_set + 32'd200 - now.lin[31:0]) > 0) @(negedge clk);
          close_armed = 1'b0;
          until_far   = 1'b1;
          check(!wire_any || $signed(until_set - wire_last_end) >= 0, $sformatf(
                "late close, end %0d ns past it: a byte until %0d ns after the close",
                delta,
                $signed(
                    wire_last_end - until_set
                )
                ));
          if (model_cuts != cuts) begin
            late_cut++;
          end else if (delta > 0) begin
            late_whole++;
          end else begin
            fit_whole++;
          end
          if (delta <= -40) begin
            check(model_cuts == cuts, $sformatf(
                  "late close: an mPacket ending %0d ns before the close was ended early", -delta));
          end
          wait_drained(50_000);
        end
      end
      $display(
          "tb_mms_tx: %0d late closes, %0d ended early, %0d whole past it, %0d whole before it",
          cases, late_cut, late_whole, fit_whole);
      check(late_cut >= min_cut, $sformatf("late close: %0d mPackets ended early", late_cut));
    end
  endtask

  // A late swap ends a preemptable frame while one of its mPackets waits in
  // the merge sublayer behind an express frame that took the line first. The
  // mPacket is the frame's first, or a continuation resumed after a hold.
  // The close is shown 150 ns ahead with the abort, during the express frame,
  // so no byte of the waiting mPacket may reach the wire. The frame is
  // reported cut, and a frame number that never reached the wire is used by
  // the next frame.
  task automatic ended_behind_express(bit continuation, int unsigned express_len);
    int unsigned cut_ends;
    int unsigned starts;
    int unsigned withdrawn;
    int unsigned abandons;
    min_code = 2'd0;
    exp_gap_pct = 0;
    pre_gap_pct = 0;
    cut_ends = pre_cut_ends;
    queue_preempt(1, 1000, 1518);
    if (continuation) begin
      wait (model_frame != null && model_taken > 200);
      @(negedge clk);
      hold = 1'b1;
      wait (model_frame == null || !model_in_packet);
      check(model_frame != null, "ended behind express: the frame was split");
      repeat (150) @(negedge clk);
      hold = 1'b0;
    end
    starts = pre_starts;

    // Queue the express frame as the merge sublayer takes the mPacket's first word
    #1;
    while (!pre_ready) begin
      @(negedge clk);
      #1;
    end
    exp_send_q.push_back(make_frame(express_len));
    wait (dec == DecData && !in_preempt);
    @(negedge clk);
    check(pre_starts == starts, "ended behind express: the express frame went first");

    until_set = now.lin[31:0] + 32'd150;
    until_far = 1'b0;
    pre_wire_any = 1'b0;
    swap_watch = 1'b1;
    abort = 2'b10;
    @(negedge clk);
    abort = 2'b00;
    repeat (express_len + 1000) @(negedge clk);
    swap_watch = 1'b0;
    until_far = 1'b1;
    check(!pre_wire_any || $signed(until_set - pre_wire_last) >= 0, $sformatf(
          "ended behind express (%s): a preemptable word until %0d ns after the close",
          continuation ? "continuation" : "first mPacket", $signed(pre_wire_last - until_set)));
    check(pre_cut_ends == cut_ends + 1, "ended behind express: the frame is reported cut");

    // The next frame follows with the next frame number on the wire. A
    // first mPacket left nothing there, and a continuation leaves its frame
    // abandoned.
    withdrawn = withdrawn_seen;
    abandons = abandon_expected;
    queue_preempt(1, 100, 300);
    wait_drained(100_000);
    if (continuation) begin
      check(abandon_expected == abandons + 1, "ended behind express: the remainder was abandoned");
    end else begin
      check(withdrawn_seen == withdrawn + 1, "ended behind express: nothing of the frame was sent");
    end
  endtask

  // A late swap ends a lone preemptable frame from 1 to 16 cycles after the
  // fragmenter takes its first word, around the MAC's Start of its first
  // mPacket, with the close 150 ns after the abort. No byte of the frame may
  // be on the wire after the close, and the frame is reported cut.
  task automatic ended_at_start(int unsigned delay);
    int unsigned cut_ends;
    min_code = 2'd0;
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    cut_ends = pre_cut_ends;
    queue_preempt(1, 200, 400);
    wait (dut.frag_valid && dut.frag_word.sof);
    @(negedge clk);
    repeat (delay) @(negedge clk);
    until_set = now.lin[31:0] + 32'd150;
    until_far = 1'b0;
    pre_wire_any = 1'b0;
    swap_watch = 1'b1;
    start_abort_ok = 1'b1;
    abort = 2'b10;
    @(negedge clk);
    abort = 2'b00;
    repeat (600) @(negedge clk);
    swap_watch = 1'b0;
    start_abort_ok = 1'b0;
    until_far = 1'b1;
    check(!pre_wire_any || $signed(until_set - pre_wire_last) >= 0, $sformatf(
          "ended %0d cycles after its first word: a preemptable word until %0d ns after the close",
          delay, $signed(pre_wire_last - until_set)));
    check(pre_cut_ends == cut_ends + 1, $sformatf(
          "ended %0d cycles after its first word: the frame is reported cut", delay));
    queue_preempt(1, 100, 300);
    wait_drained(100_000);
  endtask

  // A late swap has pulled the close of a lone preemptable frame in to lead
  // cycles after the cycle in which the merge sublayer takes its first word
  // on an idle line. The close is shown three cycles before the frame
  // arrives, and the early end comes three cycles after the first word
  // leaves the fragmenter, as soon as the scheduler can send it. No byte of
  // the frame may be on the wire after the close, and the frame is reported
  // cut, which hands it back for a resend. A frame of another class, whose
  // own gate stays open, is sent whole past the close.
  task automatic start_near_close(int unsigned lead, bit own_gate);
    int unsigned cut_ends;
    int unsigned good_ends;
    logic [31:0] take_ns;
    frame_c f;
    min_code = 2'd0;
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    cut_ends = pre_cut_ends;
    good_ends = pre_good_ends;
    wait (!pre_active && dec == DecIdle && u_mac.state == 0 && u_mac.gap_words == 0);
    @(negedge clk);

    // Show the close, then let the frame reach the idle line
    f = make_frame($urandom_range(400, 200));
    near_class = $urandom_range(6, 0);
    f.tc = own_gate ? ClassW'(near_class) : ClassW'((near_class + 1) % 7);
    until_set = now.lin[31:0] + 32'((25 * (lead + 4) + 1) / 2);
    until_far = 1'b0;
    wire_any = 1'b0;
    byte_watch = own_gate;
    start_abort_ok = 1'b1;
    repeat (3) @(negedge clk);
    pre_send_q.push_back(f);
    @(negedge clk);
    check(pre_valid && pre_ready && pre_word.sof, $sformatf(
          "close %0d cycles after the first word: the frame is taken on arrival", lead));
    take_ns = now.lin[31:0];

    // Send the early end of a frame whose own gate closes
    repeat (4) @(negedge clk);
    abort = {own_gate, 1'b0};
    @(negedge clk);
    abort = 2'b00;
    repeat (600) @(negedge clk);
    byte_watch = 1'b0;
    start_abort_ok = 1'b0;
    until_far = 1'b1;
    near_class = -1;
    if (own_gate) begin
      if (!wire_any) near_close_unsent++;
      check(!wire_any || $signed(until_set - wire_last_end) >= 0, $sformatf(
            "close %0d ns after the first word: a byte until %0d ns after the close",
            $signed(until_set - take_ns), $signed(wire_last_end - until_set)));
      check(pre_cut_ends == cut_ends + 1, $sformatf(
            "close %0d cycles after the first word: the frame is reported cut", lead));
    end else begin
      check(pre_cut_ends == cut_ends && pre_good_ends == good_ends + 1, $sformatf(
            "close of another class %0d cycles after the first word: the frame is sent whole",
            lead));
    end
    queue_preempt(1, 100, 300);
    wait_drained(100_000);
  endtask

  task automatic queue_express(int unsigned count, int unsigned min_len, int unsigned max_len);
    for (int unsigned n = 0; n < count; n++)
      exp_send_q.push_back(make_frame($urandom_range(max_len, min_len)));
  endtask

  task automatic queue_preempt(int unsigned count, int unsigned min_len, int unsigned max_len);
    for (int unsigned n = 0; n < count; n++)
      pre_send_q.push_back(make_frame($urandom_range(max_len, min_len)));
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned n = 0;
    while ((exp_send_q.size() != 0 || pre_send_q.size() != 0 || exp_expect_q.size() != 0 ||
            pre_expect_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (200) @(posedge clk);
    check(exp_send_q.size() == 0 && exp_expect_q.size() == 0, "every express frame left");
    check(pre_send_q.size() == 0 && pre_expect_q.size() == 0, $sformatf(
          "every preemptable frame left (%0d to send, %0d expected)",
          pre_send_q.size(),
          pre_expect_q.size()
          ));
  endtask

  // Mark every frame started and not yet seen whole as lost to a soft reset
  task automatic lose_started();
    foreach (exp_expect_q[i]) exp_expect_q[i].lost = 1'b1;
    foreach (pre_expect_q[i]) pre_expect_q[i].lost = 1'b1;
  endtask

  initial begin
    byte unsigned vector[$];
    void'($urandom(1111));
    now = '0;
    now.lin = 64'd3_000_000_000;
    exp_valid = 1'b0;
    exp_word = '0;
    exp_edit = '0;
    pre_valid = 1'b0;
    pre_word = '0;
    pre_edit = '0;
    pre_len = '0;

    // Check the reference CRC against the usual test vector
    for (int i = 0; i < 9; i++) vector.push_back(8'h31 + 8'(i));
    check(crc32_ref(vector) == 32'hcbf4_3926, "reference CRC");

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Express and preemptable traffic at every minimum fragment
    for (int code = 0; code < 4; code++) begin
      min_code = 2'(code);
      $display("tb_mms_tx: express over preemptable frames, MIN_FRAG %0d bytes", 64 * (code + 1));
      exp_gap_pct = 97;
      pre_gap_pct = 10;
      queue_preempt(40, 60, 1518);
      queue_preempt(10, 2 * min_bytes - 12, 2 * min_bytes);
      queue_express(60, 60, 200);
      wait_drained(1_500_000);
    end

    // Frames at the smallest splittable length and next to it, held from
    // their first words so that every allowed boundary is taken
    for (int code = 0; code < 4; code++) begin
      int unsigned edge_len[4];
      min_code = 2'(code);
      edge_len = '{
          2 * 64 * (code + 1) - 9,
          2 * 64 * (code + 1) - 10,
          2 * 64 * (code + 1) - 8,
          2 * 64 * (code + 1) - 5
      };
      $display("tb_mms_tx: smallest splittable frames, MIN_FRAG %0d bytes", 64 * (code + 1));
      pre_gap_pct = 0;
      for (int n = 0; n < 8; n++) begin
        pre_send_q.push_back(make_frame(edge_len[n%4]));
        wait (model_frame != null && model_taken >= 8);
        @(negedge clk);
        hold = 1'b1;
        repeat (400) @(negedge clk);
        hold = 1'b0;
        wait_drained(20_000);
      end
    end
    check(split_seen >= 30, $sformatf("splits so far: %0d", split_seen));

    // The 1,522-byte case: an express frame behind a long preemptable frame
    $display("tb_mms_tx: express frames behind 1,518-byte preemptable frames");
    min_code = 2'd0;
    exp_gap_pct = 99;
    queue_preempt(30, 1518, 1518);
    queue_express(30, 60, 60);
    wait_drained(1_000_000);

    // Hold windows with traffic, and releases next to a boundary
    foreach (release_offset_list[k]) begin
      release_offset = release_offset_list[k];
      min_code = 2'(k % 4);
      $display("tb_mms_tx: hold and release %0d words from a boundary, MIN_FRAG %0d bytes",
               release_offset, 64 * (k % 4 + 1));
      exp_gap_pct = 99;
      pre_gap_pct = 0;
      queue_preempt(12, 1000, 1518);
      queue_express(4, 60, 120);
      for (int n = 0; n < 6; n++) begin
        // A long hold window
        repeat ($urandom_range(300, 1500)) @(negedge clk);
        hold = 1'b1;
        repeat ($urandom_range(200, 800)) @(negedge clk);
        hold = 1'b0;

        // A short hold released as the mPacket reaches its first allowed boundary
        wait (model_frame != null && model_in_packet &&
              model_header + model_taken - model_start + 24 < min_bytes);
        @(negedge clk);
        hold = 1'b1;
        release_armed = 1'b1;
        for (int w = 0; w < 3000 && release_armed; w++) @(negedge clk);
        release_armed = 1'b0;
        hold = 1'b0;
      end
      wait_drained(1_000_000);
    end
    check(releases_at_boundary >= 20, $sformatf("releases at a boundary: %0d", releases_at_boundary
          ));

    // Abandon a held remainder, and cut an mPacket on the wire
    $display("tb_mms_tx: abandoned remainders and cut mPackets");
    min_code = 2'd0;
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    for (int n = 0; n < 10; n++) begin
      queue_preempt(1, 1200, 1518);
      queue_preempt(1, 100, 300);
      wait (model_frame != null && model_taken > 300);
      @(negedge clk);
      hold = 1'b1;
      wait (model_frame == null || !model_in_packet);
      repeat (100) @(negedge clk);
      abort = 2'b10;
      @(negedge clk);
      abort = 2'b00;
      repeat (200) @(negedge clk);
      hold = 1'b0;
      wait_drained(200_000);

      queue_preempt(1, 1200, 1518);
      wait (model_frame != null && model_taken > 100 + 40 * n);
      @(negedge clk);
      abort = 2'b10;
      @(negedge clk);
      abort = 2'b00;
      wait_drained(200_000);
    end
    check(model_abandons == 10 && model_cuts == 10, $sformatf(
          "aborts placed: %0d abandoned, %0d cut", model_abandons, model_cuts));

    // Resume a held remainder only when all of it ends before the gate's
    // close: P = now + 400 ns, W = (8 + 1 + bytes left + 4) x 8 ns, and the
    // remainder fits when P + W + 25 ns is at or before the close
    $display("tb_mms_tx: resume against the gate's close");
    min_code = 2'd0;
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    begin
      int unsigned fit_resumes;
      int unsigned late_held;
      fit_resumes = 0;
      late_held = 0;
      for (int n = 0; n < 12; n++) begin
        int unsigned rest;
        int unsigned need_ns;
        int unsigned starts;
        bit fits;
        queue_preempt(1, 1000, 1518);
        wait (model_frame != null && model_taken > 200 + 40 * n);
        @(negedge clk);
        hold = 1'b1;
        wait (model_frame == null || !model_in_packet);
        repeat (150) @(negedge clk);
        check(model_frame != null, $sformatf("resume case %0d: the frame was suspended", n));
        if (model_frame == null) begin
          hold = 1'b0;
          wait_drained(100_000);
          continue;
        end
        rest = model_frame.bytes.size() - model_taken;
        need_ns = 400 + (8 + 1 + rest + 4) * 8 + 25;
        fits = n % 2 == 0;
        until_set = now.lin[31:0] + (fits ? need_ns + 80 : need_ns - 40 - 20 * (n % 4));
        until_far = 1'b0;
        starts = pre_starts;
        // The check is registered, so let it see the close before the release
        repeat (2) @(negedge clk);
        hold = 1'b0;
        if (fits) begin
          wait_drained(100_000);
          fit_resumes++;
          check(pre_starts == starts + 1, $sformatf(
                "resume case %0d: the remainder resumed once (%0d Starts)", n, pre_starts - starts));
          check($signed(until_set - pre_end_ns) >= 0, $sformatf(
                "resume case %0d: continuation ended %0d ns after the close", n, $signed(
                pre_end_ns - until_set)));
        end else begin
          // Nothing resumes up to the close, which then abandons the remainder
          while ($signed(until_set - now.lin[31:0]) > 0) @(negedge clk);
          check(pre_starts == starts, $sformatf(
                "resume case %0d: a remainder that does not fit resumed", n));
          late_held++;
          abort = 2'b10;
          @(negedge clk);
          abort = 2'b00;
          until_far = 1'b1;
          queue_preempt(1, 100, 300);
          wait_drained(100_000);
        end
        until_far = 1'b1;
      end
      check(fit_resumes == 6 && late_held == 6, $sformatf(
            "resume cases: %0d resumed, %0d held to the close", fit_resumes, late_held));
    end

    // A late close of the preemptable mPacket on the wire, shown 400 to
    // 800 ns ahead, at ends from 60 ns before it to 300 ns after it in steps
    // of 3 ns and at every length modulo 4
    $display("tb_mms_tx: late close of the mPacket on the wire");
    late_closes(-60, 300, 3, 600, 680, 190);

    // The same at the largest rate offsets of the time base, with long
    // mPackets that end from 40 ns before the close to 20 ns after it
    foreach (rate_list[r]) begin
      rate_ppm = rate_list[r];
      $display("tb_mms_tx: late close of the mPacket on the wire at %0d ppm", rate_ppm);
      late_closes(-40, 20, 1, 1300, 1380, 30);
    end
    rate_ppm = 0;

    // Cut an express frame on the wire
    $display("tb_mms_tx: express frames cut on the wire");
    for (int n = 0; n < 5; n++) begin
      queue_express(1, 1000, 1500);
      wait (dec == DecData && !in_preempt && dec_bytes.size() > 100);
      @(negedge clk);
      express_cut_expected = 1'b1;
      abort = 2'b01;
      @(negedge clk);
      abort = 2'b00;
      wait_drained(100_000);
    end
    check(express_aborts == 5, $sformatf("express frames cut: %0d", express_aborts));

    // End a frame whose mPacket waits behind an express frame
    $display("tb_mms_tx: frames ended while an mPacket waits behind an express frame");
    for (int n = 0; n < 8; n++) ended_behind_express(n % 2 == 1, 100 + 150 * (n / 2));

    // End a lone frame around the Start of its first mPacket
    $display("tb_mms_tx: frames ended around the Start of their first mPacket");
    for (int delay = 0; delay < 16; delay++) ended_at_start(delay);
    $display("tb_mms_tx: %0d frames ended unsent, %0d ended by an Error word after their Start",
             withdrawn_seen, start_errors);

    // Start a lone frame on an idle line just before its close
    $display("tb_mms_tx: frames that reach an idle line 1 to 8 cycles before their close");
    for (int lead = 1; lead <= 8; lead++) begin
      start_near_close(lead, 1'b1);
      start_near_close(lead, 1'b0);
    end
    $display("tb_mms_tx: %0d of 8 frames near their close handed back unsent", near_close_unsent);

    // Soft reset in the middle of a fragment and of a held remainder
    $display("tb_mms_tx: soft reset mid-fragment");
    for (int n = 0; n < 6; n++) begin
      exp_gap_pct = 95;
      queue_preempt(3, 800, 1518);
      queue_express(3, 60, 100);
      repeat ($urandom_range(400, 3000)) @(negedge clk);
      if (n % 2 == 1) begin
        hold = 1'b1;
        repeat (600) @(negedge clk);
      end
      lose_started();
      soft_reset = 1'b1;
      exp_send_q.delete();
      pre_send_q.delete();
      repeat (20) @(negedge clk);
      soft_reset = 1'b0;
      hold = 1'b0;
      dec_number = 0;
      repeat (20) @(negedge clk);
      close_stranded("soft reset");
      while (pre_expect_q.size() != 0 && pre_expect_q[0].lost) void'(pre_expect_q.pop_front());
      while (exp_expect_q.size() != 0 && exp_expect_q[0].lost) void'(exp_expect_q.pop_front());
      queue_preempt(4, 200, 1518);
      queue_express(4, 60, 100);
      wait_drained(300_000);
    end

    // Soft reset in the Terminate slot of a continuation, which then ends
    // with an Error word and is not counted as sent
    $display("tb_mms_tx: soft reset at a continuation's Terminate");
    exp_gap_pct = 99;
    pre_gap_pct = 0;
    for (int n = 0; n < 4; n++) begin
      // The last word is full when the frame length is 3 modulo 4
      queue_preempt(1, 1003 + 4 * n, 1003 + 4 * n);
      wait (model_frame != null && model_taken > 300);
      @(negedge clk);
      hold = 1'b1;
      wait (model_frame == null || !model_in_packet);
      repeat (150) @(negedge clk);
      hold = 1'b0;
      wait (int'(u_mac.state) == 3 && u_mac.continuation);
      @(negedge clk);
      reset_at_terminate++;
      lose_started();
      soft_reset = 1'b1;
      repeat (20) @(negedge clk);
      soft_reset = 1'b0;
      dec_number = 0;
      repeat (20) @(negedge clk);
      close_stranded("soft reset");
      while (pre_expect_q.size() != 0 && pre_expect_q[0].lost) void'(pre_expect_q.pop_front());
      while (exp_expect_q.size() != 0 && exp_expect_q[0].lost) void'(exp_expect_q.pop_front());
      wait_drained(100_000);
    end

    // An mPacket that runs dry on the wire ends its frame. An express frame
    // arrives after the Error word, so that the mPacket would otherwise end
    // at its next allowed boundary and the frame go on with a continuation.
    $display("tb_mms_tx: preemptable mPackets that run dry");
    min_code = 2'd0;
    exp_gap_pct = 0;
    pre_gap_pct = 0;
    begin
      int unsigned errors_before;
      int unsigned continuations_before;
      int unsigned cuts_before;
      errors_before = errors_seen;
      continuations_before = continuations_seen;
      cuts_before = cut_count;
      for (int n = 0; n < 6; n++) begin
        queue_preempt(1, 1000, 1518);
        wait (model_frame != null && model_taken > 100 + 8 * n);
        @(negedge clk);
        pre_stall = 1'b1;
        model_frame.cut = 1'b1;
        model_cuts++;
        model_frame = null;
        model_in_packet = 1'b0;
        model_draining = 1'b1;
        repeat (40) @(negedge clk);
        queue_express(1, 60, 120);
        repeat (40) @(negedge clk);
        pre_stall = 1'b0;
        wait_drained(100_000);
      end
      check(errors_seen == errors_before + 6, $sformatf(
            "%0d Error words for 6 mPackets that ran dry", errors_seen - errors_before));
      check(continuations_seen == continuations_before, $sformatf(
            "%0d continuations after mPackets that ran dry", continuations_seen - continuations_before
            ));
      check(cut_count == cuts_before + 6, $sformatf(
            "%0d frames reported cut for 6 mPackets that ran dry", cut_count - cuts_before));
    end

    // A write of MIN_FRAG while a frame is suspended applies to later frames.
    // The continuation keeps the minimum its frame started with, which the
    // split model and the decoder take from the frame.
    $display("tb_mms_tx: MIN_FRAG written while a frame is suspended");
    exp_gap_pct = 0;
    pre_gap_pct = 0;
    begin
      int unsigned splits_before;
      splits_before = split_seen;
      for (int n = 0; n < 8; n++) begin
        min_code = (n % 2 == 0) ? 2'd0 : 2'd3;
        queue_preempt(1, 1400, 1518);
        wait (model_frame != null && model_taken > 600);
        @(negedge clk);
        hold = 1'b1;
        wait (model_frame == null || !model_in_packet);
        repeat (50) @(negedge clk);
        min_code = (n % 2 == 0) ? 2'd3 : 2'd0;
        repeat (50) @(negedge clk);
        hold = 1'b0;
        // An express frame during the continuation splits it again
        wait (model_frame != null && model_in_packet);
        queue_express(1, 60, 100);
        wait_drained(100_000);
      end
      $display("tb_mms_tx: %0d splits around MIN_FRAG writes", split_seen - splits_before);
      check(split_seen >= splits_before + 16, $sformatf(
            "%0d splits around MIN_FRAG writes", split_seen - splits_before));
      min_code = 2'd0;
    end

    // A suspended frame does not resume while an express frame is picked and
    // has not started, even before any word of it has arrived
    $display("tb_mms_tx: express frames picked ahead of a resume");
    exp_gap_pct = 0;
    pre_gap_pct = 0;
    begin
      int unsigned held_back;
      held_back = 0;
      for (int n = 0; n < 8; n++) begin
        int unsigned starts;
        queue_preempt(1, 1000, 1518);
        wait (model_frame != null && model_taken > 200 + 40 * n);
        @(negedge clk);
        hold = 1'b1;
        wait (model_frame == null || !model_in_packet);
        repeat (100) @(negedge clk);
        exp_due = 1'b1;
        starts = pre_starts;
        hold = 1'b0;
        repeat (300) @(negedge clk);
        check(pre_starts == starts, $sformatf(
              "case %0d: a suspended frame resumed while an express frame was picked", n));
        if (pre_starts == starts) held_back++;
        // The picked frame arrives and starts, and the continuation follows
        queue_express(1, 60, 100);
        @(posedge tx_start);
        @(negedge clk);
        exp_due = 1'b0;
        wait_drained(100_000);
        check(pre_starts == starts + 1, $sformatf(
              "case %0d: %0d preemptable Starts after the express frame", n, pre_starts - starts));
      end
      $display("tb_mms_tx: %0d of 8 suspended frames held back behind a picked express frame",
               held_back);
      check(held_back == 8, $sformatf("%0d of 8 suspended frames held back", held_back));
    end

    // A new frame does not start while an express frame is picked and has
    // not started either. The frames of 420 to 500 bytes have no allowed
    // boundary at MIN_FRAG 256, so a first mPacket that began here would
    // keep the express frame waiting for all of it.
    $display("tb_mms_tx: express frames picked ahead of a first mPacket");
    min_code = 2'd3;
    exp_gap_pct = 0;
    pre_gap_pct = 0;
    begin
      int unsigned held_back;
      held_back = 0;
      for (int n = 0; n < 8; n++) begin
        int unsigned starts;
        int unsigned begins;
        int unsigned express_before;
        exp_due = 1'b1;
        starts = pre_starts;
        begins = pre_begins;
        express_before = express_seen;
        queue_preempt(1, 420, 500);
        repeat (300 + 20 * n) @(negedge clk);
        check(pre_starts == starts && pre_begins == begins, $sformatf(
              "case %0d: a first mPacket began while an express frame was picked (%0d begins)", n,
              pre_begins - begins));
        if (pre_starts == starts && pre_begins == begins) held_back++;

        // Start the picked frame, and the preemptable frame follows it
        queue_express(1, 60, 100);
        @(posedge tx_start);
        @(negedge clk);
        exp_due = 1'b0;
        wait_drained(100_000);
        check(express_seen == express_before + 1 && pre_starts == starts + 1, $sformatf(
              "case %0d: %0d express frames and %0d preemptable Starts after the wait", n,
              express_seen - express_before, pre_starts - starts));
        check(express_at_pre_start == express_before + 1, $sformatf(
              "case %0d: the preemptable frame started behind %0d express frames, expected 1", n,
              express_at_pre_start - express_before));
      end
      $display("tb_mms_tx: %0d of 8 new frames held back behind a picked express frame",
               held_back);
      check(held_back == 8, $sformatf("%0d of 8 new frames held back", held_back));
      min_code = 2'd0;
    end

    // Events against what the decoder saw
    check(frag_sent_count == continuations_seen, $sformatf(
          "fragments sent %0d, continuations seen %0d", frag_sent_count, continuations_seen));
    check(hold_start_count == hold_rises, $sformatf(
          "holds %0d, hold rises %0d", hold_start_count, hold_rises));
    check(abandon_count == abandon_expected, $sformatf(
          "abandoned %0d, expected %0d", abandon_count, abandon_expected));
    check(cut_count == model_cuts, $sformatf("cut %0d, expected %0d", cut_count, model_cuts));
    check(abandon_seen == model_abandons, "abandoned remainders seen on the wire");
    check(pre_active_falls >= preempt_seen, $sformatf(
          "pre_active fell %0d times for %0d preemptable frames", pre_active_falls, preempt_seen));
    check(start_checks >= express_seen + preempt_seen, "Start reports checked");
    check(exp_good_ends == express_seen && exp_cut_ends == express_aborts, $sformatf(
          "MAC reports %0d whole and %0d cut express frames, the wire shows %0d and %0d",
          exp_good_ends,
          exp_cut_ends,
          express_seen,
          express_aborts
          ));
    // A frame whose Terminate a soft reset replaced is the frame being sent,
    // so no end is reported for it
    check(pre_good_ends == preempt_whole && pre_cut_ends == model_cuts + model_abandons, $sformatf(
          "merge sublayer reports %0d whole and %0d cut preemptable frames, expected %0d and %0d",
          pre_good_ends,
          pre_cut_ends,
          preempt_whole,
          model_cuts + model_abandons
          ));
    check(reset_at_terminate == 4, $sformatf("soft resets at a Terminate: %0d", reset_at_terminate));
    check(split_seen >= 200, $sformatf("mPackets split: %0d", split_seen));
    check(hold_checks >= 40, $sformatf("hold ends checked: %0d", hold_checks));
    check(frag_end_checks >= 50, $sformatf("fragment end bounds checked: %0d", frag_end_checks));
    $display(
        "tb_mms_tx: latest ends checked on %0d mPackets, %0d near their end %0d to %0d ns late",
        fin_checks, fin_near_checks, fin_over_min, fin_over_max);
    check(fin_checks >= 100 && fin_near_checks >= 1000, $sformatf(
          "latest ends checked: %0d mPackets, %0d figures near the end", fin_checks, fin_near_checks
          ));

    $display("tb_mms_tx: %0d express, %0d preemptable frames, %0d splits, %0d continuations",
             express_seen, preempt_seen, split_seen, continuations_seen);
    $display("tb_mms_tx: %0d preemptable frames closed by the source after their end",
             pre_src_closed);
    $display("tb_mms_tx: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mms_tx: %0d checks failed", failed);
    $finish;
  end

endmodule
