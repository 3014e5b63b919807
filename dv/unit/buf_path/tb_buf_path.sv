// Buffer path test: writers, cell and queue managers, packet memory, readers

module tb_buf_path;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned NumEgr = NumPorts + 1;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned BeatBits = gft_beat_bits(CFG);
  localparam int unsigned Bpc = gft_beats_per_cell(CFG);
  localparam int unsigned BeatW = (Bpc > 1) ? $clog2(Bpc) : 1;
  localparam int unsigned CpuCtx = gft_cpu_ctx(CFG);
  localparam int unsigned CpuPort = NumPorts;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_buf_path: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_buf_path: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Interconnect

  gft_now_t now;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t [NumPorts-1:0] port_cfg;
  gft_port_cfg_t cpu_cfg;
  gft_port_cfg_t [NumPorts:0] cell_cfg;

  // The cell manager also takes the CPU port's limit
  assign cell_cfg = {cpu_cfg, port_cfg};

  logic [NumCtx-1:0] in_valid;
  gft_word_t [NumCtx-1:0] in_word;
  gft_ptp_time_t [NumCtx-1:0] in_stamp;
  logic [NumCtx-1:0] in_ready;
  logic [NumCtx-1:0] in_shed;
  logic dec_valid;
  gft_decision_t dec;
  int unsigned dec_index;
  logic [MaxClasses-1:0][NumPorts-1:0] held_copies[NumCtx];

  logic [NumCtx-1:0] alloc_valid;
  gft_alloc_req_t [NumCtx-1:0] alloc_req;
  logic [NumCtx-1:0] alloc_ready;
  gft_alloc_rsp_t alloc_rsp;
  logic [NumCtx-1:0] spare_keep;
  logic [NumCtx-1:0] spare_take;
  logic [NumCtx-1:0] spare_ok;
  logic [NumCtx-1:0] mgr_alloc_valid;
  logic [NumCtx-1:0] mgr_alloc_ready;
  logic [NumCtx-1:0] grant_hold;
  logic [NumCtx-1:0] writer_spare;
  logic [NumCtx-1:0] two_firsts;
  logic [NumCtx-1:0] first_request;
  logic [NumCtx-1:0] wr_valid;
  logic [NumCtx-1:0][CellW-1:0] wr_cell;
  logic [NumCtx-1:0][BeatW-1:0] wr_beat;
  logic [NumCtx-1:0][BeatBits-1:0] wr_data;
  logic [NumCtx-1:0] wr_ack;
  logic [NumCtx-1:0] ft_valid;
  gft_ft_write_t [NumCtx-1:0] ft_wr;
  logic [NumCtx-1:0] ft_ready;
  logic [NumCtx-1:0] enq_valid;
  logic [NumCtx-1:0] writer_idle;
  logic cells_releasing;
  logic [CFG.num_ports:0] port_busy;
  gft_enq_req_t [NumCtx-1:0] enq_req;
  logic [NumCtx-1:0] enq_ready;
  logic enq_rsp_valid;
  gft_enq_rsp_t enq_rsp;
  logic [NumCtx-1:0] end_valid;
  gft_frer_end_t [NumCtx-1:0] end_msg;
  logic [NumCtx-1:0] end_ready;
  logic [NumCtx-1:0] end_urgent;
  logic verdict_valid;
  gft_frer_verdict_t verdict;
  logic [NumCtx-1:0] done_valid;
  gft_frer_done_t [NumCtx-1:0] done_msg;
  logic [NumCtx-1:0] done_ready;
  logic [NumCtx-1:0] ing_dec_valid;
  logic [NumCtx-1:0][CellW-1:0] ing_dec_frame;
  logic [NumCtx-1:0] ing_dec_ready;
  logic [NumCtx-1:0] wdrop_valid;
  gft_drop_ev_t [NumCtx-1:0] wdrop;

  logic ref_add_valid;
  gft_ref_add_t ref_add;
  gft_qhead_t [NumEgr-1:0][NumClasses-1:0] qhead;
  logic [NumEgr-1:0] deq_valid;
  logic [NumEgr-1:0][ClassW-1:0] deq_tc;
  logic que_dec_valid;
  logic [CellW-1:0] que_dec_frame;
  logic que_dec_ready;
  logic [NumEgr-1:0] qdrop_valid;
  gft_drop_ev_t [NumEgr-1:0] qdrop;
  logic [NumEgr-1:0] rdrop_valid;
  gft_drop_ev_t [NumEgr-1:0] rdrop;

  logic [NumEgr-1:0] pick_valid;
  logic [NumEgr-1:0] pick_ready;
  gft_pick_t [NumEgr-1:0] pick;
  logic [NumEgr-1:0] ahead_valid;
  logic [NumEgr-1:0][CellW-1:0] ahead_frame;
  logic [NumEgr-1:0] ahead_ready;
  bit ahead_on = 1'b0;
  int unsigned ahead_hits = 0;
  logic [NumEgr-1:0] ft_rd_valid;
  logic [NumEgr-1:0][CellW-1:0] ft_rd_frame;
  logic [NumEgr-1:0] ft_rd_ready;
  logic [NumEgr-1:0] ft_rd_rsp_valid;
  gft_frame_row_t ft_rd_row;
  logic [NumEgr-1:0] nx_rd_valid;
  logic [NumEgr-1:0][CellW-1:0] nx_rd_cell;
  logic [NumEgr-1:0] nx_rd_ready;
  logic [NumEgr-1:0] nx_rd_rsp_valid;
  logic [CellW-1:0] nx_rd_next;
  logic [NumEgr-1:0] rd_valid;
  logic [NumEgr-1:0][CellW-1:0] rd_cell;
  logic [NumEgr-1:0][BeatW-1:0] rd_beat;
  logic [NumEgr-1:0] rd_ack;
  logic [BeatBits-1:0] rd_data;
  logic [NumEgr-1:0] rd_data_valid;
  logic [NumEgr-1:0] out_valid;
  logic [NumEgr-1:0] out_ready;
  gft_word_t [NumEgr-1:0] out_word;
  gft_edit_t [NumEgr-1:0] out_edit;
  logic [NumEgr-1:0][LenW-1:0] out_len;
  logic [NumEgr-1:0] egr_dec_valid;
  logic [NumEgr-1:0][CellW-1:0] egr_dec_frame;
  logic [NumEgr-1:0] egr_dec_ready;
  logic [CellW:0] free_cells;
  logic [5:0] spare_count;
  logic [NumCtx-1:0] spare_giving;

  // ---------------------------------------------------------------------
  // Design

  for (genvar c = 0; c < NumCtx; c++) begin : g_writer
    if (gft_ctx_exists(CFG, c)) begin : g_on
      gft_port_cfg_t writer_cfg;
      assign writer_cfg = (c == CpuCtx) ? '0 : port_cfg[gft_ctx_port(CFG, c)];

      gft_ing_writer #(
          .CFG(CFG),
          .Ctx(c)
      ) u_writer (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (in_valid[c]),
          .in           (in_word[c]),
          .in_stamp     (in_stamp[c]),
          .in_ready     (in_ready[c]),
          .in_shed      (in_shed[c]),
          .dec_valid    (dec_valid),
          .dec          (dec),
          .held_copies  (held_copies[c]),
          .now          (now),
          .port_cfg     (writer_cfg),
          .alloc_valid  (alloc_valid[c]),
          .alloc_req    (alloc_req[c]),
          .alloc_ready  (alloc_ready[c]),
          .alloc_rsp    (alloc_rsp),
          .spare_keep   (spare_keep[c]),
          .spare_take   (spare_take[c]),
          .spare_ok     (spare_ok[c]),
          .wr_valid     (wr_valid[c]),
          .wr_cell      (wr_cell[c]),
          .wr_beat      (wr_beat[c]),
          .wr_data      (wr_data[c]),
          .wr_ack       (wr_ack[c]),
          .ft_valid     (ft_valid[c]),
          .ft_wr        (ft_wr[c]),
          .ft_ready     (ft_ready[c]),
          .enq_valid    (enq_valid[c]),
          .enq_req      (enq_req[c]),
          .enq_ready    (enq_ready[c]),
          .enq_rsp_valid(enq_rsp_valid),
          .enq_rsp      (enq_rsp),
          .end_valid    (end_valid[c]),
          .end_msg      (end_msg[c]),
          .end_ready    (end_ready[c]),
          .end_urgent   (end_urgent[c]),
          .verdict_valid(verdict_valid),
          .verdict      (verdict),
          .done_valid   (done_valid[c]),
          .done_msg     (done_msg[c]),
          .done_ready   (done_ready[c]),
          .ref_dec_valid(ing_dec_valid[c]),
          .ref_dec_frame(ing_dec_frame[c]),
          .ref_dec_ready(ing_dec_ready[c]),
          .drop_ev_valid(wdrop_valid[c]),
          .drop_ev      (wdrop[c]),
          .charge_valid (),
          .charge       (),
          .charge_ready (1'b0),
          .idle         (writer_idle[c])
      );

      // Ended frames, and shed frames still closing
      always_comb begin
        ended_now[c] = (c == CpuCtx) ? 0 : 32'(u_writer.ef_count);
        shed_closing_now[c] = 0;
        for (int unsigned e = 0; e < u_writer.CloseDepth; e++) begin
          if (c != CpuCtx && u_writer.u_order.cq_valid[e] && !u_writer.u_order.cq_end[e].decided)
            shed_closing_now[c]++;
        end
      end

      // Count the ends presented in a soft reset that do not ask to be taken at once
      always @(posedge clk) begin
        if (rst_n && c != CpuCtx && port_cfg[gft_ctx_port(CFG, c)].soft_reset && end_valid[c]
            && !end_urgent[c]) begin
          reset_ends_held++;
        end
      end

      // Count the closes that found the end queue full
      always @(posedge clk) begin
        if (rst_n && c != CpuCtx && u_writer.head_closed && !u_writer.close_skip
            && !u_writer.ef_in_ready) begin
          end_full_hits++;
        end
      end

      // Spare held or given back, and two first cells waiting for their answer
      assign writer_spare[c] = u_writer.spare_valid;
      assign spare_giving[c] = u_writer.spare_released;
      assign first_request[c] = alloc_req[c].first;
      assign two_firsts[c] = (u_writer.want_count >= 2)
          && u_writer.slot_first[u_writer.want_slot[u_writer.want_head]]
          && u_writer.slot_first[u_writer.want_slot[u_writer.want_head+1'b1]];
    end else begin : g_off
      assign writer_spare[c] = 1'b0;
      assign spare_giving[c] = 1'b0;
      assign first_request[c] = 1'b0;
      assign two_firsts[c] = 1'b0;
      assign in_ready[c] = 1'b0;
      assign alloc_valid[c] = 1'b0;
      assign alloc_req[c] = '0;
      assign spare_keep[c] = 1'b0;
      assign spare_take[c] = 1'b0;
      assign wr_valid[c] = 1'b0;
      assign wr_cell[c] = '0;
      assign wr_beat[c] = '0;
      assign wr_data[c] = '0;
      assign ft_valid[c] = 1'b0;
      assign ft_wr[c] = '0;
      assign enq_valid[c] = 1'b0;
      assign enq_req[c] = '0;
      assign end_valid[c] = 1'b0;
      assign end_msg[c] = '0;
      assign done_valid[c] = 1'b0;
      assign done_msg[c] = '0;
      assign ing_dec_valid[c] = 1'b0;
      assign ing_dec_frame[c] = '0;
      assign wdrop_valid[c] = 1'b0;
      assign wdrop[c] = '0;
      assign writer_idle[c] = 1'b1;
      assign held_copies[c] = '0;
    end
  end

  // Hold the first-cell requests of the port contexts away from the cell manager for a while,
  // as the grants of the other contexts and the class charges ahead of them can
  assign mgr_alloc_valid = alloc_valid & ~grant_hold;
  assign alloc_ready = mgr_alloc_ready & ~grant_hold;

  gft_cell_mgr #(
      .CFG(CFG)
  ) u_cell_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cfg         (cell_cfg),
      .sw_cfg           (sw_cfg),
      .releasing        (cells_releasing),
      .alloc_valid      (mgr_alloc_valid),
      .alloc_req        (alloc_req),
      .alloc_ready      (mgr_alloc_ready),
      .alloc_rsp        (alloc_rsp),
      .spare_keep       (spare_keep),
      .spare_take       (spare_take),
      .spare_ok         (spare_ok),
      .ft_valid         (ft_valid),
      .ft_wr            (ft_wr),
      .ft_ready         (ft_ready),
      .ft_rd_valid      (ft_rd_valid),
      .ft_rd_frame      (ft_rd_frame),
      .ft_rd_ready      (ft_rd_ready),
      .ft_rd_rsp_valid  (ft_rd_rsp_valid),
      .ft_rd_row        (ft_rd_row),
      .nx_rd_valid      (nx_rd_valid),
      .nx_rd_cell       (nx_rd_cell),
      .nx_rd_ready      (nx_rd_ready),
      .nx_rd_rsp_valid  (nx_rd_rsp_valid),
      .nx_rd_next       (nx_rd_next),
      .ref_add_valid    (ref_add_valid),
      .ref_add          (ref_add),
      .ref_dec_ing_valid(ing_dec_valid),
      .ref_dec_ing_frame(ing_dec_frame),
      .ref_dec_ing_ready(ing_dec_ready),
      .ref_dec_egr_valid(egr_dec_valid),
      .ref_dec_egr_frame(egr_dec_frame),
      .ref_dec_egr_ready(egr_dec_ready),
      .ref_dec_que_valid(que_dec_valid),
      .ref_dec_que_frame(que_dec_frame),
      .ref_dec_que_ready(que_dec_ready),
      .free_cells       (free_cells),
      .spare_count      (spare_count)
  );

  gft_queue_mgr #(
      .CFG(CFG)
  ) u_queue_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .sw_cfg       (sw_cfg),
      .port_cfg     (cell_cfg),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_req      (enq_req),
      .enq_rsp_valid(enq_rsp_valid),
      .enq_rsp      (enq_rsp),
      .ref_add_valid(ref_add_valid),
      .ref_add      (ref_add),
      .qhead        (qhead),
      .deq_valid    (deq_valid),
      .deq_tc       (deq_tc),
      .ref_dec_valid(que_dec_valid),
      .ref_dec_frame(que_dec_frame),
      .ref_dec_ready(que_dec_ready),
      .drop_ev_valid(qdrop_valid),
      .drop_ev      (qdrop),
      .port_busy    (port_busy)
  );

  gft_pkt_mem #(
      .CFG(CFG)
  ) u_pkt_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_cell      (wr_cell),
      .wr_beat      (wr_beat),
      .wr_data      (wr_data),
      .wr_ack       (wr_ack),
      .rd_valid     (rd_valid),
      .rd_cell      (rd_cell),
      .rd_beat      (rd_beat),
      .rd_ack       (rd_ack),
      .rd_data      (rd_data),
      .rd_data_valid(rd_data_valid)
  );

  for (genvar e = 0; e < NumEgr; e++) begin : g_reader
    gft_port_cfg_t reader_cfg;
    assign reader_cfg = (e == CpuPort) ? '0 : port_cfg[e];

    gft_egr_reader #(
        .CFG      (CFG),
        .Port     (e),
        .KeepToEnd(1'b0)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_cfg       (reader_cfg),
        .pick_valid     (pick_valid[e]),
        .pick_ready     (pick_ready[e]),
        .pick           (pick[e]),
        .ahead_valid    (ahead_valid[e]),
        .ahead_frame    (ahead_frame[e]),
        .ahead_ready    (ahead_ready[e]),
        .ft_rd_valid    (ft_rd_valid[e]),
        .ft_rd_frame    (ft_rd_frame[e]),
        .ft_rd_ready    (ft_rd_ready[e]),
        .ft_rd_rsp_valid(ft_rd_rsp_valid[e]),
        .ft_rd_row      (ft_rd_row),
        .nx_rd_valid    (nx_rd_valid[e]),
        .nx_rd_cell     (nx_rd_cell[e]),
        .nx_rd_ready    (nx_rd_ready[e]),
        .nx_rd_rsp_valid(nx_rd_rsp_valid[e]),
        .nx_rd_next     (nx_rd_next),
        .rd_valid       (rd_valid[e]),
        .rd_cell        (rd_cell[e]),
        .rd_beat        (rd_beat[e]),
        .rd_ack         (rd_ack[e]),
        .rd_data_valid  (rd_data_valid[e]),
        .rd_data        (rd_data),
        .out_valid      (out_valid[e]),
        .out_ready      (out_ready[e]),
        .out            (out_word[e]),
        .out_edit       (out_edit[e]),
        .out_len        (out_len[e]),
        .ref_dec_valid  (egr_dec_valid[e]),
        .ref_dec_frame  (egr_dec_frame[e]),
        .ref_dec_ready  (egr_dec_ready[e]),
        .start_valid    (1'b0),
        .drop_ev_valid  (rdrop_valid[e]),
        .drop_ev        (rdrop[e])
    );
  end

  always @(posedge clk) now.tick <= now.tick + 1'b1;

  // ---------------------------------------------------------------------
  // Model of every frame sent, per context in order

  typedef enum int {
    OutEnqueue,
    OutDrop
  } outcome_e;

  typedef struct {
    int unsigned ctx;
    int unsigned index;
    int unsigned len;
    byte unsigned bytes[];
    logic bad;
    gft_decision_t dec;
    int unsigned tick;
    gft_ptp_time_t stamp;
    logic started;
    logic good;
    logic pass;
    logic verdict_known;
    logic may_truncate;
    logic aborted;
    logic slot;
    logic shed;
    logic gone;
    logic head;
    int unsigned last_at;
  } frame_t;

  frame_t sent[NumCtx][$];
  int unsigned resolved[NumCtx];
  int unsigned sent_count[NumCtx];
  logic next_slot[NumCtx];
  int unsigned copies_lost = 0;
  int unsigned reader_drops = 0;
  int unsigned reader_drops_due = 0;
  int unsigned soft_port = 1;
  logic soft_clear = 1'b0;
  logic soft_seen = 1'b0;

  // Frames in the buffer by frame id, with the copies still to come out
  frame_t stored[Cells];
  logic [NumEgr-1:0] stored_due[Cells];
  int unsigned pending_enq_frame[NumCtx];
  int unsigned pending_enq_index[NumCtx];
  logic pending_enq[NumCtx];
  logic admitted_seen[NumCtx];
  frame_t frame_copy[NumEgr][$];
  int unsigned expect_frame[NumEgr][$];
  logic pace_ready = 1'b0;
  int unsigned pace_acc[NumEgr];
  int unsigned idle_slots[NumEgr];
  int unsigned paced_frames[NumEgr];
  int unsigned underruns = 0;
  int unsigned late_starts = 0;

  // A pick on an idle reader has its first word out within one wheel turn
  // for bank 0 plus the pick, the read latency and the output register
  localparam int unsigned FirstWordCycles = gft_wheel_slots(CFG) + 4;
  longint unsigned cycle_count = 0;
  longint unsigned idle_pick_at[NumEgr];
  bit idle_pick[NumEgr];
  int unsigned first_word_checks = 0;
  int unsigned first_word_worst = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;
  int unsigned tag_rewrites = 0;
  int unsigned held_checks = 0;
  logic [NumCtx-1:0] rx_inside = '0;
  localparam int unsigned GapWords = 5;
  byte unsigned got[NumEgr][$];

  int unsigned copies_due = 0;
  int unsigned copies_out = 0;
  int unsigned frames_enqueued = 0;
  int unsigned frames_dropped[gft_drop_e];
  logic truncation_allowed = 1'b0;

  function automatic logic frame_good(frame_t f);
    return !f.bad && !f.dec.drop && (f.dec.dest != '0)
        && !((f.dec.max_sdu != '0) && (f.len > f.dec.max_sdu));
  endfunction

  function automatic gft_drop_e drop_reason(frame_t f);
    if (f.aborted) return DropSoftReset;
    if (f.bad) return DropRxError;
    if (f.dec.drop) return f.dec.reason;
    if (f.dec.dest == '0) return DropNoDest;
    if ((f.dec.max_sdu != '0) && (f.len > f.dec.max_sdu)) return DropMaxSdu;
    return DropFrerDuplicate;
  endfunction

  // Oldest frame of a context not yet resolved, among the shed frames or the others. A shed
  // frame's drop can come ahead of older frames, because it never reaches the end stage.
  function automatic int unsigned oldest_open(int unsigned c, logic shed);
    for (int unsigned i = resolved[c]; i < sent[c].size(); i++) begin
      if (!sent[c][i].gone && (sent[c][i].shed == shed)) return i;
    end
    return sent[c].size();
  endfunction

  function automatic void resolve(int unsigned c, int unsigned i);
    sent[c][i].gone = 1'b1;
    while (resolved[c] < sent[c].size() && sent[c][resolved[c]].gone) resolved[c]++;
  endfunction

  // ---------------------------------------------------------------------
  // Traffic settings

  int unsigned min_len = 60;
  int unsigned max_len = 1514;
  int unsigned short_rate = 40;
  int unsigned bad_rate = 5;
  int unsigned drop_rate = 8;
  int unsigned sdu_rate = 5;
  int unsigned frer_rate = 20;
  int unsigned pass_rate = 70;
  int unsigned multicast_rate = 25;
  int unsigned dec_delay_min = 4;
  int unsigned dec_delay_max = 60;
  int unsigned frames_per_ctx = 0;
  logic lockstep = 1'b0;
  logic sched_on = 1'b1;
  int unsigned ready_rate = 70;
  int unsigned phase = 0;
  logic [NumCtx-1:0] phase_done;

  // Bad tails right behind a frame on the port contexts: a runt from the
  // MAC after the shortest wire gap (and another runt behind it), or the
  // empty frame of a lost start after the merge sublayer receiver's hold
  int unsigned tail_rate = 0;
  localparam int unsigned WheelRound = 2 * gft_wheel_slots(CFG);
  localparam int unsigned GrantRound = 3 * gft_num_ctx(CFG);
  localparam int unsigned CloseBound = ((WheelRound > GrantRound) ? WheelRound : GrantRound) + 4;
  localparam int unsigned LostGap = (CloseBound + 2 > 53) ? CloseBound + 2 : 53;
  int unsigned runt_gap = 11;
  int unsigned empty_gap = LostGap;
  int unsigned tails_sent = 0;
  int unsigned runts_sent = 0;
  int unsigned tails_before = 0;
  int unsigned runts_before = 0;

  // Runs of runts that end before their header is taken, so the parser sheds them: runt_run of
  // them behind every frame that is not a runt, the first at the shortest gap and the others in
  // every receive word
  int unsigned runt_run = 0;
  int unsigned shed_min = 0;
  int unsigned shed_sent = 0;
  int unsigned other_sent = 0;
  int unsigned others_before = 0;

  // Bursts behind FRER frames: every port context sends a good 64-byte FRER frame and then
  // burst_len frames of 24 bytes that end bad after their decision, at the shortest gap
  int unsigned burst_len = 0;
  int unsigned burst_gap = 11;
  int unsigned burst_frames = 0;
  int unsigned burst_heads = 0;

  // Burst variants: the length of the frames behind the head, a gap of gap_slots receive words
  // (the next Start and delimiter) on the line's schedule instead of burst_gap cycles, the heads
  // of every context started together, FRER roles behind the head, and FRER holds kept to the
  // heads' own messages
  int unsigned burst_short = 24;
  int unsigned head_len = 64;
  int unsigned gap_slots = 0;
  logic head_align = 1'b0;
  logic burst_frer = 1'b0;
  logic hold_heads_only = 1'b0;

  // Heads that closed while their end queue was full, and the longest time from a burst head's
  // last word to its done message
  int unsigned end_full_hits = 0;
  int unsigned head_done_most = 0;

  // Cycles in which a port context in soft reset presented an end without marking it urgent
  int unsigned reset_ends_held = 0;

  // Only shed runts on the port contexts, each of which keeps its cell as the spare
  logic runts_only = 1'b0;

  // Requests that reach the cell manager's arbiters
  int unsigned first_grants = 0;
  int unsigned row_writes = 0;
  int unsigned writer_releases = 0;
  int unsigned grants_before = 0;
  int unsigned rows_before = 0;
  int unsigned releases_before = 0;

  // Runt lengths, and decisions timed from the last word of their frame (dec_after_end) instead
  // of from its first
  int unsigned runt_min = 1;
  int unsigned runt_max = 59;
  logic dec_after_end = 1'b0;

  // Word of a port context's frame at which its header is taken and its decision timed, as the
  // parser does once byte 17 has passed (0 times it from the first word). A frame that the soft
  // reset ends before that word has its header shed.
  int unsigned dec_word = 0;
  int unsigned late_runt_decisions = 0;

  // First-cell requests of the port contexts held from hold_min to hold_max cycles (0 for none),
  // or with hold_later every other request instead (later cells and class charges)
  logic hold_later = 1'b0;
  int unsigned hold_min = 0;
  int unsigned hold_max = 0;
  int unsigned hold_wait[NumCtx];
  int unsigned hold_due[NumCtx];
  int unsigned held_requests = 0;
  int unsigned spare_keeps = 0;
  int unsigned spare_takes = 0;
  int unsigned two_first_waits = 0;
  logic [NumCtx-1:0] two_firsts_before = '0;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      grant_hold[c] = (hold_max != 0) && (c != CpuCtx) && alloc_valid[c]
          && (hold_later ? !alloc_req[c].first : alloc_req[c].first)
          && (hold_wait[c] < hold_due[c]);
    end
  end

  always @(posedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (alloc_valid[c] && !alloc_ready[c]) begin
        if (hold_wait[c] == 0 && grant_hold[c]) held_requests++;
        hold_wait[c] <= hold_wait[c] + 1;
      end else begin
        hold_wait[c] <= 0;
        hold_due[c] <= (hold_max == 0) ? 0 : $urandom_range(hold_max, hold_min);
      end
    end
  end

  // Count the spares kept, taken and given back, and check that the cell manager counts exactly
  // the spares that the writers hold and those on their way back to the free list
  int unsigned spares_returning = 0;
  int unsigned spares_given = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      spare_keeps += $countones(spare_keep);
      spare_takes += $countones(spare_take & spare_ok);
      two_first_waits += $countones(two_firsts & ~two_firsts_before);
      two_firsts_before = two_firsts;
      check(32'($countones(writer_spare)) + spares_returning == 32'(spare_count), $sformatf(
            "writers hold %0d spares and %0d return, cell manager counts %0d",
            $countones(writer_spare), spares_returning, spare_count));
      spares_returning += $countones(spare_giving);
      spares_given += $countones(spare_giving);
      if (u_cell_mgr.spare_back) spares_returning--;
      // A context that holds a spare starts its next frame in it and never asks for a first cell
      check((alloc_valid & writer_spare & first_request) == '0, $sformatf(
            "first cell requested by contexts %b while they hold a spare",
            alloc_valid & writer_spare & first_request));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (alloc_valid[c] && alloc_ready[c] && alloc_req[c].first) first_grants++;
        if (ft_valid[c] && ft_ready[c]) row_writes++;
        if (ing_dec_valid[c] && ing_dec_ready[c]) writer_releases++;
      end
    end
  end

  // Most ended frames held by a port context's writer, most shed frames that keep a closing end
  // at once, and the longest run of cycles with two of them
  int unsigned ended_most = 0;
  int unsigned shed_closing_most = 0;
  int unsigned ended_now[NumCtx];
  int unsigned shed_closing_now[NumCtx];
  int unsigned shed_pair_run[NumCtx];
  int unsigned shed_pair_most = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ended_now[c] > ended_most) ended_most = ended_now[c];
        if (shed_closing_now[c] > shed_closing_most) shed_closing_most = shed_closing_now[c];
        shed_pair_run[c] = (shed_closing_now[c] > 1) ? shed_pair_run[c] + 1 : 0;
        if (shed_pair_run[c] > shed_pair_most) shed_pair_most = shed_pair_run[c];
      end
    end
  end

  function automatic gft_decision_t random_decision(int unsigned ctx, logic slot, int unsigned len);
    gft_decision_t d;
    logic [NumEgr-1:0] mask;
    d = '0;
    d.ctx = CtxW'(ctx);
    d.slot = slot;
    if ($urandom_range(99) < multicast_rate) begin
      mask = NumEgr'({$urandom, $urandom});
    end else begin
      mask = '0;
      mask[$urandom_range(NumEgr-1)] = 1'b1;
    end
    d.dest = MaskW'(mask);
    d.tc   = ClassW'($urandom_range(NumClasses - 1));
    if ($urandom_range(99) < drop_rate) begin
      d.drop   = 1'b1;
      d.reason = ($urandom_range(1) == 0) ? DropVlan : DropMeter;
    end
    d.in_tagged = $urandom_range(1);
    d.vid = VidW'($urandom);
    d.pcp = 3'($urandom);
    d.untag = MaskW'({$urandom, $urandom});
    d.rtag_op = gft_rtag_op_e'($urandom_range(2));
    d.seq = SeqW'($urandom);
    d.trap = gft_trap_e'($urandom_range(3));
    d.ts_req = $urandom_range(1);
    d.yellow = $urandom_range(1);
    if ($urandom_range(99) < sdu_rate) d.max_sdu = LenW'(min_len + $urandom_range(len));
    if ($urandom_range(99) < frer_rate) begin
      d.frer_role = ($urandom_range(1) == 0) ? FrerAccepted : FrerParked;
      d.stream = StreamW'($urandom);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------
  // Receive streams: port contexts at line rate, never stopped; the
  // injection context as fast as it is let

  typedef struct {
    int unsigned   ctx;
    int unsigned   due;
    gft_decision_t dec;
    int unsigned   index;
  } dec_item_t;

  dec_item_t   dec_queue [NumCtx][$];
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar c = 0; c < NumCtx; c++) begin : g_source
    if (gft_ctx_exists(CFG, c)) begin : g_on
      initial begin
        int unsigned seen;
        int unsigned pace;
        int unsigned tail;
        int unsigned tail_before;
        int unsigned tail_left;
        int unsigned next_len;
        seen = 0;
        next_len = 0;
        tail = 0;
        tail_left = 0;
        pace = 0;
        in_valid[c] = 1'b0;
        in_word[c] = '0;
        in_stamp[c] = '0;
        in_shed[c] = 1'b0;
        forever begin
          wait (phase != seen);
          seen = phase;
          for (int unsigned n = 0; n < frames_per_ctx; n++) begin
            frame_t f;
            int unsigned words;
            f.ctx   = c;
            f.index = sent_count[c];
            sent_count[c]++;
            if (runts_only && c != CpuCtx) begin
              f.len = $urandom_range(runt_max, runt_min);
            end else if (burst_len != 0 && c != CpuCtx) begin
              f.len = (n % (burst_len + 1) == 0) ? head_len : burst_short;
            end else if (tail != 0 && runt_run != 0) begin
              f.len = next_len;
            end else if (tail != 0) begin
              f.len = (tail == 1) ? $urandom_range(runt_max, runt_min) : 0;
            end else if (lockstep) begin
              f.len = min_len;
            end else if ($urandom_range(99) < short_rate) begin
              f.len = min_len + $urandom_range(40);
            end else begin
              f.len = min_len + $urandom_range(max_len - min_len);
            end
            f.bytes = new[f.len];
            foreach (f.bytes[i]) f.bytes[i] = 8'($urandom);
            f.bad = (tail != 0) || ($urandom_range(99) < bad_rate);
            if (burst_len != 0 && c != CpuCtx) f.bad = (n % (burst_len + 1) != 0);
            if (runts_only && c != CpuCtx) f.bad = 1'b1;
            f.aborted = 1'b0;
            f.shed = ((tail != 0) && (runt_run != 0)) || (runts_only && c != CpuCtx);
            f.gone = 1'b0;
            f.head = (burst_len != 0) && (c != CpuCtx) && (n % (burst_len + 1) == 0);
            if (f.shed) shed_sent++;
            else other_sent++;

            // A port in soft reset starts nothing, and its slots carry on
            // from before as the parser's do
            if (c != CpuCtx) begin
              while (port_cfg[gft_ctx_port(
                  CFG, c
              )].soft_reset) begin
                @(negedge clk);
              end
            end
            f.slot = next_slot[c];
            next_slot[c] = !next_slot[c];
            f.dec = random_decision(c, f.slot, f.len);
            // Make the head of a burst a good FRER frame and the frames behind it plain
            if (burst_len != 0 && c != CpuCtx) begin
              if (n % (burst_len + 1) == 0) begin
                f.dec.drop = 1'b0;
                f.dec.max_sdu = '0;
                f.dec.frer_role = FrerAccepted;
                if (f.dec.dest == '0) f.dec.dest[0] = 1'b1;
                burst_heads++;
              end else begin
                f.dec.frer_role = burst_frer ? FrerAccepted : FrerNone;
                burst_frames++;
              end
            end
            f.stamp = {$urandom, $urandom, $urandom};
            f.started = 1'b0;
            f.last_at = 0;
            f.good = frame_good(f);
            f.pass = 1'b0;
            f.verdict_known = 1'b0;
            f.may_truncate = truncation_allowed;
            words = (f.len == 0) ? 1 : (f.len + 3) / 4;

            // Start together with the other contexts in lockstep runs
            if (lockstep || (head_align && f.head)) begin
              while (cycle % 64 != 0) @(negedge clk);
            end
            sent[c].push_back(f);

            for (int unsigned w = 0; w < words; w++) begin
              gft_word_t   word;
              int unsigned left;
              left = f.len - 4 * w;
              word.sof = (w == 0);
              word.eof = (w == words - 1);
              word.keep = (left >= 4) ? 4'hf : (left == 3) ? 4'h7 : (left == 2) ? 4'h3
                  : (left == 1) ? 4'h1 : 4'h0;
              word.data = '0;
              for (int unsigned b = 0; b < 4 && b < left; b++) begin
                word.data[8*b+:8] = f.bytes[4*w+b];
              end
              word.bad = word.eof && f.bad;
              word.err = !(word.eof && f.bad) ? RxOk : (tail == 1) ? RxRunt
                  : (tail == 2) ? RxFragment : RxFcs;
              if (c == CpuCtx) begin
                @(negedge clk);
                while ($urandom_range(3) == 0) @(negedge clk);
                in_valid[c] = 1'b1;
                in_word[c]  = word;
                in_stamp[c] = f.stamp;
                do @(posedge clk); while (!in_ready[c]);
                if (w == 0) begin
                  sent[c][sent[c].size()-1].tick = now.tick;
                  if (!f.shed) begin
                    dec_queue[c].push_back('{c, cycle + $urandom_range(dec_delay_max, dec_delay_min),
                                           f.dec, f.index});
                  end
                end
                @(negedge clk);
                in_valid[c] = 1'b0;
              end else begin
                // The receiver ends a frame at once when its port goes into
                // soft reset
                if (w != 0 && port_cfg[gft_ctx_port(CFG, c)].soft_reset) begin
                  if (!f.shed && !dec_after_end && w <= dec_word && w < words) begin
                    f.shed = 1'b1;
                    sent[c][sent[c].size()-1].shed = 1'b1;
                    shed_sent++;
                    other_sent--;
                  end
                  word.sof = 1'b0;
                  word.eof = 1'b1;
                  word.keep = '0;
                  word.bad = 1'b1;
                  word.err = RxAbort;
                  in_valid[c] = 1'b1;
                  in_word[c] = word;
                  in_shed[c] = f.shed;
                  sent[c][sent[c].size()-1].aborted = 1'b1;
                  sent[c][sent[c].size()-1].bad = 1'b1;
                  sent[c][sent[c].size()-1].good = 1'b0;
                  break;
                end
                // 25 words every 64 cycles, as a 1 Gb/s port; the two
                // contexts of a merge-capable port share that rate
                do begin
                  @(negedge clk);
                  in_valid[c] = 1'b0;
                  pace += CFG.merge_mask[gft_ctx_port(CFG, c)] ? 12 : 25;
                end while (pace < 64);
                pace -= 64;
                // Hold a Start that would come in the soft reset, which the receiver ignores
                if (w == 0) begin
                  while (port_cfg[gft_ctx_port(CFG, c)].soft_reset) @(negedge clk);
                end
                in_valid[c] = 1'b1;
                in_word[c]  = word;
                in_shed[c]  = word.eof && f.shed;
                in_stamp[c] = f.stamp;
                if (w == 0) begin
                  sent[c][sent[c].size()-1].tick = now.tick;
                end
                if (w == words - 1) sent[c][sent[c].size()-1].last_at = cycle;
                if (!f.shed && (dec_after_end ? (w == words - 1)
                                : (w == ((dec_word < words) ? dec_word : words - 1)))) begin
                  dec_queue[c].push_back('{c, cycle + $urandom_range(dec_delay_max, dec_delay_min),
                                         f.dec, f.index});
                end
              end
            end
            @(negedge clk);
            in_valid[c] = 1'b0;
            in_shed[c]  = 1'b0;

            // Gap, preamble and FCS of the wire, shorter ahead of a tail. A runt
            // can follow a runt.
            tail_before = tail;
            tail = 0;
            if (runt_run != 0) begin
              // A run of shed runts behind every other frame of a port context
              if (c != CpuCtx && n + 1 < frames_per_ctx) begin
                if (!f.shed) tail_left = runt_run;
                if (tail_left != 0) begin
                  tail = 1;
                  tail_left--;
                  tails_sent++;
                  runts_sent++;
                end
              end
              // A runt that ends in its first word can follow in the next receive word, and one
              // of 5 bytes only at the shortest gap
              next_len = $urandom_range(5, shed_min);
              if (tail == 1 && f.shed && next_len < 5) begin
                // Next runt in the next receive word
              end else begin
                repeat (c == CpuCtx ? $urandom_range(3) : (tail == 1) ? runt_gap : 16)
                  @(negedge clk);
              end
            end else begin
              if (c != CpuCtx && (!f.bad || tail_before == 1) && n + 1 < frames_per_ctx
                  && $urandom_range(99) < tail_rate) begin
                tail = (c < CFG.num_ports) ? 1 : 2;
                tails_sent++;
                runts_sent += (tail == 1);
              end
              if (c != CpuCtx && tail == 0 && gap_slots != 0) begin
                int unsigned step;
                // Count the cycle just gone, then pass gap_slots receive words of the schedule
                step = CFG.merge_mask[gft_ctx_port(CFG, c)] ? 12 : 25;
                pace += step;
                for (int unsigned k = 0; k < gap_slots; k++) begin
                  while (pace < 64) begin
                    @(negedge clk);
                    pace += step;
                  end
                  pace -= 64;
                end
              end else begin
                repeat (c == CpuCtx ? $urandom_range(3) : (tail == 1) ? runt_gap : (tail == 2) ?
                        empty_gap : (burst_len != 0) ? burst_gap : 16) @(negedge clk);
              end
            end
          end
          phase_done[c] = 1'b1;
        end
      end
    end else begin : g_off
      initial begin
        in_valid[c] = 1'b0;
        in_word[c]  = '0;
        in_stamp[c] = '0;
        in_shed[c]  = 1'b0;
      end
    end
  end

  // Count the decisions of runts that come well after the runt's last word, when its only cell
  // has already been captured
  always @(posedge clk) begin
    if (rst_n && dec_valid && dec.ctx != CtxW'(CpuCtx)) begin
      frame_t f;
      f = sent[dec.ctx][dec_index];
      if (f.bad && !f.aborted && f.len < 60 && f.len > 4 && cycle >= f.last_at + 8) begin
        late_runt_decisions++;
      end
    end
  end

  // Decisions, at most one a cycle, each after its own due time
  int unsigned dec_turn = 0;

  always @(negedge clk) begin
    dec_valid <= 1'b0;
    for (int unsigned k = 0; k < NumCtx; k++) begin
      int unsigned c;
      c = (dec_turn + k) % NumCtx;
      if (dec_queue[c].size() != 0 && dec_queue[c][0].due <= cycle) begin
        dec_valid <= 1'b1;
        dec <= dec_queue[c][0].dec;
        dec_index <= dec_queue[c][0].index;
        void'(dec_queue[c].pop_front());
        dec_turn = c + 1;
        break;
      end
    end
  end

  // ---------------------------------------------------------------------
  // FRER stand-in: verdicts after a random delay, done messages checked

  typedef struct {
    int unsigned due;
    gft_frer_verdict_t msg;
  } verdict_item_t;

  verdict_item_t verdicts[$];
  int unsigned frer_ends = 0;
  int unsigned frer_dones = 0;

  // When frer_hold is set, every end and done message waits that many cycles, the bound of
  // a message in FRER's outcome lane
  localparam int unsigned FrerWait = 16 * ((2 * NumPorts + 2 + 5) / 6);

  // Ended frames behind the head at which the soft reset of a full end queue is written
  localparam int unsigned ResetHeld = (2 * FrerWait / 24 > 3) ? 2 * FrerWait / 24 : 3;
  int unsigned frer_hold = 0;
  int unsigned verdict_min = 0;
  int unsigned verdict_max = 12;
  int unsigned end_waited[NumCtx];
  int unsigned done_waited[NumCtx];
  int unsigned frer_held_ends = 0;

  always @(posedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      end_waited[c]  <= (end_valid[c] && !end_ready[c]) ? end_waited[c] + 1 : 0;
      done_waited[c] <= (done_valid[c] && !done_ready[c]) ? done_waited[c] + 1 : 0;
      if (frer_hold != 0 && end_valid[c] && end_ready[c] && end_waited[c] + 1 >= frer_hold) begin
        frer_held_ends++;
      end
    end
  end

  always @(negedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (frer_hold != 0 && hold_heads_only) begin
        int unsigned i;
        logic end_of_head;
        i = oldest_open(c, 1'b0);
        end_of_head = (i < sent[c].size()) && sent[c][i].head;
        end_ready[c] <= end_valid[c] && (!end_of_head || end_waited[c] + 1 >= frer_hold);
        done_ready[c] <= done_valid[c]
            && (!sent[c][pending_enq_index[c]].head || done_waited[c] + 1 >= frer_hold);
      end else if (frer_hold != 0) begin
        end_ready[c]  <= end_valid[c] && (end_waited[c] + 1 >= frer_hold);
        done_ready[c] <= done_valid[c] && (done_waited[c] + 1 >= frer_hold);
      end else begin
        end_ready[c]  <= ($urandom_range(3) != 0);
        done_ready[c] <= ($urandom_range(3) != 0);
      end
    end
    verdict_valid <= 1'b0;
    if (verdicts.size() != 0 && verdicts[0].due <= cycle) begin
      verdict_valid <= 1'b1;
      verdict <= verdicts[0].msg;
      void'(verdicts.pop_front());
    end
  end

  // ---------------------------------------------------------------------
  // Monitors at the rising edge

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (!gft_ctx_exists(CFG, c)) continue;

        // FRER end message for the oldest open frame of the context
        if (end_valid[c] && end_ready[c]) begin
          int unsigned i;
          i = oldest_open(c, 1'b0);
          frer_ends++;
          check(i < sent[c].size(), $sformatf("ctx %0d end message without a frame", c));
          if (i < sent[c].size()) begin
            check(sent[c][i].dec.frer_role != FrerNone, $sformatf("ctx %0d end without role", c));
            check(end_msg[c].slot == sent[c][i].slot, $sformatf("ctx %0d end slot", c));
            check(
                end_msg[c].good == sent[c][i].good || (sent[c][i].may_truncate && !end_msg[c].good),
                $sformatf(
                "ctx %0d frame %0d end good %0d, model %0d", c, i, end_msg[c].good, sent[c][i].good
                ));
            sent[c][i].pass = ($urandom_range(99) < pass_rate);
            sent[c][i].verdict_known = 1'b1;
            if (!end_msg[c].good) sent[c][i].good = 1'b0;
            verdicts.push_back('{cycle + 1 + $urandom_range(verdict_max, verdict_min),
                               '{ctx: CtxW'(c), slot: end_msg[c].slot, pass: sent[c][i].pass, rogue: 1'b0}});
          end
        end

        // Enqueue of the oldest open frame
        if (enq_valid[c] && enq_ready[c]) begin
          int unsigned i;
          i = oldest_open(c, 1'b0);
          check(i < sent[c].size(), $sformatf("ctx %0d enqueue without a frame", c));
          if (i < sent[c].size()) begin
            frame_t f;
            f = sent[c][i];
            check(f.good, $sformatf(
                  "ctx %0d frame %0d enqueued but should drop (%s)", c, i, drop_reason(f).name()));
            check(f.dec.frer_role == FrerNone || (f.verdict_known && f.pass), $sformatf(
                  "ctx %0d frame %0d enqueued without a pass", c, i));
            check(enq_req[c].len == LenW'(f.len), $sformatf(
                  "ctx %0d frame %0d length %0d, model %0d", c, i, enq_req[c].len, f.len));
            check(
                enq_req[c].dest == f.dec.dest && enq_req[c].tc == f.dec.tc
                  && enq_req[c].yellow == f.dec.yellow
                  && enq_req[c].src_port == PortW'(gft_ctx_port(
                CFG, c)) && enq_req[c].tick == TickW'(f.tick), $sformatf(
                "ctx %0d frame %0d enqueue fields", c, i));
            check(stored_due[enq_req[c].frame] == '0, $sformatf(
                  "frame id %0d reused with copies still due", enq_req[c].frame));
            pending_enq[c] = 1'b1;
            pending_enq_frame[c] = enq_req[c].frame;
            pending_enq_index[c] = i;
            stored[enq_req[c].frame] = f;
            resolve(c, i);
            frames_enqueued++;
          end
        end

        // Drop event of the oldest open frame
        if (wdrop_valid[c]) begin
          int unsigned i;
          int unsigned i_shed;
          logic other_fits;
          i = oldest_open(c, 1'b0);
          i_shed = oldest_open(c, 1'b1);

          // Give the drop to the oldest shed frame when it is older, or when the oldest other
          // frame cannot be dropped yet for this reason
          other_fits = 1'b0;
          if (i < sent[c].size()) begin
            frame_t f;
            f = sent[c][i];
            other_fits = (drop_reason(f) == wdrop[c].reason)
                && (f.dec.frer_role == FrerNone || f.verdict_known);
          end
          if (i_shed < sent[c].size() && (i_shed < i || !other_fits)) begin
            check(wdrop[c].reason == (sent[c][i_shed].aborted ? DropSoftReset : DropRxError),
                  $sformatf("ctx %0d shed frame %0d dropped for %s", c, i_shed,
                            wdrop[c].reason.name()));
            check(wdrop[c].port == PortW'(gft_ctx_port(CFG, c)), "drop event port");
            frames_dropped[wdrop[c].reason]++;
            resolve(c, i_shed);
          end else begin
          check(i < sent[c].size(), $sformatf("ctx %0d drop without a frame", c));
          if (i < sent[c].size()) begin
            frame_t f;
            gft_drop_e want;
            f = sent[c][i];
            want = (f.good && f.dec.frer_role != FrerNone) ? DropFrerDuplicate : drop_reason(f);
            if (f.good && f.dec.frer_role != FrerNone) begin
              check(f.verdict_known && !f.pass, $sformatf(
                    "ctx %0d frame %0d dropped after a pass", c, i));
            end
            // With the cells run out, a frame refused at its first cell is a
            // class refusal and one refused later is truncated
            check(wdrop[c].reason == want || (f.may_truncate && (wdrop[c].reason == DropTruncated
                  || wdrop[c].reason == DropClassCells)),
                  $sformatf(
                  "ctx %0d frame %0d dropped for %s, model %s",
                  c,
                  i,
                  wdrop[c].reason.name(),
                  want.name()
                  ));
            check(wdrop[c].port == PortW'(gft_ctx_port(CFG, c)), "drop event port");
            frames_dropped[wdrop[c].reason]++;
            resolve(c, i);
          end
          end
        end

        // Done message after the admission result
        if (done_valid[c] && done_ready[c]) begin
          frer_dones++;
          if (sent[c][pending_enq_index[c]].head
              && cycle - sent[c][pending_enq_index[c]].last_at > head_done_most) begin
            head_done_most = cycle - sent[c][pending_enq_index[c]].last_at;
          end
          check(done_msg[c].slot == sent[c][pending_enq_index[c]].slot, $sformatf(
                "ctx %0d done slot", c));
          check(done_msg[c].admitted == admitted_seen[c], $sformatf("ctx %0d done admitted", c));
        end
      end

      // Admission result: these copies must come out
      if (enq_rsp_valid) begin
        int unsigned c;
        c = enq_rsp.ctx;
        check(pending_enq[c], $sformatf("response for ctx %0d without an enqueue", c));
        if (pending_enq[c]) begin
          pending_enq[c] = 1'b0;
          stored_due[pending_enq_frame[c]] = NumEgr'(enq_rsp.admitted);
          admitted_seen[c] = (enq_rsp.admitted != '0);
          copies_due += $countones(enq_rsp.admitted);
          check((enq_rsp.admitted & ~stored[pending_enq_frame[c]].dec.dest) == '0,
                "admitted only destinations");
        end
      end

      // Picks name a stored copy that is still due at that port
      for (int unsigned e = 0; e < NumEgr; e++) begin
        if (pick_valid[e] && pick_ready[e]) begin
          int unsigned f;
          f = pick[e].frame;
          idle_pick[e] = (frame_copy[e].size() == 0) && (e != CpuPort);
          idle_pick_at[e] = cycle_count;
          check(stored_due[f][e], $sformatf("port %0d picked frame %0d not due there", e, f));
          if (ahead_ready[e] && ahead_frame[e] == pick[e].frame) ahead_hits++;
          stored_due[f][e] = 1'b0;
          expect_frame[e].push_back(f);
          frame_copy[e].push_back(stored[f]);
        end
      end

      // A port in soft reset loses its queued and picked copies; clear one
      // edge after the reset is seen, when its reader no longer sends
      if (soft_clear) begin
        $display("tb_buf_path: soft reset drops %0d picked copies and %0d partial bytes",
                 frame_copy[soft_port].size(), got[soft_port].size());
        copies_lost += frame_copy[soft_port].size();
        reader_drops_due += frame_copy[soft_port].size() - 32'(got[soft_port].size() != 0);
        frame_copy[soft_port].delete();
        expect_frame[soft_port].delete();
        got[soft_port].delete();
        for (int unsigned f = 0; f < Cells; f++) begin
          if (stored_due[f][soft_port]) begin
            stored_due[f][soft_port] = 1'b0;
            copies_lost++;
          end
        end
      end
      soft_clear = port_cfg[soft_port].soft_reset && !soft_seen;

      // Copies a reader releases in soft reset, all but the one being sent
      for (int unsigned e = 0; e < NumEgr; e++) begin
        if (rdrop_valid[e]) begin
          reader_drops++;
          check(e == soft_port && rdrop[e].port == PortW'(e) && rdrop[e].reason == DropSoftReset,
                $sformatf("reader %0d drop at port %0d for %s", e, rdrop[e].port,
                          rdrop[e].reason.name()));
        end
      end
      soft_seen  = port_cfg[soft_port].soft_reset;
    end
  end

  // ---------------------------------------------------------------------
  // Scheduler stand-in: highest class first, pick and dequeue together

  always @(negedge clk) begin
    for (int unsigned e = 0; e < NumEgr; e++) begin
      pick_valid[e] = 1'b0;
      deq_valid[e] = 1'b0;
      deq_tc[e] = '0;
      pick[e] = '0;

      // Name the head for the read-ahead, and often wait for it
      ahead_valid[e] = 1'b0;
      ahead_frame[e] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (qhead[e][c].valid) begin
          ahead_valid[e] = ahead_on && (e != CpuPort);
          ahead_frame[e] = qhead[e][c].entry.frame;
        end
      end
      if (rst_n && sched_on && pick_ready[e] &&
          !(ahead_valid[e] && !ahead_ready[e] && $urandom_range(7) != 0)) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (qhead[e][c].valid) begin
            pick_valid[e] = 1'b1;
            deq_valid[e] = 1'b1;
            deq_tc[e] = ClassW'(c);
            pick[e].frame = qhead[e][c].entry.frame;
            pick[e].len = qhead[e][c].entry.len;
            pick[e].tc = ClassW'(c);
          end
        end
      end
      if (pace_ready) begin
        pace_acc[e] += 25;
        out_ready[e] = (pace_acc[e] >= 64);
        if (out_ready[e]) pace_acc[e] -= 64;
      end else begin
        out_ready[e] = ($urandom_range(99) < ready_rate);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Transmit streams: bytes and edits against the model


  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned e = 0; e < NumEgr; e++) begin
        // At 1 Gb/s a frame never waits for a word, and the next frame,
        // once picked, starts within the gap a transmitter leaves anyway.
        // The CPU port lives on spare slots and its stream may pause.
        if (pace_ready && (e != CpuPort) && out_ready[e] && !out_valid[e]) begin
          if (got[e].size() != 0) begin
            underruns++;
            $display("tb_buf_path: port %0d waits for a word at byte %0d of %0d", e, got[e].size(),
                     frame_copy[e][0].len);
          end else if (frame_copy[e].size() != 0 && paced_frames[e] != 0) begin
            idle_slots[e]++;
            if (idle_slots[e] == GapWords + 1) late_starts++;
          end
        end
        if (out_valid[e] && out_ready[e]) idle_slots[e] = 0;
        if (idle_pick[e] && out_valid[e]) begin
          int unsigned wait_cycles;
          wait_cycles  = int'(cycle_count - idle_pick_at[e]);
          idle_pick[e] = 1'b0;
          first_word_checks++;
          if (wait_cycles > first_word_worst) first_word_worst = wait_cycles;
          check(wait_cycles <= FirstWordCycles, $sformatf(
                "port %0d first word %0d cycles after an idle pick, budget %0d",
                e,
                wait_cycles,
                FirstWordCycles
                ));
        end
        if (pace_ready && out_valid[e] && out_ready[e] && out_word[e].eof) paced_frames[e]++;
        if (out_valid[e] && out_ready[e]) begin
          gft_word_t w;
          w = out_word[e];
          check(frame_copy[e].size() != 0, $sformatf("port %0d sends with no pick", e));
          if (frame_copy[e].size() == 0) continue;
          if (w.sof) begin
            frame_t f;
            gft_edit_t x;
            f = frame_copy[e][0];
            x = out_edit[e];
            check(got[e].size() == 0, $sformatf("port %0d start inside a frame", e));
            check(out_len[e] == LenW'(f.len), $sformatf("port %0d length", e));
            if (f.dec.trap != TrapNone) begin
              check(!x.push && !x.pop && x.rtag_op == RtagKeep, "trapped copy has no edits");
            end else begin
              // A received tag that leaves tagged is rewritten, as a pop and a push
              check(
                  x.push == !f.dec.untag[e] && x.pop == f.dec.in_tagged
                    && x.rtag_op == f.dec.rtag_op,
                  $sformatf("port %0d tag edits", e));
              if (f.dec.in_tagged && !f.dec.untag[e]) tag_rewrites++;
            end
            check(
                x.tci == {f.dec.pcp, 1'b0, f.dec.vid} && x.seq == f.dec.seq && !x.stomp
                  && x.ts_req == f.dec.ts_req && x.trap == f.dec.trap
                  && x.src_port == PortW'(gft_ctx_port(
                CFG, f.ctx)) && x.stamp == f.stamp, $sformatf("port %0d edit fields", e));
          end
          for (int unsigned b = 0; b < 4; b++) begin
            if (w.keep[b]) got[e].push_back(w.data[8*b+:8]);
          end
          if (w.eof) begin
            frame_t f;
            logic   same;
            f = frame_copy[e].pop_front();
            void'(expect_frame[e].pop_front());
            same = (got[e].size() == f.len);
            for (int unsigned i = 0; same && i < f.len; i++) same = (got[e][i] == f.bytes[i]);
            check(same, $sformatf(
                  "port %0d frame of ctx %0d index %0d: %0d bytes, model %0d",
                  e,
                  f.ctx,
                  f.index,
                  got[e].size(),
                  f.len
                  ));
            got[e].delete();
            copies_out++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Access wheel: every port direction owns one slot for each bank in every
  // turn of gft_wheel_slots cycles, counted from the end of reset. In slot t
  // of the first half, bank 0 writes and bank 1 reads for port t. In the
  // second half the banks swap. The two contexts of a port share its slots,
  // express first, and the CPU takes a slot whose owner has nothing for it.

  localparam int unsigned WheelSlots = gft_wheel_slots(CFG);
  localparam int unsigned WheelHalf = WheelSlots / 2;
  int unsigned wheel_slot = 0;
  int unsigned wheel_writes = 0;
  int unsigned wheel_reads = 0;
  int unsigned wheel_cpu = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wheel_slot <= 0;
    else wheel_slot <= (wheel_slot + 1) % WheelSlots;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned owner;
      logic write_bank;
      logic express_write;
      logic preempt_write;
      logic owner_read;

      // Work out what the slot's owner has ready for each bank
      owner = wheel_slot % WheelHalf;
      write_bank = (wheel_slot >= WheelHalf);
      express_write = 1'b0;
      preempt_write = 1'b0;
      owner_read = 1'b0;
      if (owner < NumPorts) begin
        express_write = wr_valid[owner] && (wr_beat[owner][0] == write_bank);
        if (gft_ctx_exists(CFG, NumPorts + owner)) begin
          preempt_write = wr_valid[NumPorts+owner] && (wr_beat[NumPorts+owner][0] == write_bank);
        end
        owner_read = rd_valid[owner] && (rd_beat[owner][0] != write_bank);
      end

      // Serve the owner first
      if (express_write) begin
        check(wr_ack[owner], $sformatf("slot %0d: port %0d write not served", wheel_slot, owner));
      end else if (preempt_write) begin
        check(wr_ack[NumPorts+owner], $sformatf(
              "slot %0d: preemptable write of port %0d not served", wheel_slot, owner));
      end
      if (owner_read) begin
        check(rd_ack[owner], $sformatf("slot %0d: read of port %0d not served", wheel_slot, owner));
      end

      // Give no one else the slot, and the CPU only what the owner leaves
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (wr_ack[c]) begin
          wheel_writes++;
          if (c == CpuCtx) begin
            wheel_cpu++;
            check(!express_write && !preempt_write && (wr_beat[c][0] == write_bank), $sformatf(
                  "slot %0d: CPU write in a slot its owner uses", wheel_slot));
          end else begin
            check(gft_ctx_port(CFG, c) == owner && (wr_beat[c][0] == write_bank), $sformatf(
                  "slot %0d: write of context %0d outside its own slot", wheel_slot, c));
          end
        end
      end
      for (int unsigned e = 0; e < NumEgr; e++) begin
        if (rd_ack[e]) begin
          wheel_reads++;
          if (e == CpuPort) begin
            check(!owner_read && (rd_beat[e][0] != write_bank), $sformatf(
                  "slot %0d: CPU read in a slot its owner uses", wheel_slot));
          end else begin
            check(e == owner && (rd_beat[e][0] != write_bank), $sformatf(
                  "slot %0d: read of port %0d outside its own slot", wheel_slot, e));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequence

  function automatic int unsigned active_contexts();
    int unsigned count;
    count = 0;
    for (int unsigned c = 0; c < NumCtx; c++) count += gft_ctx_exists(CFG, c);
    return count;
  endfunction

  task automatic run_phase(input int unsigned frames);
    for (int unsigned c = 0; c < NumCtx; c++) phase_done[c] = !gft_ctx_exists(CFG, c);
    frames_per_ctx = frames;
    phase++;
    wait (&phase_done);
  endtask

  function automatic logic all_resolved();
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (resolved[c] != sent[c].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic any_pending();
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (pending_enq[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain(input string what);
    int unsigned n;
    sched_on = 1'b1;
    n = 0;
    while ((!all_resolved() || any_pending() || copies_out + copies_lost != copies_due
            || 32'(free_cells) != Cells) && n < 200000) begin
      @(negedge clk);
      n++;
    end
    repeat (100) @(negedge clk);
    check(all_resolved(), $sformatf("%s: every frame resolved", what));
    check(copies_out + copies_lost == copies_due, $sformatf(
          "%s: %0d copies out and %0d lost, %0d due", what, copies_out, copies_lost, copies_due));
    check(32'(free_cells) == Cells, $sformatf("%s: %0d cells free of %0d", what, free_cells, Cells
          ));
    // With every frame gone, no class holds a cell
    for (int unsigned k = 0; k < NumClasses; k++) begin
      check(u_cell_mgr.class_cells[k] == '0, $sformatf("%s: class %0d holds %0d cells", what, k,
            u_cell_mgr.class_cells[k]));
    end
    check(writer_idle == '1 && !cells_releasing && port_busy == '0, $sformatf(
          "%s: writers idle %b, cells releasing %0d, ports busy %b", what, writer_idle,
          cells_releasing, port_busy));
    $display("tb_buf_path: %s: %0d frames enqueued, %0d copies out, %0d lost, %0d truncated", what,
             frames_enqueued, copies_out, copies_lost, frames_dropped[DropTruncated]);
  endtask

  initial begin
    now = '0;
    sw_cfg = '0;
    port_cfg = '0;
    // A limit of every cell lets each port use the whole buffer
    for (int p = 0; p < CFG.num_ports; p++) port_cfg[p].cell_limit = (CellW + 1)'(Cells);
    cpu_cfg = '0;
    cpu_cfg.cell_limit = (CellW + 1)'(Cells);
    dec_valid = 1'b0;
    dec = '0;
    verdict_valid = 1'b0;
    verdict = '0;
    end_ready = '0;
    done_ready = '0;
    pick_valid = '0;
    pick = '0;
    deq_valid = '0;
    deq_tc = '0;
    out_ready = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      resolved[c] = 0;
      sent_count[c] = 0;
      pending_enq[c] = 1'b0;
      admitted_seen[c] = 1'b0;
      next_slot[c] = 1'b0;
    end
    for (gft_drop_e r = r.first();; r = r.next()) begin
      frames_dropped[r] = 0;
      if (r == r.last()) break;
    end
    for (int unsigned i = 0; i < Cells; i++) stored_due[i] = '0;
    sw_cfg.class_reserve = 11'd2047;
    sw_cfg.shared_limit  = 11'd0;
    // Release the reset clear of the clock edge, so the wheel model and the
    // memory start counting at the same edge
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Random frames from every context through the memory
    $display("tb_buf_path: random frames on %0d contexts", NumCtx);
    run_phase(12);
    drain("random frames");

    // The same with each head read ahead of its pick
    $display("tb_buf_path: random frames with heads read ahead");
    ahead_on = 1'b1;
    run_phase(12);
    drain("read-ahead");
    $display("tb_buf_path: %0d picks found their head read ahead", ahead_hits);
    check(ahead_hits > 0, "picks found their head read ahead");

    // Minimum frames that end together, decisions after the end
    $display("tb_buf_path: minimum frames in lockstep, late decisions");
    lockstep = 1'b1;
    bad_rate = 0;
    dec_delay_min = 30;
    dec_delay_max = 70;
    ready_rate = 95;
    run_phase(25);
    drain("lockstep minimum frames");

    // Soft reset of one port under traffic
    $display("tb_buf_path: soft reset of port %0d under traffic", soft_port);
    lockstep = 1'b0;
    bad_rate = 5;
    ready_rate = 70;
    dec_delay_min = 4;
    dec_delay_max = 60;
    frames_per_ctx = 10;
    for (int unsigned c = 0; c < NumCtx; c++) phase_done[c] = !gft_ctx_exists(CFG, c);
    phase++;
    repeat (1000) @(negedge clk);

    // Reset while the port's reader and its receiver are both inside a frame
    for (int unsigned n = 0; n < 20000; n++) begin
      @(negedge clk);
      if (got[soft_port].size() != 0 && frame_copy[soft_port].size() != 0 && rx_inside[soft_port])
        break;
    end
    @(posedge clk);
    port_cfg[soft_port].soft_reset <= 1'b1;
    repeat (500) @(posedge clk);
    port_cfg[soft_port].soft_reset <= 1'b0;
    wait (&phase_done);
    drain("soft reset");
    $display("tb_buf_path: %0d frames aborted by the soft reset", frames_dropped[DropSoftReset]);
    check(frames_dropped[DropSoftReset] != 0, "soft reset aborted frames in flight");
    check(copies_lost != 0, "soft reset dropped copies");
    $display("tb_buf_path: %0d picked copies dropped by the reader, %0d due", reader_drops,
             reader_drops_due);
    check(reader_drops == reader_drops_due, $sformatf(
          "reader reported %0d soft reset drops, %0d due", reader_drops, reader_drops_due));

    // Readers paced at 1 Gb/s with frames queued back to back
    $display("tb_buf_path: readers at line rate");
    ahead_on = 1'b0;
    sched_on = 1'b0;
    multicast_rate = 0;
    bad_rate = 0;
    drop_rate = 0;
    sdu_rate = 0;
    frer_rate = 0;
    short_rate = 50;
    run_phase(6);
    for (int unsigned e = 0; e < NumEgr; e++) begin
      pace_acc[e] = 0;
      idle_slots[e] = 0;
      paced_frames[e] = 0;
    end
    pace_ready = 1'b1;
    drain("line rate");
    pace_ready = 1'b0;
    $display("tb_buf_path: line rate: %0d underruns, %0d late starts", underruns, late_starts);
    $display("tb_buf_path: %0d idle picks, first word at most %0d cycles after the pick",
             first_word_checks, first_word_worst);
    check(first_word_checks > 100, "idle picks timed");
    $display("tb_buf_path: access wheel: %0d writes, %0d of them from the CPU, %0d reads",
             wheel_writes, wheel_cpu, wheel_reads);
    check(wheel_writes > 1000 && wheel_reads > 1000, "accesses checked against the wheel");
    check(underruns == 0, "no word missing inside a frame at line rate");
    check(late_starts == 0, "each queued frame starts within the gap at line rate");

    // Long frames with the readers stopped until cells run out
    $display("tb_buf_path: truncation");
    lockstep = 1'b0;
    dec_delay_min = 4;
    dec_delay_max = 40;
    drop_rate = 0;
    sdu_rate = 0;
    frer_rate = 10;
    short_rate = 0;
    min_len = 1000;
    multicast_rate = 0;
    sched_on = 1'b0;
    truncation_allowed = 1'b1;
    run_phase(2 * Cells / (9 * active_contexts()) + 2);
    check(frames_dropped[DropTruncated] != 0, "frames truncated when cells ran out");
    drain("truncation");

    // Runts and empty frames right behind frames of every length
    $display("tb_buf_path: bad tails right behind frames, runts %0d cycles and empty frames %0d cycles after an end",
             runt_gap + 2, empty_gap + 1);
    pace_ready = 1'b0;
    sched_on = 1'b1;
    truncation_allowed = 1'b0;
    min_len = 60;
    dec_delay_min = 4;
    dec_delay_max = 60;
    multicast_rate = 25;
    bad_rate = 0;
    drop_rate = 8;
    frer_rate = 20;
    short_rate = 50;
    tail_rate = 40;
    run_phase(12);
    tail_rate = 0;
    drain("bad tails");
    $display("tb_buf_path: %0d runts and %0d empty frames sent behind a frame", runts_sent,
             tails_sent - runts_sent);
    check(tails_sent > 10, "bad tails sent behind frames");

    // Nearly every frame with a bad tail, so the closing ends of a context pile up
    $display("tb_buf_path: bad tails behind 90%% of the frames");
    tails_before = tails_sent;
    runts_before = runts_sent;
    tail_rate = 90;
    run_phase(12);
    tail_rate = 0;
    drain("dense bad tails");
    $display("tb_buf_path: %0d runts and %0d empty frames sent behind a frame",
             runts_sent - runts_before, tails_sent - tails_before - (runts_sent - runts_before));
    check(tails_sent - tails_before > 5 * (active_contexts() - 1), "dense bad tails sent behind frames");

    // Runs of shed runts on every port context, each behind a frame whose FRER end and done
    // messages wait the whole bound of the outcome lane, so the runts outlast both waits
    runt_run = ((2 * FrerWait + 64) * 25 + 63) / 64;
    $display("tb_buf_path: runs of %0d shed runts behind frames whose FRER messages wait %0d cycles",
             runt_run, FrerWait);
    tails_before = tails_sent;
    runts_before = shed_sent;
    others_before = other_sent;
    grants_before = first_grants;
    rows_before = row_writes;
    releases_before = writer_releases;
    bad_rate = 0;
    sdu_rate = 0;
    frer_rate = 100;
    short_rate = 100;
    frer_hold = FrerWait;
    run_phase(4 * (runt_run + 1));
    runt_run = 0;
    frer_hold = 0;
    drain("runt runs");
    $display("tb_buf_path: %0d shed runts behind %0d other frames, %0d first-cell grants, %0d rows, %0d releases",
             shed_sent - runts_before, other_sent - others_before, first_grants - grants_before,
             row_writes - rows_before, writer_releases - releases_before);
    check(shed_sent - runts_before > 3 * (other_sent - others_before), "shed runts sent in runs");
    check(frer_held_ends != 0, "FRER ends held for the bound");
    // The first runt of a run takes a cell, and the frame behind the run starts in its spare
    check(first_grants - grants_before <= other_sent - others_before + NumCtx, $sformatf(
          "runt runs: %0d first-cell grants for %0d frames other than runts",
          first_grants - grants_before, other_sent - others_before));
    check(row_writes - rows_before <= other_sent - others_before, $sformatf(
          "runt runs: %0d frame-table rows for %0d frames other than runts", row_writes - rows_before,
          other_sent - others_before));
    check(writer_releases - releases_before <= other_sent - others_before, $sformatf(
          "runt runs: %0d writer releases for %0d frames other than runts",
          writer_releases - releases_before, other_sent - others_before));

    // Runts of 40 bytes behind frames and behind each other, each decided up to 16 cycles after
    // its last word, so that many decisions come after the runt's cell has become the spare
    $display("tb_buf_path: 40-byte runts decided up to 16 cycles after their last word");
    grants_before = first_grants;
    runts_before = runts_sent;
    late_runt_decisions = 0;
    spare_keeps = 0;
    spare_takes = 0;
    frer_rate = 20;
    short_rate = 50;
    runt_min = 40;
    runt_max = 40;
    dec_after_end = 1'b1;
    dec_delay_min = 4;
    dec_delay_max = 16;
    tail_rate = 80;
    run_phase(24);
    tail_rate = 0;
    drain("late runt decisions");
    $display("tb_buf_path: %0d runts, %0d decided 8 or more cycles after their last word, %0d spares kept, %0d taken, %0d first-cell grants",
             runts_sent - runts_before, late_runt_decisions, spare_keeps, spare_takes,
             first_grants - grants_before);
    check(runts_sent - runts_before > 4 * (active_contexts() - 1), "40-byte runts sent");
    check(late_runt_decisions > (runts_sent - runts_before) / 2,
          "runts decided after their cell was captured");
    check(spare_keeps > (runts_sent - runts_before) / 2, "runt cells kept as spares");

    // Runts at the shortest gap whose first-cell requests are held long enough that the next
    // runt of the context starts while the request still waits
    hold_min = 16;
    hold_max = (3 * NumCtx < 26) ? 3 * NumCtx : 26;
    runt_run = 6;
    shed_min = 5;
    $display("tb_buf_path: runs of %0d shed runts of 5 bytes at the shortest gap, first cells held %0d to %0d cycles",
             runt_run, hold_min, hold_max);
    grants_before = first_grants;
    runts_before = shed_sent;
    spare_keeps = 0;
    spare_takes = 0;
    two_first_waits = 0;
    held_requests = 0;
    runt_min = 1;
    runt_max = 59;
    dec_after_end = 1'b0;
    dec_delay_min = 4;
    dec_delay_max = 60;
    run_phase(8 * (runt_run + 1));
    runt_run = 0;
    shed_min = 0;
    hold_max = 0;
    drain("held runt requests");
    $display("tb_buf_path: %0d runts, %0d requests held, %0d times two first cells waited, %0d spares kept, %0d taken",
             shed_sent - runts_before, held_requests, two_first_waits, spare_keeps, spare_takes);
    check(two_first_waits >= active_contexts() - 1,
          "a runt started while the request of the one before waited");
    check(spare_takes > active_contexts(), "runts started in spares");

    // Runts of 5 bytes at the shortest gap whose first-cell requests wait the whole three rounds
    // of the contexts, so that many runts end while one request waits
    hold_min = 3 * NumCtx;
    hold_max = 3 * NumCtx;
    runt_run = 8;
    shed_min = 5;
    shed_closing_most = 0;
    shed_pair_most = 0;
    $display("tb_buf_path: runs of %0d shed runts of 5 bytes at the shortest gap, first cells held %0d cycles",
             runt_run, hold_max);
    runts_before = shed_sent;
    held_requests = 0;
    run_phase(6 * (runt_run + 1));
    runt_run = 0;
    shed_min = 0;
    hold_max = 0;
    hold_min = 0;
    drain("runt requests held three rounds");
    $display("tb_buf_path: %0d runts, %0d requests held, at most %0d shed frames closing in a context, two for at most %0d cycles",
             shed_sent - runts_before, held_requests, shed_closing_most, shed_pair_most);
    check(held_requests >= active_contexts() - 1, "first-cell requests held three rounds");
    // A runt that starts in the spare kept in its last cycle is captured in the next one
    check(shed_closing_most <= 2 && shed_pair_most <= 1, $sformatf(
          "one shed frame keeps a closing end, a second for a cycle: %0d seen, two for %0d cycles",
          shed_closing_most, shed_pair_most));

    // Frames that carry a decision at the shortest spacing behind a FRER frame whose end and done
    // messages each wait the whole bound of the outcome lane
    burst_len = (2 * FrerWait + 64 + 25) / 26;
    $display("tb_buf_path: bursts of %0d decided frames behind FRER frames whose messages wait %0d cycles",
             burst_len, FrerWait);
    ended_most = 0;
    burst_heads = 0;
    burst_frames = 0;
    frer_held_ends = 0;
    frer_hold = FrerWait;
    pass_rate = 100;
    sdu_rate = 0;
    dec_delay_min = 4;
    dec_delay_max = 10;
    run_phase(4 * (burst_len + 1));
    burst_len = 0;
    frer_hold = 0;
    pass_rate = 70;
    drain("bursts behind FRER frames");
    $display("tb_buf_path: %0d FRER frames, %0d frames behind them, at most %0d ended frames held",
             burst_heads, burst_frames, ended_most);
    check(frer_held_ends >= burst_heads, "FRER ends of the burst heads held for the bound");
    check(ended_most > 3, $sformatf("more than 3 ended frames held behind a FRER frame, %0d seen",
                                    ended_most));

    // Frames whose header was taken that end bad at the shortest spacing the line allows, 21 bytes
    // in every 8 receive words, behind FRER frames whose end and done messages each wait the
    // whole bound. The heads of all contexts start together, so their rows and enqueues meet.
    // Each decision comes 14 to 20 cycles after byte 17 as through the header path, so a short
    // frame has ended before it and takes no class charge.
    burst_len = (2 * FrerWait + 8 * NumPorts + 200) / 20;
    $display("tb_buf_path: bursts of %0d bad 21-byte frames 8 receive words apart behind FRER frames whose messages wait %0d cycles",
             burst_len, FrerWait);
    ended_most = 0;
    burst_heads = 0;
    burst_frames = 0;
    frer_held_ends = 0;
    end_full_hits = 0;
    burst_short = 21;
    head_len = CellBytes + 4;
    hold_later = 1'b1;
    hold_min = NumCtx;
    hold_max = NumCtx;
    gap_slots = 2;
    head_align = 1'b1;
    hold_heads_only = 1'b1;
    frer_hold = FrerWait;
    verdict_min = 3;
    verdict_max = 3;
    pass_rate = 100;
    sdu_rate = 0;
    dec_word = 4;
    dec_delay_min = 14;
    dec_delay_max = 20;
    head_done_most = 0;
    run_phase(4 * (burst_len + 1));
    drain("shortest spacing behind FRER frames");
    $display("tb_buf_path: %0d FRER frames, %0d frames behind them, at most %0d ended frames held, %0d closes into a full end queue",
             burst_heads, burst_frames, ended_most, end_full_hits);
    $display("tb_buf_path: done message of a FRER frame at most %0d cycles after its last word",
             head_done_most);
    check(frer_held_ends >= burst_heads, "FRER ends of the burst heads held for the bound");
    check(ended_most > 3, $sformatf("more than 3 ended frames held behind a FRER frame, %0d seen",
                                    ended_most));
    check(end_full_hits == 0, $sformatf("%0d closes found the end queue full", end_full_hits));

    // The stimulus above keeps the end stage well inside its bound, so check the depth itself
    // against the sizing of Buffer admission, worked out here from the build's port count
    begin
      int unsigned wheel;
      int unsigned message_wait;
      int unsigned close_bound;
      int unsigned stage_hold;
      real word_cycles;
      int unsigned depth_due;
      wheel = 1;
      while (wheel < 2 * NumPorts) wheel *= 2;
      message_wait = 16 * ((2 * NumPorts + 2 + 5) / 6);
      close_bound = 2 * wheel + 3 * (2 * NumPorts + 1) + 4;
      stage_hold = 8 * NumPorts + 2 * message_wait + 17;
      word_cycles = 2.56 / 1.001;
      depth_due = 1 + int'($floor((real'(close_bound + stage_hold) + 3.0 + word_cycles)
                                  / (8.0 * word_cycles)));
      $display("tb_buf_path: end queue of %0d frames, %0d due for C = %0d and H = %0d",
               g_writer[0].g_on.u_writer.EndDepth, depth_due, close_bound, stage_hold);
      check(g_writer[0].g_on.u_writer.EndDepth == depth_due, $sformatf(
            "end queue of %0d frames, %0d due", g_writer[0].g_on.u_writer.EndDepth, depth_due));
    end

    // Soft reset of a port while its express context's end queue holds ended RECOVER frames
    // behind a FRER frame that waits for its messages. The writers may report idle only once
    // every frame ended before the reset has been through its end stage and counted. The last
    // port has no merge sublayer, so its express context receives at the full rate.
    soft_port = NumPorts - 1;
    $display("tb_buf_path: soft reset of port %0d with ended RECOVER frames in its end queue",
             soft_port);
    burst_frer = 1'b1;
    drop_rate = 0;
    burst_heads = 0;
    burst_frames = 0;
    end_full_hits = 0;
    frames_per_ctx = 3 * (burst_len + 1);
    for (int unsigned c = 0; c < NumCtx; c++) phase_done[c] = !gft_ctx_exists(CFG, c);
    phase++;
    begin
      logic [NumCtx-1:0] soft_ctx;
      int unsigned waited;
      int unsigned held_at_reset;
      int unsigned ends_before;
      int unsigned dones_before;
      soft_ctx = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        soft_ctx[c] = gft_ctx_exists(CFG, c) && (c != CpuCtx) && (gft_ctx_port(CFG, c) == soft_port);
      end

      // Wait for a long stretch of the express context's end queue behind its head
      waited = 0;
      while (ended_now[soft_port] < ResetHeld && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      held_at_reset = ended_now[soft_port];
      ends_before = frer_ends;
      dones_before = frer_dones;
      reset_ends_held = 0;
      port_cfg[soft_port].soft_reset <= 1'b1;
      $display("tb_buf_path: soft reset with %0d ended frames held by context %0d", held_at_reset,
               soft_port);
      check(held_at_reset >= ResetHeld, $sformatf(
            "end queue held %0d ended frames at the soft reset", held_at_reset));
      repeat (2) @(posedge clk);

      // Check the first cycle in which the port's writers report idle
      waited = 0;
      while ((writer_idle & soft_ctx) != soft_ctx && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check((writer_idle & soft_ctx) == soft_ctx, "writers of the port idle in the soft reset");
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (soft_ctx[c]) begin
          check(ended_now[c] == 0, $sformatf("ctx %0d idle with %0d ended frames", c, ended_now[c]));
        end
      end
      repeat (2) @(posedge clk);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (soft_ctx[c]) begin
          check(resolved[c] == sent[c].size(), $sformatf(
                "ctx %0d idle in the soft reset with %0d of %0d frames counted", c, resolved[c],
                sent[c].size()));
        end
      end
      $display("tb_buf_path: writers idle %0d cycles after the soft reset, %0d FRER ends and %0d done messages taken meanwhile",
               waited + 2, frer_ends - ends_before, frer_dones - dones_before);
      check(frer_ends - ends_before >= held_at_reset - 1, $sformatf(
            "%0d FRER ends taken for %0d ended frames", frer_ends - ends_before, held_at_reset));
      // A parked copy must not hold the drain, so every end in the reset asks to be taken at once
      check(reset_ends_held == 0, $sformatf(
            "ends presented without urgency in the soft reset in %0d cycles", reset_ends_held));
      port_cfg[soft_port].soft_reset <= 1'b0;
    end
    wait (&phase_done);
    soft_port = 1;
    burst_len = 0;
    burst_short = 24;
    head_len = 64;
    hold_later = 1'b0;
    hold_min = 0;
    hold_max = 0;
    burst_frer = 1'b0;
    gap_slots = 0;
    head_align = 1'b0;
    hold_heads_only = 1'b0;
    frer_hold = 0;
    verdict_min = 0;
    verdict_max = 12;
    pass_rate = 70;
    drop_rate = 8;
    dec_word = 0;
    dec_delay_min = 4;
    dec_delay_max = 10;
    drain("soft reset with ended frames");
    check(end_full_hits == 0, $sformatf("%0d closes found the end queue full", end_full_hits));

    // A runt as the last frame of every port context leaves its cell as the spare, which shows in
    // the spare count, and a soft reset of one port gives that port's spares back
    $display("tb_buf_path: a runt on every context, then a soft reset of port %0d", soft_port);
    runts_only = 1'b1;
    runt_min = 5;
    runt_max = 40;
    run_phase(2);
    runts_only = 1'b0;
    runt_min = 1;
    runt_max = 59;
    drain("runts before a soft reset");
    begin
      logic [NumCtx-1:0] soft_ctx;
      int unsigned kept;
      int unsigned listed;
      int unsigned given;
      int unsigned waited;
      soft_ctx = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        soft_ctx[c] = gft_ctx_exists(CFG, c) && (c != CpuCtx) && (gft_ctx_port(CFG, c) == soft_port);
      end
      kept = $countones(writer_spare & soft_ctx);
      listed = 32'(free_cells) - 32'(spare_count);
      given = spares_given;
      $display("tb_buf_path: %0d spares kept, %0d on port %0d, %0d cells on the free list",
               spare_count, kept, soft_port, listed);
      check(32'(spare_count) == $countones(writer_spare), "spare count shows every spare");
      check(kept != 0, "the soft reset port keeps a spare");
      @(posedge clk);
      port_cfg[soft_port].soft_reset <= 1'b1;
      repeat (2) @(posedge clk);
      waited = 0;
      while (((writer_idle & soft_ctx) != soft_ctx || cells_releasing) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      repeat (4) @(posedge clk);
      $display("tb_buf_path: soft reset: %0d spares given back, %0d left, %0d cells on the free list",
               spares_given - given, spare_count, 32'(free_cells) - 32'(spare_count));
      check((writer_spare & soft_ctx) == '0, "spares of the port given back at its soft reset");
      check(spares_given - given == kept, $sformatf("%0d spares given back, %0d kept",
                                                    spares_given - given, kept));
      check(32'(free_cells) - 32'(spare_count) == listed + kept, $sformatf(
            "%0d cells on the free list after the soft reset, %0d before, %0d spares given",
            32'(free_cells) - 32'(spare_count), listed, kept));
      check(32'(free_cells) == Cells, $sformatf("%0d cells free of %0d", free_cells, Cells));
      port_cfg[soft_port].soft_reset <= 1'b0;
      repeat (4) @(posedge clk);
    end

    $display("tb_buf_path: %0d FRER ends, %0d done messages", frer_ends, frer_dones);
    $display("tb_buf_path: %0d checks of held copies", held_checks);
    check(held_checks > 1000, "stored copies of decided frames checked against the held copies");
    $display("tb_buf_path: %0d copies sent with a rewritten tag", tag_rewrites);
    check(tag_rewrites != 0, "copies sent with a rewritten tag");
    $display("tb_buf_path: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_buf_path: failed");
    $finish;
  end

  // ---------------------------------------------------------------------
  // Held copies: every stored copy of a decided frame shows from the second edge after its
  // decision until the frame is enqueued, and nothing shows while the writer is idle

  longint unsigned decided_at[NumCtx][int unsigned];

  // Mark the contexts inside a frame
  always @(posedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (in_valid[c] && (c != CpuCtx || in_ready[c])) rx_inside[c] <= !in_word[c].eof;
    end
  end

  logic [NumCtx-1:0] idle_before = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (!gft_ctx_exists(CFG, c)) continue;
        for (int unsigned i = resolved[c]; i < sent[c].size(); i++) begin
          frame_t f;
          logic [NumPorts-1:0] want;
          if (!decided_at[c].exists(i)) continue;
          f = sent[c][i];
          if (f.gone) continue;
          want = f.dec.dest[NumPorts-1:0];
          if (cycle_count < decided_at[c][i] + 2 || !f.good || f.may_truncate) continue;
          if (f.dec.frer_role != FrerNone && f.verdict_known && !f.pass) continue;
          held_checks++;
          check((held_copies[c][f.dec.tc] & want) == want, $sformatf(
                "ctx %0d frame %0d: held copies %b of class %0d miss its stored copies %b", c, i,
                held_copies[c][f.dec.tc], f.dec.tc, want));
        end
        if (idle_before[c] && writer_idle[c]) begin
          check(held_copies[c] == '0, $sformatf("ctx %0d: copies held by an idle writer", c));
        end
        idle_before[c] = writer_idle[c];
      end
      if (dec_valid) decided_at[dec.ctx][dec_index] = cycle_count;
    end
  end

endmodule
