// Egress scheduler unit test

module tb_egr_sched;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned PickToWire = 30;
  localparam int unsigned PickLead = 24;
  localparam int unsigned ReaderMax = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (5_400_000) @(posedge clk);
    $fatal(1, "tb_egr_sched: watchdog expired");
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tb_egr_sched: error at cycle %0d: %s", cycle, what);
    end
  endtask

  // Time base: 12.5 ns a cycle
  gft_now_t now;
  always @(posedge clk) begin
    logic [4:0] step;
    cycle <= cycle + 1;
    step = cycle[0] ? 5'd13 : 5'd12;
    now.lin <= now.lin + 64'(step);
    now.ptp.ns <= now.ptp.ns + 30'(step);
  end

  // Gate model: class c is open for a window once in every cycle of its own
  typedef enum {
    GatesOpen,
    GatesCycling
  } gate_mode_e;
  gate_mode_e gate_mode = GatesOpen;

  function automatic void gate_model(input int unsigned c, input longint unsigned at,
                                     output bit open, output longint unsigned close);
    longint unsigned period;
    longint unsigned window;
    longint unsigned offset;
    longint unsigned phase;
    if (gate_mode == GatesOpen) begin
      open  = 1'b1;
      close = at + 64'd1_000_000_000;
      return;
    end
    // Windows follow one another by class and overlap by up to 1.5 us
    period = 64'(NumClasses) * 12_500;
    offset = 64'(c) * 12_500;
    phase  = (at + period - offset) % period;
    window = 64'(11_000 + 1_000 * (((at + period - offset) / period * 7 + c) % 4));
    open   = phase < window;
    close  = at - phase + window;
  endfunction

  // A late swap pulls the close of one class in to late_close
  bit late_on = 1'b0;
  int unsigned late_class = 0;
  longint unsigned late_close = 0;

  gft_gate_status_t gate;
  bit model_open[NumClasses];
  longint unsigned model_close[NumClasses];
  always_comb begin
    gate = '0;
    for (int c = 0; c < NumClasses; c++) begin
      bit open;
      longint unsigned close;
      gate_model(c, now.lin, open, close);
      if (late_on && c == late_class && late_close < close) begin
        close = late_close;
        open  = open && now.lin < late_close;
      end
      model_open[c] = open;
      model_close[c] = close;
      gate.open[c] = open;
      gate.open_until[c] = close[31:0];
    end
  end

  // Queue model with a head that takes two cycles to refresh after a dequeue
  typedef struct {
    int unsigned id;
    int unsigned len;
    bit push;
  } entry_t;

  // Length after the editor's VLAN push and R-tag insert, FCS excluded
  function automatic logic [LenW-1:0] edited_len(entry_t e);
    int unsigned edited;
    edited = e.len + (e.push ? 10 : 0);
    return LenW'((edited < 60) ? 60 : edited);
  endfunction
  entry_t queue_q[NumClasses][$];
  int unsigned refresh[NumClasses];
  gft_qhead_t qhead[NumClasses];
  gft_qhead_t qhead_last[NumClasses];
  bit open_last[NumClasses];
  longint unsigned close_last[NumClasses];
  longint unsigned lin_last;
  int unsigned next_id = 1;

  // Design under test with the editor and MAC behind it
  gft_port_cfg_t port_cfg;
  gft_port_cfg_t sched_cfg;
  logic tx_start;
  logic mac_withheld;
  logic sched_withhold;
  logic tx_free_valid;
  logic [31:0] tx_free_ns;
  logic deq_valid;
  logic [ClassW-1:0] deq_tc;
  logic pick_valid;
  logic pick_ready;
  gft_pick_t pick;
  bit soft_reset = 1'b0;

  // Classes that a reader shows with a frame waiting to be resent
  logic [NumClasses-1:0] order_wait = '0;

  assign port_cfg  = '{tx_latency_ns: 16'd100, default: '0};
  assign sched_cfg = '{soft_reset: soft_reset, default: '0};

  gft_egr_sched #(
      .Port            (0),
      .PickToWireCycles(PickToWire),
      .PickLeadCycles  (PickLead)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (qhead),
      .gate           (gate),
      .now            (now),
      .step           ('0),
      .port_cfg       (sched_cfg),
      .tx_start       (tx_start),
      .tx_withheld    (mac_withheld),
      .tx_free_valid  (tx_free_valid),
      .tx_free_ns     (tx_free_ns),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (1'b0),
      .resend_ready   (),
      .resend         ('0),
      .resend_room    (),
      .resend_wait    (order_wait),
      .resend_again   ('0),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .pick_valid     (pick_valid),
      .pick_ready     (pick_ready),
      .pick           (pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (sched_withhold),
      .step_ready     (),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  logic ed_valid;
  logic ed_ready;
  gft_word_t ed_word;
  gft_edit_t ed_edit;
  logic [LenW-1:0] ed_len;
  logic mac_valid;
  logic mac_ready;
  gft_word_t mac_word;
  gft_edit_t mac_edit;
  logic [LenW-1:0] mac_len;
  logic [31:0] tx_data;
  logic [3:0] tx_ctrl;
  logic tx_valid;
  logic ts_valid;
  gft_ts_entry_t ts;

  gft_frame_editor #(
      .Port(0)
  ) u_editor (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_cfg (port_cfg),
      .in_valid (ed_valid),
      .in_ready (ed_ready),
      .in       (ed_word),
      .in_edit  (ed_edit),
      .in_len   (ed_len),
      .in_cut   (1'b0),
      .out_valid(mac_valid),
      .out_ready(mac_ready),
      .out      (mac_word),
      .out_edit (mac_edit),
      .out_len  (mac_len)
  );

  gft_mac_tx u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .port_cfg     (port_cfg),
      .in_valid     (mac_valid),
      .in_ready     (mac_ready),
      .in           (mac_word),
      .in_edit      (mac_edit),
      .in_delim     (DelimExpress),
      .tx_data      (tx_data),
      .tx_ctrl      (tx_ctrl),
      .tx_valid     (tx_valid),
      .ts_valid     (ts_valid),
      .ts           (ts),
      .withhold     (sched_withhold),
      .tx_start     (tx_start),
      .tx_withheld  (mac_withheld),
      .tx_pre_start (),
      .tx_free_valid(tx_free_valid),
      .tx_free_ns   (tx_free_ns)
  );

  // CPU instance: no gates, no MAC
  gft_qhead_t cpu_head[NumClasses];
  gft_qhead_t cpu_head_last[NumClasses];
  logic cpu_deq_valid;
  logic [ClassW-1:0] cpu_deq_tc;
  logic cpu_pick_valid;
  logic cpu_pick_ready;
  gft_pick_t cpu_pick;
  gft_gate_status_t closed_gates;
  int unsigned cpu_picks = 0;

  assign closed_gates = '0;

  gft_egr_sched #(
      .Port(CFG.num_ports)
  ) u_cpu_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (cpu_head),
      .gate           (closed_gates),
      .now            (now),
      .step           ('0),
      .port_cfg       (sched_cfg),
      .tx_start       (1'b0),
      .tx_withheld    (1'b0),
      .tx_free_valid  (1'b0),
      .tx_free_ns     (32'h0),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (1'b0),
      .resend_ready   (),
      .resend         ('0),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (cpu_deq_valid),
      .deq_tc         (cpu_deq_tc),
      .pick_valid     (cpu_pick_valid),
      .pick_ready     (cpu_pick_ready),
      .pick           (cpu_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (),
      .step_ready     (),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  // Scheduler with its default delays for the build, against the lone-frame
  // rule: a frame that fits with its first byte 400 ns after its gate opens
  // is picked as the gate opens. Its gate closes exactly 400 ns plus the
  // wire time plus the 25 ns margin after it opens, plus a slack when asked.
  // A lower class can open just ahead of it for a window too short for its
  // head.
  localparam int unsigned LoneLen = 300;
  localparam int unsigned LoneClass = NumClasses - 1;
  localparam int unsigned LowClass = NumClasses - 2;
  localparam int unsigned SpecLeadNs = 400;
  localparam int unsigned LoneFetchCycles = 4;
  localparam int unsigned LowWindowNs = 300;
  gft_qhead_t lone_head[NumClasses];
  gft_gate_status_t lone_gate;
  logic lone_deq_valid;
  logic [ClassW-1:0] lone_deq_tc;
  logic lone_pick_valid;
  gft_pick_t lone_pick;
  logic lone_start = 1'b0;
  bit lone_armed = 1'b0;
  longint unsigned lone_open_at = 0;
  longint unsigned lone_seen_open = 0;
  longint unsigned lone_picked_at = 0;
  int unsigned lone_picks = 0;
  logic lone_ahead_valid;
  logic [CellW-1:0] lone_ahead_frame;
  logic lone_ahead_ready;
  logic [CellW-1:0] lone_ahead_held = '0;
  int unsigned lone_ahead_age = 0;
  bit lone_ahead_named = 1'b0;
  logic lone_pick_ready;
  bit lone_low_on = 1'b0;
  longint unsigned lone_low_open_at = 0;
  longint unsigned lone_slack = 0;
  longint unsigned lone_start_lin = 0;
  // A resend held while its gate is shut, judged with 10 bytes of edits, so
  // that it needs exactly the lone frame's window
  localparam int unsigned LoneResendFrame = 11;
  bit lone_head_on = 1'b1;
  logic lone_resend_valid = 1'b0;
  logic lone_resend_ready;
  gft_resend_t lone_resend;
  bit lone_resend_named = 1'b0;

  // Picked frames, in the order they must reach the wire
  typedef struct {
    int unsigned id;
    int unsigned cls;
    int unsigned len;
    bit push;
    bit insert;
    longint unsigned ready_cycle;
    longint unsigned pick_lin;
    longint unsigned close;
  } pick_rec_t;
  pick_rec_t reader_q[$];
  pick_rec_t wire_q[$];
  int unsigned near_close[NumClasses];
  int unsigned tight_picks = 0;
  int unsigned picks_by_class[NumClasses];
  int unsigned picks = 0;
  int unsigned edits_pct = 0;
  int unsigned fill_min = 60;
  int unsigned fill_max = 1518;
  bit fill_on = 1'b0;
  int unsigned fill_depth = 3;
  bit fill_alternate = 1'b0;

  function automatic int unsigned wire_ns(int unsigned len);
    return (len + 10 + 4 + 8) * 8;
  endfunction

  assign pick_ready = reader_q.size() < 2;

  // Queues, picks and strict priority
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        qhead[c] <= '0;
        refresh[c] = 0;
      end
    end else begin
      if (deq_valid) begin
        pick_rec_t r;
        entry_t head;
        int unsigned c;
        c = int'(deq_tc);
        check(pick_valid && pick_ready, "dequeue with a pick");
        check(soft_reset == 1'b0, "no pick during soft reset");
        check(queue_q[c].size() != 0, "pick from a queue that holds a frame");
        if (queue_q[c].size() != 0) begin
          head = queue_q[c].pop_front();
          check(pick.frame == CellW'(head.id) && pick.len == LenW'(head.len) && int'(pick.tc) == c,
                "pick is the head the scheduler saw");
          check(qhead_last[c].valid, "head was valid when ranked");
          check(open_last[c], $sformatf("class %0d gate open when ranked", c));
          // No higher class that clearly fitted may be passed over
          for (int h = c + 1; h < NumClasses; h++) begin
            if (qhead_last[h].valid && open_last[h] && close_last[h] > lin_last +
                64'(PickToWire + PickLead + 8) * 13 + 64'(wire_ns(
                    qhead_last[h].entry.len
                )) + 64'(15 * 8 + 200)) begin
              check(1'b0, $sformatf("class %0d picked over class %0d", c, h));
            end
          end
          r.id = head.id;
          r.cls = c;
          r.len = head.len;
          r.push = head.push;
          r.insert = r.push;
          r.ready_cycle = cycle + 64'($urandom_range(1) ? ReaderMax : $urandom_range(ReaderMax, 2));
          r.pick_lin = now.lin;
          r.close = close_last[c];
          // Near a close: within one frame time of the last pick that still fits
          if (gate_mode == GatesCycling && close_last[c] - lin_last < 64'(2 * wire_ns(
                  head.len
              )) + 64'(PickToWire) * 13)
            near_close[c]++;
          if (gate_mode == GatesCycling && close_last[c] - lin_last < 64'(wire_ns(
                  head.len
              )) + 64'(PickToWire) * 13 + 200)
            tight_picks++;
          picks_by_class[c]++;
          picks++;
          reader_q.push_back(r);
          wire_q.push_back(r);
        end
        refresh[c] = 2;
      end
      for (int c = 0; c < NumClasses; c++) begin
        qhead_last[c] <= qhead[c];
        open_last[c]  <= model_open[c];
        close_last[c] <= model_close[c];
        if (refresh[c] != 0) begin
          refresh[c]--;
          qhead[c] <= '0;
        end else if (queue_q[c].size() != 0) begin
          qhead[c].valid <= 1'b1;
          qhead[c].entry.frame <= CellW'(queue_q[c][0].id);
          qhead[c].entry.len <= LenW'(queue_q[c][0].len);
          qhead[c].entry.edit_len <= edited_len(queue_q[c][0]);
          qhead[c].entry.tick <= '0;
        end else begin
          qhead[c] <= '0;
        end
        if (fill_on && queue_q[c].size() < fill_depth) begin
          entry_t e;
          e.id = next_id % 1000 + 1;
          e.push = ($urandom_range(99) < edits_pct);
          e.len = fill_alternate ? ((next_id % 2 == 0) ? fill_min : fill_max) :
              $urandom_range(fill_max, fill_min);
          next_id++;
          queue_q[c].push_back(e);
        end
      end
      lin_last <= now.lin;
    end
  end

  // Reader model: a bounded fetch delay, then one word a cycle. A frame
  // that the MAC hands back while it is being read is closed with a
  // bad word of zeros, as the reader does, one cycle later than the reader.
  int unsigned read_pos = 0;
  byte unsigned read_bytes[$];
  bit cut_pending = 1'b0;
  int unsigned cut_id = 0;
  bit ed_cut = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      ed_valid <= 1'b0;
    end else begin
      if (ed_valid && ed_ready) begin
        read_pos += 4;
        if (ed_cut || read_pos >= reader_q[0].len) begin
          void'(reader_q.pop_front());
          read_pos = 0;
          cut_pending = 1'b0;
        end
      end
      if (!(ed_valid && !ed_ready)) begin
        ed_valid <= 1'b0;
        ed_cut <= 1'b0;
        if (cut_pending && reader_q.size() != 0 && reader_q[0].id == cut_id && read_pos != 0) begin
          gft_word_t w;
          w = '0;
          w.eof = 1'b1;
          w.keep = 4'hf;
          w.bad = 1'b1;
          ed_word <= w;
          ed_cut <= 1'b1;
          ed_valid <= 1'b1;
        end else if (reader_q.size() != 0 && cycle >= reader_q[0].ready_cycle) begin
          gft_word_t   w;
          int unsigned left;
          if (read_pos == 0) begin
            read_bytes.delete();
            for (int unsigned i = 0; i < reader_q[0].len; i++) read_bytes.push_back(8'($urandom));
            read_bytes[12] = 8'h08;
            read_bytes[13] = 8'h00;
          end
          left = reader_q[0].len - read_pos;
          w = '0;
          w.sof = read_pos == 0;
          w.eof = left <= 4;
          for (int unsigned lane = 0; lane < 4; lane++) begin
            if (lane < left) begin
              w.keep[lane] = 1'b1;
              w.data[8*lane+:8] = read_bytes[read_pos+lane];
            end
          end
          ed_word <= w;
          begin
            gft_edit_t e;
            e = '0;
            e.push = reader_q[0].push;
            e.rtag_op = reader_q[0].insert ? RtagInsert : RtagKeep;
            ed_edit <= e;
          end
          ed_len   <= LenW'(reader_q[0].len);
          ed_valid <= 1'b1;
        end
      end
    end
  end

  // Wire monitor: length, gate close and back-to-back gaps
  typedef enum {
    MonIdle,
    MonPreamble,
    MonData
  } mon_state_e;
  mon_state_e mon = MonIdle;
  int unsigned wire_len = 0;
  int gap_bytes = -1;
  bit check_gaps = 1'b0;
  int unsigned gaps_checked = 0;
  int unsigned frames_seen = 0;
  int unsigned gate_checks = 0;
  longint unsigned last_end = 0;
  longint unsigned busy_start = 0;
  longint unsigned busy_bytes = 0;
  longint unsigned min_slack = 64'd1_000_000;
  longint unsigned max_delay = 0;

  task automatic frame_done(longint unsigned end_lin);
    pick_rec_t r;
    frames_seen++;
    if (wire_q.size() == 0) begin
      check(1'b0, "frame on the wire that was never picked");
      return;
    end
    r = wire_q.pop_front();
    check(wire_len == r.len + (r.push ? 10 : 0) + 4, $sformatf(
          "frame %0d of %0d bytes on the wire, expected %0d",
          r.id,
          wire_len,
          r.len + (r.push ? 10 : 0) + 4
          ));
    gate_checks++;
    check(end_lin <= r.close, $sformatf(
          "class %0d frame of %0d bytes ends %0d ns after its gate closed (picked %0d ns ahead)",
          r.cls,
          r.len,
          longint'(end_lin - r.close),
          longint'(r.close - r.pick_lin)
          ));
    busy_bytes += 64'(wire_len + 8);
    last_end = end_lin;
    if (gate_mode == GatesCycling && end_lin <= r.close && r.close - end_lin < min_slack)
      min_slack = r.close - end_lin;
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_valid) begin
      unique case (mon)
        MonIdle: begin
          if (tx_ctrl == 4'b0001 && tx_data[7:0] == CodeStart) begin
            if (gap_bytes >= 0 && check_gaps) begin
              gaps_checked++;
              check(gap_bytes >= 9 && gap_bytes <= 15, $sformatf(
                    "gap of %0d bytes at line rate", gap_bytes));
              busy_bytes += 64'(gap_bytes);
            end
            if (!check_gaps || gap_bytes < 0) busy_start = now.lin;
            // Time the pick only when the wire was free for it
            if (wire_q.size() != 0 && wire_q[0].pick_lin > last_end + 15 * 8 &&
                now.lin - wire_q[0].pick_lin > max_delay)
              max_delay = now.lin - wire_q[0].pick_lin;
            mon = MonPreamble;
          end else begin
            check(tx_ctrl == 4'b1111 && tx_data == {4{CodeIdle}}, "Idle between frames");
            if (gap_bytes >= 0) gap_bytes += 4;
          end
        end
        MonPreamble: begin
          wire_len = 0;
          mon = MonData;
        end
        default: begin
          if (tx_ctrl == 4'b0000) begin
            wire_len += 4;
          end else begin
            int term;
            term = 4;
            for (int lane = 3; lane >= 0; lane--) if (tx_ctrl[lane]) term = lane;
            wire_len += term;
            // Each byte of a word takes 8 ns on the wire
            frame_done(now.lin + 64'(8 * term));
            gap_bytes = 4 - term;
            mon = MonIdle;
          end
        end
      endcase
    end
  end

  // End of the latest wire byte while a close is pulled in, and frames that
  // the MAC hands back before their Start
  longint unsigned late_last_end = 0;
  int unsigned late_handbacks = 0;
  always @(posedge clk) begin
    if (rst_n && late_on && tx_valid) begin
      if ((tx_ctrl == 4'b1111 && tx_data == {4{CodeError}}) ||
          (tx_ctrl[0] && tx_data[7:0] == CodeStart)) begin
        late_last_end = now.lin + 64'd32;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (!tx_ctrl[lane]) late_last_end = now.lin + 64'(8 * (lane + 1));
        end
      end
    end
    if (rst_n && u_mac.exp_end_valid && u_mac.exp_end_cut) begin
      late_handbacks++;
      if (wire_q.size() > int'(mon != MonIdle)) begin
        cut_id = wire_q[int'(mon != MonIdle)].id;
        cut_pending = 1'b1;
        wire_q.delete(int'(mon != MonIdle));
      end else begin
        check(1'b0, "frame handed back that was never picked");
      end
    end
  end

  // CPU instance: picks regardless of gates, highest class first
  entry_t cpu_q[NumClasses][$];
  int unsigned cpu_refresh[NumClasses];
  always @(posedge clk) begin
    if (!rst_n) begin
      cpu_pick_ready <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        cpu_head[c] <= '0;
        cpu_refresh[c] = 0;
      end
    end else begin
      if (cpu_deq_valid) begin
        int unsigned c;
        c = int'(cpu_deq_tc);
        check(cpu_pick_valid && cpu_pick_ready, "CPU dequeue with a pick");
        check(cpu_head_last[c].valid, "CPU pick of a valid head");
        for (int h = c + 1; h < NumClasses; h++) begin
          check(!cpu_head_last[h].valid, $sformatf("CPU class %0d picked over %0d", c, h));
        end
        if (cpu_q[c].size() != 0) void'(cpu_q[c].pop_front());
        cpu_refresh[c] = 2;
        cpu_picks++;
      end
      for (int c = 0; c < NumClasses; c++) begin
        cpu_head_last[c] <= cpu_head[c];
        if (cpu_refresh[c] != 0) begin
          cpu_refresh[c]--;
          cpu_head[c] <= '0;
        end else begin
          cpu_head[c].valid <= cpu_q[c].size() != 0;
          cpu_head[c].entry <= '{frame: CellW'(c), len: LenW'(64), tick: '0, edit_len: LenW'(64)};
        end
        if (cpu_q[c].size() < 2 && $urandom_range(99) < 3) begin
          entry_t e;
          e.id   = c;
          e.len  = 64;
          e.push = 1'b0;
          cpu_q[c].push_back(e);
        end
      end
      cpu_pick_ready <= $urandom_range(99) < 30;
    end
  end

  // Scheduler with a pick lead far beyond the build's default, so that picks
  // follow one another as fast as the scheduler allows. Its queue model
  // presents a new head in the third cycle after a dequeue, as the main one
  // does. Every class is open and every frame fits, so strict priority sends
  // each frame of the high class ahead of any frame of the low class.
  localparam int unsigned LeadCycles = 800;
  localparam int unsigned LeadHigh = NumClasses - 1;
  localparam int unsigned LeadLow = 0;
  localparam int unsigned LeadQuickCycles = 6;
  gft_qhead_t lead_head[NumClasses];
  gft_gate_status_t lead_gate;
  logic lead_deq_valid;
  logic [ClassW-1:0] lead_deq_tc;
  logic lead_pick_valid;
  gft_pick_t lead_pick;
  logic lead_start;
  entry_t lead_q[NumClasses][$];
  int unsigned lead_refresh[NumClasses];
  longint unsigned lead_start_due[$];
  longint unsigned lead_last_pick = 0;
  int unsigned lead_picks = 0;
  int unsigned lead_quick_picks = 0;

  always_comb begin
    lead_gate = '0;
    for (int c = 0; c < NumClasses; c++) begin
      lead_gate.open[c] = 1'b1;
      lead_gate.open_until[c] = now.lin[31:0] + 32'd1_000_000_000;
    end
  end

  gft_egr_sched #(
      .Port          (0),
      .PickLeadCycles(LeadCycles)
  ) u_lead (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (lead_head),
      .gate           (lead_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       ('0),
      .tx_start       (lead_start),
      .tx_withheld    (1'b0),
      .tx_free_valid  (1'b0),
      .tx_free_ns     (32'h0),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (1'b0),
      .resend_ready   (),
      .resend         ('0),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (lead_deq_valid),
      .deq_tc         (lead_deq_tc),
      .pick_valid     (lead_pick_valid),
      .pick_ready     (1'b1),
      .pick           (lead_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (),
      .step_ready     (),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_start <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        lead_head[c] <= '0;
        lead_refresh[c] = 0;
      end
    end else begin
      // Check each pick against the queues and strict priority
      if (lead_deq_valid) begin
        int unsigned c;
        c = int'(lead_deq_tc);
        check(lead_pick_valid, "long lead: dequeue with a pick");
        check(lead_q[c].size() != 0, $sformatf("long lead: pick from empty class %0d", c));
        if (lead_q[c].size() != 0) begin
          entry_t head;
          head = lead_q[c].pop_front();
          check(lead_pick.frame == CellW'(head.id) && lead_pick.len == LenW'(head.len),
                "long lead: pick is the head of its queue");
        end
        for (int h = c + 1; h < NumClasses; h++) begin
          check(lead_q[h].size() == 0, $sformatf(
                "long lead: class %0d picked while class %0d holds a frame", c, h));
        end
        if (lead_picks != 0 && cycle - lead_last_pick <= LeadQuickCycles) lead_quick_picks++;
        lead_picks++;
        lead_last_pick  = cycle;
        lead_refresh[c] = 2;
        lead_start_due.push_back(cycle + 20);
      end

      // Stand in for the transmitter's start of each picked frame
      lead_start <= 1'b0;
      if (lead_start_due.size() != 0 && cycle >= lead_start_due[0]) begin
        lead_start <= 1'b1;
        void'(lead_start_due.pop_front());
      end

      // Present the heads, blank for two cycles after a dequeue
      for (int c = 0; c < NumClasses; c++) begin
        if (lead_refresh[c] != 0) begin
          lead_refresh[c]--;
          lead_head[c] <= '0;
        end else if (lead_q[c].size() != 0) begin
          lead_head[c].valid <= 1'b1;
          lead_head[c].entry.frame <= CellW'(lead_q[c][0].id);
          lead_head[c].entry.len <= LenW'(lead_q[c][0].len);
          lead_head[c].entry.edit_len <= edited_len(lead_q[c][0]);
          lead_head[c].entry.tick <= '0;
        end else begin
          lead_head[c] <= '0;
        end
      end
    end
  end

  // Shaped scheduler against a credit model written from the shaper rules.
  // Every class is backlogged, the line is modelled from the picks, and the
  // model's credit must equal the scheduler's in every cycle.
  localparam int unsigned ShapeWire = 20;
  localparam longint ShapeLow = -(64'sd2048 <<< 20);
  gft_qhead_t shape_head[NumClasses];
  gft_gate_status_t shape_gate;
  gft_port_cfg_t shape_cfg;
  logic shape_deq_valid;
  logic [ClassW-1:0] shape_deq_tc;
  logic shape_pick_valid;
  gft_pick_t shape_pick;
  logic shape_start;
  bit shape_on = 1'b0;
  bit shape_closing = 1'b0;
  bit shape_feed = 1'b0;
  entry_t shape_q[NumClasses][$];
  int unsigned shape_refresh[NumClasses];
  int unsigned shape_since[NumClasses];
  longint shape_credit[NumClasses];
  longint shape_slope_last[NumClasses];
  gft_port_cfg_t shape_cfg_next;
  longint unsigned shape_bytes[NumClasses];
  longint unsigned shape_frames[NumClasses];
  longint unsigned shape_line_free = 0;
  longint unsigned shape_start_due[$];
  longint unsigned shape_start_cls[$];
  longint unsigned shape_start_bytes[$];
  int unsigned shape_mismatch = 0;
  int unsigned shape_early = 0;
  int unsigned shape_depth[NumClasses];
  int unsigned shape_min_len = 60;
  int unsigned shape_max_len = 1518;

  // Close class gates in turn for part of every 40 us when asked
  always_comb begin
    shape_gate = '0;
    for (int c = 0; c < NumClasses; c++) begin
      longint unsigned phase;
      phase = (now.lin + 64'(c) * 7_000) % 40_000;
      shape_gate.open[c] = !shape_closing || phase >= 12_000;
      shape_gate.open_until[c] = shape_closing ? 32'(now.lin - phase + 40_000) :
          now.lin[31:0] + 32'd1_000_000_000;
    end
  end

  gft_egr_sched #(
      .Port(2)
  ) u_shape (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (shape_head),
      .gate           (shape_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       (shape_cfg),
      .tx_start       (shape_start),
      .tx_withheld    (1'b0),
      .tx_free_valid  (1'b0),
      .tx_free_ns     (32'h0),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (1'b0),
      .resend_ready   (),
      .resend         ('0),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (shape_deq_valid),
      .deq_tc         (shape_deq_tc),
      .pick_valid     (shape_pick_valid),
      .pick_ready     (1'b1),
      .pick           (shape_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (),
      .step_ready     (),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  function automatic int unsigned shape_head_len(int unsigned c);
    return (shape_q[c].size() != 0) ? shape_q[c][0].len : 0;
  endfunction

  function automatic int unsigned shape_charge(int unsigned c);
    return (shape_q[c].size() != 0) ? int'(edited_len(shape_q[c][0])) + 4 + ShapeWire : 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !shape_on) begin
      shape_start <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        shape_head[c] <= '0;
        shape_refresh[c] = 0;
        shape_since[c] = 100;
        shape_credit[c] = 0;
        shape_slope_last[c] = 0;
        shape_q[c].delete();
      end
      shape_start_due.delete();
      shape_start_cls.delete();
      shape_start_bytes.delete();
      shape_line_free = cycle;
    end else begin
      // Step the model credit by the rules, pick charge first
      for (int c = 0; c < NumClasses; c++) begin
        longint slope;
        longint hi;
        longint next;
        bit waiting;
        slope = longint'(shape_cfg.cbs_slope[c]);
        hi = longint'(shape_cfg.cbs_hi_credit[c]) <<< 20;
        waiting = shape_head[c].valid || shape_since[c] <= 5;
        next = shape_credit[c];
        if (shape_deq_valid && int'(shape_deq_tc) == c) begin
          if (slope != 0 && shape_credit[c] < 0) begin
            check(1'b0, $sformatf("shaped class %0d picked with credit %0d", c, shape_credit[c]));
          end
          next -= longint'(shape_charge(c)) <<< 20;
        end
        if (slope == 0 || slope != shape_slope_last[c]) begin
          next = 0;
        end else if (!shape_gate.open[c]) begin
          next = next;
        end else if (waiting) begin
          next += 25 * slope;
          if (next > hi) next = hi;
        end else if (next > 0) begin
          next = 0;
        end else begin
          next += 25 * slope;
          if (next > 0) next = 0;
        end
        if (next < ShapeLow) next = ShapeLow;
        shape_credit[c] = next;
        shape_slope_last[c] = slope;
      end

      // Queues: pop on a dequeue, present heads two cycles later
      if (shape_deq_valid) begin
        int unsigned c;
        longint unsigned start;
        c = int'(shape_deq_tc);
        check(shape_q[c].size() != 0, "shaped pick from a queue that holds a frame");
        shape_refresh[c] = 2;
        shape_since[c] = 0;
        // The line takes the frame at least 20 cycles after its pick
        start = (cycle + 20 > shape_line_free) ? cycle + 20 : shape_line_free;
        shape_start_due.push_back(start);
        shape_start_cls.push_back(c);
        check(shape_pick.len == LenW'(shape_head_len(c)), "shaped pick is the head of its queue");
        shape_start_bytes.push_back(shape_charge(c));
        shape_line_free = start + ((shape_charge(c) - 12) * 8 * 2 + 24) / 25 + 2;
        if (shape_q[c].size() != 0) void'(shape_q[c].pop_front());
      end
      shape_start <= 1'b0;
      if (shape_start_due.size() != 0 && cycle >= shape_start_due[0]) begin
        int unsigned c;
        shape_start <= 1'b1;
        c = int'(shape_start_cls.pop_front());
        shape_bytes[c] += shape_start_bytes.pop_front();
        shape_frames[c]++;
        void'(shape_start_due.pop_front());
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (shape_since[c] < 100) shape_since[c]++;
        if (shape_refresh[c] != 0 || !shape_feed) begin
          shape_refresh[c]--;
          shape_head[c] <= '0;
        end else if (shape_q[c].size() != 0) begin
          shape_head[c].valid <= 1'b1;
          shape_head[c].entry.frame <= CellW'(shape_q[c][0].id);
          shape_head[c].entry.len <= LenW'(shape_q[c][0].len);
          shape_head[c].entry.edit_len <= edited_len(shape_q[c][0]);
          shape_head[c].entry.tick <= '0;
        end else begin
          shape_head[c] <= '0;
        end
        if (shape_q[c].size() < shape_depth[c]) begin
          entry_t e;
          e.id   = c + 1;
          e.len  = $urandom_range(shape_max_len, shape_min_len);
          e.push = $urandom_range(2) == 0;
          shape_q[c].push_back(e);
        end
      end
    end
  end

  // Compare the model credit with the scheduler's after every update
  always @(negedge clk) begin
    if (rst_n && shape_on) begin
      for (int c = 0; c < NumClasses; c++) begin
        longint held;
        held = longint'(u_shape.u_shaper.credit[c]);
        if (held != shape_credit[c]) begin
          shape_mismatch++;
          if (shape_mismatch < 5)
            check(1'b0, $sformatf("class %0d credit %0d, model %0d", c, held, shape_credit[c]));
        end
      end
    end
  end

  // Run the shaped instance and check each shaped class's bytes against
  // its idle slope by the bounds of the specification
  task automatic shape_run(input string what, input int unsigned cycles, input bit closing);
    longint unsigned start_cycle;
    longint unsigned bytes_before[NumClasses];
    $display("tb_egr_sched: shaper, %s", what);
    shape_closing = closing;
    @(negedge clk);
    shape_cfg  = shape_cfg_next;
    shape_on   = 1'b1;
    shape_feed = 1'b1;
    repeat (2_000) @(posedge clk);
    start_cycle = cycle;
    for (int c = 0; c < NumClasses; c++) bytes_before[c] = shape_bytes[c];
    repeat (cycles) @(posedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      longint unsigned slope;
      real share;
      real sent;
      real limit;
      slope = longint'(shape_cfg.cbs_slope[c]);
      sent  = real'(shape_bytes[c] - bytes_before[c]);
      share = real'(slope) * 12.5 * real'(cycle - start_cycle) / 524_288.0;
      limit = real'(shape_cfg.cbs_hi_credit[c]) + 8_192.0;
      if (slope != 0) begin
        $display("tb_egr_sched: class %0d idle slope %0d: %0.0f bytes sent, slope share %0.0f", c,
                 slope, sent, share);
        check(sent <= share + limit, $sformatf(
              "class %0d sent %0.0f bytes, above %0.0f + %0.0f", c, sent, share, limit));
        // Only the highest shaped class is never held by another shaped class
        if (!closing && c == NumClasses - 1 && shape_depth[c] != 0 &&
            shape_cfg.cbs_hi_credit[c] >= 16'd4096)
          check(sent >= share - limit, $sformatf(
                "class %0d sent %0.0f bytes, below %0.0f - %0.0f", c, sent, share, limit));
      end
    end
    check(shape_mismatch == 0, $sformatf("%0d cycles with the credit off the model", shape_mismatch
          ));
    // Let the picked frames start before the model is cleared
    shape_feed = 1'b0;
    repeat (20) @(posedge clk);
    while (shape_start_due.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    @(negedge clk);
    shape_on  = 1'b0;
    shape_cfg = '0;
    repeat (200) @(posedge clk);
  endtask

  // Two contexts, early ends and resends on one scheduler. The line model
  // starts express picks in order and runs one preemptable frame at a time
  // behind them, without splitting it.
  localparam int unsigned CtxPickToStart = 20;
  gft_qhead_t ctx_head[NumClasses];
  gft_gate_status_t ctx_gate;
  gft_port_cfg_t ctx_cfg;
  logic ctx_deq_valid;
  logic [ClassW-1:0] ctx_deq_tc;
  logic ctx_pick_valid;
  gft_pick_t ctx_pick;
  logic ctx_pre_pick_valid;
  gft_pick_t ctx_pre_pick;
  logic [1:0] ctx_abort;
  logic ctx_step_ready;
  logic ctx_start;
  logic ctx_pre_active;
  logic ctx_pre_begin = 1'b0;
  logic [31:0] ctx_pre_end_ns;
  logic ctx_resend_valid;
  logic ctx_resend_ready;
  gft_pick_t ctx_resend_pick;
  bit ctx_resend_pre;
  bit ctx_on = 1'b0;
  bit ctx_hold = 1'b0;
  // Keep every queue backlogged, express ones included
  bit ctx_backlog = 1'b0;
  // Hold as the scheduler ranked the pick, a clock edge before it is seen
  bit ctx_hold_ranked = 1'b0;
  entry_t ctx_q[NumClasses][$];
  int unsigned ctx_refresh[NumClasses];
  longint unsigned ctx_close[NumClasses];
  // Each close as the ranking saw it, a cycle before the pick
  longint unsigned ctx_close_seen[NumClasses];
  longint unsigned ctx_line_free = 0;
  longint unsigned ctx_free_at = 0;
  logic [31:0] ctx_free_ns;
  longint unsigned ctx_pre_free = 0;

  typedef struct {
    int unsigned id;
    int unsigned cls;
    int unsigned edited;
    longint unsigned start;
    bit pre;
    bit again;
  } ctx_rec_t;
  ctx_rec_t ctx_due[$];
  ctx_rec_t ctx_wire;
  bit ctx_wire_busy = 1'b0;
  longint unsigned ctx_wire_end = 0;
  ctx_rec_t ctx_pre_wire;
  ctx_rec_t ctx_pre_due[$];
  bit ctx_feed = 1'b0;
  bit ctx_pre_busy = 1'b0;
  longint unsigned ctx_pre_until = 0;
  ctx_rec_t ctx_returns[$];
  ctx_rec_t ctx_held[NumClasses][$];
  longint unsigned ctx_opened[NumClasses];
  int unsigned ctx_cut_id = 0;
  int unsigned ctx_pre_cut_id = 0;
  int unsigned ctx_pre_early = 0;
  bit ctx_again = 1'b0;
  int unsigned ctx_x_picks = 0;
  int unsigned ctx_p_picks = 0;
  int unsigned ctx_aborts = 0;
  int unsigned ctx_pre_aborts = 0;
  int unsigned ctx_resent = 0;
  int unsigned ctx_cuts = 0;
  int unsigned ctx_seen[NumClasses];
  longint unsigned ctx_pre_seen_at[NumClasses];
  longint unsigned ctx_cfg_at = 0;
  // Show the classes of the frames returned and not yet held as a reader
  // does, refuse a preemptable frame that the scheduler withholds at its
  // start, and check the order of each class at every preemptable start
  bit ctx_order = 1'b0;
  logic [NumClasses-1:0] ctx_wait_classes = '0;
  logic [NumClasses-1:0] ctx_pre_withhold;
  longint unsigned ctx_wait_at[NumClasses];
  int unsigned ctx_withheld = 0;
  int unsigned ctx_behind = 0;

  assign ctx_pre_end_ns = ctx_pre_busy ? 32'(ctx_pre_until) : now.lin[31:0];

  // Report the line free at the time the express line next allows a Start,
  // which holds still while it waits out the gap after a frame, as the MAC's
  // figure does
  assign ctx_free_ns = (now.lin < ctx_free_at) ? 32'(ctx_free_at) : now.lin[31:0] + 32'd13;

  // Class gates with a close that can be pulled in by a late swap
  always_comb begin
    ctx_gate = '0;
    ctx_gate.hold = ctx_hold;
    for (int c = 0; c < NumClasses; c++) begin
      ctx_gate.open[c] = now.lin < ctx_close[c];
      ctx_gate.open_until[c] = 32'(ctx_close[c]);
    end
  end

  gft_egr_sched #(
      .Port(0)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (ctx_head),
      .gate           (ctx_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       (ctx_cfg),
      .tx_start       (ctx_start),
      .tx_withheld    (1'b0),
      .tx_free_valid  (!ctx_wire_busy),
      .tx_free_ns     (ctx_free_ns),
      .pre_active     (ctx_pre_active),
      .pre_start      (1'b0),
      .pre_frag_end_ns(ctx_pre_end_ns),
      .pre_fin_ns     (ctx_pre_end_ns),
      .pre_begin      (ctx_pre_begin),
      .exp_due        (),
      .resend_valid   (ctx_resend_valid),
      .resend_ready   (ctx_resend_ready),
      .resend         ({ctx_resend_pre, ctx_resend_pick}),
      .resend_room    (),
      .resend_wait    (ctx_order ? ctx_wait_classes : '0),
      .resend_again   ('0),
      .deq_valid      (ctx_deq_valid),
      .deq_tc         (ctx_deq_tc),
      .pick_valid     (ctx_pick_valid),
      .pick_ready     (1'b1),
      .pick           (ctx_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (ctx_pre_pick_valid),
      .pre_pick_ready (1'b1),
      .pre_pick       (ctx_pre_pick),
      .abort          (ctx_abort),
      .withhold       (),
      .pre_withhold   (ctx_pre_withhold),
      .step_ready     (ctx_step_ready),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  function automatic bit ctx_express(int unsigned c);
    return !ctx_cfg.preempt_en || ctx_cfg.express_mask[c];
  endfunction

  function automatic int unsigned ctx_wire_ns(int unsigned edited);
    return (edited + 12) * 8;
  endfunction

  // Check one pick against its context, strict priority, the gates and the
  // resend held for it
  task automatic ctx_check_pick(input gft_pick_t p, input bit pre, input bit dequeued);
    int unsigned c;
    c = int'(p.tc);
    ctx_again = 1'b0;
    // A pick in the two cycles after a write of the configuration was ranked before it
    check(ctx_express(c) == !pre || cycle <= ctx_cfg_at + 2, $sformatf(
          "class %0d picked for the %s context", c, pre ? "preemptable" : "express"));
    if (pre) check(!ctx_hold_ranked, "no preemptable pick while hold is set");
    if (ctx_held[c].size() != 0) begin
      check(!dequeued && p.frame == CellW'(ctx_held[c][0].id), $sformatf(
            "class %0d picks its resend %0d before its queue, frame %0d",
            c,
            ctx_held[c][0].id,
            p.frame
            ));
      void'(ctx_held[c].pop_front());
      ctx_resent++;
      ctx_again = 1'b1;
    end else begin
      check(dequeued, "a pick from the queue dequeues");
      check(ctx_q[c].size() != 0 && p.frame == CellW'(ctx_q[c][0].id),
            "pick is the head of its queue");
      if (ctx_q[c].size() != 0) void'(ctx_q[c].pop_front());
      ctx_refresh[c] = 2;
    end
    // Every queue is backlogged, so the highest open class of the context wins
    for (int h = c + 1; h < NumClasses; h++) begin
      // An express class waits while the preemptable context holds a frame of it
      if (ctx_express(
              h
          ) == !pre && ctx_seen[h] >= 3 && now.lin + 64'd40_000 < ctx_close[h] &&
              cycle > ctx_opened[h] + 3 && cycle > ctx_pre_seen_at[h] + 6 && cycle > ctx_cfg_at + 6 &&
              !(ctx_order && cycle <= ctx_wait_at[h] + 6))
        check(1'b0, $sformatf("class %0d picked over open class %0d", c, h));
    end
  endtask

  always @(posedge clk) ctx_hold_ranked <= ctx_hold;

  always @(posedge clk) begin
    if (!rst_n || !ctx_on) begin
      ctx_start <= 1'b0;
      ctx_pre_active <= 1'b0;
      ctx_resend_valid <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        ctx_head[c] <= '0;
        ctx_refresh[c] = 0;
        ctx_seen[c] = 0;
        ctx_close_seen[c] = ctx_close[c];
      end
      ctx_due.delete();
      ctx_pre_due.delete();
      ctx_wire_busy = 1'b0;
      ctx_pre_busy  = 1'b0;
      ctx_line_free = cycle;
      ctx_returns.delete();
      for (int c = 0; c < NumClasses; c++) ctx_held[c].delete();
    end else begin
      if (ctx_deq_valid) check(ctx_pick_valid || ctx_pre_pick_valid, "dequeue only with a pick");
      if (ctx_pick_valid) begin
        ctx_rec_t r;
        ctx_check_pick(ctx_pick, 1'b0, ctx_deq_valid);
        r.id = ctx_pick.frame;
        r.cls = ctx_pick.tc;
        r.edited = ctx_pick.len;
        r.pre = 1'b0;
        r.again = ctx_again;
        r.start = cycle + CtxPickToStart;
        ctx_due.push_back(r);
        ctx_x_picks++;
      end
      if (ctx_pre_pick_valid) begin
        ctx_check_pick(ctx_pre_pick, 1'b1, ctx_deq_valid);
        begin
          ctx_rec_t r;
          longint unsigned fin;
          r.id = ctx_pre_pick.frame;
          r.cls = ctx_pre_pick.tc;
          r.edited = ctx_pre_pick.len;
          r.pre = 1'b1;
          r.again = ctx_again;
          r.start = cycle + CtxPickToStart;
          ctx_pre_due.push_back(r);
          // The whole frame must fit before its gate closes, except for a
          // resend handed back in soft reset, which never reaches the line.
          // A close pulled in during the cycle before the pick is judged
          // when the frame reaches the line.
          fin = now.lin + 64'(CtxPickToStart * 13 + ctx_wire_ns(ctx_pre_pick.len));
          check(ctx_cfg.soft_reset || fin <= ctx_close_seen[ctx_pre_pick.tc], $sformatf(
                "preemptable class %0d frame picked %0d ns short of its close",
                ctx_pre_pick.tc,
                longint'(fin - ctx_close_seen[ctx_pre_pick.tc])
                ));
        end
        ctx_p_picks++;
      end

      // Express line: start in order, run for the wire time
      ctx_start <= 1'b0;
      if (ctx_wire_busy && now.lin >= ctx_wire_end) begin
        ctx_wire_busy = 1'b0;
        ctx_line_free = cycle + 8;
        ctx_free_at = now.lin + 64'd100;
      end
      if (!ctx_wire_busy && ctx_due.size() != 0 && cycle >= ctx_due[0].start &&
          cycle >= ctx_line_free) begin
        ctx_wire = ctx_due.pop_front();
        ctx_wire_busy = 1'b1;
        ctx_wire_end = now.lin + 64'(ctx_wire_ns(ctx_wire.edited));
        ctx_start <= 1'b1;
      end

      // Preemptable line: one frame at a time beside the express line,
      // active until its end and low for a cycle before the next
      if (ctx_pre_busy && now.lin >= ctx_pre_until && !ctx_pre_active) ctx_pre_busy = 1'b0;
      if (!ctx_pre_busy && !ctx_pre_active && ctx_pre_due.size() != 0 &&
          cycle >= ctx_pre_due[0].start) begin
        ctx_pre_wire  = ctx_pre_due.pop_front();
        ctx_pre_busy  = 1'b1;
        ctx_pre_until = now.lin + 64'(ctx_wire_ns(ctx_pre_wire.edited));
        if (ctx_order) ctx_pre_first_word();
      end
      ctx_pre_active <= ctx_pre_busy && now.lin < ctx_pre_until;

      // An abort ends the frame at once and returns it a few cycles later
      if (ctx_abort[0]) begin
        check(ctx_wire_busy, "express abort with a frame on the wire");
        // The scheduler projects the end from the cycle after the Start, and
        // judges a resend with 10 bytes of edits allowed
        check(ctx_wire_end + (ctx_wire.again ? 64'd93 : 64'd13) > ctx_close[ctx_wire.cls],
              "express abort of a frame that would not fit");
        check(ctx_wire.id != ctx_cut_id || now.lin + 64'd150 <= ctx_close[ctx_wire.cls], $sformatf(
              "express abort %0d ns before the close, expected at least 150",
              longint'(ctx_close[ctx_wire.cls] - now.lin)
              ));
        ctx_aborts++;
        if (ctx_wire_busy) begin
          ctx_rec_t r;
          r = ctx_wire;
          r.pre = 1'b0;
          r.start = cycle + 4;
          ctx_returns.push_back(r);
        end
        ctx_wire_busy = 1'b0;
        ctx_line_free = cycle + 8;
        ctx_free_at = now.lin + 64'd100;
      end
      if (ctx_abort[1]) begin
        // The abort can trail a frame that ended as its gate closed by a
        // cycle, and comes up to 200 ns ahead of a close that the frame on
        // the wire would pass
        check(
            (ctx_pre_busy || now.lin <= ctx_pre_until + 64'd26) &&
              (now.lin >= ctx_close[ctx_pre_wire.cls] - 64'd13 ||
               (ctx_pre_until + 64'd13 > ctx_close[ctx_pre_wire.cls] &&
                now.lin + 64'd213 >= ctx_close[ctx_pre_wire.cls])),
            $sformatf(
            "preemptable abort at its gate's close, class %0d close %0d now %0d",
            ctx_pre_wire.cls,
            ctx_close[ctx_pre_wire.cls],
            now.lin
            ));
        ctx_pre_aborts++;
        if (now.lin < ctx_close[ctx_pre_wire.cls]) ctx_pre_early++;
        check(ctx_pre_wire.id != ctx_pre_cut_id || now.lin + 64'd150 <= ctx_close[ctx_pre_wire.cls],
              $sformatf("preemptable abort %0d ns before the close, expected at least 150",
                        longint'(ctx_close[ctx_pre_wire.cls] - now.lin)));
        if (ctx_pre_busy) begin
          ctx_rec_t r;
          r = ctx_pre_wire;
          r.pre = 1'b1;
          r.start = cycle + 4;
          ctx_returns.push_back(r);
        end
        ctx_pre_until = now.lin;
      end
      // Return each frame ended early, holding it until it is taken
      if (ctx_resend_valid && ctx_resend_ready) begin
        ctx_held[ctx_resend_pick.tc].push_back(ctx_returns.pop_front());
      end
      ctx_wait_classes <= '0;
      foreach (ctx_returns[k]) begin
        ctx_wait_classes[ctx_returns[k].cls] <= 1'b1;
        ctx_wait_at[ctx_returns[k].cls] = cycle;
      end
      ctx_resend_valid <= 1'b0;
      if (ctx_returns.size() != 0 && cycle >= ctx_returns[0].start &&
          !(ctx_resend_valid && ctx_resend_ready && ctx_returns.size() == 0)) begin
        ctx_resend_valid <= 1'b1;
        ctx_resend_pre <= ctx_returns[0].pre;
        ctx_resend_pick.frame <= CellW'(ctx_returns[0].id);
        ctx_resend_pick.len <= LenW'(ctx_returns[0].edited);
        ctx_resend_pick.tc <= ClassW'(ctx_returns[0].cls);
      end

      // Queues with a two-cycle head refresh, lengths without edits
      for (int c = 0; c < NumClasses; c++) begin
        ctx_close_seen[c] = ctx_close[c];
        if (ctx_refresh[c] != 0 || !ctx_feed) begin
          if (ctx_refresh[c] != 0) ctx_refresh[c]--;
          ctx_head[c] <= '0;
        end else if (ctx_q[c].size() != 0) begin
          ctx_head[c].valid <= 1'b1;
          ctx_head[c].entry.frame <= CellW'(ctx_q[c][0].id);
          ctx_head[c].entry.len <= LenW'(ctx_q[c][0].len);
          ctx_head[c].entry.edit_len <= LenW'(ctx_q[c][0].len);
          ctx_head[c].entry.tick <= '0;
        end else begin
          ctx_head[c] <= '0;
        end
        ctx_seen[c] = ctx_head[c].valid ? ctx_seen[c] + 1 : 0;
        if (ctx_pre_holds(c)) ctx_pre_seen_at[c] = cycle;
        // Keep the preemptable classes backlogged and the express ones
        // lightly loaded, so that both contexts get the line
        if (ctx_q[c].size() < 2 && (!ctx_express(c) || ctx_backlog || $urandom_range(9999) < 2)) begin
          entry_t e;
          e.id   = 100 * (c + 1) + $urandom_range(99);
          e.len  = $urandom_range(1518, 60);
          e.push = 1'b0;
          ctx_q[c].push_back(e);
        end
      end
    end
  end

  // Take the first word of a preemptable frame into the line model. A frame
  // withheld by the scheduler is refused, and its line is busy for two
  // cycles, as the merge sublayer drops its words. Any other frame that is
  // not a held resend picked again must find no older frame of its class
  // returned or held.
  task automatic ctx_pre_first_word();
    int unsigned older;
    older = ctx_held[ctx_pre_wire.cls].size();
    foreach (ctx_returns[k]) if (ctx_returns[k].cls == ctx_pre_wire.cls) older++;
    if (ctx_pre_withhold[ctx_pre_wire.cls]) begin
      ctx_rec_t r;
      r = ctx_pre_wire;
      r.start = cycle + 4;
      ctx_returns.push_back(r);
      ctx_pre_until = now.lin + 64'd25;
      ctx_withheld++;
      if (older != 0) ctx_behind++;
    end else if (!ctx_pre_wire.again) begin
      check(older == 0, $sformatf(
            "preemptable class %0d frame %0d starts ahead of %0d older frames of its class still to be resent",
            ctx_pre_wire.cls, ctx_pre_wire.id, older));
    end
  endtask

  // Writes of PORT_PREEMPT while the preemptable context holds frames:
  // PREEMPT_EN cleared, or a preemptable class added to EXPRESS_MASK. At
  // most three express frames are picked while PREEMPT_EN is clear and a
  // preemptable frame picked before the write is unfinished, and no frame
  // of a class while the preemptable context still holds one of it. The
  // port then serves every class in the express context. While PREEMPT_EN
  // is clear, resumes are announced on pre_begin, in whose cycle and the
  // three after no express frame is picked.
  bit ctx_writes = 1'b0;
  int unsigned ctx_write_rounds = 0;
  int unsigned ctx_write_early = 0;
  int unsigned ctx_write_later = 0;
  int unsigned ctx_off_picks = 0;
  int unsigned ctx_off_most = 0;
  int unsigned ctx_begins = 0;
  int unsigned ctx_begin_picks = 0;
  int unsigned ctx_begin_age = 4;
  longint unsigned ctx_write_at = 0;
  gft_port_cfg_t ctx_cfg_before;
  typedef enum {
    WriteIdle,
    WriteBusy,
    WriteAfter
  } write_state_e;
  write_state_e ctx_write_state = WriteIdle;

  function automatic bit ctx_pre_holds(int unsigned c);
    if (ctx_pre_busy && ctx_pre_wire.cls == c) return 1'b1;
    foreach (ctx_pre_due[i]) if (ctx_pre_due[i].cls == c) return 1'b1;
    return 1'b0;
  endfunction

  // Announce a resume for one cycle now and then while PREEMPT_EN is clear
  always @(posedge clk) begin
    ctx_pre_begin <= ctx_writes && ctx_on && ctx_write_state == WriteAfter &&
        !ctx_cfg.preempt_en && cycle % 53 == 0;
    if (ctx_pre_begin) ctx_begins++;
  end

  always @(negedge clk) begin
    if (!ctx_writes || !ctx_on) begin
      ctx_write_state <= WriteIdle;
      ctx_backlog = 1'b0;
    end else begin
      // An announced resume holds express picks off in its cycle and the three after
      if (ctx_pre_begin) ctx_begin_age = 0;
      else if (ctx_begin_age < 4) ctx_begin_age++;
      if (ctx_begin_age < 4 && ctx_pick_valid) begin
        ctx_begin_picks++;
        check(1'b0, $sformatf("class %0d picked %0d cycles after an announced resume",
                              ctx_pick.tc, ctx_begin_age));
      end
      unique case (ctx_write_state)
        WriteIdle: begin
          if (ctx_pre_busy && cycle > ctx_write_at + 3000) begin
            ctx_cfg_before = ctx_cfg;
            if (ctx_write_rounds % 2 == 0) begin
              ctx_cfg.preempt_en = 1'b0;
              ctx_backlog = 1'b1;
            end else begin
              ctx_cfg.express_mask[ctx_pre_wire.cls] = 1'b1;
            end
            ctx_write_rounds++;
            ctx_off_picks = 0;
            ctx_write_at = cycle;
            ctx_cfg_at = cycle;
            ctx_write_state <= WriteBusy;
          end
        end
        WriteBusy: begin
          // Count every pick made under the written setting towards the
          // limit, as the scheduler does. A pick in the cycle after the write
          // was ranked before it, so only later ones are held to the class
          // rule.
          if (ctx_pick_valid && cycle > ctx_write_at) begin
            if (!ctx_cfg.preempt_en && (ctx_pre_due.size() != 0 || ctx_pre_busy || ctx_pre_active))
              ctx_off_picks++;
            if (ctx_off_picks > ctx_off_most) ctx_off_most = ctx_off_picks;
            if ((ctx_pre_holds(ctx_pick.tc) && cycle > ctx_write_at + 1) || ctx_off_picks > 3) begin
              ctx_write_early++;
              check(1'b0, $sformatf(
                    "class %0d picked %0d cycles after a write, %0d picked since, preemptable line %0d due %0d",
                    ctx_pick.tc, cycle - ctx_write_at, ctx_off_picks, ctx_pre_busy,
                    ctx_pre_due.size()));
            end
          end
          if (ctx_pre_due.size() == 0 && !ctx_pre_busy && !ctx_pre_active) begin
            ctx_write_at = cycle;
            // Keep every class busy, so that express picks follow closely
            ctx_backlog = 1'b1;
            ctx_write_state <= WriteAfter;
          end
        end
        default: begin
          if (ctx_pick_valid) ctx_write_later++;
          if (cycle > ctx_write_at + 3000) begin
            ctx_cfg = ctx_cfg_before;
            ctx_write_at = cycle;
            ctx_cfg_at = cycle;
            ctx_backlog = 1'b0;
            ctx_write_state <= WriteIdle;
          end
        end
      endcase
    end
  end

  // Windows of each class in turn, with late swaps that pull a close in
  task automatic ctx_run(input string what, input int unsigned cycles, input bit cuts);
    $display("tb_egr_sched: contexts, %s", what);
    for (int c = 0; c < NumClasses; c++) ctx_close[c] = now.lin + 64'd30_000;
    @(negedge clk);
    ctx_on   = 1'b1;
    ctx_feed = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int c = 0; c < NumClasses; c++) begin
        // Reopen a closed class for a random window
        if (now.lin >= ctx_close[c] + 64'd2_000 && $urandom_range(99) < 5) begin
          ctx_close[c]  = now.lin + 64'($urandom_range(60_000, 3_000));
          ctx_opened[c] = cycle;
        end
      end
      ctx_hold = ctx_cfg.preempt_en && (now.lin % 100_000) < 10_000;
      // Pull in the close of the express frame on the wire. Only that
      // frame is sure to end before a close at least 400 ns away, because a
      // frame picked but not started can start after it.
      if (cuts && ctx_wire_busy && ctx_close[ctx_wire.cls] >= ctx_wire_end && $urandom_range(
              2999
          ) == 0) begin
        longint unsigned cut;
        cut = now.lin + 64'($urandom_range(3_000, 20));
        if (cut < ctx_close[ctx_wire.cls]) begin
          ctx_close[ctx_wire.cls] = cut;
          ctx_cut_id = (cut >= now.lin + 64'd400) ? ctx_wire.id : 0;
          ctx_cuts++;
        end
      end
      // Also close the gate of a preemptable frame under way, which is
      // ended ahead of a close at least 400 ns away that it would pass
      if (cuts && ctx_pre_busy && ctx_close[ctx_pre_wire.cls] >= ctx_pre_until && $urandom_range(
              2999
          ) == 0) begin
        longint unsigned cut;
        cut = now.lin + 64'($urandom_range(3_000, 20));
        ctx_close[ctx_pre_wire.cls] = cut;
        ctx_pre_cut_id = (cut >= now.lin + 64'd400 && cut < ctx_pre_until) ? ctx_pre_wire.id : 0;
        ctx_cuts++;
      end
      // Close it more often while a frame of its class is picked behind it
      if (cuts && ctx_order && ctx_pre_busy && u_ctx.pre_count == 2'd2 &&
          u_ctx.pre_tc[1] == ClassW'(ctx_pre_wire.cls) && ctx_close[ctx_pre_wire.cls] >= ctx_pre_until &&
          ctx_pre_until > now.lin + 64'd70 && $urandom_range(9) == 0) begin
        longint unsigned cut;
        cut = now.lin + 64'($urandom_range(int'(ctx_pre_until - now.lin) - 50, 20));
        begin
          ctx_close[ctx_pre_wire.cls] = cut;
          ctx_pre_cut_id = (cut >= now.lin + 64'd400) ? ctx_pre_wire.id : 0;
          ctx_cuts++;
        end
      end
    end
    // Let every pick and resend reach the line before the model is cleared
    ctx_feed = 1'b0;
    for (int c = 0; c < NumClasses; c++) ctx_close[c] = now.lin + 64'd10_000_000;
    ctx_hold = 1'b0;
    repeat (20) @(posedge clk);
    for (
        int n = 0;
        n < 200_000 && (ctx_due.size() != 0 || ctx_pre_due.size() != 0 ||
                                     ctx_wire_busy || ctx_pre_busy || ctx_returns.size() != 0);
        n++
    )
      @(posedge clk);
    check(ctx_due.size() == 0 && ctx_returns.size() == 0, "contexts: every pick and resend sent");
    repeat (200) @(posedge clk);
    @(negedge clk);
    ctx_on = 1'b0;
    repeat (2_000) @(posedge clk);
    $display(
        "tb_egr_sched: %0d express and %0d preemptable picks, %0d cuts, %0d and %0d aborts, %0d resent",
        ctx_x_picks, ctx_p_picks, ctx_cuts, ctx_aborts, ctx_pre_aborts, ctx_resent);
  endtask

  // Cut-through reservation on one scheduler, driven step by step
  gft_qhead_t ct_head[NumClasses];
  gft_gate_status_t ct_gate;
  gft_port_cfg_t ct_cfg;
  gft_ct_sched_t ct_state;
  gft_ct_claim_t ct_claim;
  logic ct_hold = 1'b0;
  logic ct_claim_valid = 1'b0;
  logic ct_release = 1'b0;
  logic ct_start = 1'b0;
  logic ct_free_valid = 1'b1;
  logic ct_resend_valid = 1'b0;
  gft_pick_t ct_resend_pick = '0;
  logic ct_deq_valid;
  logic [ClassW-1:0] ct_deq_tc;
  logic ct_pick_valid;
  gft_pick_t ct_pick;
  longint unsigned ct_close[NumClasses];
  longint unsigned ct_pick_lin = 0;
  int unsigned ct_picks = 0;
  int ct_pick_tc = -1;
  int unsigned ct_pick_frame = 0;

  always_comb begin
    ct_gate = '0;
    for (int c = 0; c < NumClasses; c++) begin
      ct_gate.open[c] = now.lin < ct_close[c];
      ct_gate.open_until[c] = 32'(ct_close[c]);
    end
  end

  gft_egr_sched #(
      .Port(1)
  ) u_ct (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (ct_head),
      .gate           (ct_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       (ct_cfg),
      .tx_start       (ct_start),
      .tx_withheld    (1'b0),
      .tx_free_valid  (ct_free_valid),
      .tx_free_ns     (now.lin[31:0] + 32'd100),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (ct_resend_valid),
      .resend_ready   (),
      .resend         ({1'b0, ct_resend_pick}),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (ct_deq_valid),
      .deq_tc         (ct_deq_tc),
      .pick_valid     (ct_pick_valid),
      .pick_ready     (1'b1),
      .pick           (ct_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (),
      .step_ready     (),
      .ct_state       (ct_state),
      .ct_hold        (ct_hold),
      .ct_claim_valid (ct_claim_valid),
      .ct_claim       (ct_claim),
      .ct_release     (ct_release)
  );

  // Each pick empties its class queue
  always @(posedge clk) begin
    if (ct_pick_valid) begin
      ct_picks++;
      ct_pick_lin = now.lin;
      ct_pick_tc  = int'(ct_pick.tc);
      ct_pick_frame = int'(ct_pick.frame);
      ct_head[ct_pick.tc] <= '0;
    end
  end

  task automatic ct_put(input int unsigned c, input int unsigned len);
    @(negedge clk);
    ct_head[c].valid = 1'b1;
    ct_head[c].entry = '{frame: CellW'(500 + c), len: LenW'(len), tick: '0, edit_len: LenW'(len)};
  endtask

  task automatic ct_tests();
    longint unsigned claim_end;
    longint credit_before;
    int unsigned picks_before;
    int unsigned high;
    $display("tb_egr_sched: cut-through reservation");
    high = NumClasses - 1;
    for (int c = 0; c < NumClasses; c++) begin
      ct_head[c]  = '0;
      ct_close[c] = now.lin + 64'd100_000_000;
    end
    ct_cfg = '0;
    ct_cfg.cbs_slope[high] = 17'd6554;
    ct_cfg.cbs_hi_credit[high] = 16'd4096;
    repeat (20) @(posedge clk);

    // Idle port: every class empty and none eligible, free from about now
    check(ct_state.class_empty[NumClasses-1:0] == '1, "cut-through: every class empty");
    check(ct_state.elig[NumClasses-1:0] == '0, $sformatf(
          "cut-through: classes %b eligible with every queue empty", ct_state.elig[NumClasses-1:0]));
    check($signed(ct_state.free_ns - now.lin[31:0]) >= 0 && $signed(ct_state.free_ns - now.lin[31:0]
          ) < 1_000, "cut-through: idle port free now");

    // A class is eligible, and blocks the copies of lower classes, only
    // while its queue holds a frame or a resend of it is held
    $display("tb_egr_sched: cut-through, eligible classes");
    @(negedge clk);
    ct_hold = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      ct_put(c, 200);
      repeat (8) @(negedge clk);
      check(ct_state.elig[NumClasses-1:0] == NumClasses'(1 << c), $sformatf(
            "cut-through: classes %b eligible with a frame of class %0d alone",
            ct_state.elig[NumClasses-1:0],
            c
            ));
      ct_head[c] = '0;
      repeat (8) @(negedge clk);
      check(ct_state.elig[NumClasses-1:0] == '0, $sformatf(
            "cut-through: classes %b eligible once class %0d is empty again",
            ct_state.elig[NumClasses-1:0],
            c
            ));
    end
    picks_before = ct_picks;
    ct_resend_pick = '{frame: CellW'(600), len: LenW'(200), tc: ClassW'(0)};
    ct_resend_valid = 1'b1;
    @(negedge clk);
    ct_resend_valid = 1'b0;
    repeat (8) @(negedge clk);
    check(ct_state.elig[NumClasses-1:0] == NumClasses'(1) && !ct_state.class_empty[0], $sformatf(
          "cut-through: classes %b eligible with a resend of class 0 held",
          ct_state.elig[NumClasses-1:0]
          ));
    ct_hold = 1'b0;
    for (int n = 0; n < 200 && ct_picks == picks_before; n++) @(negedge clk);
    check(ct_picks == picks_before + 1 && ct_pick_frame == 600,
          "cut-through: held resend picked once the hold ends");
    repeat (10) @(negedge clk);
    ct_start = 1'b1;
    @(negedge clk);
    ct_start = 1'b0;
    repeat (8) @(negedge clk);
    check(ct_state.elig[NumClasses-1:0] == '0 && u_ct.pend_count == 0,
          "cut-through: no class eligible once the resend has left");

    // Hold: a queued frame is not picked while cut-through decides
    @(negedge clk);
    ct_hold = 1'b1;
    picks_before = ct_picks;
    ct_put(0, 200);
    repeat (100) @(posedge clk);
    check(ct_picks == picks_before, "cut-through: no pick while held");
    check(!ct_state.class_empty[0], "cut-through: class 0 not empty");

    // Claim for the shaped class: its credit is charged, its eligibility
    // drops, and the free time moves past the claim's end
    credit_before = longint'(u_ct.u_shaper.credit[high]);
    @(negedge clk);
    ct_claim.tc = ClassW'(high);
    ct_claim.start_ns = now.lin[31:0] + 32'd300;
    ct_claim.end_ns = now.lin[31:0] + 32'd300 + 32'd2_096;
    ct_claim.wire_bytes = LenW'(262);
    claim_end = now.lin + 64'd2_396;
    ct_claim_valid = 1'b1;
    @(negedge clk);
    ct_claim_valid = 1'b0;
    ct_hold = 1'b0;
    check(
        longint'(u_ct.u_shaper.credit[high]) <= credit_before - (longint'(274) <<< 20) + 64'd400_000,
        $sformatf(
        "cut-through: claim charged %0d, expected 274 bytes",
        (credit_before - longint'(u_ct.u_shaper.credit[high])) >>> 20
        ));
    @(negedge clk);
    repeat (2) @(negedge clk);
    check(!ct_state.elig[high], "cut-through: shaped class not eligible after its charge");
    // The projection takes three cycles and its offer to cut-through one more
    repeat (2) @(negedge clk);
    check($signed(ct_state.free_ns - 32'(claim_end)) >= 0, "cut-through: free time past the claim");

    // The stored frame waits for the copy: picked no earlier than the pick
    // window ahead of the copy's end
    fork
      begin
        // The copy starts on time and ends by its claim
        while (now.lin < claim_end - 64'd2_096) @(posedge clk);
        @(negedge clk);
        ct_free_valid = 1'b0;
        ct_start = 1'b1;
        @(negedge clk);
        ct_start = 1'b0;
        while (now.lin < claim_end) @(posedge clk);
        @(negedge clk);
        ct_free_valid = 1'b1;
      end
      begin
        while (ct_picks == picks_before && now.lin < claim_end + 64'd20_000) @(posedge clk);
      end
    join
    check(ct_picks == picks_before + 1 && ct_pick_tc == 0, "cut-through: stored frame picked");
    check(ct_pick_lin + 64'((PickLead + PickToWire + 40) * 13) >= claim_end, $sformatf(
          "cut-through: stored frame picked %0d ns before the copy's end",
          longint'(claim_end - ct_pick_lin)
          ));
    check(!u_ct.u_proj.ct_due && u_ct.pend_count == 1, "cut-through: copy Start told from the picks");
    @(negedge clk);
    ct_start = 1'b1;
    @(negedge clk);
    ct_start = 1'b0;
    repeat (5) @(posedge clk);
    check(u_ct.pend_count == 0, "cut-through: stored frame started after the copy");

    // A frame that fits only if the claim were ignored is not picked
    @(negedge clk);
    ct_hold = 1'b1;
    @(negedge clk);
    ct_claim.tc = ClassW'(0);
    ct_claim.start_ns = now.lin[31:0] + 32'd300;
    ct_claim.end_ns = now.lin[31:0] + 32'd300 + 32'd10_000;
    ct_claim.wire_bytes = LenW'(1_250);
    claim_end = now.lin + 64'd10_300;
    ct_claim_valid = 1'b1;
    @(negedge clk);
    ct_claim_valid = 1'b0;
    ct_hold = 1'b0;
    picks_before = ct_picks;
    ct_close[0] = claim_end + 64'((200 + 12) * 8) - 64'd100;
    ct_put(0, 200);
    while (now.lin < ct_close[0] + 64'd1_000) @(posedge clk);
    check(ct_picks == picks_before,
          "cut-through: a frame that ends past its close behind a copy is held");
    ct_release = 1'b1;
    @(negedge clk);
    ct_release  = 1'b0;
    ct_close[0] = now.lin + 64'd100_000;
    repeat (200) @(posedge clk);
    check(ct_picks == picks_before + 1 && ct_pick_tc == 0,
          "cut-through: picked once its gate allows");
    for (int c = 0; c < NumClasses; c++) ct_head[c] = '0;
    // Clear the port, whose last pick never reaches a line, before the
    // checks that run behind these
    @(negedge clk);
    ct_cfg.soft_reset = 1'b1;
    repeat (5) @(negedge clk);
    ct_cfg.soft_reset = 1'b0;
  endtask

  function automatic longint unsigned later_lin(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Watch the free time offered to cut-through for a jump after a pick
  task automatic ct_free_steady(input string what, input int unsigned picks_before);
    logic [31:0] settled;
    for (int n = 0; n < 10 && ct_picks == picks_before; n++) @(negedge clk);
    check(ct_picks == picks_before + 1, $sformatf("%s: stored frame picked", what));
    repeat (2) @(negedge clk);
    settled = ct_state.free_ns;
    for (int n = 0; n < 6; n++) begin
      @(negedge clk);
      check(ct_state.free_ns == settled, $sformatf(
            "%s: free time moved from %0d to %0d ns %0d cycles after the pick", what, settled,
            ct_state.free_ns, n + 3));
    end
  endtask

  // A copy at its limit whose last word leaves for the editor 100 ns before
  // its claimed end, and a stored frame picked in the cycles behind that
  task automatic ct_release_tests();
    longint unsigned claim_end;
    longint unsigned release_lin;
    longint unsigned free_bound;
    int unsigned picks_before;
    $display("tb_egr_sched: cut-through copy at its limit released, stored frame picked behind it");
    for (int c = 0; c < NumClasses; c++) begin
      ct_head[c]  = '0;
      ct_close[c] = now.lin + 64'd100_000_000;
    end
    repeat (20) @(negedge clk);
    ct_hold = 1'b1;
    @(negedge clk);
    ct_claim.tc = ClassW'(NumClasses - 1);
    ct_claim.start_ns = now.lin[31:0] + 32'd300;
    ct_claim.end_ns = now.lin[31:0] + 32'd300 + 32'd2_496;
    ct_claim.wire_bytes = LenW'(312);
    claim_end = now.lin + 64'd2_796;
    ct_claim_valid = 1'b1;
    @(negedge clk);
    ct_claim_valid = 1'b0;
    ct_hold = 1'b0;

    // Start the copy on time
    while (now.lin < claim_end - 64'd2_496) @(negedge clk);
    ct_free_valid = 1'b0;
    ct_start = 1'b1;
    @(negedge clk);
    ct_start = 1'b0;

    // Release it and queue the stored frame a cycle later
    while (now.lin < claim_end - 64'd100) @(negedge clk);
    picks_before = ct_picks;
    release_lin = now.lin;
    ct_release = 1'b1;
    ct_put(0, 60);
    ct_release = 1'b0;
    ct_free_steady("release", picks_before);
    // The stored frame's P is the later of its reach and the copy's claimed end with its gap
    free_bound = later_lin(claim_end + 64'(u_ct.GapNs), ct_pick_lin + 64'(u_ct.PickToWireNs)) +
        64'((64 + 8) * 8) + 64'(u_ct.GapNs);
    check($signed(ct_state.free_ns - 32'(free_bound)) <= 0, $sformatf(
          "release: free time %0d ns after the stored frame's projected end",
          $signed(ct_state.free_ns - 32'(free_bound))));
    $display("tb_egr_sched: release %0d ns before the claimed end, stored frame picked %0d ns after it",
             claim_end - release_lin, ct_pick_lin - release_lin);
    check(ct_pick_lin <= release_lin + 64'd50, "release: stored frame picked within 4 cycles of the release");
    while (now.lin < claim_end) @(negedge clk);
    ct_free_valid = 1'b1;
    @(negedge clk);
    ct_start = 1'b1;
    @(negedge clk);
    ct_start = 1'b0;
    repeat (5) @(negedge clk);
    check(u_ct.pend_count == 0, "release: stored frame started after the copy");
    repeat (100) @(negedge clk);

    // A frame picked while the MAC is free, whose Start comes a cycle before
    // its P, and a second frame picked while the MAC's free time from now
    // passes that P. The second pick lands only where the pick window is
    // longer than the span of the first frame and the cycles to its P.
    $display("tb_egr_sched: frame picked while the free MAC's time passes the P of a frame not yet started");
    if (u_ct.WindowNs < 32'd760 + 32'd60) begin
      $display("tb_egr_sched: not run on this build, the pick window of %0d ns is shorter than 820 ns",
               u_ct.WindowNs);
    end else begin
      longint unsigned first_at;
      longint unsigned start_lin;
      picks_before = ct_picks;
      ct_put(0, 60);
      for (int n = 0; n < 20 && ct_picks == picks_before; n++) @(negedge clk);
      check(ct_picks == picks_before + 1, "free MAC: first frame picked");
      first_at = now.lin + 64'($signed(u_ct.u_proj.pend_start[0] - now.lin[31:0]));
      while (now.lin + 64'd60 < first_at) @(negedge clk);
      picks_before = ct_picks;
      fork
        begin
          // Start the first frame a cycle before its P
          while (now.lin + 64'd13 < first_at) @(negedge clk);
          start_lin = now.lin;
          ct_free_valid = 1'b0;
          ct_start = 1'b1;
          @(negedge clk);
          ct_start = 1'b0;
        end
        begin
          ct_put(1 % NumClasses, 60);
          ct_free_steady("free MAC", picks_before);
        end
      join
      $display("tb_egr_sched: second frame picked %0d ns ahead of the first frame's P",
               longint'(first_at) - longint'(ct_pick_lin));
      check(ct_pick_lin < start_lin, "free MAC: second frame picked before the first one started");
      repeat (20) @(negedge clk);
      ct_free_valid = 1'b1;
      ct_start = 1'b1;
      @(negedge clk);
      ct_start = 1'b0;
      repeat (5) @(negedge clk);
      check(u_ct.pend_count == 0, "free MAC: both frames started");
    end
    for (int c = 0; c < NumClasses; c++) ct_head[c] = '0;
    @(negedge clk);
    ct_cfg.soft_reset = 1'b1;
    repeat (5) @(negedge clk);
    ct_cfg.soft_reset = 1'b0;
  endtask

  // Preemptable frames behind a hold on one scheduler. The line model sends
  // one preemptable frame at a time, without boundaries, stops it while the
  // hold lasts and sends a waiting express frame between two preemptable
  // ones. A preemptable frame starts as late as the delay from pick to wire
  // allows after the one before it leaves. Each preemptable pick must fit
  // before its close when started after the frames picked before it.
  localparam int unsigned HoldPickToStart = 20;
  localparam int unsigned HoldGapNs = 96;
  localparam int unsigned HoldXClass = NumClasses - 1;
  gft_qhead_t hold_head[NumClasses];
  gft_gate_status_t hold_gate;
  gft_port_cfg_t hold_cfg;
  logic hold_deq_valid;
  logic [ClassW-1:0] hold_deq_tc;
  logic hold_pick_valid;
  gft_pick_t hold_pick;
  logic hold_pre_pick_valid;
  gft_pick_t hold_pre_pick;
  logic hold_tx_start = 1'b0;
  logic hold_pre_start = 1'b0;
  logic hold_pre_active = 1'b0;
  logic hold_pre_begin = 1'b0;
  logic [31:0] hold_pre_end_ns;
  logic hold_exp_due;
  gft_ct_sched_t hold_ct_state;
  logic hold_claim_valid = 1'b0;
  logic hold_withheld = 1'b0;
  logic [1:0] hold_abort;
  longint unsigned hold_abort_at = 0;
  longint unsigned hold_pre_start_at = 0;
  gft_ct_claim_t hold_claim = '0;
  bit hold_run = 1'b0;
  bit hold_on = 1'b0;
  longint unsigned hold_close[NumClasses];

  typedef struct {
    int unsigned id;
    int unsigned cls;
    longint unsigned wire_time;
    longint unsigned due;
  } hold_rec_t;
  hold_rec_t hold_pre_q[$];
  hold_rec_t hold_x_q[$];
  bit hold_pre_busy = 1'b0;
  longint hold_pre_left = 0;
  longint unsigned hold_pre_free = 0;
  longint unsigned hold_pre_next = 0;
  bit hold_x_busy = 1'b0;
  longint unsigned hold_x_end = 0;
  longint unsigned hold_x_free = 0;
  longint unsigned hold_last_lin = 0;
  int unsigned hold_pre_id = 0;
  int unsigned hold_pre_picks = 0;
  int unsigned hold_x_picks = 0;
  int unsigned hold_pre_starts = 0;
  int unsigned hold_x_starts = 0;
  int unsigned hold_last_id = 0;
  int unsigned hold_order_errors = 0;
  int unsigned hold_x_behind = 0;
  int unsigned hold_lead = HoldPickToStart;
  bit hold_check_first = 1'b0;
  longint unsigned hold_x_pick_lin = 0;
  int unsigned hold_first_checks = 0;

  always_comb begin
    hold_gate = '0;
    hold_gate.hold = hold_on;
    for (int c = 0; c < NumClasses; c++) begin
      hold_gate.open[c] = now.lin < hold_close[c];
      hold_gate.open_until[c] = 32'(hold_close[c]);
    end
  end

  assign hold_pre_end_ns = hold_pre_busy ? 32'(now.lin + 64'(hold_pre_left)) :
      hold_x_busy ? 32'(hold_x_end) : now.lin[31:0];

  gft_egr_sched #(
      .Port(0)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (hold_head),
      .gate           (hold_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       (hold_cfg),
      .tx_start       (hold_tx_start),
      .tx_withheld    (hold_withheld),
      .tx_free_valid  (!hold_x_busy),
      .tx_free_ns     (now.lin[31:0] + 32'd100),
      .pre_active     (hold_pre_active),
      .pre_start      (hold_pre_start),
      .pre_frag_end_ns(hold_pre_end_ns),
      .pre_fin_ns     (hold_pre_end_ns),
      .pre_begin      (hold_pre_begin),
      .exp_due        (hold_exp_due),
      .resend_valid   (1'b0),
      .resend_ready   (),
      .resend         ('0),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (hold_deq_valid),
      .deq_tc         (hold_deq_tc),
      .pick_valid     (hold_pick_valid),
      .pick_ready     (1'b1),
      .pick           (hold_pick),
      .ahead_valid    (),
      .ahead_frame    (),
      .ahead_ready    (1'b0),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (hold_pre_pick_valid),
      .pre_pick_ready (1'b1),
      .pre_pick       (hold_pre_pick),
      .abort          (hold_abort),
      .withhold       (),
      .step_ready     (),
      .ct_state       (hold_ct_state),
      .ct_hold        (1'b0),
      .ct_claim_valid (hold_claim_valid),
      .ct_claim       (hold_claim),
      .ct_release     (1'b0)
  );

  always @(posedge clk) begin
    longint unsigned elapsed;
    elapsed = now.lin - hold_last_lin;
    hold_last_lin = now.lin;
    if (!rst_n || !hold_run) begin
      hold_tx_start <= 1'b0;
      hold_pre_start <= 1'b0;
      hold_pre_begin <= 1'b0;
      hold_pre_active <= 1'b0;
      hold_pre_q.delete();
      hold_x_q.delete();
      hold_pre_busy = 1'b0;
      hold_x_busy = 1'b0;
      hold_pre_free = now.lin;
      hold_pre_next = now.lin;
      hold_x_free = now.lin;
    end else begin
      // Take the picks, and check each preemptable one against the least
      // time that the frames picked before it hold the line
      if (hold_pre_pick_valid) begin
        hold_rec_t r;
        longint unsigned first;
        r.id = hold_pre_pick.frame;
        r.cls = hold_pre_pick.tc;
        r.wire_time = 64'(wire_ns(int'(hold_pre_pick.len)) - 80);
        r.due = cycle + hold_lead;
        first = now.lin;
        if (hold_pre_busy) first += 64'(hold_pre_left) + HoldGapNs;
        foreach (hold_pre_q[k]) first += hold_pre_q[k].wire_time + HoldGapNs;
        if (hold_check_first) begin
          // Count the express frames that go first, each no earlier than
          // its due cycle, and compare the least first byte with the P
          // that the pick was judged with
          first = now.lin;
          if (hold_pre_busy) first += 64'(hold_pre_left) + HoldGapNs;
          if (hold_x_busy) first = hold_x_end + HoldGapNs;
          foreach (hold_x_q[k]) begin
            longint unsigned x_due;
            x_due = now.lin + ((hold_x_q[k].due - cycle) * 25) / 2;
            if (first < x_due) first = x_due;
            first += hold_x_q[k].wire_time + HoldGapNs;
          end
          foreach (hold_pre_q[k]) first += hold_pre_q[k].wire_time + HoldGapNs;
          check($signed(u_hold.pre_first_q - 32'(first)) >= 0, $sformatf(
                "hold: class %0d frame %0d picked with P %0d ns before its least first byte",
                r.cls, r.id, $signed(32'(first) - u_hold.pre_first_q)));
          hold_first_checks++;
        end
        check(first + r.wire_time + 25 <= hold_close[r.cls], $sformatf(
              "hold: class %0d frame %0d picked %0d ns short of its close behind the frames picked before it",
              r.cls,
              r.id,
              longint'(first + r.wire_time + 25 - hold_close[r.cls])
              ));
        check(hold_head[r.cls].valid && hold_pre_pick.frame == hold_head[r.cls].entry.frame,
              "hold: preemptable pick is the head of its queue");
        $display("tb_egr_sched: hold: frame %0d picked at %0d ns, first byte %0d ns on at the earliest",
                 r.id, now.lin, first - now.lin);
        hold_pre_q.push_back(r);
        hold_pre_picks++;
        hold_head[r.cls] <= '0;
      end
      if (hold_pick_valid) begin
        hold_rec_t r;
        r.id = hold_pick.frame;
        r.cls = hold_pick.tc;
        r.wire_time = 64'(wire_ns(int'(hold_pick.len)) - 80);
        r.due = cycle + hold_lead;
        hold_x_q.push_back(r);
        hold_x_pick_lin = now.lin;
        hold_x_picks++;
        hold_head[r.cls] <= '0;
      end

      // Express line: the frame waits for the preemptable frame to end
      hold_tx_start <= 1'b0;
      if (hold_x_busy && now.lin >= hold_x_end) begin
        hold_x_busy = 1'b0;
        hold_x_free = now.lin + HoldGapNs;
      end
      if (!hold_x_busy && !hold_pre_busy && hold_x_q.size() != 0 && cycle >= hold_x_q[0].due &&
          now.lin >= hold_pre_free) begin
        hold_rec_t r;
        r = hold_x_q.pop_front();
        hold_x_busy = 1'b1;
        hold_x_end = now.lin + r.wire_time;
        hold_tx_start <= 1'b1;
        hold_x_starts++;
        hold_x_behind = hold_pre_starts;
      end

      // Preemptable line: no headway under a hold, whole frames in order.
      // A frame begins and starts in one cycle, which it announces as the
      // merge sublayer does.
      hold_pre_start <= 1'b0;
      hold_pre_begin <= 1'b0;
      if (hold_pre_busy && hold_abort[1]) begin
        hold_pre_busy = 1'b0;
        hold_pre_free = now.lin + HoldGapNs;
        hold_pre_next = now.lin + (64'(u_hold.PickToWireCycles) * 25) / 2;
        hold_abort_at = now.lin;
      end
      if (hold_pre_busy && !hold_on) begin
        hold_pre_left -= longint'(elapsed);
        if (hold_pre_left <= 0) begin
          hold_pre_busy = 1'b0;
          hold_pre_free = now.lin + HoldGapNs;
          hold_pre_next = now.lin + (64'(u_hold.PickToWireCycles) * 25) / 2;
        end
      end
      if (!hold_pre_busy && !hold_pre_active && !hold_on && !hold_x_busy &&
          hold_x_q.size() == 0 && hold_pre_q.size() != 0 && cycle >= hold_pre_q[0].due &&
          now.lin >= hold_pre_next && now.lin >= hold_x_free) begin
        hold_rec_t r;
        r = hold_pre_q.pop_front();
        if (r.id <= hold_last_id) hold_order_errors++;
        hold_last_id = r.id;
        hold_pre_busy = 1'b1;
        hold_pre_left = longint'(r.wire_time);
        hold_pre_start <= 1'b1;
        hold_pre_begin <= 1'b1;
        hold_pre_starts++;
        hold_pre_start_at = now.lin;
      end
      hold_pre_active <= hold_pre_busy;
    end
  end

  task automatic hold_put(input int unsigned c, input int unsigned len);
    @(negedge clk);
    hold_pre_id++;
    hold_head[c].valid = 1'b1;
    hold_head[c].entry = '{
        frame: CellW'(800 + hold_pre_id),
        len: LenW'(len),
        tick: '0,
        edit_len: LenW'(len)
    };
  endtask

  task automatic hold_wait(input string what, input int unsigned picks, input bit pre);
    int unsigned n;
    n = 0;
    while ((pre ? hold_pre_picks : hold_x_picks) < picks && n < 100_000) begin
      @(negedge clk);
      n++;
    end
    check(n < 100_000, $sformatf("hold: %s picked", what));
  endtask

  // A frame picked ahead of a hold, and a frame picked behind it before it
  // starts. The close of their class leaves room for the first two only.
  task automatic hold_tests();
    longint unsigned release_at;
    longint unsigned z_left;
    $display("tb_egr_sched: preemptable frames behind a hold");
    for (int c = 0; c < NumClasses; c++) begin
      hold_head[c]  = '0;
      hold_close[c] = now.lin + 64'd100_000_000;
    end
    hold_cfg = '0;
    hold_cfg.preempt_en = 1'b1;
    hold_cfg.express_mask = MaxClasses'(1 << HoldXClass);
    hold_on = 1'b0;
    hold_run = 1'b1;
    repeat (20) @(negedge clk);

    // The first frame starts, the second is picked near its end and the
    // hold stops the first with a few hundred ns left
    hold_put(0, 1500);
    hold_wait("first frame", 1, 1'b1);
    hold_put(0, 1500);
    hold_wait("second frame", 2, 1'b1);
    @(negedge clk);
    hold_on = 1'b1;
    release_at = now.lin + 64'd17_000;
    z_left = hold_pre_busy ? 64'(hold_pre_left) : 64'd0;
    check(hold_pre_busy && hold_pre_q.size() == 1, "hold: first frame on the wire, second picked");
    hold_close[0] = release_at + z_left + (64'(u_hold.PickToWireCycles) * 25) / 2 +
        64'(wire_ns(1500) - 80) + 64'd1_000;
    $display("tb_egr_sched: hold of 17 us with %0d ns of the first frame left, class 0 closes %0d ns after the release",
             z_left, hold_close[0] - release_at);
    hold_put(0, 300);
    while (now.lin < release_at) @(negedge clk);
    hold_on = 1'b0;

    // The third frame does not fit behind the second, which has not started
    while (hold_pre_starts < 2 && now.lin < release_at + 64'd20_000) @(negedge clk);
    check(hold_pre_starts == 2, "hold: second frame started after the release");
    repeat (200) @(negedge clk);
    check(hold_pre_picks == 2, $sformatf(
          "hold: %0d preemptable picks while the third frame cannot fit, expected 2", hold_pre_picks));

    // With its close moved out it is picked, and an express frame picked
    // next goes between the second and third frames
    hold_close[0] = now.lin + 64'd100_000_000;
    hold_wait("third frame", 3, 1'b1);
    hold_put(HoldXClass, 200);
    hold_wait("express frame", 1, 1'b0);
    for (int n = 0; n < 100_000 && (hold_pre_q.size() != 0 || hold_x_q.size() != 0 ||
         hold_pre_busy || hold_x_busy); n++)
      @(negedge clk);
    check(hold_pre_starts == 3 && hold_x_starts == 1 && hold_order_errors == 0, $sformatf(
          "hold: %0d preemptable and %0d express frames started, %0d out of order",
          hold_pre_starts, hold_x_starts, hold_order_errors));
    check(hold_x_behind == 2, $sformatf(
          "hold: express frame sent behind %0d preemptable frames, expected 2", hold_x_behind));
    $display("tb_egr_sched: hold: %0d preemptable and %0d express frames sent", hold_pre_starts,
             hold_x_starts);
    repeat (100) @(negedge clk);
    hold_run = 1'b0;
    hold_cfg = '0;
    repeat (20) @(negedge clk);
  endtask

  // Express frames picked after a preemptable frame and before its Start.
  // The line model starts every frame as late as the delay from pick to
  // wire allows, so an express frame picked some cycles after the
  // preemptable one ends after the preemptable P moved by the express span.
  // The preemptable frame then starts behind it, and a preemptable frame
  // picked behind both must be judged from the express frame's end.
  task automatic express_first_tests();
    int unsigned rounds;
    int unsigned behind;
    $display("tb_egr_sched: express frames picked before a preemptable Start");
    for (int c = 0; c < NumClasses; c++) begin
      hold_head[c]  = '0;
      hold_close[c] = now.lin + 64'd100_000_000;
    end
    hold_cfg = '0;
    hold_cfg.preempt_en = 1'b1;
    hold_cfg.express_mask = MaxClasses'(1 << HoldXClass);
    hold_on = 1'b0;
    // The Start reaches the scheduler a cycle after the model sends it
    hold_lead = u_hold.PickToWireCycles - 1;
    hold_check_first = 1'b1;
    hold_first_checks = 0;
    hold_run = 1'b1;
    repeat (20) @(negedge clk);

    // Place the express head from 3 to the delay from pick to wire less 2
    // cycles after the preemptable pick
    rounds = 0;
    behind = 0;
    for (int delay = 3; delay + 2 < int'(u_hold.PickToWireCycles); delay++) begin
      int unsigned pre_picks;
      int unsigned x_picks;
      int unsigned starts;
      bit first_pick;
      pre_picks = hold_pre_picks;
      x_picks = hold_x_picks;
      starts = hold_pre_starts;
      hold_put(0, 100 + 4 * delay);
      hold_wait("preemptable frame", pre_picks + 1, 1'b1);
      repeat (delay) @(negedge clk);
      hold_put(HoldXClass, 64 + delay);
      hold_wait("express frame", x_picks + 1, 1'b0);

      // Pick a second preemptable frame behind both
      first_pick = hold_pre_starts == starts;
      if (first_pick) begin
        behind++;
        hold_put(0, 120);
        hold_wait("frame behind", pre_picks + 2, 1'b1);
      end
      for (int n = 0; n < 100_000 && (hold_pre_q.size() != 0 || hold_x_q.size() != 0 ||
           hold_pre_busy || hold_x_busy); n++)
        @(negedge clk);
      check(hold_x_behind == starts + (first_pick ? 0 : 1), $sformatf(
            "express first, delay %0d: express frame sent behind %0d preemptable frames, expected %0d",
            delay, hold_x_behind - starts, first_pick ? 0 : 1));
      repeat (50) @(negedge clk);
      rounds++;
    end
    $display("tb_egr_sched: express first: %0d rounds, %0d express picks before the preemptable Start, %0d first bytes checked",
             rounds, behind, hold_first_checks);
    check(behind + 2 >= rounds, $sformatf(
          "express first: %0d of %0d express frames picked before the preemptable Start", behind,
          rounds));
    check(hold_first_checks == rounds + behind, $sformatf(
          "express first: %0d preemptable first bytes checked, expected %0d", hold_first_checks,
          rounds + behind));
    hold_check_first = 1'b0;
    hold_lead = HoldPickToStart;
    repeat (100) @(negedge clk);
    hold_run = 1'b0;
    hold_cfg = '0;
    repeat (20) @(negedge clk);
  endtask

  // Land one cut-through claim of the express class for the hold instance.
  // With copy_bytes set the model also sends the copy from its P, for that
  // many bytes on the wire.
  task automatic hold_claim_once(input int unsigned copy_bytes = 0);
    int unsigned bytes;
    @(negedge clk);
    bytes = (copy_bytes != 0) ? copy_bytes : 75;
    hold_claim.tc = ClassW'(HoldXClass);
    hold_claim.start_ns = now.lin[31:0] + 32'd300;
    hold_claim.end_ns = now.lin[31:0] + 32'd300 + 32'(bytes * 8);
    hold_claim.wire_bytes = LenW'(bytes);
    if (copy_bytes != 0) begin
      hold_rec_t r;
      r.id = 0;
      r.cls = HoldXClass;
      r.wire_time = 64'(bytes * 8);
      r.due = cycle + 24;
      hold_x_q.push_back(r);
    end
    hold_claim_valid = 1'b1;
    #1;
    check(hold_exp_due, "cut-through hold: preemptable starts held in the cycle a claim lands");
    @(negedge clk);
    hold_claim_valid = 1'b0;
  endtask

  // Cut-through state of a port behind a preemptable start, and claims
  // while a preemptable frame picked before a write of PREEMPT_EN is
  // unfinished. A claim sees the port through a registered state, so the
  // port must be shown busy from the cycle after the start, before the
  // fragment end reaches that state.
  task automatic hold_ct_tests();
    int unsigned starts;
    int unsigned x_picks;
    int unsigned pre_picks;
    $display("tb_egr_sched: cut-through behind preemptable starts");
    for (int c = 0; c < NumClasses; c++) begin
      hold_head[c]  = '0;
      hold_close[c] = now.lin + 64'd100_000_000;
    end
    hold_cfg = '0;
    hold_cfg.preempt_en = 1'b1;
    hold_cfg.express_mask = MaxClasses'(1 << HoldXClass);
    hold_on = 1'b0;
    hold_run = 1'b1;
    repeat (20) @(negedge clk);

    // Check the free time of the port in the cycles after a start
    starts = hold_pre_starts;
    hold_put(0, 500);
    for (int n = 0; n < 10_000 && !hold_pre_begin; n++) @(negedge clk);
    check(hold_pre_begin, "cut-through hold: preemptable frame begins");
    for (int k = 1; k <= 8; k++) begin
      @(negedge clk);
      check($signed(hold_ct_state.free_ns - now.lin[31:0]) >= $signed(32'(hold_pre_left)),
            $sformatf("cut-through hold: port shown free %0d ns from now %0d cycles after a preemptable start, with %0d ns of it left",
                      $signed(hold_ct_state.free_ns - now.lin[31:0]), k, hold_pre_left));
    end
    for (int n = 0; n < 100_000 && (hold_pre_busy || hold_pre_active); n++) @(negedge clk);
    repeat (50) @(negedge clk);

    // Hold preemptable starts from the cycle a claim lands
    check(!hold_exp_due, "cut-through hold: nothing due on an idle port");
    hold_claim_once();
    check(hold_exp_due, "cut-through hold: preemptable starts held behind a claim");
    for (int n = 0; n < 3_000 && hold_exp_due; n++) @(negedge clk);
    check(!hold_exp_due, "cut-through hold: a claim that never starts is forgotten");
    repeat (50) @(negedge clk);

    // Claim a copy between a preemptable pick and its Start. The frame
    // waits behind the copy, which the model sends at its P, so the
    // scheduler's bound of its Start must take the copy's claimed end. The
    // P of the next frame is checked against the model's line.
    hold_lead = u_hold.PickToWireCycles - 1;
    hold_check_first = 1'b1;
    hold_first_checks = 0;
    pre_picks = hold_pre_picks;
    starts = hold_pre_starts;
    hold_put(0, 200);
    hold_wait("preemptable frame before a claim", pre_picks + 1, 1'b1);
    repeat (2) @(negedge clk);
    hold_claim_once(1516);
    hold_put(0, 120);
    hold_wait("preemptable frame behind a claim", pre_picks + 2, 1'b1);
    for (int n = 0; n < 100_000 && (hold_pre_q.size() != 0 || hold_x_q.size() != 0 ||
         hold_pre_busy || hold_x_busy); n++)
      @(negedge clk);
    check(hold_pre_starts == starts + 2 && hold_x_behind == starts, $sformatf(
          "cut-through hold: %0d preemptable frames started, copy sent behind %0d of them",
          hold_pre_starts - starts, hold_x_behind - starts));
    check(hold_first_checks == 2, $sformatf(
          "cut-through hold: %0d preemptable first bytes checked behind a claim, expected 2",
          hold_first_checks));
    hold_check_first = 1'b0;
    hold_lead = HoldPickToStart;
    for (int n = 0; n < 3_000 && hold_exp_due; n++) @(negedge clk);
    repeat (50) @(negedge clk);

    // End the wait at a hand-back, with the model keeping the pick back
    x_picks = hold_x_picks;
    hold_lead = 1_000;
    hold_put(HoldXClass, 100);
    hold_wait("express frame to hand back", x_picks + 1, 1'b0);
    @(negedge clk);
    check(hold_exp_due, "cut-through hold: preemptable starts held behind an express pick");
    hold_withheld = 1'b1;
    @(negedge clk);
    hold_withheld = 1'b0;
    void'(hold_x_q.pop_back());
    @(negedge clk);
    check(!hold_exp_due, "cut-through hold: wait ends at the hand-back");
    hold_lead = HoldPickToStart;
    repeat (50) @(negedge clk);

    // End the wait for a claim at a soft reset
    hold_claim_once();
    hold_cfg.soft_reset = 1'b1;
    repeat (3) @(negedge clk);
    check(!hold_exp_due, "cut-through hold: wait ends at a soft reset");
    hold_cfg.soft_reset = 1'b0;
    repeat (50) @(negedge clk);

    // With PREEMPT_EN cleared behind a started frame, keep its class from
    // cutting through and claim no more than the chain of express frames
    starts = hold_pre_starts;
    hold_put(0, 1500);
    for (int n = 0; n < 10_000 && !hold_pre_begin; n++) @(negedge clk);
    check(hold_pre_begin, "cut-through hold: long preemptable frame begins");
    hold_cfg.preempt_en = 1'b0;
    repeat (10) @(negedge clk);
    check(!hold_ct_state.class_empty[0], "cut-through hold: class 0 refused while the preemptable context holds it");
    for (int k = 1; k <= 3; k++) begin
      check($signed(hold_ct_state.free_ns - now.lin[31:0]) < 16_000, $sformatf(
            "cut-through hold: port refused before claim %0d after the write", k));
      hold_claim_once();
      repeat (30) @(negedge clk);
    end
    check(hold_pre_busy, "cut-through hold: long preemptable frame still on the line after three claims");
    check($signed(hold_ct_state.free_ns - now.lin[31:0]) >= 16_000, $sformatf(
          "cut-through hold: port shown free %0d ns from now after three claims behind the write",
          $signed(hold_ct_state.free_ns - now.lin[31:0])));
    for (int n = 0; n < 100_000 && (hold_pre_busy || hold_pre_active); n++) @(negedge clk);
    repeat (10) @(negedge clk);
    check(hold_ct_state.class_empty[0], "cut-through hold: class 0 free once the preemptable frame has ended");
    check($signed(hold_ct_state.free_ns - now.lin[31:0]) < 16_000,
          "cut-through hold: port offered again once the preemptable frame has ended");
    for (int n = 0; n < 3_000 && hold_exp_due; n++) @(negedge clk);
    check(!hold_exp_due, "cut-through hold: claims forgotten");
    $display("tb_egr_sched: cut-through hold: %0d preemptable frames started", hold_pre_starts - starts + 1);
    repeat (100) @(negedge clk);
    hold_run = 1'b0;
    hold_cfg = '0;
    repeat (20) @(negedge clk);
  endtask

  // A preemptable frame that fits at its pick is held behind an express
  // frame picked just after it and no longer fits. It still begins, and
  // the gate rule ends it before its close.
  task automatic hold_late_fit_tests();
    longint unsigned close;
    int unsigned pre_picks;
    int unsigned x_picks;
    int unsigned starts;
    $display("tb_egr_sched: preemptable frame held past its fit");
    for (int c = 0; c < NumClasses; c++) begin
      hold_head[c]  = '0;
      hold_close[c] = now.lin + 64'd100_000_000;
    end
    hold_cfg = '0;
    hold_cfg.preempt_en = 1'b1;
    hold_cfg.express_mask = MaxClasses'(1 << HoldXClass);
    hold_on = 1'b0;
    hold_run = 1'b1;
    repeat (20) @(negedge clk);

    pre_picks = hold_pre_picks;
    x_picks = hold_x_picks;
    starts = hold_pre_starts;
    hold_abort_at = 0;
    close = now.lin + 64'(700 + wire_ns(200) + 25);
    hold_close[0] = close;
    hold_put(0, 200);
    hold_wait("preemptable frame that just fits", pre_picks + 1, 1'b1);
    hold_put(HoldXClass, 64);
    hold_wait("express frame behind it", x_picks + 1, 1'b0);
    for (int n = 0; n < 100_000 && (hold_pre_q.size() != 0 || hold_x_q.size() != 0 ||
         hold_pre_busy || hold_x_busy); n++)
      @(negedge clk);
    check(hold_pre_starts == starts + 1 && hold_x_behind == starts, $sformatf(
          "late fit: %0d preemptable frames began, express frame sent behind %0d",
          hold_pre_starts - starts, hold_x_behind - starts));
    check(hold_pre_start_at + 64'(wire_ns(200) - 80) > close, $sformatf(
          "late fit: frame began %0d ns before its close, which it still fits",
          longint'(close) - longint'(hold_pre_start_at)));
    check(hold_abort_at > hold_pre_start_at && hold_abort_at < close, $sformatf(
          "late fit: frame began at %0d ns and was ended at %0d ns, close at %0d ns",
          hold_pre_start_at, hold_abort_at, close));
    $display("tb_egr_sched: late fit: began %0d ns and ended %0d ns before the close",
             longint'(close) - longint'(hold_pre_start_at), longint'(close) - longint'(hold_abort_at));
    repeat (100) @(negedge clk);
    hold_run = 1'b0;
    hold_cfg = '0;
    repeat (20) @(negedge clk);
  endtask

  task automatic drain(int unsigned limit);
    int unsigned n = 0;
    fill_on = 1'b0;
    while (n < limit) begin
      bit empty;
      empty = wire_q.size() == 0;
      for (int c = 0; c < NumClasses; c++) if (queue_q[c].size() != 0) empty = 1'b0;
      if (empty) break;
      @(posedge clk);
      n++;
    end
    check(wire_q.size() == 0, "every picked frame reached the wire");
    repeat (40) @(posedge clk);
  endtask

  task automatic line_rate(int unsigned len, int unsigned cycles, int unsigned len_max = 0);
    longint unsigned span;
    int unsigned first_gap_count;
    real ratio;
    gate_mode = GatesOpen;
    edits_pct = 0;
    fill_min = len;
    fill_max = (len_max > len) ? len_max : len;
    fill_alternate = len_max > len;
    fill_depth = 3;
    fill_on = 1'b1;
    repeat (400) @(posedge clk);
    check_gaps = 1'b1;
    busy_bytes = 0;
    gap_bytes = -1;
    first_gap_count = gaps_checked;
    repeat (cycles) @(posedge clk);
    check_gaps = 1'b0;
    span = last_end - busy_start;
    ratio = real'(busy_bytes * 8) / real'(span);
    $display("tb_egr_sched: %0d to %0d-byte frames, %0d back-to-back gaps, wire busy %0.4f",
             len + 4, fill_max + 4, gaps_checked - first_gap_count, ratio);
    check(gaps_checked - first_gap_count > cycles / 1000, "line rate gaps counted");
    check(ratio > 0.995, $sformatf("line rate with %0d-byte frames: %0.4f", len + 4, ratio));
    fill_alternate = 1'b0;
    drain(200_000);
  endtask

  initial begin
    void'($urandom(777));
    now = '0;
    now.lin = 64'd1_000_000;
    shape_cfg = '0;
    ctx_cfg = '0;
    ctx_resend_pick = '0;
    ct_cfg = '0;
    ct_claim = '0;
    hold_cfg = '0;
    for (int c = 0; c < NumClasses; c++) begin
      hold_head[c]  = '0;
      hold_close[c] = 64'd100_000_000;
    end
    for (int c = 0; c < NumClasses; c++) begin
      ct_head[c]  = '0;
      ct_close[c] = 64'd100_000_000;
    end
    for (int c = 0; c < NumClasses; c++) begin
      ctx_close[c]  = 0;
      ctx_opened[c] = cycle;
    end
    ed_word  = '0;
    ed_edit  = '0;
    ed_len   = '0;
    lin_last = 0;
    for (int c = 0; c < NumClasses; c++) begin
      near_close[c] = 0;
      picks_by_class[c] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    $display("tb_egr_sched: line rate, gates open");
    line_rate(60, 30_000);
    line_rate(1518, 60_000);

    $display("tb_egr_sched: strict priority with gates open and edits");
    edits_pct = 30;
    fill_min = 60;
    fill_max = 1518;
    fill_depth = 2;
    fill_on = 1'b1;
    repeat (40_000) @(posedge clk);
    drain(200_000);

    $display("tb_egr_sched: gate windows on every class, back to back");
    gate_mode = GatesCycling;
    edits_pct = 30;
    fill_min = 60;
    fill_max = 1518;
    fill_depth = 3;
    fill_on = 1'b1;
    repeat (400_000) @(posedge clk);
    fill_on = 1'b0;
    drain(400_000);
    for (int c = 0; c < NumClasses; c++) begin
      $display("tb_egr_sched: class %0d, %0d picks, %0d near a close", c, picks_by_class[c],
               near_close[c]);
      check(near_close[c] >= 5, $sformatf("class %0d picked near a close", c));
    end

    $display("tb_egr_sched: closest frame end was %0d ns before its close, %0d tight picks",
             min_slack, tight_picks);
    check(tight_picks >= 5, "picks that fit only with the pick-to-wire delay counted");
    $display("tb_egr_sched: longest pick to Start was %0d ns, the bound is %0d ns", max_delay,
             (PickToWire * 25 + 1) / 2);
    check(max_delay <= (PickToWire * 25 + 1) / 2, "pick to Start within the bound");

    $display("tb_egr_sched: soft reset");
    gate_mode = GatesOpen;
    fill_min  = 60;
    fill_max  = 200;
    fill_on   = 1'b1;
    repeat (2_000) @(posedge clk);
    @(negedge clk);
    soft_reset = 1'b1;
    begin
      int unsigned picks_before;
      picks_before = picks;
      for (int n = 0; n < 400; n++) begin
        @(posedge clk);
        check(!pick_valid && !deq_valid, "quiet in soft reset");
      end
      check(picks == picks_before, "no pick during soft reset");
      @(negedge clk);
      soft_reset = 1'b0;
      repeat (2_000) @(posedge clk);
      check(picks > picks_before + 5, "picks resume after soft reset");
    end
    drain(200_000);

    $display("tb_egr_sched: line rate, short and long frames in turn");
    line_rate(60, 60_000, 1518);
    line_rate(60, 60_000, 200);

    $display("tb_egr_sched: lone frame against the 400 ns lead with the build's default delays");
    @(negedge clk);
    lone_open_at = now.lin + 64'd2_000;
    lone_armed   = 1'b1;
    repeat (400) @(posedge clk);
    check(lone_ahead_named, "lone frame named for the read-ahead");
    check(lone_picks == 1, $sformatf("lone frame picked %0d times, expected once", lone_picks));
    if (lone_picks == 1)
      check(lone_picked_at <= lone_seen_open + 2, $sformatf(
            "lone frame picked %0d cycles after its gate opened, expected at most 2",
            lone_picked_at - lone_seen_open
            ));
    lone_armed = 1'b0;

    // A lower class opens two cycles ahead for a window its head cannot
    // use. The head of the highest class with a frame stays read ahead, so
    // it starts within 400 ns of its own gate opening.
    $display("tb_egr_sched: lone frame whose gate opens just after a lower class's short window");
    repeat (20) @(posedge clk);
    @(negedge clk);
    lone_picks = 0;
    lone_seen_open = 0;
    lone_low_on = 1'b1;
    lone_slack = 150;
    lone_open_at = now.lin + 64'd2_000;
    lone_low_open_at = lone_open_at - 64'd25;
    lone_armed = 1'b1;
    while (now.lin < lone_open_at) @(negedge clk);
    check(lone_ahead_valid && lone_ahead_frame == CellW'(7), $sformatf(
          "read-ahead names frame %0d as the gate opens, expected the lone frame",
          lone_ahead_frame));
    repeat (400) @(posedge clk);
    check(lone_picks == 1, $sformatf("lone frame picked %0d times, expected once", lone_picks));
    if (lone_picks == 1) begin
      $display("tb_egr_sched: lone frame picked %0d cycles after its gate opened, Start %0d ns after",
               lone_picked_at - lone_seen_open, lone_start_lin - lone_open_at);
      check(lone_start_lin <= lone_open_at + 64'(SpecLeadNs), $sformatf(
            "lone frame starts %0d ns after its gate opened, expected at most %0d",
            lone_start_lin - lone_open_at,
            SpecLeadNs
            ));
    end
    @(negedge clk);
    lone_armed = 1'b0;
    lone_low_on = 1'b0;
    lone_slack = 0;

    // A resend held while its class is shut is the only frame of the port.
    // It is read ahead as the head would be, so it starts within 400 ns of
    // its gate opening on every build.
    $display("tb_egr_sched: held express resend against the 400 ns lead");
    repeat (20) @(posedge clk);
    @(negedge clk);
    lone_picks = 0;
    lone_seen_open = 0;
    lone_head_on = 1'b0;
    lone_open_at = now.lin + 64'd2_000;
    lone_armed = 1'b1;
    lone_resend.pre = 1'b0;
    lone_resend.pick.frame = CellW'(LoneResendFrame);
    lone_resend.pick.len = LenW'(LoneLen - 10);
    lone_resend.pick.tc = ClassW'(LoneClass);
    lone_resend_valid = 1'b1;
    while (now.lin < lone_open_at) @(negedge clk);
    check(!lone_resend_valid, "held resend taken by the scheduler");
    check(lone_resend_named, "held resend named for the read-ahead");
    check(lone_picks == 0, "held resend not picked while its gate is shut");
    repeat (400) @(posedge clk);
    check(lone_picks == 1, $sformatf("held resend picked %0d times, expected once", lone_picks));
    if (lone_picks == 1) begin
      $display("tb_egr_sched: held resend picked %0d cycles after its gate opened, Start %0d ns after",
               lone_picked_at - lone_seen_open, lone_start_lin - lone_open_at);
      check(lone_start_lin <= lone_open_at + 64'(SpecLeadNs), $sformatf(
            "held resend starts %0d ns after its gate opened, expected at most %0d",
            lone_start_lin - lone_open_at,
            SpecLeadNs
            ));
    end
    @(negedge clk);
    lone_armed = 1'b0;
    lone_head_on = 1'b1;

    $display("tb_egr_sched: long pick lead, strict priority while the next head is presented");
    begin
      int unsigned loaded;
      loaded = 0;
      for (int round = 0; round < 6; round++) begin
        int unsigned waited;
        @(negedge clk);
        for (int n = 0; n < 4 + round; n++) begin
          for (int k = 0; k < 2; k++) begin
            entry_t e;
            e.id   = 2000 + loaded;
            e.len  = $urandom_range(200, 60);
            e.push = 1'b0;
            loaded++;
            if (k == 0) lead_q[LeadHigh].push_back(e);
            else lead_q[LeadLow].push_back(e);
          end
        end
        waited = 0;
        while ((lead_q[LeadHigh].size() != 0 || lead_q[LeadLow].size() != 0 ||
                lead_start_due.size() != 0) && waited < 20_000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 20_000, "long lead: queues emptied");
        repeat (50) @(posedge clk);
      end
      $display("tb_egr_sched: long lead: %0d picks of %0d frames, %0d close behind the last",
               lead_picks, loaded, lead_quick_picks);
      check(lead_picks == loaded, "long lead: every frame picked once");
      check(lead_quick_picks > loaded / 2, "long lead: picks follow one another closely");
    end

    // Two shaped classes above best-effort traffic, gates open
    shape_cfg_next = '0;
    for (int c = 0; c < NumClasses; c++) shape_depth[c] = (c == 0 || c >= NumClasses - 2) ? 2 : 0;
    shape_cfg_next.cbs_slope[NumClasses-1] = 17'd16384;
    shape_cfg_next.cbs_hi_credit[NumClasses-1] = 16'd4096;
    if (NumClasses > 2) begin
      shape_cfg_next.cbs_slope[NumClasses-2] = 17'd6554;
      shape_cfg_next.cbs_hi_credit[NumClasses-2] = 16'd6000;
    end
    shape_run("two shaped classes over best effort", 400_000, 1'b0);

    // Gates that close in turn hold the credit
    shape_run("gates closing in turn", 400_000, 1'b1);

    // Random slopes, high credits, frame sizes and backlogs
    for (int round = 0; round < 4; round++) begin
      shape_cfg_next = '0;
      for (int c = 0; c < NumClasses; c++) begin
        shape_depth[c] = $urandom_range(2, 0);
        if ($urandom_range(1)) begin
          shape_cfg_next.cbs_slope[c] = 17'($urandom_range(65536, 1));
          shape_cfg_next.cbs_hi_credit[c] = 16'($urandom_range(65535, 0));
        end
      end
      shape_min_len = $urandom_range(600, 46);
      shape_max_len = $urandom_range(1518, shape_min_len);
      shape_run($sformatf("random round %0d", round), 150_000, round[0]);
    end

    // Whole frames only, every class in the express context
    ctx_cfg = '0;
    ctx_run("preemption off", 200_000, 1'b0);
    check(ctx_p_picks == 0 && ctx_x_picks > 20, "preemption off: express picks only");

    // Upper classes express, the others preemptable, with holds
    ctx_cfg = '0;
    ctx_cfg.preempt_en = 1'b1;
    ctx_cfg.express_mask = MaxClasses'((1 << NumClasses) - (1 << (NumClasses / 2)));
    ctx_run("express and preemptable classes", 300_000, 1'b0);
    check(ctx_p_picks > 50, "preemptable picks made");

    // Writes of PORT_PREEMPT under way
    ctx_writes  = 1'b1;
    ctx_run("PORT_PREEMPT written while preemptable frames are under way", 200_000, 1'b0);
    ctx_writes  = 1'b0;
    $display("tb_egr_sched: %0d writes, %0d express picks after them, %0d at most before the preemptable frames left, %0d resumes announced",
             ctx_write_rounds, ctx_write_later, ctx_off_most, ctx_begins);
    // With two classes one is held by the preemptable context, and the other
    // does not always fill the limit
    check(ctx_off_most == 3 || NumClasses < 3, $sformatf(
          "%0d express picks at most while PREEMPT_EN was clear", ctx_off_most));
    check(ctx_write_rounds >= 10 && ctx_write_later >= 50 && ctx_begins >= 100, $sformatf(
          "PORT_PREEMPT writes: %0d, picks after them %0d, resumes %0d", ctx_write_rounds,
          ctx_write_later, ctx_begins));
    check(ctx_write_early == 0, $sformatf(
          "%0d express picks of a held class or beyond three while the preemptable context held frames from before the write",
          ctx_write_early));
    check(ctx_begin_picks == 0, $sformatf("%0d express picks next to an announced resume",
                                          ctx_begin_picks));
    ctx_cfg = '0;
    ctx_cfg.preempt_en = 1'b1;
    ctx_cfg.express_mask = MaxClasses'((1 << NumClasses) - (1 << (NumClasses / 2)));

    // Late swaps that close the gate of the frame on the wire
    ctx_run("closes pulled in under the frame on the wire", 800_000, 1'b1);
    check(ctx_aborts > 10 && ctx_pre_aborts > 5 && ctx_resent > 10, "early ends and resends seen");
    check(ctx_pre_early > 3, $sformatf("preemptable frames ended ahead of their close: %0d", ctx_pre_early));

    // The same with the classes of the returned frames shown, so that a
    // preemptable frame picked behind one of its class that ends early is
    // refused and leaves after that frame's resend
    ctx_order = 1'b1;
    ctx_run("preemptable frames picked behind an early end of their class", 500_000, 1'b1);
    ctx_order = 1'b0;
    $display("tb_egr_sched: %0d preemptable frames withheld, %0d of them behind an older frame of their class",
             ctx_withheld, ctx_behind);
    check(ctx_behind > 3, $sformatf("preemptable frames withheld behind an early end: %0d", ctx_behind));

    // A resend held in each context when the port enters soft reset is
    // handed back to its reader at once, without a dequeue
    $display("tb_egr_sched: held resends at a soft reset");
    begin
      ctx_rec_t r;
      int unsigned resent_before;
      for (int c = 0; c < NumClasses; c++) ctx_close[c] = now.lin;
      ctx_feed = 1'b0;
      ctx_hold = 1'b0;
      @(negedge clk);
      ctx_on = 1'b1;
      r.cls = NumClasses - 1;
      r.edited = 300;
      r.start = cycle;
      r.again = 1'b0;
      r.id = 901;
      r.pre = 1'b0;
      ctx_returns.push_back(r);
      r.cls = 0;
      r.id = 902;
      r.pre = 1'b1;
      ctx_returns.push_back(r);
      repeat (40) @(negedge clk);
      check(ctx_returns.size() == 0 && ctx_held[NumClasses-1].size() == 1 && ctx_held[0].size() == 1,
            "both resends held under closed gates");
      resent_before = ctx_resent;
      ctx_cfg.soft_reset = 1'b1;
      repeat (10) @(negedge clk);
      check(ctx_resent == resent_before + 2 && ctx_held[NumClasses-1].size() == 0 &&
                ctx_held[0].size() == 0, $sformatf(
            "soft reset handed back %0d of 2 held resends", ctx_resent - resent_before));
      check(u_ctx.held_valid == '0, "no resend held in soft reset");
      ctx_on = 1'b0;
      repeat (10) @(negedge clk);
      ctx_cfg.soft_reset = 1'b0;
      repeat (10) @(negedge clk);
    end

    // A late swap pulls the close of a picked frame's class in before its
    // Start, to the frame's wire time after the pick plus -300 to 700 ns. No
    // byte may leave after the new close. A frame that could not fit even
    // when started at its pick is handed back unsent, and one that fits when
    // started at the latest the guard band allows is sent whole. The next
    // case follows a hand-back at once, so its frame is picked while the MAC
    // still drops the words of the one handed back.
    $display("tb_egr_sched: closes pulled in between a pick and its Start");
    begin
      longint unsigned section_start;
      int unsigned sent_whole;
      int unsigned handed_back;
      int unsigned cases;
      int unsigned during_drop;
      section_start = cycle;
      during_drop = 0;
      gate_mode = GatesOpen;
      drain(200_000);
      sent_whole  = 0;
      handed_back = 0;
      cases = 0;
      for (int d = -300; d <= 700; d += 20) begin
        entry_t e;
        int unsigned frames_before;
        int unsigned backs_before;
        bit whole;
        bit back;
        e.id = next_id % 1000 + 1;
        next_id++;
        e.len = 200 + (cases * 397) % 1201;
        e.push = 1'b0;
        late_class = cases % NumClasses;
        cases++;
        frames_before = frames_seen;
        backs_before = late_handbacks;
        @(negedge clk);
        queue_q[late_class].push_back(e);
        while (!deq_valid) @(negedge clk);
        during_drop += int'(u_mac.discard);
        late_close = now.lin + 64'((e.len + 4 + 8) * 8) + 64'(longint'(d));
        late_last_end = 0;
        late_on = 1'b1;
        for (int n = 0; n < 20_000 && frames_seen == frames_before &&
             late_handbacks == backs_before; n++) begin
          @(posedge clk);
        end
        back = late_handbacks == backs_before + 1;
        if (!back) begin
          drain(20_000);
          repeat (40) @(posedge clk);
        end
        @(negedge clk);
        late_on = 1'b0;
        whole = frames_seen == frames_before + 1;
        check(whole != back, $sformatf(
              "close %0d ns past the wire time: the frame was sent %0d times and handed back %0d times",
              d, frames_seen - frames_before, late_handbacks - backs_before));
        check(late_last_end <= late_close, $sformatf(
              "close %0d ns past the wire time: a byte until %0d ns after the close", d, longint'(
              late_last_end - late_close)));
        if (d < 0) check(back, $sformatf("a frame that could not fit was sent (close %0d ns)", d));
        if (d >= int'((PickToWire * 25 + 1) / 2) + 25 + 13)
          check(whole, $sformatf("a frame that fits was handed back (close %0d ns)", d));
        sent_whole += int'(whole);
        handed_back += int'(back);
      end
      drain(20_000);
      $display("tb_egr_sched: %0d closes pulled in, %0d frames sent whole, %0d handed back, %0d picked while the MAC dropped",
               cases, sent_whole, handed_back, during_drop);
      check(during_drop >= 5, $sformatf("picks while the MAC drops a frame handed back: %0d", during_drop));
      // End on a whole 400 us from the start of the case, so that the
      // cut-through cases behind it run at the time phase they had before
      while ((cycle - section_start) % 32_000 != 0) @(posedge clk);
    end

    // A frame is picked, and before its Start the reader shows an older
    // frame of its class that was ended early and waits to be resent, as
    // after an early end at a swap whose gate opens again before the drop is
    // over. The frame fits, but it must be handed back at its Start so that
    // it cannot leave ahead of that resend. Once the resend has left, the
    // next frame of the class goes.
    $display("tb_egr_sched: a frame whose class has an older frame to resend at its Start");
    begin
      int unsigned behind_backs;
      behind_backs = 0;
      gate_mode = GatesOpen;
      drain(200_000);
      for (int r = 0; r < 2 * NumClasses; r++) begin
        entry_t e;
        int unsigned frames_before;
        int unsigned backs_before;
        int unsigned picked;
        e.id = next_id % 1000 + 1;
        next_id++;
        e.len = 60 + 97 * r;
        e.push = 1'b0;
        late_class = r % NumClasses;
        frames_before = frames_seen;
        backs_before = late_handbacks;
        @(negedge clk);
        queue_q[late_class].push_back(e);
        picked = 0;
        for (int n = 0; n < 4_000 && picked == 0; n++) begin
          @(negedge clk);
          if (deq_valid) picked++;
        end
        order_wait[late_class] = 1'b1;
        for (int n = 0; n < 4_000 && late_handbacks == backs_before && frames_seen == frames_before;
             n++) begin
          @(posedge clk);
        end
        repeat (100) @(posedge clk);
        check(picked == 1 && late_handbacks == backs_before + 1 && frames_seen == frames_before,
              $sformatf("round %0d: class %0d, %0d picked, %0d handed back, %0d sent", r, late_class,
                        picked, late_handbacks - backs_before, frames_seen - frames_before));
        behind_backs += late_handbacks - backs_before;
        @(negedge clk);
        order_wait = '0;
        e.id = next_id % 1000 + 1;
        next_id++;
        queue_q[late_class].push_back(e);
        drain(20_000);
        check(frames_seen == frames_before + 1, $sformatf(
              "round %0d: the next frame of class %0d sent once the resend left", r, late_class));
      end
      $display("tb_egr_sched: %0d of %0d frames handed back behind a resend of their class",
               behind_backs, 2 * NumClasses);
    end

    ct_tests();

    ct_release_tests();

    hold_tests();

    express_first_tests();

    hold_ct_tests();

    hold_late_fit_tests();

    check(cpu_picks > 100, $sformatf("CPU instance made %0d picks", cpu_picks));
    $display("tb_egr_sched: %0d picks, %0d frames on the wire, %0d gate checks, %0d CPU picks",
             picks, frames_seen, gate_checks, cpu_picks);
    $display("tb_egr_sched: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_egr_sched: %0d checks failed", failed);
    $finish;
  end

  always_comb begin
    lone_gate = '0;
    lone_gate.open[LoneClass] = lone_armed && now.lin >= lone_open_at;
    lone_gate.open_until[LoneClass] = 32'(lone_open_at + 64'(SpecLeadNs) +
                                          64'((LoneLen + 4 + 8) * 8) + 64'd25 + lone_slack);
    lone_gate.open[LowClass] = lone_low_on && now.lin >= lone_low_open_at &&
        now.lin < lone_low_open_at + 64'(LowWindowNs);
    lone_gate.open_until[LowClass] = 32'(lone_low_open_at + 64'(LowWindowNs));
    for (int c = 0; c < NumClasses; c++) lone_head[c] = '0;
    lone_head[LoneClass].valid = lone_armed && lone_head_on && lone_picks == 0;
    lone_head[LoneClass].entry.frame = CellW'(7);
    lone_head[LoneClass].entry.len = LenW'(LoneLen);
    lone_head[LoneClass].entry.edit_len = LenW'(LoneLen);
    lone_head[LowClass].valid = lone_low_on;
    lone_head[LowClass].entry.frame = CellW'(9);
    lone_head[LowClass].entry.len = LenW'(LoneLen);
    lone_head[LowClass].entry.edit_len = LenW'(LoneLen);
  end

  gft_egr_sched #(
      .Port(1)
  ) u_default (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (lone_head),
      .gate           (lone_gate),
      .now            (now),
      .step           ('0),
      .port_cfg       ('0),
      .tx_start       (lone_start),
      .tx_withheld    (1'b0),
      .tx_free_valid  (1'b0),
      .tx_free_ns     (32'h0),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns(32'h0),
      .pre_fin_ns     (32'h0),
      .pre_begin      (1'b0),
      .exp_due        (),
      .resend_valid   (lone_resend_valid),
      .resend_ready   (lone_resend_ready),
      .resend         (lone_resend),
      .resend_room    (),
      .resend_wait    ('0),
      .resend_again   ('0),
      .deq_valid      (lone_deq_valid),
      .deq_tc         (lone_deq_tc),
      .pick_valid     (lone_pick_valid),
      .pick_ready     (lone_pick_ready),
      .pick           (lone_pick),
      .ahead_valid    (lone_ahead_valid),
      .ahead_frame    (lone_ahead_frame),
      .ahead_ready    (lone_ahead_ready),
      .pre_ahead_valid(),
      .pre_ahead_frame(),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (),
      .pre_pick_ready (1'b0),
      .pre_pick       (),
      .abort          (),
      .withhold       (),
      .step_ready     (),
      .ct_state       (),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  always @(posedge clk) begin
    if (lone_armed && now.lin >= lone_open_at && lone_seen_open == 0) lone_seen_open = cycle;
    if (lone_deq_valid) begin
      lone_picks++;
      lone_picked_at = cycle;
      check(lone_armed && now.lin >= lone_open_at && int'(lone_deq_tc) == LoneClass,
            "lone frame picked only once its gate is open");
      // Time the Start by the path the reader gives the pick
      lone_start_lin = now.lin + ((lone_ahead_ready && lone_pick.frame == lone_ahead_held) ?
          (64'(u_default.AheadToWireCycles) * 25) / 2 : (64'(u_default.PickToWireCycles) * 25) / 2);
    end
    // Time a resend's Start the same way, and check it took no dequeue
    if (lone_pick_valid && lone_pick.frame == CellW'(LoneResendFrame)) begin
      check(!lone_deq_valid && int'(lone_pick.tc) == LoneClass, "held resend picked without a dequeue");
      check(lone_armed && now.lin >= lone_open_at, "held resend picked only once its gate is open");
      lone_picks++;
      lone_picked_at = cycle;
      lone_start_lin = now.lin + ((lone_ahead_ready && lone_pick.frame == lone_ahead_held) ?
          (64'(u_default.AheadToWireCycles) * 25) / 2 : (64'(u_default.PickToWireCycles) * 25) / 2);
    end
    if (lone_resend_valid && lone_resend_ready) lone_resend_valid <= 1'b0;
    if (lone_ahead_valid && lone_ahead_frame == CellW'(LoneResendFrame)) lone_resend_named = 1'b1;
    // Stand in for the transmitter's start a little after the pick
    lone_start <= lone_picks != 0 && cycle == lone_picked_at + 12;
  end

  // Stand in for the reader, which holds the named head's row and first
  // beat six cycles after it is named, and takes no pick while it fetches
  // the row of a newly named head
  assign lone_pick_ready = !(lone_ahead_valid && lone_ahead_age < LoneFetchCycles);

  always @(posedge clk) begin
    if (lone_ahead_valid && lone_ahead_frame == lone_ahead_held) begin
      lone_ahead_age <= lone_ahead_age + 1;
    end else begin
      lone_ahead_age  <= 0;
      lone_ahead_held <= lone_ahead_frame;
    end
    if (lone_ahead_valid && lone_ahead_frame == CellW'(7)) lone_ahead_named = 1'b1;
  end

  assign lone_ahead_ready = lone_ahead_valid && lone_ahead_frame == lone_ahead_held &&
      lone_ahead_age >= 6;

endmodule
