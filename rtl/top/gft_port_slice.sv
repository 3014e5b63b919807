// Greenfield-TSN port slice

module gft_port_slice
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Port = 0,
    localparam int unsigned NumPorts = CFG.num_ports,
    localparam int unsigned NumClasses = CFG.num_classes,
    localparam int unsigned BeatBits = gft_beat_bits(CFG),
    localparam int unsigned Bpc = gft_beats_per_cell(CFG),
    localparam int unsigned BeatW = (Bpc > 1) ? $clog2(Bpc) : 1,
    localparam int unsigned TsCountW = $clog2(CFG.ts_fifo_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input gft_now_t      now,
    input gft_step_t     step,
    input gft_port_cfg_t port_cfg,

    // Port words
    input  logic [31:0] rx_data,
    input  logic [ 3:0] rx_ctrl,
    input  logic        rx_valid,
    output logic [31:0] tx_data,
    output logic [ 3:0] tx_ctrl,
    output logic        tx_valid,

    // Receive streams, index 0 express and 1 preemptable
    output logic          context_valid[2],
    output gft_word_t     context_word [2],
    output gft_ptp_time_t context_stamp[2],
    output logic [1:0]    context_take,
    output logic [3:0]    rx_size_ev,
    output logic [5:0]    mm_rx_ev,

    // Header events and decisions
    output logic          hdr_valid[2],
    input  logic          hdr_ready[2],
    output gft_hdr_t      hdr      [2],
    input  logic          dec_valid,
    input  gft_decision_t dec,
    output logic [MaxClasses-1:0][NumPorts-1:0] ct_held,

    // Buffer writers
    output logic           [1:0]               alloc_valid,
    output gft_alloc_req_t [1:0]               alloc_req,
    input  logic           [1:0]               alloc_ready,
    input  gft_alloc_rsp_t                     alloc_rsp,
    output logic           [1:0]               spare_keep,
    output logic           [1:0]               spare_take,
    input  logic           [1:0]               spare_ok,
    output logic           [1:0]               wr_valid,
    output logic           [1:0][   CellW-1:0] wr_cell,
    output logic           [1:0][   BeatW-1:0] wr_beat,
    output logic           [1:0][BeatBits-1:0] wr_data,
    input  logic           [1:0]               wr_ack,
    output logic           [1:0]               ft_valid,
    output gft_ft_write_t  [1:0]               ft_wr,
    input  logic           [1:0]               ft_ready,
    output logic           [1:0]               enq_valid,
    output gft_enq_req_t   [1:0]               enq_req,
    input  logic           [1:0]               enq_ready,
    input  logic                               enq_rsp_valid,
    input  gft_enq_rsp_t                       enq_rsp,

    // FRER ends and verdicts
    output logic              end_valid [2],
    input  logic              end_ready [2],
    output gft_frer_end_t     end_msg   [2],
    output logic              end_urgent[2],
    input  logic              verdict_valid,
    input  gft_frer_verdict_t verdict,
    output logic              done_valid[2],
    input  logic              done_ready[2],
    output gft_frer_done_t    done_msg  [2],

    // Writer references, drops and meter charges
    output logic              [1:0]            ref_dec_ing_valid,
    output logic              [1:0][CellW-1:0] ref_dec_ing_frame,
    input  logic              [1:0]            ref_dec_ing_ready,
    output logic              [1:0]            writer_drop_valid,
    output gft_drop_ev_t      [1:0]            writer_drop,
    output logic              [1:0]            reader_drop_valid,
    output gft_drop_ev_t      [1:0]            reader_drop,
    output logic              [1:0]            charge_valid,
    input  logic              [1:0]            charge_ready,
    output gft_meter_charge_t [1:0]            charge,
    output logic              [1:0]            writer_idle,

    // Queue heads and dequeues
    input  gft_qhead_t [NumClasses-1:0] qhead,
    output logic                        deq_valid,
    output logic       [    ClassW-1:0] deq_tc,
    output logic                        sched_step_ready,

    // Buffer reads
    output logic                 ft_rd_valid,
    output logic     [CellW-1:0] ft_rd_frame,
    input  logic                 ft_rd_ready,
    input  logic                 ft_rd_rsp_valid,
    input  gft_frame_row_t       ft_rd_row,
    output logic                 nx_rd_valid,
    output logic     [CellW-1:0] nx_rd_cell,
    input  logic                 nx_rd_ready,
    input  logic                 nx_rd_rsp_valid,
    input  logic     [CellW-1:0] nx_rd_next,
    output logic                 rd_valid,
    output logic     [CellW-1:0] rd_cell,
    output logic     [BeatW-1:0] rd_beat,
    input  logic                 rd_ack,
    input  logic  [BeatBits-1:0] rd_data,
    input  logic                 rd_data_valid,
    output logic                 ref_dec_egr_valid,
    output logic     [CellW-1:0] ref_dec_egr_frame,
    input  logic                 ref_dec_egr_ready,

    // Cut-through reservation and delay lines
    output gft_ct_sched_t ct_state,
    input  logic          ct_hold,
    input  logic          ct_claim_valid,
    input  gft_ct_claim_t ct_claim,
    input  logic          ct_release,
    input  logic          ct_line_valid[NumPorts],
    input  gft_word_t     ct_line_word [NumPorts],
    input  logic          ct_line_slot [NumPorts],
    output logic          ct_good,
    output logic          ct_stomp,
    output logic          ct_truncated,
    output logic          ct_good_frer_valid,
    output gft_ct_frer_t  ct_good_frer,
    output logic          ct_drops_owed,
    output logic          ct_drop_valid,
    output gft_drop_ev_t  ct_drop,

    // Transmit events for the counters
    output logic                  tx_tap_take[2],
    output gft_word_t             tx_tap_word[2],
    output logic     [ClassW-1:0] tx_tap_tc  [2],
    output logic                  port_end_valid,
    output logic                  port_end_cut,
    output logic                  port_pre_end_valid,
    output logic                  port_pre_end_cut,
    output logic                  mm_frag_ev,
    output logic                  mm_hold_ev,
    output logic                  mm_abandon_ev,

    // Gate engine
    input  logic                             gcl_wr_valid,
    output logic                             gcl_wr_ready,
    input  gft_gcl_write_t                   gcl_wr,
    input  logic                             gcl_rd_valid,
    input  logic               [GclIdxW-1:0] gcl_rd_idx,
    output logic                             gcl_rd_rsp_valid,
    output gft_gcl_entry_t                   gcl_rd_entry,
    input  logic                             swap_valid,
    input  gft_swap_t                        swap,
    output gft_commit_status_t               commit_status,
    output gft_gate_status_t                 gate_status,
    output logic                             engine_step_ready,

    // Timestamps, index 0 receive and 1 transmit
    output gft_ts_entry_t                ts_head [2],
    output logic          [TsCountW-1:0] ts_count[2],
    output logic          [         1:0] ts_lost,
    input  logic          [         1:0] ts_pop,
    input  logic                         ts_clear
);

  localparam bit Merge = CFG.merge_mask[Port];

  // Time and step, registered at the slice input
  gft_now_t slice_now;
  gft_step_t slice_step;
  gft_port_cfg_t slice_cfg;

  gft_time_reg u_time (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now),
      .now   (slice_now)
  );

  gft_step_reg u_step (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step),
      .step   (slice_step)
  );

  // Take the port configuration straight, because a register here let the
  // scheduler pick a preemptable frame just after PREEMPT_EN was cleared
  assign slice_cfg = port_cfg;

  // Register the scheduler's step readiness on its way to the time base
  logic sched_idle_for_step;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_step_ready <= 1'b0;
    end else begin
      sched_step_ready <= sched_idle_for_step;
    end
  end

  // Header timestamps of both contexts
  logic [1:0] parser_ts_valid;
  gft_ts_entry_t parser_ts[2];

  // Transmitter state for the scheduler
  logic port_tx_start;
  logic stored_start;
  logic pre_start;
  logic port_tx_withheld;
  logic port_tx_pre_start;
  logic port_withhold;
  logic port_tx_free_valid;
  logic [31:0] port_tx_free_ns;
  logic port_exp_done;
  logic port_pre_active;
  logic [31:0] port_pre_frag_end_ns;
  logic [31:0] port_pre_until_ns;
  logic [MaxClasses-1:0] port_pre_withhold;
  logic [31:0] port_pre_fin_ns;
  logic port_pre_begin;
  logic port_pre_sending;
  logic port_exp_due;
  logic [1:0] port_abort;
  logic tx_ts_valid;
  gft_ts_entry_t tx_ts;

  // Egress streams from the readers
  logic egress_valid;
  logic egress_ready;
  gft_word_t egress_word;
  gft_edit_t egress_edit;
  logic [LenW-1:0] egress_len;
  logic pre_egress_valid;
  logic pre_egress_ready;
  gft_word_t pre_egress_word;
  gft_edit_t pre_egress_edit;
  logic [LenW-1:0] pre_egress_len;

  // Receive side
  logic mac_rx_valid;
  gft_mac_word_t mac_rx_word;
  gft_ptp_time_t mac_rx_stamp;

  gft_mac_rx #(
      .CFG         (CFG),
      .MergeCapable(Merge)
  ) u_mac_rx (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_data  (rx_data),
      .rx_ctrl  (rx_ctrl),
      .rx_valid (rx_valid),
      .now      (slice_now),
      .port_cfg (slice_cfg),
      .out_valid(mac_rx_valid),
      .out      (mac_rx_word),
      .out_stamp(mac_rx_stamp),
      .size_ev  (rx_size_ev)
  );

  if (Merge) begin : g_merge_rx
    gft_mms_rx #(
        .CFG(CFG)
    ) u_mms_rx (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (mac_rx_valid),
        .in        (mac_rx_word),
        .in_stamp  (mac_rx_stamp),
        .soft_reset(slice_cfg.soft_reset),
        .exp_valid (context_valid[0]),
        .exp       (context_word[0]),
        .exp_stamp (context_stamp[0]),
        .pre_valid (context_valid[1]),
        .pre       (context_word[1]),
        .pre_stamp (context_stamp[1]),
        .stat_ev   (mm_rx_ev)
    );
  end else begin : g_whole_rx
    // The receiver refuses fragment delimiters on this port
    logic [7:0] unused_delim;
    logic unused_mcrc;

    assign context_valid[0] = mac_rx_valid;
    assign context_word[0] = mac_rx_word.word;
    assign context_stamp[0] = mac_rx_stamp;
    assign unused_delim = mac_rx_word.delim;
    assign unused_mcrc = mac_rx_word.mcrc;
    assign context_valid[1] = 1'b0;
    assign context_word[1] = '0;
    assign context_stamp[1] = '0;
    assign mm_rx_ev = '0;
  end

  // Parser and buffer writer of each context. Only the express context cuts through.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxClasses-1:0][NumPorts-1:0] writer_held[2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic hdr_shed[2];

  assign ct_held = writer_held[0];

  for (genvar k = 0; k < 2; k++) begin : g_ctx
    localparam int unsigned Ctx = k * NumPorts + Port;

    if (gft_ctx_exists(CFG, Ctx)) begin : g_on
      // Only the CPU context waits on the writer
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_writer_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      assign context_take[k] = context_valid[k];

      gft_parser #(
          .CFG(CFG),
          .Ctx(Ctx)
      ) u_parser (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (context_valid[k]),
          .in       (context_word[k]),
          .in_stamp (context_stamp[k]),
          .in_meta  ('0),
          .hdr_valid(hdr_valid[k]),
          .hdr_ready(hdr_ready[k]),
          .hdr      (hdr[k]),
          .hdr_shed (hdr_shed[k]),
          .ts_valid (parser_ts_valid[k]),
          .ts       (parser_ts[k])
      );

      gft_ing_writer #(
          .CFG(CFG),
          .Ctx(Ctx)
      ) u_writer (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (context_valid[k]),
          .in           (context_word[k]),
          .in_stamp     (context_stamp[k]),
          .in_ready     (unused_writer_ready),
          .in_shed      (hdr_shed[k]),
          .dec_valid    (dec_valid),
          .dec          (dec),
          .held_copies  (writer_held[k]),
          .now          (slice_now),
          .port_cfg     (slice_cfg),
          .alloc_valid  (alloc_valid[k]),
          .alloc_req    (alloc_req[k]),
          .alloc_ready  (alloc_ready[k]),
          .alloc_rsp    (alloc_rsp),
          .spare_keep   (spare_keep[k]),
          .spare_take   (spare_take[k]),
          .spare_ok     (spare_ok[k]),
          .wr_valid     (wr_valid[k]),
          .wr_cell      (wr_cell[k]),
          .wr_beat      (wr_beat[k]),
          .wr_data      (wr_data[k]),
          .wr_ack       (wr_ack[k]),
          .ft_valid     (ft_valid[k]),
          .ft_wr        (ft_wr[k]),
          .ft_ready     (ft_ready[k]),
          .enq_valid    (enq_valid[k]),
          .enq_req      (enq_req[k]),
          .enq_ready    (enq_ready[k]),
          .enq_rsp_valid(enq_rsp_valid),
          .enq_rsp      (enq_rsp),
          .end_valid    (end_valid[k]),
          .end_msg      (end_msg[k]),
          .end_ready    (end_ready[k]),
          .end_urgent   (end_urgent[k]),
          .verdict_valid(verdict_valid),
          .verdict      (verdict),
          .done_valid   (done_valid[k]),
          .done_msg     (done_msg[k]),
          .done_ready   (done_ready[k]),
          .ref_dec_valid(ref_dec_ing_valid[k]),
          .ref_dec_frame(ref_dec_ing_frame[k]),
          .ref_dec_ready(ref_dec_ing_ready[k]),
          .drop_ev_valid(writer_drop_valid[k]),
          .drop_ev      (writer_drop[k]),
          .charge_valid (charge_valid[k]),
          .charge       (charge[k]),
          .charge_ready (charge_ready[k]),
          .idle         (writer_idle[k])
      );
    end else begin : g_off
      // Answers to an absent context go nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_answers;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_answers = alloc_ready[k] || wr_ack[k] || ft_ready[k] || enq_ready[k]
          || ref_dec_ing_ready[k] || end_ready[k] || done_ready[k] || hdr_ready[k]
          || charge_ready[k] || spare_ok[k];
      assign context_take[k] = 1'b0;
      assign writer_idle[k] = 1'b1;
      assign writer_held[k] = '0;
      assign hdr_shed[k] = 1'b0;
      assign hdr_valid[k] = 1'b0;
      assign hdr[k] = '0;
      assign parser_ts_valid[k] = 1'b0;
      assign parser_ts[k] = '0;
      assign alloc_valid[k] = 1'b0;
      assign alloc_req[k] = '0;
      assign spare_keep[k] = 1'b0;
      assign spare_take[k] = 1'b0;
      assign wr_valid[k] = 1'b0;
      assign wr_cell[k] = '0;
      assign wr_beat[k] = '0;
      assign wr_data[k] = '0;
      assign ft_valid[k] = 1'b0;
      assign ft_wr[k] = '0;
      assign enq_valid[k] = 1'b0;
      assign enq_req[k] = '0;
      assign end_valid[k] = 1'b0;
      assign end_msg[k] = '0;
      assign end_urgent[k] = 1'b0;
      assign done_valid[k] = 1'b0;
      assign done_msg[k] = '0;
      assign ref_dec_ing_valid[k] = 1'b0;
      assign ref_dec_ing_frame[k] = '0;
      assign writer_drop_valid[k] = 1'b0;
      assign writer_drop[k] = '0;
      assign charge_valid[k] = 1'b0;
      assign charge[k] = '0;
    end
  end

  // Scheduler
  gft_qhead_t class_head[NumClasses];
  logic sched_withhold;
  logic sched_pre_pick_valid;
  logic sched_pre_pick_ready;
  gft_pick_t sched_pre_pick;
  logic [1:0] sched_abort;
  logic [31:0] sched_pre_until_ns;
  logic [NumClasses-1:0] sched_pre_withhold;
  logic pick_valid;
  logic pick_ready;
  gft_pick_t pick;
  logic resend_valid;
  logic resend_ready;
  gft_resend_t resend;
  logic [NumClasses-1:0] resend_room;
  logic [NumClasses-1:0] resend_wait;
  logic [NumClasses-1:0] resend_again;
  logic ahead_valid;
  logic [CellW-1:0] ahead_frame;
  logic ahead_ready;
  logic pre_ahead_valid;
  logic [CellW-1:0] pre_ahead_frame;
  logic pre_ahead_ready;

  for (genvar k = 0; k < NumClasses; k++) begin : g_head
    assign class_head[k] = qhead[k];
  end

  assign port_withhold = sched_withhold;
  assign port_abort = sched_abort;
  assign port_pre_until_ns = sched_pre_until_ns;
  assign port_pre_withhold = MaxClasses'(sched_pre_withhold);

  gft_egr_sched #(
      .CFG (CFG),
      .Port(Port)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (class_head),
      .gate           (gate_status),
      .now            (slice_now),
      .step           (slice_step),
      .port_cfg       (slice_cfg),
      .tx_start       (port_tx_start),
      .tx_withheld    (port_tx_withheld),
      .tx_free_valid  (port_tx_free_valid),
      .tx_free_ns     (port_tx_free_ns),
      .pre_active     (port_pre_active),
      .pre_start      (port_tx_pre_start),
      .pre_frag_end_ns(port_pre_frag_end_ns),
      .pre_fin_ns     (port_pre_fin_ns),
      .pre_begin      (port_pre_begin),
      .exp_due        (port_exp_due),
      .resend_valid   (resend_valid),
      .resend_ready   (resend_ready),
      .resend         (resend),
      .resend_room    (resend_room),
      .resend_wait    (resend_wait),
      .resend_again   (resend_again),
      .deq_valid      (deq_valid),
      .deq_tc         (deq_tc),
      .pick_valid     (pick_valid),
      .pick_ready     (pick_ready),
      .pick           (pick),
      .ahead_valid    (ahead_valid),
      .ahead_frame    (ahead_frame),
      .ahead_ready    (ahead_ready),
      .pre_ahead_valid(pre_ahead_valid),
      .pre_ahead_frame(pre_ahead_frame),
      .pre_ahead_ready(pre_ahead_ready),
      .pre_pick_valid (sched_pre_pick_valid),
      .pre_pick_ready (sched_pre_pick_ready),
      .pre_pick       (sched_pre_pick),
      .abort          (sched_abort),
      .withhold       (sched_withhold),
      .pre_until_ns   (sched_pre_until_ns),
      .pre_withhold   (sched_pre_withhold),
      .step_ready     (sched_idle_for_step),
      .ct_state       (ct_state),
      .ct_hold        (ct_hold),
      .ct_claim_valid (ct_claim_valid),
      .ct_claim       (ct_claim),
      .ct_release     (ct_release)
  );

  // Buffer readers
  if (Merge) begin : g_two
    // The express and preemptable readers share the port's reads, express first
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
    logic [1:0] ctx_pick_ready;
    logic [1:0] ctx_out_valid;
    logic [1:0] ctx_out_ready;
    gft_word_t ctx_out[2];
    gft_edit_t ctx_out_edit[2];
    logic [LenW-1:0] ctx_out_len[2];
    logic [1:0] ctx_resend_valid;
    logic [1:0] ctx_resend_ready;
    gft_pick_t ctx_resend[2];
    logic [NumClasses-1:0] ctx_resend_classes[2];
    logic [NumClasses-1:0] ctx_again_classes[2];
    logic [1:0] ctx_done_valid;
    logic [1:0] ctx_done_cut;
    logic [1:0] ctx_ahead_ready;

    assign sched_pre_pick_ready = ctx_pick_ready[1];
    assign ahead_ready = ctx_ahead_ready[0];
    assign pre_ahead_ready = ctx_ahead_ready[1];
    assign ctx_done_valid = {port_pre_end_valid, port_exp_done};
    assign ctx_done_cut = {port_pre_end_cut, port_end_cut};

    // Offer the express context's resend first. Each reader offers only
    // resends whose class has a free slot.
    assign resend.pre = !ctx_resend_valid[0];
    assign resend_wait = ctx_resend_classes[0] | ctx_resend_classes[1];
    assign resend_again = ctx_again_classes[0] | ctx_again_classes[1];
    assign resend.pick = resend.pre ? ctx_resend[1] : ctx_resend[0];
    assign resend_valid = resend.pre ? ctx_resend_valid[1] : ctx_resend_valid[0];
    assign ctx_resend_ready[0] = resend_ready && !resend.pre;
    assign ctx_resend_ready[1] = resend_ready && resend.pre;

    assign pick_ready = ctx_pick_ready[0];
    assign egress_valid = ctx_out_valid[0];
    assign egress_word = ctx_out[0];
    assign egress_edit = ctx_out_edit[0];
    assign egress_len = ctx_out_len[0];
    assign ctx_out_ready[0] = egress_ready;
    assign pre_egress_valid = ctx_out_valid[1];
    assign pre_egress_word = ctx_out[1];
    assign pre_egress_edit = ctx_out_edit[1];
    assign pre_egress_len = ctx_out_len[1];
    assign ctx_out_ready[1] = pre_egress_ready;

    for (genvar c = 0; c < 2; c++) begin : g_ctx
      gft_egr_reader #(
          .CFG      (CFG),
          .Port     (Port),
          .KeepToEnd(1'b1),
          .EndEarly (1'b1)
      ) u_reader (
          .clk            (clk),
          .rst_n          (rst_n),
          .port_cfg       (slice_cfg),
          .pick_valid     ((c == 0) ? pick_valid : sched_pre_pick_valid),
          .pick_ready     (ctx_pick_ready[c]),
          .pick           ((c == 0) ? pick : sched_pre_pick),
          .ahead_valid    ((c == 0) ? ahead_valid : pre_ahead_valid),
          .ahead_frame    ((c == 0) ? ahead_frame : pre_ahead_frame),
          .ahead_ready    (ctx_ahead_ready[c]),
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
          .out_valid      (ctx_out_valid[c]),
          .out_ready      (ctx_out_ready[c]),
          .out            (ctx_out[c]),
          .out_edit       (ctx_out_edit[c]),
          .out_len        (ctx_out_len[c]),
          .ref_dec_valid  (ctx_ref_dec_valid[c]),
          .ref_dec_frame  (ctx_ref_dec_frame[c]),
          .ref_dec_ready  (ctx_ref_dec_ready[c]),
          .done_valid     (ctx_done_valid[c]),
          .done_cut       (ctx_done_cut[c]),
          .resend_valid   (ctx_resend_valid[c]),
          .resend_ready   (ctx_resend_ready[c]),
          .resend         (ctx_resend[c]),
          .resend_free    (resend_room),
          .resend_classes (ctx_resend_classes[c]),
          .again_classes  (ctx_again_classes[c]),
          .start_valid    ((c == 0) ? stored_start : pre_start),
          .drop_ev_valid  (reader_drop_valid[c]),
          .drop_ev        (reader_drop[c])
      );
    end

    gft_egr_share #(
        .CFG(CFG)
    ) u_share (
        .clk                (clk),
        .rst_n              (rst_n),
        .pre_sending        (port_pre_sending),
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
        .ref_dec_valid      (ref_dec_egr_valid),
        .ref_dec_frame      (ref_dec_egr_frame),
        .ref_dec_ready      (ref_dec_egr_ready)
    );
  end else begin : g_one
    gft_pick_t one_resend;
    logic unused_pre_pick;

    // The scheduler offers no preemptable pick or read-ahead on this port
    assign sched_pre_pick_ready = 1'b0;
    assign pre_ahead_ready = 1'b0;
    assign unused_pre_pick = ^{sched_pre_pick_valid, sched_pre_pick, pre_ahead_valid,
                               pre_ahead_frame, pre_start};
    assign resend.pre = 1'b0;
    assign resend.pick = one_resend;

    gft_egr_reader #(
        .CFG      (CFG),
        .Port     (Port),
        .KeepToEnd(1'b1)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_cfg       (slice_cfg),
        .pick_valid     (pick_valid),
        .pick_ready     (pick_ready),
        .pick           (pick),
        .ahead_valid    (ahead_valid),
        .ahead_frame    (ahead_frame),
        .ahead_ready    (ahead_ready),
        .ft_rd_valid    (ft_rd_valid),
        .ft_rd_frame    (ft_rd_frame),
        .ft_rd_ready    (ft_rd_ready),
        .ft_rd_rsp_valid(ft_rd_rsp_valid),
        .ft_rd_row      (ft_rd_row),
        .nx_rd_valid    (nx_rd_valid),
        .nx_rd_cell     (nx_rd_cell),
        .nx_rd_ready    (nx_rd_ready),
        .nx_rd_rsp_valid(nx_rd_rsp_valid),
        .nx_rd_next     (nx_rd_next),
        .rd_valid       (rd_valid),
        .rd_cell        (rd_cell),
        .rd_beat        (rd_beat),
        .rd_ack         (rd_ack),
        .rd_data_valid  (rd_data_valid),
        .rd_data        (rd_data),
        /* verilator lint_off PINCONNECTEMPTY */
        .rd_lead        (),
        /* verilator lint_on PINCONNECTEMPTY */
        .out_valid      (egress_valid),
        .out_ready      (egress_ready),
        .out            (egress_word),
        .out_edit       (egress_edit),
        .out_len        (egress_len),
        .ref_dec_valid  (ref_dec_egr_valid),
        .ref_dec_frame  (ref_dec_egr_frame),
        .ref_dec_ready  (ref_dec_egr_ready),
        .done_valid     (port_exp_done),
        .done_cut       (port_end_cut),
        .resend_valid   (resend_valid),
        .resend_ready   (resend_ready),
        .resend         (one_resend),
        .resend_free    (resend_room),
        .resend_classes (resend_wait),
        .again_classes  (resend_again),
        .start_valid    (stored_start),
        .drop_ev_valid  (reader_drop_valid[0]),
        .drop_ev        (reader_drop[0])
    );

    assign reader_drop_valid[1] = 1'b0;
    assign reader_drop[1] = '0;
  end

  // Transmit side
  logic edit_valid;
  logic edit_ready;
  gft_word_t edit_word;
  gft_edit_t edit_info;
  logic [LenW-1:0] edit_len;
  logic mac_tx_valid;
  logic mac_tx_ready;
  gft_word_t mac_tx_word;
  gft_edit_t mac_tx_edit;
  logic [7:0] mac_tx_delim;
  logic mac_tx_abort;
  logic [LenW-1:0] unused_edit_len;
  logic ct_out_valid;
  logic ct_out_ready;
  gft_word_t ct_out_word;
  gft_edit_t ct_out_edit;
  logic [LenW-1:0] ct_out_len;
  logic ct_out_cut;
  logic ct_copy_gone;
  logic mac_term_sent;

  // Cut-through copies join the stored stream ahead of the editor
  gft_ct_egress #(
      .CFG (CFG),
      .Port(Port)
  ) u_ct_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_cfg    (slice_cfg),
      .dec_valid   (dec_valid),
      .dec         (dec),
      .line_valid  (ct_line_valid),
      .line_word   (ct_line_word),
      .line_slot   (ct_line_slot),
      .st_valid    (egress_valid),
      .st_ready    (egress_ready),
      .st_word     (egress_word),
      .st_edit     (egress_edit),
      .st_len      (egress_len),
      .out_valid   (ct_out_valid),
      .out_ready   (ct_out_ready),
      .out         (ct_out_word),
      .out_edit    (ct_out_edit),
      .out_len     (ct_out_len),
      .out_cut     (ct_out_cut),
      .ct_good     (ct_good),
      .ct_stomp    (ct_stomp),
      .ct_truncated(ct_truncated),
      .frer_valid  (ct_good_frer_valid),
      .frer        (ct_good_frer),
      .copy_gone   (ct_copy_gone),
      .drops_owed  (ct_drops_owed),
      .drop_ev_valid(ct_drop_valid),
      .drop_ev     (ct_drop)
  );

  gft_frame_editor #(
      .CFG (CFG),
      .Port(Port)
  ) u_editor (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_cfg (slice_cfg),
      .in_valid (ct_out_valid),
      .in_ready (ct_out_ready),
      .in       (ct_out_word),
      .in_edit  (ct_out_edit),
      .in_len   (ct_out_len),
      .in_cut   (ct_out_cut),
      .out_valid(edit_valid),
      .out_ready(edit_ready),
      .out      (edit_word),
      .out_edit (edit_info),
      .out_len  (edit_len)
  );

  assign unused_edit_len = edit_len;

  // Pass the MAC's end of a stored frame to its reader, and not that of a
  // cut-through copy, by the source of each frame entering the editor
  logic from_store;
  logic source_valid;
  logic unused_source_room;

  gft_fifo #(
      .T    (logic),
      .Depth(8)
  ) u_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (slice_cfg.soft_reset),
      .in_valid (ct_out_valid && ct_out_ready && ct_out_word.sof),
      .in_ready (unused_source_room),
      .in_data  (egress_valid && egress_ready),
      .out_valid(source_valid),
      .out_ready(port_end_valid),
      .out_data (from_store),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign port_exp_done = port_end_valid && source_valid && from_store;
  assign stored_start = port_tx_start && source_valid && from_store;
  assign ct_copy_gone = (port_tx_start || port_tx_withheld) && source_valid && !from_store;

  // Count each context's frames whole, ahead of the merge sublayer
  assign tx_tap_take[0] = edit_valid && edit_ready;
  assign tx_tap_word[0] = edit_word;
  assign tx_tap_tc[0] = edit_info.tc;

  if (Merge) begin : g_merge_tx
    // The merge sublayer appends the FCS and the check values of fragments
    logic pre_valid;
    logic pre_ready;
    gft_word_t pre_word;
    gft_edit_t pre_info;
    logic [LenW-1:0] pre_len;
    logic [1:0] unused_cut;

    gft_frame_editor #(
        .CFG (CFG),
        .Port(Port)
    ) u_pre_editor (
        .clk      (clk),
        .rst_n    (rst_n),
        .port_cfg (slice_cfg),
        .in_valid (pre_egress_valid),
        .in_ready (pre_egress_ready),
        .in       (pre_egress_word),
        .in_edit  (pre_egress_edit),
        .in_len   (pre_egress_len),
        .in_cut   (1'b0),
        .out_valid(pre_valid),
        .out_ready(pre_ready),
        .out      (pre_word),
        .out_edit (pre_info),
        .out_len  (pre_len)
    );

    assign tx_tap_take[1] = pre_valid && pre_ready;

    // Mark a preemptable frame started once the Start of its first mPacket
    // is on the wire. The MAC takes a first word without a Start when it
    // drops the mPacket of an ended frame.
    assign pre_start = port_tx_pre_start;
    assign tx_tap_word[1] = pre_word;
    assign tx_tap_tc[1] = pre_info.tc;

    gft_mms_tx #(
        .CFG(CFG)
    ) u_mms_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (slice_now),
        .port_cfg       (slice_cfg),
        .gate           (gate_status),
        .hold           (gate_status.hold),
        .abort          (port_abort),
        .line_free_ns   (port_tx_free_ns),
        .pre_until_ns   (port_pre_until_ns),
        .pre_withhold   (port_pre_withhold),
        .exp_due        (port_exp_due),
        .tx_slot        (tx_valid),
        .term_sent      (mac_term_sent),
        .exp_valid      (edit_valid),
        .exp_ready      (edit_ready),
        .exp            (edit_word),
        .exp_edit       (edit_info),
        .pre_valid      (pre_valid),
        .pre_ready      (pre_ready),
        .pre            (pre_word),
        .pre_edit       (pre_info),
        .pre_len        (pre_len),
        .out_valid      (mac_tx_valid),
        .out_ready      (mac_tx_ready),
        .out            (mac_tx_word),
        .out_edit       (mac_tx_edit),
        .out_delim      (mac_tx_delim),
        .mac_abort      (mac_tx_abort),
        .pre_active     (port_pre_active),
        .pre_frag_end_ns(port_pre_frag_end_ns),
        .pre_fin_ns     (port_pre_fin_ns),
        .cut            (unused_cut),
        .hold_start     (mm_hold_ev),
        .abandon        (mm_abandon_ev),
        .pre_end_valid  (port_pre_end_valid),
        .pre_end_cut    (port_pre_end_cut),
        .pre_sending    (port_pre_sending),
        .pre_begin      (port_pre_begin)
    );
  end else begin : g_whole_tx
    logic unused_pre_abort;
    logic [31:0] unused_pre_until_ns;
    logic unused_exp_due;

    assign mac_tx_valid = edit_valid;
    assign edit_ready = mac_tx_ready;
    assign mac_tx_word = edit_word;
    assign mac_tx_edit = edit_info;
    assign mac_tx_delim = DelimExpress;

    assign mac_tx_abort = port_abort[0];
    assign unused_pre_abort = port_abort[1];
    assign unused_pre_until_ns = port_pre_until_ns;
    assign unused_exp_due = ^{port_exp_due, port_pre_sending, port_pre_withhold, mac_term_sent};
    assign port_pre_active = 1'b0;
    assign port_pre_frag_end_ns = port_tx_free_ns;
    assign port_pre_fin_ns = '0;
    assign port_pre_end_valid = 1'b0;
    assign port_pre_end_cut = 1'b0;
    assign port_pre_begin = 1'b0;
    assign port_pre_sending = 1'b0;
    assign pre_start = 1'b0;
    assign mm_hold_ev = 1'b0;
    assign mm_abandon_ev = 1'b0;

    // No preemptable context on this port
    assign pre_egress_valid = 1'b0;
    assign pre_egress_ready = 1'b0;
    assign pre_egress_word = '0;
    assign pre_egress_edit = '0;
    assign pre_egress_len = '0;
    assign tx_tap_take[1] = 1'b0;
    assign tx_tap_word[1] = '0;
    assign tx_tap_tc[1] = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pre_egress;
    assign unused_pre_egress = ^{pre_egress_valid, pre_egress_ready, pre_egress_word,
                                 pre_egress_edit, pre_egress_len};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  gft_mac_tx #(
      .CFG      (CFG),
      .AppendFcs(!Merge)
  ) u_mac_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (slice_now),
      .port_cfg     (slice_cfg),
      .in_valid     (mac_tx_valid),
      .in_ready     (mac_tx_ready),
      .in           (mac_tx_word),
      .in_edit      (mac_tx_edit),
      .in_delim     (mac_tx_delim),
      .abort        (mac_tx_abort),
      .withhold     (port_withhold),
      .tx_data      (tx_data),
      .tx_ctrl      (tx_ctrl),
      .tx_valid     (tx_valid),
      .ts_valid     (tx_ts_valid),
      .ts           (tx_ts),
      .tx_start     (port_tx_start),
      .tx_withheld  (port_tx_withheld),
      .tx_pre_start (port_tx_pre_start),
      .tx_free_valid(port_tx_free_valid),
      .tx_free_ns   (port_tx_free_ns),
      .exp_end_valid(port_end_valid),
      .exp_end_cut  (port_end_cut),
      .term_sent    (mac_term_sent),
      .cont_sent    (mm_frag_ev)
  );

  // Gate engine
  gft_gate_engine #(
      .CFG     (CFG),
      .NumGates(NumClasses)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (slice_now),
      .step            (slice_step),
      .step_ready      (engine_step_ready),
      .gcl_wr_valid    (gcl_wr_valid),
      .gcl_wr_ready    (gcl_wr_ready),
      .gcl_wr          (gcl_wr),
      .gcl_rd_valid    (gcl_rd_valid),
      .gcl_rd_idx      (gcl_rd_idx),
      .gcl_rd_rsp_valid(gcl_rd_rsp_valid),
      .gcl_rd_entry    (gcl_rd_entry),
      .swap_valid      (swap_valid),
      .swap            (swap),
      .status          (commit_status),
      .gate            (gate_status)
  );

  // Timestamp FIFOs
  logic rx_push;
  gft_ts_entry_t rx_entry;

  // Take the express context's event first
  if (Merge) begin : g_merge_ts
    assign rx_push  = parser_ts_valid[0] || parser_ts_valid[1];
    assign rx_entry = parser_ts_valid[0] ? parser_ts[0] : parser_ts[1];
  end else begin : g_whole_ts
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pre_ts;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_pre_ts = ^{parser_ts_valid[1], parser_ts[1]};
    assign rx_push  = parser_ts_valid[0];
    assign rx_entry = parser_ts[0];
  end

  gft_ts_fifo #(
      .CFG(CFG)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ts_clear),
      .push_valid(rx_push),
      .push      (rx_entry),
      .pop       (ts_pop[0]),
      .head      (ts_head[0]),
      .count     (ts_count[0]),
      .overflow  (ts_lost[0])
  );

  gft_ts_fifo #(
      .CFG(CFG)
  ) u_tx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ts_clear),
      .push_valid(tx_ts_valid),
      .push      (tx_ts),
      .pop       (ts_pop[1]),
      .head      (ts_head[1]),
      .count     (ts_count[1]),
      .overflow  (ts_lost[1])
  );

endmodule
