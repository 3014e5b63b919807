// Shared egress readers unit test

module tb_egr_share;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned BeatBits = gft_beat_bits(CFG);
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned Bpc = gft_beats_per_cell(CFG);
  localparam int unsigned BeatW = (Bpc > 1) ? $clog2(Bpc) : 1;
  localparam int unsigned DataLatency = 3;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned IndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_egr_share: watchdog expired");
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tb_egr_share: error at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Byte k of a beat, a function of the cell and beat only
  function automatic byte unsigned pattern(int unsigned cell_index, int unsigned beat,
                                           int unsigned k);
    return 8'((cell_index * 131 + beat * 29 + k * 7 + (cell_index >> 3)) ^ (k << 4));
  endfunction

  // Frames occupy consecutive cells from their head, modulo the cell count
  function automatic byte unsigned frame_byte(int unsigned head, int unsigned offset);
    int unsigned cell_index;
    int unsigned in_cell;
    cell_index = (head + offset / CellBytes) % Cells;
    in_cell = offset % CellBytes;
    return pattern(cell_index, in_cell / BeatBytes, in_cell % BeatBytes);
  endfunction

  gft_port_cfg_t port_cfg;
  logic soft_reset = 1'b0;
  logic pre_sending;
  assign port_cfg = '{soft_reset: soft_reset, default: '0};

  // Two readers and the share
  logic [1:0] pick_valid;
  logic [1:0] pick_ready;
  gft_pick_t pick[2];
  logic [1:0] ctx_ft_rd_valid;
  logic [1:0][CellW-1:0] ctx_ft_rd_frame;
  logic [1:0] ctx_ft_rd_ready;
  logic [1:0] ctx_ft_rd_rsp_valid;
  logic [1:0] ctx_nx_rd_valid;
  logic [1:0][CellW-1:0] ctx_nx_rd_cell;
  logic [1:0] ctx_nx_rd_ready;
  logic [1:0] ctx_nx_rd_rsp_valid;
  logic [1:0] ctx_rd_valid;
  logic [1:0][CellW-1:0] ctx_rd_cell;
  logic [1:0][BeatW-1:0] ctx_rd_beat;
  logic [1:0] ctx_rd_lead;
  logic [1:0] ctx_rd_ack;
  logic [1:0] ctx_rd_data_valid;
  logic [1:0] ctx_ref_dec_valid;
  logic [1:0][CellW-1:0] ctx_ref_dec_frame;
  logic [1:0] ctx_ref_dec_ready;
  logic [1:0] out_valid;
  logic [1:0] out_ready;
  gft_word_t out[2];
  gft_edit_t out_edit[2];
  logic [LenW-1:0] out_len[2];
  logic [1:0] done_valid;
  logic [1:0] done_cut;
  logic [1:0] resend_valid;
  logic [1:0] resend_ready;
  gft_pick_t resend[2];
  logic [NumClasses-1:0] resend_free[2];
  logic [NumClasses-1:0] resend_classes[2];
  logic [1:0] start_valid;
  logic [1:0] drop_valid;
  gft_drop_ev_t drop_ev[2];

  gft_frame_row_t ft_rd_row;
  logic [CellW-1:0] nx_rd_next;
  logic [BeatBits-1:0] rd_data;

  logic ft_rd_valid;
  logic [CellW-1:0] ft_rd_frame;
  logic ft_rd_ready;
  logic ft_rd_rsp_valid;
  logic nx_rd_valid;
  logic [CellW-1:0] nx_rd_cell;
  logic nx_rd_ready;
  logic nx_rd_rsp_valid;
  logic rd_valid;
  logic [CellW-1:0] rd_cell;
  logic [BeatW-1:0] rd_beat;
  logic rd_ack;
  logic rd_data_valid;
  logic ref_dec_valid;
  logic [CellW-1:0] ref_dec_frame;
  logic ref_dec_ready;

  for (genvar c = 0; c < 2; c++) begin : g_ctx
    gft_egr_reader #(
        .CFG      (CFG),
        .Port     (0),
        .KeepToEnd(1'b1),
        .EndEarly (1'b1)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_cfg       (port_cfg),
        .pick_valid     (pick_valid[c]),
        .pick_ready     (pick_ready[c]),
        .pick           (pick[c]),
        .ahead_valid    (1'b0),
        .ahead_frame    ('0),
        .ahead_ready    (),
        .ft_rd_valid    (ctx_ft_rd_valid[c]),
        .ft_rd_frame    (ctx_ft_rd_frame[c]),
        .ft_rd_ready    (ctx_ft_rd_ready[c]),
        .ft_rd_rsp_valid(ctx_ft_rd_rsp_valid[c]),
        .ft_rd_row      (ft_rd_row),
        .nx_rd_valid    (ctx_nx_rd_valid[c]),
        .nx_rd_cell     (ctx_nx_rd_cell[c]),
        .nx_rd_ready    (ctx_nx_rd_ready[c]),
        .nx_rd_rsp_valid(ctx_nx_rd_rsp_valid[c]),
        .nx_rd_next     (nx_rd_next),
        .rd_valid       (ctx_rd_valid[c]),
        .rd_cell        (ctx_rd_cell[c]),
        .rd_beat        (ctx_rd_beat[c]),
        .rd_ack         (ctx_rd_ack[c]),
        .rd_data_valid  (ctx_rd_data_valid[c]),
        .rd_data        (rd_data),
        .rd_lead        (ctx_rd_lead[c]),
        .out_valid      (out_valid[c]),
        .out_ready      (out_ready[c]),
        .out            (out[c]),
        .out_edit       (out_edit[c]),
        .out_len        (out_len[c]),
        .ref_dec_valid  (ctx_ref_dec_valid[c]),
        .ref_dec_frame  (ctx_ref_dec_frame[c]),
        .ref_dec_ready  (ctx_ref_dec_ready[c]),
        .done_valid     (done_valid[c]),
        .done_cut       (done_cut[c]),
        .resend_valid   (resend_valid[c]),
        .resend_ready   (resend_ready[c]),
        .resend         (resend[c]),
        .resend_free    (resend_free[c]),
        .resend_classes (resend_classes[c]),
        .again_classes  (),
        .start_valid    (start_valid[c]),
        .drop_ev_valid  (drop_valid[c]),
        .drop_ev        (drop_ev[c])
    );
  end

  gft_egr_share #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pre_sending        (pre_sending),
      .ctx_ft_rd_valid    (ctx_ft_rd_valid),
      .ctx_ft_rd_frame    (ctx_ft_rd_frame),
      .ctx_ft_rd_ready    (ctx_ft_rd_ready),
      .ctx_ft_rd_rsp_valid(ctx_ft_rd_rsp_valid),
      .ctx_nx_rd_valid    (ctx_nx_rd_valid),
      .ctx_nx_rd_cell     (ctx_nx_rd_cell),
      .ctx_nx_rd_ready    (ctx_nx_rd_ready),
      .ctx_nx_rd_rsp_valid(ctx_nx_rd_rsp_valid),
      .ctx_rd_valid       (ctx_rd_valid),
      .ctx_rd_cell        (ctx_rd_cell),
      .ctx_rd_beat        (ctx_rd_beat),
      .ctx_rd_lead        (ctx_rd_lead),
      .ctx_rd_ack         (ctx_rd_ack),
      .ctx_rd_data_valid  (ctx_rd_data_valid),
      .ctx_ref_dec_valid  (ctx_ref_dec_valid),
      .ctx_ref_dec_frame  (ctx_ref_dec_frame),
      .ctx_ref_dec_ready  (ctx_ref_dec_ready),
      .ft_rd_valid        (ft_rd_valid),
      .ft_rd_frame        (ft_rd_frame),
      .ft_rd_ready        (ft_rd_ready),
      .ft_rd_rsp_valid    (ft_rd_rsp_valid),
      .nx_rd_valid        (nx_rd_valid),
      .nx_rd_cell         (nx_rd_cell),
      .nx_rd_ready        (nx_rd_ready),
      .nx_rd_rsp_valid    (nx_rd_rsp_valid),
      .rd_valid           (rd_valid),
      .rd_cell            (rd_cell),
      .rd_beat            (rd_beat),
      .rd_ack             (rd_ack),
      .rd_data_valid      (rd_data_valid),
      .ref_dec_valid      (ref_dec_valid),
      .ref_dec_frame      (ref_dec_frame),
      .ref_dec_ready      (ref_dec_ready)
  );

  // Buffer model: rows, chains and beats answered in order, with random grants
  int unsigned frame_len[Cells];
  int unsigned grant_pct = 50;
  int unsigned grant_levels[3] = '{100, 50, 15};

  always @(posedge clk) begin
    if (!rst_n) begin
      ft_rd_rsp_valid <= 1'b0;
      nx_rd_rsp_valid <= 1'b0;
    end else begin
      ft_rd_rsp_valid <= ft_rd_valid && ft_rd_ready;
      if (ft_rd_valid && ft_rd_ready) begin
        ft_rd_row <= '0;
        ft_rd_row.len <= LenW'(frame_len[ft_rd_frame]);
        ft_rd_row.untag <= '1;
        ft_rd_row.seq <= SeqW'(ft_rd_frame);
      end
      nx_rd_rsp_valid <= nx_rd_valid && nx_rd_ready;
      if (nx_rd_valid && nx_rd_ready) nx_rd_next <= CellW'((int'(nx_rd_cell) + 1) % Cells);
      ft_rd_ready <= wheel_on || $urandom_range(99) < grant_pct;
      nx_rd_ready <= wheel_on || $urandom_range(99) < grant_pct;
    end
  end

  // Beats leave a fixed number of cycles after their grant. In wheel mode
  // the port is granted as by the packet memory: in its own slot of each
  // half of the wheel, for the bank that reads in that half.
  localparam int unsigned Slots = gft_wheel_slots(CFG);
  localparam int unsigned Half = Slots / 2;
  logic [DataLatency-1:0] beat_pipe;
  logic [BeatBits-1:0] beat_data[DataLatency];
  logic beat_slot;
  bit wheel_on = 1'b0;
  int unsigned wheel_slot = 0;
  logic wheel_grant;

  always @(posedge clk) begin
    if (!rst_n) wheel_slot <= 0;
    else wheel_slot <= (wheel_slot + 1) % Slots;
  end

  assign wheel_grant = (wheel_slot % Half == 0) && (rd_beat[0] != (wheel_slot >= Half));
  assign rd_ack = rd_valid && (wheel_on ? wheel_grant : beat_slot);
  assign rd_data_valid = beat_pipe[DataLatency-1];
  assign rd_data = beat_data[DataLatency-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_pipe <= '0;
      beat_slot <= 1'b0;
    end else begin
      beat_slot <= $urandom_range(99) < grant_pct;
      beat_pipe <= {beat_pipe[DataLatency-2:0], rd_ack};
      for (int i = DataLatency - 1; i > 0; i--) beat_data[i] <= beat_data[i-1];
      for (int k = 0; k < BeatBytes; k++) beat_data[0][8*k+:8] <= pattern(rd_cell, rd_beat, k);
    end
  end

  // Line model for the preemptable context's frames: the line takes a word
  // in 25 of every 64 cycles and serves the two contexts a frame at a time,
  // in turn while both have one. Express words go through a buffer ahead of
  // the line, which keeps taking them while a preemptable frame has the
  // line, as the frame editor and the merge sublayer do. An express frame
  // is picked as each preemptable frame takes the line, so that its reads
  // meet those of the preemptable frame.
  localparam int unsigned ExpressBufferWords = 48;
  typedef enum {
    LineIdle,
    LineExpress,
    LinePreempt
  } line_e;
  bit pace_on = 1'b0;
  line_e line_owner = LineIdle;
  bit express_last = 1'b0;
  logic [5:0] pace_acc = '0;
  logic pace_slot;
  logic [1:0] paced_ready;
  logic [1:0] out_ready_free;
  bit express_buffer[$];
  int unsigned pre_lead = 0;
  int unsigned pre_dry = 0;
  int unsigned express_dry = 0;
  int unsigned pre_paced_words = 0;
  int unsigned express_paced_words = 0;
  int unsigned pre_line_frames = 0;
  bit express_wanted = 1'b0;

  assign pace_slot = {1'b0, pace_acc} + 7'd25 >= 7'd64;
  assign paced_ready[0] = express_buffer.size() < ExpressBufferWords;
  assign paced_ready[1] = pace_slot && line_owner == LinePreempt && pre_lead == 0;
  assign out_ready = pace_on ? paced_ready : out_ready_free;
  assign pre_sending = pace_on && line_owner == LinePreempt;

  always @(posedge clk) begin
    pace_acc <= pace_acc + 6'd25;
    if (!pace_on) begin
      line_owner <= LineIdle;
      express_buffer.delete();
    end else begin
      if (out_valid[0] && out_ready[0]) begin
        express_buffer.push_back(out[0].eof);
        express_paced_words++;
      end
      if (pre_lead != 0) pre_lead <= pre_lead - 1;
      unique case (line_owner)
        LineExpress: begin
          if (pace_slot) begin
            if (express_buffer.size() == 0) begin
              express_dry++;
            end else if (express_buffer.pop_front()) begin
              line_owner <= LineIdle;
            end
          end
        end
        LinePreempt: begin
          if (paced_ready[1] && !out_valid[1]) pre_dry++;
          if (out_valid[1] && out_ready[1]) begin
            pre_paced_words++;
            if (out[1].eof) line_owner <= LineIdle;
          end
        end
        default: begin
          // Take turns, and start a preemptable frame with its first word in
          // hand and the Start and preamble still to go
          if (out_valid[1] && out[1].sof && (express_last || express_buffer.size() == 0)) begin
            line_owner <= LinePreempt;
            pre_lead <= 8;
            express_wanted <= 1'b1;
            express_last <= 1'b0;
            pre_line_frames++;
          end else if (express_buffer.size() != 0) begin
            line_owner <= LineExpress;
            express_last <= 1'b1;
          end
        end
      endcase
    end
  end

  // Picks per context
  gft_pick_t pick_q[2][$];
  gft_pick_t sent_q[2][$];
  gft_pick_t wait_end_q[2][$];
  gft_pick_t resend_q[2][$];
  int unsigned released[Cells];
  int unsigned good_pending[Cells];
  int unsigned frames_out[2];
  int unsigned good_ends[2];
  int unsigned cut_ends[2];
  int unsigned resends_taken[2];
  int unsigned cut_pct = 15;
  int unsigned flushed = 0;
  int unsigned resends_flushed = 0;
  gft_pick_t handback_q[2][$];
  int unsigned handed_back = 0;
  int unsigned handback_pushed = 0;
  // Ends reported while the frame is still being read
  bit early_on = 1'b0;
  int unsigned early_reports[2] = '{0, 0};
  int unsigned early_words = 0;
  int unsigned early_short[2] = '{0, 0};
  int unsigned early_pct = 40;
  // The held resends wait for their gates, so later frames end behind them
  bit hold_back = 1'b0;
  int unsigned early_behind[2] = '{0, 0};
  int unsigned settled_held[2] = '{0, 0};
  int unsigned most_kept[2] = '{0, 0};
  int unsigned full_picks[2] = '{0, 0};
  int unsigned max_len = 1518;
  bit every_context = 1'b0;
  // Resends held per class: classes whose held resend waits as for a shut
  // gate, and a pick model that keeps each class behind its resends
  localparam int unsigned WaitCycles = 64;
  longint unsigned resend_at[2][$];
  bit [NumClasses-1:0] hold_classes = '0;
  bit class_order = 1'b0;
  int unsigned pick_classes = 1;
  int unsigned end_wait = 10;
  bit six_wanted = 1'b0;
  int unsigned overtaken[2] = '{0, 0};
  // Class order: frames of a class end whole in the order they were queued.
  // The end model then hands back, as the transmitter does at the Start,
  // every frame picked from the queue while an older frame of its class is
  // still to be resent, and checks the order of the whole ends.
  bit order_on = 1'b0;
  int unsigned seq_of[int unsigned];
  int unsigned next_seq = 1;
  bit ends_paused = 1'b0;
  bit cut_all = 1'b0;
  bit cut_again_once = 1'b0;
  int unsigned again_cut[2] = '{0, 0};
  int unsigned order_ends[2] = '{0, 0};
  int unsigned order_breaks[2] = '{0, 0};
  int unsigned again_passed[2] = '{0, 0};
  int unsigned free_taken[2] = '{0, 0};
  int unsigned order_checked[2] = '{0, 0};
  // Soft reset drops: every frame a reader holds at the reset, or takes in
  // it, counts except the one on the line
  int unsigned drops_due[2] = '{0, 0};
  int unsigned drops_seen[2] = '{0, 0};
  int unsigned wire_spared = 0;

  for (genvar c = 0; c < 2; c++) begin : g_source
    int unsigned offset = 0;
    int unsigned early_target = 0;
    bit early_pending = 1'b0;
    int unsigned early_after = 0;
    // The line model: the oldest frame not yet ended starts once its first
    // word has left the reader, and leaves the line at its end
    bit wire_busy = 1'b0;

    // Offer a pick only while the reader takes it, as the scheduler does,
    // with the held resends ahead of the queue. The choice is registered,
    // as the scheduler's ranking is.
    gft_pick_t cand;
    bit cand_valid = 1'b0;
    bit cand_slot = 1'b0;
    bit cand_handback = 1'b0;
    bit [NumClasses-1:0] slot_valid = '0;
    bit [NumClasses-1:0] slot_again = '0;
    gft_pick_t slot_pick[NumClasses];
    int unsigned free_age[NumClasses];
    // Held resends picked again and not yet settled, and the frames of each
    // class cut and not yet ended whole, by frame
    bit again_of[int unsigned];
    bit resent_again[int unsigned];
    int unsigned cut_pending[int unsigned];
    int unsigned last_whole[NumClasses];

    // A frame queued ahead of another
    function automatic bit older(int unsigned a, int unsigned b);
      return seq_of.exists(a) && seq_of.exists(b) && seq_of[a] < seq_of[b];
    endfunction

    // Queue a resend in the order it ended, a held resend cut again ahead of
    // the resends of its class that were not, which under the class rule
    // are all younger. One cut again while an older one of its class cut
    // again waits, here or held, is younger than that one and queues as the
    // others do.
    function automatic void push_resend(gft_pick_t p, longint unsigned at);
      int place;
      bit older_waits;
      place = resend_q[c].size();
      older_waits = slot_valid[IndexW'(p.tc)] && slot_again[IndexW'(p.tc)];
      for (int i = 0; i < resend_q[c].size(); i++) begin
        if (resend_q[c][i].tc == p.tc && resent_again.exists(resend_q[c][i].frame)) older_waits = 1'b1;
      end
      if (again_of.exists(p.frame) && older_waits) begin
        again_of.delete(p.frame);
      end else if (again_of.exists(p.frame)) begin
        for (int i = 0; i < resend_q[c].size(); i++) begin
          if (place == resend_q[c].size() && resend_q[c][i].tc == p.tc &&
              !resent_again.exists(resend_q[c][i].frame))
            place = i;
        end
        again_of.delete(p.frame);
        resent_again[p.frame] = 1'b1;
        again_cut[c]++;
      end
      resend_q[c].insert(place, p);
      resend_at[c].insert(place, at);
      cut_pending[p.frame] = int'(p.tc);
    endfunction

    // Check a whole end against the order of its class
    function automatic void end_whole(gft_pick_t p);
      int unsigned k;
      k = int'(p.tc);
      if (again_of.exists(p.frame)) again_of.delete(p.frame);
      cut_pending.delete(p.frame);
      if (order_on && seq_of.exists(p.frame)) begin
        // Walk the map by hand, which Verilator also builds inside a generate loop
        int unsigned f;
        if (cut_pending.first(f)) begin
          do begin
            if (cut_pending[f] == k && seq_of.exists(f) && seq_of[f] < seq_of[p.frame]) begin
              check(1'b0, $sformatf("context %0d frame %0d of class %0d ends whole ahead of frame %0d, still to be resent",
                                    c, p.frame, k, f));
              order_breaks[c]++;
            end
          end while (cut_pending.next(f));
        end
        if (seq_of[p.frame] <= last_whole[k]) order_breaks[c]++;
        check(seq_of[p.frame] > last_whole[k], $sformatf(
              "context %0d frame %0d of class %0d ends whole out of its queue order", c, p.frame, k));
        last_whole[k] = seq_of[p.frame];
        order_ends[c]++;
      end
    endfunction

    // A frame that reaches its end while an older one of its class is still
    // to be resent
    function automatic bit behind_resend(gft_pick_t p);
      int unsigned f;
      if (!order_on || !cut_pending.first(f)) return 1'b0;
      do begin
        if (cut_pending[f] == int'(p.tc) && older(f, p.frame)) return 1'b1;
      end while (cut_pending.next(f));
      return 1'b0;
    endfunction

    assign pick[c] = cand;
    assign pick_valid[c] = cand_valid && pick_ready[c];

    // Show the held classes to the reader between clock edges
    always @(negedge clk) resend_free[c] <= ~slot_valid;

    always @(posedge clk) begin
      if (!rst_n) begin
        cand_valid <= 1'b0;
      end else begin
        bit taken;
        bit [NumClasses-1:0] blocked;
        int slot_go;
        taken = pick_valid[c];
        if (taken) begin
          if (cand_handback) begin
            handed_back++;
            drops_due[c]++;
          end else if (soft_reset) begin
            // A pick taken in soft reset is released unread by the flush
            good_pending[cand.frame]++;
            flushed++;
            drops_due[c]++;
          end else begin
            // Check that no head is picked behind a resend of its class
            // reported by the pick's cycle
            if (class_order && !cand_slot) begin
              foreach (resend_q[c][i]) begin
                if (resend_q[c][i].tc == cand.tc && resend_at[c][i] < cycle) begin
                  check(1'b0, $sformatf(
                        "context %0d picks frame %0d of class %0d behind its resend %0d",
                        c,
                        cand.frame,
                        cand.tc,
                        resend_q[c][i].frame
                        ));
                end
              end
              order_checked[c]++;
            end
            sent_q[c].push_back(cand);
            if (cand_slot) begin
              again_of[cand.frame] = 1'b1;
              if (sent_q[c].size() + wait_end_q[c].size() + resend_q[c].size() -
                  32'(early_pending) == 6)
                full_picks[c]++;
            end
          end
          if (cand_slot) begin
            slot_valid[IndexW'(cand.tc)] = 1'b0;
            slot_again[IndexW'(cand.tc)] = 1'b0;
          end
        end
        // The scheduler gives its held resends back in soft reset
        if (soft_reset) begin
          for (int k = 0; k < NumClasses; k++) begin
            if (slot_valid[k] && !(cand_valid && cand_slot && int'(cand.tc) == k)) begin
              handback_q[c].push_back(slot_pick[k]);
              good_pending[slot_pick[k].frame]++;
              handback_pushed++;
              slot_valid[k] = 1'b0;
            end
          end
        end
        // Hold back the heads of classes with a resend held, and under the
        // class rule those with a resend in the reader, and choose a held
        // resend whose class is open
        blocked = slot_valid | (class_order ? resend_classes[c] : '0);
        // The slot of a resend taken in the last cycle may not show yet
        if (resend_valid[c] && resend_ready[c]) blocked[IndexW'(resend[c].tc)] = 1'b1;
        slot_go = -1;
        for (int k = 0; k < NumClasses; k++) begin
          if (slot_valid[k] && !hold_back && !hold_classes[k]) slot_go = k;
        end
        if (taken || !cand_valid || (slot_go >= 0 && !cand_slot && !cand_handback) ||
            (!cand_slot && !cand_handback && blocked[IndexW'(cand.tc)]) ||
            (cand_slot && (hold_back || hold_classes[IndexW'(cand.tc)])) ||
            (soft_reset && !cand_handback && handback_q[c].size() != 0)) begin
          if (cand_valid && !taken && !cand_slot && !cand_handback) pick_q[c].push_front(cand);
          cand_valid <= 1'b0;
          cand_slot <= 1'b0;
          cand_handback <= 1'b0;
          if (soft_reset) begin
            if (handback_q[c].size() != 0) begin
              cand <= handback_q[c].pop_front();
              cand_valid <= 1'b1;
              cand_handback <= 1'b1;
            end
          end else if (slot_go >= 0) begin
            cand <= slot_pick[slot_go];
            cand_valid <= 1'b1;
            cand_slot <= 1'b1;
          end else if (pick_q[c].size() != 0 && $urandom_range(3) == 0) begin
            // The oldest frame of a class that is not held back
            int found;
            found = -1;
            foreach (pick_q[c][i]) begin
              if (found < 0 && !blocked[IndexW'(pick_q[c][i].tc)]) found = i;
            end
            if (found >= 0) begin
              cand <= pick_q[c][found];
              pick_q[c].delete(found);
              cand_valid <= 1'b1;
            end
          end
        end
        out_ready_free[c] <= $urandom_range(99) < 70;
      end
    end

    // Report each frame's end on the wire, some cut short, and take resends
    always @(posedge clk) begin
      if (!rst_n) begin
        done_valid[c]   <= 1'b0;
        resend_ready[c] <= 1'b0;
        start_valid[c]  <= 1'b0;
      end else begin
        done_valid[c] <= 1'b0;
        start_valid[c] <= 1'b0;
        if (early_on && !soft_reset && !early_pending && wait_end_q[c].size() == 0 &&
            sent_q[c].size() != 0 && early_target != 0 && offset >= early_target) begin
          // The MAC or the merge sublayer ends the frame being read, as at a
          // hand-back, an abort or an abandoned remainder
          done_valid[c] <= 1'b1;
          done_cut[c] <= 1'b1;
          push_resend(sent_q[c][0], cycle);
          cut_ends[c]++;
          early_reports[c]++;
          wire_busy = 1'b0;
          if (hold_back && resend_q[c].size() + $countones(slot_valid) > 1) early_behind[c]++;
          early_pending = 1'b1;
          early_target = 0;
          early_after = 0;
        end else if (!soft_reset && wait_end_q[c].size() != 0 && !early_pending && !ends_paused &&
                     $urandom_range(end_wait - 1) == 0) begin
          gft_pick_t p;
          bit cut;
          p = wait_end_q[c].pop_front();
          done_valid[c] <= 1'b1;
          wire_busy = 1'b0;
          cut = $urandom_range(99) < ((six_wanted && hold_back && most_kept[c] < 6 &&
                                       int'(p.tc) >= NumClasses / 2) ? 100 : cut_pct);
          if (cut_all || behind_resend(p)) cut = 1'b1;
          if (cut_again_once && again_of.exists(p.frame) && again_cut[c] == 0) cut = 1'b1;
          if (cut) begin
            done_cut[c] <= 1'b1;
            push_resend(p, cycle);
            cut_ends[c]++;
          end else begin
            done_cut[c] <= 1'b0;
            end_whole(p);
            good_pending[p.frame]++;
            good_ends[c]++;
            if (hold_back && resend_q[c].size() + $countones(slot_valid) != 0) settled_held[c]++;
          end
        end
        if (resend_valid[c] && resend_ready[c] && !soft_reset) begin
          int found;
          int unsigned k;
          k = int'(resend[c].tc);
          found = -1;
          foreach (resend_q[c][i]) begin
            if (found < 0 && resend_q[c][i].tc == resend[c].tc) found = i;
          end
          check(!slot_valid[k], $sformatf(
                "context %0d offers a resend of class %0d while one is held", c, k));
          // A head picked in the cycle before a cut report can be ahead of a
          // held resend picked again, and without the class rule any head can
          // be. The reader offers whichever of the two has joined its resends
          // while the other has not, so either is taken. The scheduler then
          // hands the younger one back at its Start, which the end model
          // does, and the order of the whole ends is still checked.
          if (found >= 0 && resend[c] != resend_q[c][found]) begin
            int expected;
            expected = found;
            foreach (resend_q[c][i]) begin
              if (resend_q[c][i] == resend[c] &&
                  (!class_order ? (resent_again.exists(resend[c].frame) ||
                                   resent_again.exists(resend_q[c][expected].frame)) :
                                  (resent_again.exists(resend_q[c][expected].frame) &&
                                   resend_at[c][expected] + 16 > cycle))) begin
                found = i;
                again_passed[c]++;
              end
            end
          end
          if (found < 0) begin
            check(1'b0, $sformatf("context %0d resends a frame that was not cut", c));
          end else begin
            // The oldest resend of its class, which may pass those of others
            check(resend[c] == resend_q[c][found], $sformatf(
                  "context %0d resends frame %0d, expected %0d",
                  c,
                  resend[c].frame,
                  resend_q[c][found].frame
                  ));
            if (found != 0) overtaken[c]++;
            if (hold_classes != '0 && !hold_classes[k]) free_taken[c]++;
            slot_again[k] = resent_again.exists(resend_q[c][found].frame);
            resent_again.delete(resend_q[c][found].frame);
            resend_q[c].delete(found);
            resend_at[c].delete(found);
          end
          resends_taken[c]++;
          // Hold it, one a class, and pick it again ahead of the queue
          slot_pick[k] = resend[c];
          slot_valid[k] = 1'b1;
        end
        resend_ready[c] <= !soft_reset && !(resend_valid[c] && resend_ready[c]) &&
            $urandom_range(3) == 0;

        // Start the oldest frame not yet ended on the line
        if (!soft_reset && !wire_busy && (wait_end_q[c].size() != 0 ||
            (sent_q[c].size() != 0 && offset != 0 && !early_pending))) begin
          start_valid[c] <= 1'b1;
          wire_busy = 1'b1;
        end
      end
    end

    // Count the drops each reader reports
    always @(posedge clk) begin
      if (rst_n && drop_valid[c]) begin
        drops_seen[c]++;
        check(drop_ev[c].port == '0 && drop_ev[c].reason == DropSoftReset, $sformatf(
              "context %0d drop at port %0d for %s", c, drop_ev[c].port, drop_ev[c].reason.name()));
      end
    end

    // A resend whose class has no held resend is taken within a bound of
    // its end: the reader's close, its move to the resends and the offer
    always @(posedge clk) begin
      for (int k = 0; k < NumClasses; k++) begin
        free_age[k] = slot_valid[k] ? 0 : free_age[k] + 1;
      end
      if (rst_n && !soft_reset && class_order) begin
        foreach (resend_q[c][i]) begin
          if (cycle > resend_at[c][i] + WaitCycles &&
              free_age[IndexW'(resend_q[c][i].tc)] > WaitCycles) begin
            check(1'b0, $sformatf(
                  "context %0d resend %0d of class %0d waits %0d cycles with its class free",
                  c,
                  resend_q[c][i].frame,
                  resend_q[c][i].tc,
                  cycle - resend_at[c][i]
                  ));
          end
        end
      end
    end

    // A reader keeps at most six frames from pick to settle, the frames
    // being read, those waiting for their end and those to be taken back,
    // and a seventh only from the pick of a held resend into a full reader
    // until the scheduler takes the younger resend of its class. The
    // resends held by the scheduler are kept there.
    always @(posedge clk) begin
      if (rst_n && !soft_reset) begin
        int unsigned kept;
        int unsigned flight;
        // A frame ended while read waits for its resend and is still read
        kept = sent_q[c].size() + wait_end_q[c].size() + resend_q[c].size() - 32'(early_pending);
        flight = sent_q[c].size() + wait_end_q[c].size() - 32'(early_pending);
        if (kept > most_kept[c]) most_kept[c] = kept;
        check(kept <= 7 && flight <= 6, $sformatf("context %0d keeps %0d frames, %0d in flight", c,
                                                  kept, flight));
      end
    end

    // Check every word against the buffer model
    always @(posedge clk) begin
      if (rst_n && out_valid[c] && out_ready[c]) begin
        gft_pick_t p;
        if (sent_q[c].size() == 0) begin
          check(1'b0, $sformatf("context %0d sends with no pick", c));
        end else begin
          p = sent_q[c][0];
          check(out[c].sof == (offset == 0), $sformatf(
                "context %0d sof %0d at offset %0d, frame %0d, len %0d seq %0d, soft reset %0d",
                c,
                out[c].sof,
                offset,
                p.frame,
                out_len[c],
                out_edit[c].seq,
                soft_reset
                ));
          if (out[c].sof) begin
            check(out_len[c] == p.len && out_edit[c].seq == SeqW'(p.frame), $sformatf(
                  "context %0d frame %0d length and row", c, p.frame));
          end
          // Rows are never bad here, so a bad last word is the reader's own
          if (early_pending && out[c].eof && out[c].bad) begin
            // A frame ended early closes with a bad word of zeros
            check(out[c].bad && out[c].keep == 4'b1111 && !out[c].sof, $sformatf(
                  "context %0d frame %0d ends early with a bad word", c, p.frame));
            early_short[c]++;
          end else begin
            for (int k = 0; k < 4; k++) begin
              if (out[c].keep[k]) begin
                check(out[c].data[8*k+:8] == frame_byte(p.frame, offset + k), $sformatf(
                      "context %0d frame %0d byte %0d", c, p.frame, offset + k));
              end
            end
            check(out[c].eof == (offset + 4 >= p.len), $sformatf("context %0d eof", c));
          end
          // Choose some frames to end while they are read
          if (out[c].sof) begin
            early_target =
                ($urandom_range(99) < early_pct) ? 4 * $urandom_range((p.len - 1) / 4, 1) : 0;
          end
          offset += 4;
          if (early_pending) begin
            // The word of the cycle of the report, a word held then, and the last word
            early_words++;
            early_after++;
            check(early_after <= 3, $sformatf(
                  "context %0d frame %0d sends %0d words after its early end", c, p.frame,
                  early_after));
          end
          if (out[c].eof) begin
            offset = 0;
            // A frame ended early already has its end
            if (early_pending) void'(sent_q[c].pop_front());
            else wait_end_q[c].push_back(sent_q[c].pop_front());
            early_pending = 1'b0;
            frames_out[c]++;
          end
        end
      end
      // A soft reset drops the frame being read
      if (soft_reset) begin
        offset = 0;
        early_pending = 1'b0;
        early_target = 0;
      end
    end
  end

  // Every frame is released once, after its last word
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_dec_ready <= 1'b0;
    end else begin
      if (ref_dec_valid && ref_dec_ready) begin
        check(good_pending[ref_dec_frame] != 0, $sformatf(
              "frame %0d released before a good end", ref_dec_frame));
        if (good_pending[ref_dec_frame] != 0) good_pending[ref_dec_frame]--;
        released[ref_dec_frame]++;
      end
      ref_dec_ready <= $urandom_range(99) < 60;
    end
  end

  // Give every pick its own cells, wrapping only across rounds
  int unsigned next_head = 0;

  task automatic queue_picks(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      for (int c = 0; c < 2; c++) begin
        gft_pick_t p;
        p.frame = CellW'(next_head);
        p.len = LenW'($urandom_range(max_len, 60));
        p.tc = ClassW'($urandom_range(pick_classes - 1));
        frame_len[next_head] = p.len;
        seq_of[next_head] = next_seq++;
        next_head = (next_head + (p.len + CellBytes - 1) / CellBytes) % Cells;
        if (c == 1 || every_context || $urandom_range(2) == 0) pick_q[c].push_back(p);
      end
    end
  endtask

  // A long frame in cells of its own
  function automatic gft_pick_t long_pick();
    gft_pick_t p;
    p.frame = CellW'(next_head);
    p.len = LenW'(1518 - 4 * $urandom_range(20));
    p.tc = '0;
    frame_len[next_head] = p.len;
    next_head = (next_head + (p.len + CellBytes - 1) / CellBytes) % Cells;
    return p;
  endfunction

  // A frame of one class in cells of its own, queued in order
  function automatic gft_pick_t class_pick(int unsigned cls, int unsigned len);
    gft_pick_t p;
    p.frame = CellW'(next_head);
    p.len = LenW'(len);
    p.tc = ClassW'(cls);
    frame_len[next_head] = len;
    seq_of[next_head] = next_seq++;
    next_head = (next_head + (len + CellBytes - 1) / CellBytes) % Cells;
    return p;
  endfunction

  // Wait up to a number of cycles until both contexts have a number of
  // frames waiting for their ends and of resends waiting, and optionally a
  // resend of class 1 held
  task automatic wait_both(input string what, input int unsigned cycles, input int unsigned ends,
                           input int unsigned backs, input bit want_slot);
    int unsigned n;
    for (n = 0; n < cycles; n++) begin
      if (wait_end_q[0].size() >= ends && wait_end_q[1].size() >= ends &&
          resend_q[0].size() >= backs && resend_q[1].size() >= backs &&
          (!want_slot || (g_source[0].slot_valid[1] && g_source[1].slot_valid[1])))
        break;
      @(posedge clk);
    end
    check(n < cycles, $sformatf(
          "%s within %0d cycles: %0d and %0d frames waiting for their ends, %0d and %0d resends waiting",
          what, cycles, wait_end_q[0].size(), wait_end_q[1].size(), resend_q[0].size(),
          resend_q[1].size()));
  endtask

  // Cut every frame of class 1 picked in a burst while its gate is shut, so
  // that one resend is held and the others wait in each reader
  task automatic shut_class_burst(input int unsigned count);
    hold_classes = 2'b10;
    ends_paused = 1'b1;
    for (int n = 0; n < count; n++) begin
      for (int c = 0; c < 2; c++) pick_q[c].push_back(class_pick(1, 64 + 4 * n));
    end
    wait_both("burst picked", 20_000, count, 0, 1'b0);
    cut_all = 1'b1;
    ends_paused = 1'b0;
    wait_both("burst cut", 20_000, 0, count - 1, 1'b1);
    cut_all = 1'b0;
  endtask

  // Wait until every pick, sent frame, end and resend of both contexts is gone
  task automatic wait_drained();
    for (
        int n = 0;
        n < 400_000 && (pick_q[0].size() != 0 || pick_q[1].size() != 0 ||
                        sent_q[0].size() != 0 || sent_q[1].size() != 0 ||
                        wait_end_q[0].size() != 0 || wait_end_q[1].size() != 0 ||
                        resend_q[0].size() != 0 || resend_q[1].size() != 0 ||
                        g_source[0].cand_valid || g_source[1].cand_valid ||
                        g_source[0].slot_valid != '0 || g_source[1].slot_valid != '0);
        n++
    ) begin
      @(posedge clk);
    end
  endtask

  // Add the frames each reader holds at a soft reset to the drops due,
  // all but the one on the line
  function automatic void take_drops();
    for (int c = 0; c < 2; c++) begin
      int unsigned held;
      bit on_line;
      held = sent_q[c].size() + wait_end_q[c].size() + resend_q[c].size();
      on_line = (c == 0) ? g_source[0].wire_busy : g_source[1].wire_busy;
      drops_due[c] += held - 32'(on_line);
      wire_spared += 32'(on_line);
      if (c == 0) g_source[0].wire_busy = 1'b0;
      else g_source[1].wire_busy = 1'b0;
    end
  endfunction

  // Compare the drops reported with the drops due
  function automatic void check_drops(input string what);
    $display("tb_egr_share: %s: %0d and %0d drops reported, %0d and %0d due", what, drops_seen[0],
             drops_seen[1], drops_due[0], drops_due[1]);
    for (int c = 0; c < 2; c++) begin
      check(drops_seen[c] == drops_due[c], $sformatf("%s: context %0d reported %0d drops, %0d due",
                                                     what, c, drops_seen[c], drops_due[c]));
    end
  endfunction

  // Reset the port, hand back a held resend to each reader, and check that
  // every frame is released and each drop reported
  task automatic soft_reset_round(input int unsigned r, input string what);
    soft_reset = 1'b1;
    @(posedge clk);
    #1;
    // Every frame the readers took is now released by the flush
    take_drops();
    for (int c = 0; c < 2; c++) begin
      foreach (sent_q[c][i]) good_pending[sent_q[c][i].frame]++;
      foreach (wait_end_q[c][i]) good_pending[wait_end_q[c][i].frame]++;
      foreach (resend_q[c][i]) good_pending[resend_q[c][i].frame]++;
      flushed += sent_q[c].size() + wait_end_q[c].size() + resend_q[c].size();
      resends_flushed += resend_q[c].size();
      sent_q[c].delete();
      wait_end_q[c].delete();
      resend_q[c].delete();
      resend_at[c].delete();
      pick_q[c].delete();
    end
    g_source[0].again_of.delete();
    g_source[1].again_of.delete();
    g_source[0].cut_pending.delete();
    g_source[1].cut_pending.delete();
    g_source[0].resent_again.delete();
    g_source[1].resent_again.delete();
    // A resend held by the scheduler comes back to each reader
    for (int c = 0; c < 2; c++) begin
      gft_pick_t p;
      p.frame = CellW'(3 * r + c + 1);
      p.len = LenW'(200);
      p.tc = '0;
      good_pending[p.frame]++;
      handback_q[c].push_back(p);
      handback_pushed++;
    end
    repeat (300) @(negedge clk);
    soft_reset = 1'b0;
    repeat (50) @(negedge clk);
    begin
      int unsigned waiting = 0;
      foreach (good_pending[i]) waiting += good_pending[i];
      check(waiting == 0, $sformatf("%0d frames not released after the soft reset", waiting));
    end
    check_drops(what);
  endtask

  initial begin
    int unsigned expect_frames [2];
    int unsigned release_total;
    early_on = 1'b1;
    ft_rd_row   = '0;
    nx_rd_next  = '0;
    ft_rd_ready = 1'b0;
    nx_rd_ready = 1'b0;
    out_ready_free = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    foreach (grant_levels[i]) begin
      grant_pct = grant_levels[i];
      $display("tb_egr_share: both contexts, grants %0d%%", grant_pct);
      queue_picks(40);
      expect_frames[0] = good_ends[0] + pick_q[0].size();
      expect_frames[1] = good_ends[1] + pick_q[1].size();
      for (
          int n = 0;
          n < 400_000 && (good_ends[0] < expect_frames[0] || good_ends[1] < expect_frames[1]);
          n++
      ) begin
        @(posedge clk);
      end
      repeat (200) @(posedge clk);
      check(good_ends[0] == expect_frames[0] && good_ends[1] == expect_frames[1], $sformatf(
            "frames ended good %0d and %0d, expected %0d and %0d",
            good_ends[0],
            good_ends[1],
            expect_frames[0],
            expect_frames[1]
            ));
    end

    // Soft reset with frames waiting for their ends and resends held
    $display("tb_egr_share: soft reset with frames in flight");
    early_on = 1'b0;
    grant_pct = 50;
    cut_pct   = 30;
    for (int r = 0; r < 5; r++) begin
      queue_picks(20);
      repeat ($urandom_range(2000, 6000)) @(negedge clk);
      soft_reset_round(r, "soft reset with frames in flight");
    end
    check(flushed >= 10, $sformatf("frames flushed: %0d", flushed));
    check(handed_back == handback_pushed && handed_back >= 10, $sformatf(
          "resends handed back in soft reset: %0d of %0d", handed_back, handback_pushed));

    cut_pct = 15;
    early_on = 1'b1;
    queue_picks(20);
    wait_drained();
    repeat (200) @(posedge clk);

    // Resends held back for thousands of cycles while frames of both
    // contexts end early or are cut close together behind them
    $display("tb_egr_share: resends held back while frames end behind them");
    early_pct = 60;
    // No head is picked behind a held resend of its class, so resends build
    // up only when the frames in flight are cut. Cut every frame of the upper
    // half of the classes while the resends are held, until a reader has
    // kept six frames, so that frames of the lower classes still end whole
    // behind them, and with two classes let frames wait longer for their
    // ends, so that more of them are in flight.
    cut_pct = 25;
    six_wanted = 1'b1;
    end_wait = (NumClasses > 2) ? 10 : 60;
    max_len = 300;
    every_context = 1'b1;
    pick_classes = NumClasses;
    for (int r = 0; r < 6; r++) begin
      int unsigned hold_cycles;
      hold_cycles = $urandom_range(3000, 8000);
      queue_picks(24);
      hold_back = 1'b1;
      repeat (hold_cycles) @(posedge clk);
      $display("tb_egr_share: round %0d, resends held for %0d cycles, %0d and %0d frames kept at most",
               r, hold_cycles, most_kept[0], most_kept[1]);
      hold_back = 1'b0;
      wait_drained();
    end
    repeat (200) @(posedge clk);
    $display("tb_egr_share: %0d and %0d frames ended early behind held resends, %0d and %0d ended whole behind them",
             early_behind[0], early_behind[1], settled_held[0], settled_held[1]);
    $display("tb_egr_share: %0d and %0d held resends picked into a full reader", full_picks[0],
             full_picks[1]);
    end_wait = 10;
    six_wanted = 1'b0;
    for (int c = 0; c < 2; c++) begin
      check(early_behind[c] >= 4, $sformatf(
            "context %0d frames ended early behind held resends: %0d", c, early_behind[c]));
      check(settled_held[c] >= 1, $sformatf(
            "context %0d frames ended whole behind held resends: %0d", c, settled_held[c]));
      check(most_kept[c] >= 6, $sformatf("context %0d kept %0d frames at most", c, most_kept[c]));
      // A reader full of frames still takes a held resend behind which a
      // younger one of its class waits
      check(full_picks[c] != 0, $sformatf("context %0d never picked a held resend into a full reader", c));
    end

    // Resends of two classes in each context. The held resends of class 1
    // wait for thousands of cycles, as for a gate shut for the rest of the
    // cycle, while those of class 0 are taken and picked again, and no head
    // of a class is picked while a resend of it waits.
    $display("tb_egr_share: resends held per class while class 1 is shut");
    hold_back = 1'b0;
    class_order = 1'b1;
    order_on = 1'b1;
    pick_classes = 2;
    early_on = 1'b1;
    early_pct = 50;
    cut_pct = 25;
    max_len = 300;
    every_context = 1'b1;
    for (int r = 0; r < 4; r++) begin
      int unsigned hold_cycles;
      hold_cycles = $urandom_range(3000, 6000);
      queue_picks(30);
      hold_classes = 2'b10;
      repeat (hold_cycles) @(posedge clk);
      $display("tb_egr_share: round %0d, class 1 held for %0d cycles, %0d and %0d class 0 resends taken meanwhile",
               r, hold_cycles, free_taken[0], free_taken[1]);
      hold_classes = '0;
      wait_drained();
    end
    repeat (200) @(posedge clk);
    $display("tb_egr_share: %0d and %0d resends taken ahead of an older one, %0d and %0d of them ahead of a resend cut a second time, %0d and %0d heads checked, %0d and %0d whole ends out of class order",
             overtaken[0], overtaken[1], again_passed[0], again_passed[1], order_checked[0],
             order_checked[1], order_breaks[0], order_breaks[1]);
    for (int c = 0; c < 2; c++) begin
      check(free_taken[c] >= 8, $sformatf(
            "context %0d class 0 resends taken while class 1 is held: %0d", c, free_taken[c]));
      check(overtaken[c] >= 2, $sformatf(
            "context %0d resends taken ahead of an older one: %0d", c, overtaken[c]));
      check(order_checked[c] >= 40, $sformatf(
            "context %0d heads picked under the class rule: %0d", c, order_checked[c]));
    end

    // With one resend of class 1 held and five waiting in each reader, both
    // behind a shut gate, each reader keeps five frames and still takes
    // frames of class 0
    $display("tb_egr_share: class 0 goes while six resends of the shut class 1 wait");
    early_on = 1'b0;
    early_pct = 0;
    cut_pct = 0;
    shut_class_burst(6);
    begin
      int unsigned ends_before[2];
      int unsigned n;
      ends_before = good_ends;
      for (int k = 0; k < 4; k++) begin
        for (int c = 0; c < 2; c++) pick_q[c].push_back(class_pick(0, 200));
      end
      for (n = 0; n < 20_000 && (good_ends[0] < ends_before[0] + 4 || good_ends[1] < ends_before[1] + 4); n++) begin
        @(posedge clk);
      end
      $display("tb_egr_share: %0d and %0d class 0 frames ended whole in %0d cycles behind six resends",
               good_ends[0] - ends_before[0], good_ends[1] - ends_before[1], n);
      for (int c = 0; c < 2; c++) begin
        check(good_ends[c] == ends_before[c] + 4, $sformatf(
              "context %0d sent %0d of 4 class 0 frames while six resends of class 1 waited", c,
              good_ends[c] - ends_before[c]));
      end
    end
    hold_classes = '0;
    wait_drained();
    repeat (200) @(posedge clk);

    // A held resend picked again and cut again keeps its place ahead of the
    // younger resends of its class that wait in its reader
    $display("tb_egr_share: a resend cut a second time leaves ahead of the younger ones of its class");
    again_cut = '{0, 0};
    order_ends = '{0, 0};
    order_breaks = '{0, 0};
    shut_class_burst(3);
    cut_again_once = 1'b1;
    hold_classes = '0;
    wait_drained();
    cut_again_once = 1'b0;
    repeat (200) @(posedge clk);
    $display("tb_egr_share: %0d and %0d resends cut a second time, %0d and %0d whole ends, %0d and %0d out of class order",
             again_cut[0], again_cut[1], order_ends[0], order_ends[1], order_breaks[0], order_breaks[1]);
    for (int c = 0; c < 2; c++) begin
      check(again_cut[c] >= 1 && order_ends[c] == 3 && order_breaks[c] == 0, $sformatf(
            "context %0d: %0d resends cut a second time, %0d of 3 whole ends checked", c, again_cut[c],
            order_ends[c]));
    end
    order_on = 1'b0;
    class_order = 1'b0;
    pick_classes = 1;

    // A preemptable frame on the line beside express frames read without
    // pause, with the beats granted on the wheel
    $display("tb_egr_share: preemptable frame on the line beside express reads");
    early_on = 1'b0;
    early_pct = 0;
    cut_pct = 0;
    max_len = 1518;
    every_context = 1'b1;
    // Switch the grants and the line between clock edges
    @(negedge clk);
    wheel_on = 1'b1;
    pace_on = 1'b1;
    for (int n = 0; n < 8; n++) pick_q[1].push_back(long_pick());
    for (int n = 0; n < 400_000 && (pick_q[1].size() != 0 || sent_q[1].size() != 0); n++) begin
      @(negedge clk);
      if (express_wanted) begin
        express_wanted = 1'b0;
        pick_q[0].push_back(long_pick());
      end
    end
    $display("tb_egr_share: %0d preemptable frames and %0d words, %0d express words, %0d and %0d line slots with no word",
             pre_line_frames, pre_paced_words, express_paced_words, pre_dry, express_dry);
    check(pre_dry == 0, $sformatf("preemptable frame ran dry in %0d line slots", pre_dry));
    check(express_dry == 0, $sformatf("express frame ran dry in %0d line slots", express_dry));
    check(pre_line_frames == 8 && pre_paced_words > 8 * 350 && express_paced_words > 4 * 350,
          $sformatf("paced line: %0d preemptable frames, %0d and %0d words", pre_line_frames,
                    pre_paced_words, express_paced_words));
    @(negedge clk);
    pace_on = 1'b0;
    wait_drained();
    @(negedge clk);
    wheel_on = 1'b0;
    repeat (200) @(posedge clk);

    // A long frame on the line, the copies behind it picked, and the reset
    // before the long frame ends
    $display("tb_egr_share: soft reset with a long frame on the line and copies picked behind it");
    early_on = 1'b0;
    early_pct = 0;
    cut_pct = 0;
    for (int r = 0; r < 6; r++) begin
      int unsigned behind;
      int unsigned due_before[2];
      int unsigned n;
      wait_drained();
      repeat (50) @(posedge clk);
      ends_paused = 1'b1;
      behind = 1 + r % 3;
      for (int c = 0; c < 2; c++) begin
        pick_q[c].push_back(long_pick());
        for (int k = 0; k < 3; k++) pick_q[c].push_back(class_pick(0, $urandom_range(100, 64)));
      end
      for (n = 0; n < 20_000; n++) begin
        @(negedge clk);
        if (g_source[0].wire_busy && g_source[1].wire_busy &&
            sent_q[0].size() + wait_end_q[0].size() > behind &&
            sent_q[1].size() + wait_end_q[1].size() > behind)
          break;
      end
      check(n < 20_000, $sformatf("round %0d: long frames on the line with %0d copies behind", r,
                                  behind));
      due_before = drops_due;
      soft_reset_round(5 + r, "long frame on the line");
      ends_paused = 1'b0;
      for (int c = 0; c < 2; c++) begin
        // The copies behind the long frame and the resend handed back
        check(drops_due[c] - due_before[c] >= behind + 1, $sformatf(
              "round %0d: context %0d has %0d drops due", r, c, drops_due[c] - due_before[c]));
      end
    end
    check(wire_spared >= 12, $sformatf("frames on the line at a soft reset: %0d", wire_spared));

    release_total = 0;
    foreach (released[i]) release_total += released[i];
    check(release_total == good_ends[0] + good_ends[1] + flushed + handed_back, $sformatf(
          "%0d releases for %0d frames ended good, %0d flushed and %0d handed back",
          release_total,
          good_ends[0] + good_ends[1],
          flushed,
          handed_back
          ));
    // A resend still in its reader at a soft reset is released by the flush
    check(
        cut_ends[0] + cut_ends[1] >= 10 && resends_taken[0] + resends_taken[1] + resends_flushed ==
          cut_ends[0] + cut_ends[1],
        $sformatf(
        "%0d frames cut, %0d resent, %0d flushed", cut_ends[0] + cut_ends[1],
        resends_taken[0] + resends_taken[1], resends_flushed
        ));

    $display("tb_egr_share: %0d express and %0d preemptable frames ended good, %0d cut and resent",
             good_ends[0], good_ends[1], cut_ends[0] + cut_ends[1]);
    $display("tb_egr_share: %0d express and %0d preemptable frames ended while read, %0d and %0d of them short, %0d words after",
             early_reports[0], early_reports[1], early_short[0], early_short[1], early_words);
    check(early_short[0] >= 5, $sformatf("express frames closed early by the reader: %0d", early_short[0]));
    check(early_short[1] >= 5, $sformatf("preemptable frames closed early by the reader: %0d",
                                         early_short[1]));
    check_drops("whole run");
    $display("tb_egr_share: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
