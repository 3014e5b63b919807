// Transmit MAC unit test

module tb_mac_tx;
  import gft_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_mac_tx: watchdog expired");
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tb_mac_tx: error at cycle %0d: %s", cycle, what);
    end
  endtask

  // Time base: 12.5 ns a cycle, starting just before a second boundary
  gft_now_t now;
  always @(posedge clk) begin
    logic [4:0] step;
    cycle <= cycle + 1;
    step = cycle[0] ? 5'd13 : 5'd12;
    now.lin <= now.lin + 64'(step);
    if (now.ptp.ns + 30'(step) >= 30'd1_000_000_000) begin
      now.ptp.ns  <= now.ptp.ns + 30'(step) - 30'd1_000_000_000;
      now.ptp.sec <= now.ptp.sec + 1;
    end else begin
      now.ptp.ns <= now.ptp.ns + 30'(step);
    end
  end

  // Designs under test: the MAC alone, and the merge sublayer ahead of a MAC
  gft_port_cfg_t port_cfg;
  logic in_valid;
  gft_word_t in_word;
  gft_edit_t in_edit;
  logic ready_a;
  logic ready_b;
  logic [31:0] tx_data_a;
  logic [3:0] tx_ctrl_a;
  logic tx_valid_a;
  logic ts_valid_a;
  gft_ts_entry_t ts_a;
  logic tx_start_a;
  logic free_valid_a;
  logic [31:0] free_ns_a;
  logic [31:0] tx_data_b;
  logic [3:0] tx_ctrl_b;
  logic tx_valid_b;
  logic ts_valid_b;
  gft_ts_entry_t ts_b;
  logic tx_start_b;
  logic free_valid_b;
  logic [31:0] free_ns_b;
  logic end_valid_a;
  logic end_cut_a;
  logic end_valid_b;
  logic end_cut_b;
  int unsigned good_ends = 0;
  int unsigned cut_ends = 0;

  gft_mac_tx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .port_cfg     (port_cfg),
      .in_valid     (in_valid),
      .in_ready     (ready_a),
      .in           (in_word),
      .in_edit      (in_edit),
      .in_delim     (DelimExpress),
      .abort        (1'b0),
      .withhold     (1'b0),
      .tx_data      (tx_data_a),
      .tx_ctrl      (tx_ctrl_a),
      .tx_valid     (tx_valid_a),
      .ts_valid     (ts_valid_a),
      .ts           (ts_a),
      .tx_start     (tx_start_a),
      .tx_withheld  (),
      .tx_pre_start (),
      .tx_free_valid(free_valid_a),
      .tx_free_ns   (free_ns_a),
      .exp_end_valid(end_valid_a),
      .exp_end_cut  (end_cut_a),
      .term_sent    (),
      .cont_sent    ()
  );

  logic mms_valid;
  logic mms_ready;
  gft_word_t mms_word;
  gft_edit_t mms_edit;
  logic [7:0] mms_delim;
  logic mms_abort;
  logic pre_ready;
  logic pre_active;
  logic [31:0] pre_frag_end_ns;
  logic [1:0] mms_cut;
  logic frag_sent;
  logic hold_start;
  logic abandon;
  logic pre_end_valid;
  logic pre_end_cut;
  logic term_b;

  gft_mms_tx u_mms (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .port_cfg       (port_cfg),
      .gate           ('0),
      .hold           (1'b0),
      .abort          (2'b00),
      .line_free_ns   (free_ns_b),
      .pre_until_ns   ('0),
      .exp_due        (1'b0),
      .pre_withhold   ('0),
      .tx_slot        (1'b0),
      .term_sent      (term_b),
      .exp_valid      (in_valid),
      .exp_ready      (ready_b),
      .exp            (in_word),
      .exp_edit       (in_edit),
      .pre_valid      (1'b0),
      .pre_ready      (pre_ready),
      .pre            ('0),
      .pre_edit       ('0),
      .pre_len        ('0),
      .out_valid      (mms_valid),
      .out_ready      (mms_ready),
      .out            (mms_word),
      .out_edit       (mms_edit),
      .out_delim      (mms_delim),
      .mac_abort      (mms_abort),
      .pre_active     (pre_active),
      .pre_frag_end_ns(pre_frag_end_ns),
      .cut            (mms_cut),
      .hold_start     (hold_start),
      .abandon        (abandon),
      .pre_end_valid  (pre_end_valid),
      .pre_end_cut    (pre_end_cut)
  );

  gft_mac_tx #(
      .AppendFcs(1'b0)
  ) u_merge_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .port_cfg     (port_cfg),
      .in_valid     (mms_valid),
      .in_ready     (mms_ready),
      .in           (mms_word),
      .in_edit      (mms_edit),
      .in_delim     (mms_delim),
      .abort        (mms_abort),
      .withhold     (1'b0),
      .tx_data      (tx_data_b),
      .tx_ctrl      (tx_ctrl_b),
      .tx_valid     (tx_valid_b),
      .ts_valid     (ts_valid_b),
      .ts           (ts_b),
      .tx_start     (tx_start_b),
      .tx_withheld  (),
      .tx_pre_start (),
      .tx_free_valid(free_valid_b),
      .tx_free_ns   (free_ns_b),
      .exp_end_valid(end_valid_b),
      .exp_end_cut  (end_cut_b),
      .term_sent    (term_b),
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
    gft_edit_t edit;
    logic bad;
    bit abort;
  endclass

  // Source: whole frames, with gaps only between frames unless asked
  frame_c send_q[$];
  frame_c expect_q[$];
  frame_c current;
  int unsigned send_pos;
  int unsigned between_pct = 0;
  int unsigned stall_at = 0;
  int unsigned stall_cycles = 0;
  bit soft_reset = 1'b0;
  bit drop_current = 1'b0;

  assign port_cfg = '{soft_reset: soft_reset, tx_latency_ns: 16'd1234, default: '0};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      current = null;
    end else if (soft_reset) begin
      in_valid <= 1'b0;
      if (current != null) current.abort = 1'b1;
      current = null;
    end else begin
      if (in_valid && ready_a) begin
        send_pos += 4;
        if (send_pos >= current.bytes.size()) current = null;
      end
      if (!(in_valid && !ready_a)) begin
        in_valid <= 1'b0;
        if (current == null && send_q.size() != 0 && $urandom_range(99) >= between_pct) begin
          current  = send_q.pop_front();
          send_pos = 0;
          expect_q.push_back(current);
        end
        if (current != null && stall_at != 0 && send_pos == stall_at && stall_cycles != 0) begin
          stall_cycles--;
          if (stall_cycles == 0) stall_at = 0;
          current.abort = 1'b1;
        end else if (current != null) begin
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
          w.err = (w.eof && current.bad) ? RxFcs : RxOk;
          in_word  <= w;
          in_edit  <= w.sof ? current.edit : gft_edit_t'({$urandom, $urandom, $urandom, $urandom});
          in_valid <= 1'b1;
        end
      end
    end
  end

  // Both paths take the same words and send the same port words
  always @(posedge clk) begin
    if (rst_n) begin
      check(ready_a == ready_b, "both paths ready together");
      check(tx_valid_a == tx_valid_b && tx_data_a == tx_data_b && tx_ctrl_a == tx_ctrl_b,
            "merge sublayer path sends the same words");
      check(ts_valid_a == ts_valid_b && (!ts_valid_a || ts_a == ts_b),
            "merge sublayer path reports the same timestamps");
      check(end_valid_a == end_valid_b && end_cut_a == end_cut_b,
            "merge sublayer path reports the same frame ends");
      if (end_valid_a && !end_cut_a) good_ends++;
      if (end_valid_a && end_cut_a) cut_ends++;
      check(!pre_ready, "preemptable stream is not taken");
    end
  end

  int gap_bytes = -1;
  int excess = 0;

  // Pacing: 25 valid words in every window of 64 cycles. A soft reset lets
  // one more word out (the Error word of a frame in flight), then holds
  // tx_valid low, and the count a restarts at 0 when it is released.
  bit valid_hist[$];
  int unsigned valid_count = 0;
  int unsigned since_valid = 0;
  int unsigned pace_windows = 0;
  bit pace_on = 1'b0;
  bit in_soft_reset = 1'b0;
  int unsigned reset_words = 0;
  int unsigned restart_cycles = 0;
  int unsigned pace_count = 0;
  bit pace_expect = 1'b0;
  int unsigned restarts_checked = 0;
  always @(posedge clk) begin
    bit released;
    released = 1'b0;
    pace_on <= rst_n;
    if (pace_on && soft_reset) begin
      if (!in_soft_reset) reset_words = 0;
      in_soft_reset = 1'b1;
      reset_words += tx_valid_a;
      check(reset_words <= 1, "tx_valid low in soft reset after the Error word");
      valid_hist.delete();
      valid_count = 0;
    end else if (pace_on && in_soft_reset) begin
      // Released: model the count from 0, one register ahead of tx_valid
      in_soft_reset = 1'b0;
      released = 1'b1;
      since_valid = 0;
      restart_cycles = 64;
      pace_count = 0;
      pace_expect = (pace_count + 25) >= 64;
      pace_count = (pace_count + 25) % 64;
      gap_bytes = -1;
      excess = 0;
    end else if (pace_on && restart_cycles != 0) begin
      check(tx_valid_a == pace_expect, $sformatf(
            "tx_valid %0b after the soft reset, count gives %0b", tx_valid_a, pace_expect));
      pace_expect = (pace_count + 25) >= 64;
      pace_count  = (pace_count + 25) % 64;
      restart_cycles--;
      if (restart_cycles == 0) restarts_checked++;
    end
    if (pace_on && !in_soft_reset && !released) begin
      valid_hist.push_back(tx_valid_a);
      valid_count += tx_valid_a;
      if (valid_hist.size() > 64) valid_count -= valid_hist.pop_front();
      if (valid_hist.size() == 64) begin
        pace_windows++;
        if (valid_count != 25) check(1'b0, $sformatf("%0d valid words in 64 cycles", valid_count));
      end
      if (tx_valid_a) begin
        if (pace_windows > 0) check(since_valid inside {2, 3}, "valid words evenly spread");
        since_valid = 1;
      end else begin
        since_valid++;
      end
    end
  end

  // Timestamps
  gft_ts_entry_t got_ts_q[$];
  gft_ts_entry_t expect_ts_q[$];
  int unsigned ts_compared = 0;
  always @(posedge clk) begin
    if (rst_n && ts_valid_a) got_ts_q.push_back(ts_a);
  end

  // Wire monitor
  typedef enum {
    MonIdle,
    MonPreamble,
    MonData
  } mon_state_e;
  mon_state_e mon = MonIdle;
  byte unsigned wire_bytes[$];
  bit exact_gaps = 1'b0;
  int unsigned frames_seen = 0;
  int unsigned aborts_seen = 0;
  int unsigned gaps_checked = 0;
  longint gap_sum = 0;
  int unsigned gap_frames = 0;
  int expected_gap = 12;
  gft_ptp_time_t sfd_time;
  longint unsigned free_bound;
  bit free_seen = 1'b0;
  int unsigned start_checks = 0;

  // Smallest gap of 9 to 15 that puts Start in lane 0 and keeps the running
  // excess over 12 bytes within -3 to 0
  function automatic int gap_rule(int unsigned wire_len);
    for (int g = 9; g <= 15; g++) begin
      if ((wire_len + g) % 4 == 0 && excess + g - 12 >= -3 && excess + g - 12 <= 0) return g;
    end
    return -1;
  endfunction

  // Offset of the PTP header behind an optional VLAN tag and R-tag, 0 for none
  function automatic int unsigned ptp_offset(byte unsigned b[$]);
    logic [15:0] etype;
    int unsigned at;
    etype = {b[12], b[13]};
    at = 14;
    if (etype == EtypeVlan) begin
      etype = {b[16], b[17]};
      at = 18;
    end
    if (etype == EtypeRtag) begin
      etype = {b[at+4], b[at+5]};
      at = at + 6;
    end
    return (etype == EtypePtp) ? at : 0;
  endfunction

  function automatic gft_ts_entry_t stamp_of(byte unsigned b[$], gft_ptp_time_t at);
    gft_ts_entry_t e;
    int unsigned ptp_at;
    logic [15:0] etype;
    logic [31:0] ns;
    etype  = {b[12], b[13]};
    ptp_at = 14;
    if (etype == EtypeVlan) begin
      etype  = {b[16], b[17]};
      ptp_at = 18;
    end
    if (etype == EtypeRtag) begin
      etype  = {b[ptp_at+4], b[ptp_at+5]};
      ptp_at = ptp_at + 6;
    end
    ns = 32'(at.ns) + 32'd1234;
    e.time_stamp.sec = at.sec + ((ns >= 1_000_000_000) ? 1 : 0);
    e.time_stamp.ns = 30'((ns >= 1_000_000_000) ? ns - 1_000_000_000 : ns);
    if (etype == EtypePtp) begin
      e.msg_type = b[ptp_at][3:0];
      e.seq_id   = {b[ptp_at+30], b[ptp_at+31]};
    end else begin
      // A captured frame that is not a PTP message reports zeros
      e.msg_type = 4'h0;
      e.seq_id   = 16'h0;
    end
    return e;
  endfunction

  task automatic end_frame(bit aborted, int unsigned wire_len, int unsigned term_lane);
    frame_c f;
    frames_seen++;
    if (expect_q.size() == 0) begin
      check(1'b0, "frame on the wire with nothing sent");
      return;
    end
    f = expect_q.pop_front();
    check(aborted == f.abort, $sformatf(
          "frame %0d aborted %0d, expected %0d", frames_seen, aborted, f.abort));
    if (aborted) begin
      aborts_seen++;
      // An Error word ends the frame, and three Idle words follow at least
      expected_gap = 12;
      gap_bytes = 0;
      return;
    end else begin
      byte unsigned body[$];
      logic [31:0] fcs;
      logic [31:0] want;
      body = wire_bytes[0:wire_bytes.size()-5];
      fcs  = {wire_bytes[$], wire_bytes[$-1], wire_bytes[$-2], wire_bytes[$-3]};
      want = crc32_ref(f.bytes);
      if (f.bad) want = ~want;
      check(body == f.bytes, $sformatf("frame %0d bytes", frames_seen));
      check(fcs == want, $sformatf(
            "frame %0d FCS %h, expected %h (bad %0d)", frames_seen, fcs, want, f.bad));
      begin
        gft_ts_entry_t e;
        logic event_msg;
        e = stamp_of(f.bytes, sfd_time);
        event_msg = ptp_offset(f.bytes) != 0 && e.msg_type <= 4'd3;
        if (f.edit.ts_req || event_msg) expect_ts_q.push_back(e);
      end
    end
    expected_gap = gap_rule(wire_len);
    excess += expected_gap - 12;
    gap_bytes = 4 - term_lane;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (free_valid_a) begin
        if (!free_seen || 64'(free_ns_a) < free_bound) free_bound = 64'(free_ns_a);
        free_seen = 1'b1;
      end
      check(tx_start_a == (tx_valid_a && tx_ctrl_a == 4'b0001 && tx_data_a[7:0] == CodeStart),
            "start pulse with the Start word");
    end
    if (rst_n && tx_valid_a) begin
      unique case (mon)
        MonIdle: begin
          if (tx_ctrl_a == 4'b1111 && tx_data_a == {4{CodeIdle}}) begin
            if (gap_bytes >= 0) gap_bytes += 4;
          end else if (tx_ctrl_a == 4'b0001 && tx_data_a == {{3{BytePreamble}}, CodeStart}) begin
            if (gap_bytes >= 0) begin
              gaps_checked++;
              check(gap_bytes >= 9, $sformatf("gap of %0d bytes", gap_bytes));
              check(gap_bytes >= expected_gap, $sformatf(
                    "gap of %0d bytes, rule gives %0d", gap_bytes, expected_gap));
              if (exact_gaps) begin
                check(gap_bytes == expected_gap, $sformatf(
                      "back-to-back gap of %0d bytes, rule gives %0d", gap_bytes, expected_gap));
                gap_sum += gap_bytes;
                gap_frames++;
                if (free_seen) begin
                  start_checks++;
                  check(now.lin[31:0] <= 32'(free_bound), $sformatf(
                        "start at %0d after the reported bound %0d", now.lin[31:0], free_bound));
                end
              end
            end
            mon = MonPreamble;
          end else begin
            check(1'b0, $sformatf("unexpected word %h/%b between frames", tx_data_a, tx_ctrl_a));
          end
        end
        MonPreamble: begin
          check(tx_ctrl_a == 4'b0000 && tx_data_a == {DelimExpress, {3{BytePreamble}}},
                "preamble and SFD word");
          sfd_time = now.ptp;
          wire_bytes.delete();
          free_seen = 1'b0;
          mon = MonData;
        end
        default: begin
          if (tx_ctrl_a == 4'b0000) begin
            for (int lane = 0; lane < 4; lane++) wire_bytes.push_back(tx_data_a[8*lane+:8]);
          end else begin
            int term;
            bit aborted;
            term = -1;
            aborted = 1'b0;
            for (int lane = 0; lane < 4; lane++) begin
              if (tx_ctrl_a[lane] && term < 0) term = lane;
            end
            if (tx_data_a == {4{CodeError}} && tx_ctrl_a == 4'b1111) begin
              aborted = 1'b1;
            end else begin
              check(term >= 0 && tx_data_a[8*term+:8] == CodeTerminate, $sformatf(
                    "Terminate after the frame, word %h/%b", tx_data_a, tx_ctrl_a));
              for (int lane = 0; lane < 4; lane++) begin
                if (lane < term) begin
                  check(!tx_ctrl_a[lane], "data lanes below Terminate");
                  wire_bytes.push_back(tx_data_a[8*lane+:8]);
                end else if (lane > term) begin
                  check(tx_ctrl_a[lane] && tx_data_a[8*lane+:8] == CodeIdle,
                        "Idle after Terminate");
                end
              end
            end
            end_frame(aborted, wire_bytes.size() + (aborted ? 1 : 0), term);
            free_seen = 1'b0;
            mon = MonIdle;
          end
        end
      endcase
    end
  end

  // Compare timestamps as they arrive
  always @(posedge clk) begin
    while (got_ts_q.size() != 0 && expect_ts_q.size() != 0) begin
      gft_ts_entry_t g;
      gft_ts_entry_t e;
      g = got_ts_q.pop_front();
      e = expect_ts_q.pop_front();
      ts_compared++;
      check(g == e, $sformatf(
            "timestamp %0d.%09d seq %h type %h, expected %0d.%09d seq %h type %h",
            g.time_stamp.sec,
            g.time_stamp.ns,
            g.seq_id,
            g.msg_type,
            e.time_stamp.sec,
            e.time_stamp.ns,
            e.seq_id,
            e.msg_type
            ));
    end
  end

  // Frames of every length residue, some of them gPTP
  function automatic frame_c make_frame(int unsigned len);
    frame_c f;
    int unsigned ptp_at;
    f = new();
    for (int unsigned i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    f.edit = '0;
    f.edit.ts_req = ($urandom_range(99) < 10);
    f.bad = ($urandom_range(99) < 10);
    f.abort = 1'b0;
    if ($urandom_range(99) < 30) begin
      ptp_at = 14;
      if ($urandom_range(1)) begin
        f.bytes[12] = 8'h81;
        f.bytes[13] = 8'h00;
        ptp_at = 18;
      end
      // An R-tag can sit between the VLAN tag and the PTP EtherType
      if ($urandom_range(2) == 0) begin
        f.bytes[ptp_at-2] = 8'hf1;
        f.bytes[ptp_at-1] = 8'hc1;
        ptp_at += 6;
      end
      f.bytes[ptp_at-2] = 8'h88;
      f.bytes[ptp_at-1] = 8'hf7;
      f.bytes[ptp_at]   = {4'($urandom), 4'($urandom_range(15))};
      if ($urandom_range(1)) f.bytes[ptp_at][3:0] = 4'($urandom_range(3));
    end
    return f;
  endfunction

  task automatic queue_frames(int unsigned count, int unsigned min_len, int unsigned max_len);
    for (int unsigned n = 0; n < count; n++)
      send_q.push_back(make_frame($urandom_range(max_len, min_len)));
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned n = 0;
    while ((send_q.size() != 0 || expect_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(send_q.size() == 0 && expect_q.size() == 0, "every frame left");
  endtask

  initial begin
    byte unsigned vector[$];
    void'($urandom(4242));
    now = '0;
    now.ptp.sec = 48'd77;
    now.ptp.ns = 30'd999_000_000;
    now.lin = 64'd5_000_000_000;
    in_valid = 1'b0;
    in_word = '0;
    in_edit = '0;

    // Check the reference CRC against the usual test vector
    for (int i = 0; i < 9; i++) vector.push_back(8'h31 + 8'(i));
    check(crc32_ref(vector) == 32'hcbf4_3926, "reference CRC");

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_mac_tx: frames with gaps between them");
    between_pct = 60;
    queue_frames(150, 60, 2000);
    wait_drained(1_000_000);

    $display("tb_mac_tx: back-to-back frames");
    between_pct = 0;
    wait (expect_q.size() == 0);
    exact_gaps = 1'b1;
    queue_frames(300, 60, 300);
    queue_frames(40, 1000, 2000);
    wait_drained(1_000_000);
    exact_gaps = 1'b0;
    $display("tb_mac_tx: %0d back-to-back gaps average %0.4f bytes", gap_frames,
             real'(gap_sum) / real'(gap_frames));
    // The deficit count carried in from the frames before can be up to 3
    check(gap_sum <= 64'(gap_frames) * 12 + 3 && gap_sum + 3 >= 64'(gap_frames) * 12,
          "gaps average 12 bytes");
    check(gap_frames >= 300, "back-to-back gaps counted");
    check(start_checks >= 300, "start bounds checked");

    $display("tb_mac_tx: underrun");
    queue_frames(1, 400, 400);
    stall_at = 200;
    stall_cycles = 40;
    queue_frames(4, 60, 200);
    wait_drained(100_000);

    $display("tb_mac_tx: soft reset mid-frame");
    queue_frames(1, 1500, 1500);
    repeat (300) @(negedge clk);
    soft_reset = 1'b1;
    repeat (10) @(negedge clk);
    soft_reset = 1'b0;
    repeat (10) @(negedge clk);
    queue_frames(10, 60, 400);
    wait_drained(100_000);

    $display("tb_mac_tx: soft reset while idle");
    repeat (40) @(negedge clk);
    soft_reset = 1'b1;
    repeat (20) @(negedge clk);
    soft_reset = 1'b0;
    repeat (3) @(negedge clk);
    queue_frames(10, 60, 400);
    wait_drained(100_000);

    repeat (20) @(posedge clk);
    check(aborts_seen == 2, $sformatf("%0d aborted frames, expected 2", aborts_seen));
    check(restarts_checked == 2, $sformatf("%0d pacing restarts checked", restarts_checked));
    check(got_ts_q.size() == 0 && expect_ts_q.size() == 0, $sformatf(
          "timestamps left over: %0d reported, %0d expected", got_ts_q.size(), expect_ts_q.size()));
    check(pace_windows > 100_000, "pacing windows checked");
    check(ts_compared > 50, $sformatf("%0d timestamps compared", ts_compared));
    check(good_ends == frames_seen - aborts_seen && cut_ends >= 1, $sformatf(
          "MAC reports %0d whole and %0d cut frames for %0d frames, %0d aborted",
          good_ends,
          cut_ends,
          frames_seen,
          aborts_seen
          ));
    $display("tb_mac_tx: %0d frames, %0d gaps, %0d pacing windows, %0d timestamps", frames_seen,
             gaps_checked, pace_windows, ts_compared);
    $display("tb_mac_tx: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mac_tx: %0d checks failed", failed);
    $finish;
  end

endmodule
