// Greenfield-TSN switch top

module gft_switch
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    // Port words
    input  logic [NumPorts-1:0][31:0] rx_data,
    input  logic [NumPorts-1:0][ 3:0] rx_ctrl,
    input  logic [NumPorts-1:0]       rx_valid,
    output logic [NumPorts-1:0][31:0] tx_data,
    output logic [NumPorts-1:0][ 3:0] tx_ctrl,
    output logic [NumPorts-1:0]       tx_valid,

    // CPU injection
    input  logic [31:0] s_tdata,
    input  logic [ 3:0] s_tkeep,
    input  logic        s_tlast,
    input  logic        s_tvalid,
    output logic        s_tready,

    // CPU extraction
    output logic [31:0] m_tdata,
    output logic [ 3:0] m_tkeep,
    output logic        m_tlast,
    output logic        m_tvalid,
    input  logic        m_tready,

    output logic irq,
    output logic pps,

    // APB
    input  logic        pclk,
    input  logic        presetn,
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned CpuCtx = gft_cpu_ctx(CFG);
  localparam int unsigned CpuPort = gft_cpu_port(CFG);
  localparam int unsigned NumEgr = NumPorts + 1;
  localparam int unsigned NumEngines = NumPorts + 1;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned NumTables = 5;
  localparam int unsigned BeatBits = gft_beat_bits(CFG);
  localparam int unsigned Bpc = gft_beats_per_cell(CFG);
  localparam int unsigned BeatW = (Bpc > 1) ? $clog2(Bpc) : 1;
  localparam int unsigned TsCountW = $clog2(CFG.ts_fifo_depth + 1);

  // Table command ports of the register block
  localparam int unsigned TblFdb = 0;
  localparam int unsigned TblVlan = 1;
  localparam int unsigned TblStream = 2;
  localparam int unsigned TblPsfp = 3;
  localparam int unsigned TblFrer = 4;

  // Time and configuration
  gft_now_t now;
  gft_step_t step;
  gft_tb_ctl_t tb_ctl;
  logic [31:0] slew_left;
  logic [NumEngines-1:0] engine_step_ready;
  logic [NumEgr-1:0] sched_step_ready;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t port_cfg[NumPorts+1];
  gft_port_cfg_t [NumPorts-1:0] port_cfg_packed;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_cfg
    assign port_cfg_packed[p] = port_cfg[p];
  end

  // Receive streams per context
  logic context_valid[NumCtx];
  gft_word_t context_word[NumCtx];
  gft_ptp_time_t context_stamp[NumCtx];
  logic context_take[NumCtx];
  logic cpu_inj_ready;
  gft_cpu_meta_t cpu_inj_meta;

  // Transmit streams seen by the counters, per egress context
  logic tx_tap_take[NumCtx];
  gft_word_t tx_tap_word[NumCtx];
  logic [ClassW-1:0] tx_tap_tc[NumCtx];

  // Header events and decisions
  logic hdr_valid[NumCtx];
  logic hdr_ready[NumCtx];
  gft_hdr_t hdr[NumCtx];
  logic [NumCtx-1:0] parser_ts_valid;
  gft_ts_entry_t parser_ts[NumCtx];
  logic dec_valid;
  gft_decision_t dec;
  logic psfp_req_valid;
  gft_psfp_req_t psfp_req;
  gft_psfp_rsp_t psfp_rsp;
  logic frer_req_valid;
  gft_frer_req_t frer_req;
  gft_frer_rsp_t frer_rsp;
  logic learn_drop;
  logic [31:0] learn_drops;

  // Table commands
  logic [NumTables-1:0] tbl_req_valid;
  logic [NumTables-1:0] tbl_req_ready;
  gft_tbl_req_t tbl_req[NumTables];
  logic [NumTables-1:0] tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp[NumTables];

  // Buffer writers
  logic [NumCtx-1:0] alloc_valid;
  gft_alloc_req_t [NumCtx-1:0] alloc_req;
  logic [NumCtx-1:0] alloc_ready;
  gft_alloc_rsp_t alloc_rsp;
  logic [NumCtx-1:0] wr_valid;
  logic [NumCtx-1:0][CellW-1:0] wr_cell;
  logic [NumCtx-1:0][BeatW-1:0] wr_beat;
  logic [NumCtx-1:0][BeatBits-1:0] wr_data;
  logic [NumCtx-1:0] wr_ack;
  logic [NumCtx-1:0] ft_valid;
  gft_ft_write_t [NumCtx-1:0] ft_wr;
  logic [NumCtx-1:0] ft_ready;
  logic [NumCtx-1:0] enq_valid;
  gft_enq_req_t [NumCtx-1:0] enq_req;
  logic [NumCtx-1:0] enq_ready;
  logic enq_rsp_valid;
  gft_enq_rsp_t enq_rsp;
  logic end_valid[NumCtx];
  logic end_ready[NumCtx];
  gft_frer_end_t end_msg[NumCtx];
  logic end_urgent[NumCtx];
  logic verdict_valid;
  gft_frer_verdict_t verdict;
  logic done_valid[NumCtx];
  logic done_ready[NumCtx];
  gft_frer_done_t done_msg[NumCtx];
  logic [NumCtx-1:0] ref_dec_ing_valid;
  logic [NumCtx-1:0][CellW-1:0] ref_dec_ing_frame;
  logic [NumCtx-1:0] ref_dec_ing_ready;
  logic [NumCtx-1:0] writer_drop_valid;
  gft_drop_ev_t [NumCtx-1:0] writer_drop;

  // Length errors by FCS from each MAC and merge sublayer receive events,
  // for the statistics
  logic [NumPorts-1:0][3:0] rx_size_ev;
  logic [NumPorts-1:0][5:0] mm_rx_ev;

  // Meter charges from the writers
  logic [NumCtx-1:0] charge_valid;
  logic [NumCtx-1:0] charge_ready;
  gft_meter_charge_t [NumCtx-1:0] charge;

  // Buffer readers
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
  logic [NumEgr-1:0] ref_dec_egr_valid;
  logic [NumEgr-1:0][CellW-1:0] ref_dec_egr_frame;
  logic [NumEgr-1:0] ref_dec_egr_ready;

  // Queues and scheduling
  logic ref_add_valid;
  gft_ref_add_t ref_add;
  logic ref_dec_que_valid;
  logic [CellW-1:0] ref_dec_que_frame;
  logic ref_dec_que_ready;
  logic [CellW:0] free_cells;
  logic cells_releasing;
  logic [NumEgr-1:0] queue_port_busy;
  logic [NumCtx-1:0] writer_idle;
  gft_qhead_t [NumEgr-1:0][NumClasses-1:0] qhead;
  logic [NumEgr-1:0] deq_valid;
  logic [NumEgr-1:0][ClassW-1:0] deq_tc;
  logic [NumEgr-1:0] queue_drop_valid;
  gft_drop_ev_t [NumEgr-1:0] queue_drop;
  logic [NumEgr-1:0] pick_valid;
  logic [NumEgr-1:0] pick_ready;
  gft_pick_t pick[NumEgr];

  // Egress streams from the readers
  logic [NumEgr-1:0] egress_valid;
  logic [NumEgr-1:0] egress_ready;
  gft_word_t egress_word[NumEgr];
  gft_edit_t egress_edit[NumEgr];
  logic [LenW-1:0] egress_len[NumEgr];
  logic [NumPorts-1:0] pre_egress_valid;
  logic [NumPorts-1:0] pre_egress_ready;
  gft_word_t pre_egress_word[NumPorts];
  gft_edit_t pre_egress_edit[NumPorts];
  logic [LenW-1:0] pre_egress_len[NumPorts];

  // Transmitter state for the schedulers
  logic [NumPorts-1:0] port_tx_start;
  logic [NumPorts-1:0] port_tx_withheld;
  logic [NumPorts-1:0] port_withhold;
  logic [NumPorts-1:0] port_tx_free_valid;
  logic [31:0] port_tx_free_ns[NumPorts];
  logic [NumPorts-1:0] port_end_valid;
  logic [NumPorts-1:0] port_end_cut;
  logic [NumPorts-1:0] port_exp_done;
  logic [NumPorts-1:0] port_pre_end_valid;
  logic [NumPorts-1:0] port_pre_end_cut;
  logic [NumPorts-1:0] port_pre_active;
  logic [31:0] port_pre_frag_end_ns[NumPorts];
  logic [31:0] port_pre_until_ns[NumPorts];
  logic [31:0] port_pre_fin_ns[NumPorts];
  logic [1:0] port_abort[NumPorts];

  // Gates
  logic [NumEngines-1:0] gcl_wr_valid;
  logic [NumEngines-1:0] gcl_wr_ready;
  logic [NumEngines-1:0] gcl_rd_valid;
  logic [GclIdxW-1:0] gcl_rd_idx;
  logic [NumEngines-1:0] gcl_rd_rsp_valid;
  gft_gcl_entry_t gcl_rd_entry[NumEngines];
  gft_gcl_write_t gcl_wr[NumEngines];
  logic commit_valid;
  logic commit_ready;
  logic [PortW-1:0] commit_engine;
  gft_commit_t commit;
  logic [NumEngines-1:0] swap_valid;
  gft_swap_t swap[NumEngines];
  gft_commit_status_t commit_status[NumEngines];
  gft_gate_status_t gate_status[NumEngines];

  // Timestamps, index 0 receive and 1 transmit
  gft_ts_entry_t ts_head[NumPorts][2];
  logic [TsCountW-1:0] ts_count[NumPorts][2];
  logic [NumPorts-1:0][1:0] ts_lost;
  logic [NumPorts-1:0][1:0] ts_pop;
  logic [NumPorts-1:0] tx_ts_valid;
  gft_ts_entry_t tx_ts[NumPorts];

  // Register access
  logic reg_req_valid;
  gft_reg_req_t reg_req;
  logic reg_rsp_valid;
  gft_reg_rsp_t reg_rsp;
  logic [NumPorts:0] port_in_reset;
  logic [NumPorts:0][CellW:0] cells_used;
  logic [NumPorts:0] drop_seen;
  logic cnt_rd_valid;
  logic [PortW-1:0] cnt_rd_port;
  logic [CntSelW-1:0] cnt_rd_counter;
  logic cnt_rd_rsp_valid;
  logic [63:0] cnt_rd_data;

  // Time base
  gft_timebase #(
      .CFG(CFG)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (tb_ctl),
      .tick_div  (sw_cfg.tick_div),
      .step_ready(&engine_step_ready && &sched_step_ready),
      .now       (now),
      .step      (step),
      .slew_left (slew_left),
      .pps       (pps)
  );

  // Receive side of each port
  for (genvar p = 0; p < NumPorts; p++) begin : g_rx
    logic mac_valid;
    gft_mac_word_t mac_word;
    gft_ptp_time_t mac_stamp;

    gft_mac_rx #(
        .CFG         (CFG),
        .MergeCapable(CFG.merge_mask[p])
    ) u_mac_rx (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_data  (rx_data[p]),
        .rx_ctrl  (rx_ctrl[p]),
        .rx_valid (rx_valid[p]),
        .now      (now),
        .port_cfg (port_cfg[p]),
        .out_valid(mac_valid),
        .out      (mac_word),
        .out_stamp(mac_stamp),
        .size_ev  (rx_size_ev[p])
    );

    if (CFG.merge_mask[p]) begin : g_merge
      gft_mms_rx #(
          .CFG(CFG)
      ) u_mms_rx (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (mac_valid),
          .in       (mac_word),
          .in_stamp (mac_stamp),
          .soft_reset(port_cfg[p].soft_reset),
          .exp_valid(context_valid[p]),
          .exp      (context_word[p]),
          .exp_stamp(context_stamp[p]),
          .pre_valid(context_valid[NumPorts+p]),
          .pre      (context_word[NumPorts+p]),
          .pre_stamp(context_stamp[NumPorts+p]),
          .stat_ev  (mm_rx_ev[p])
      );
    end else begin : g_whole
      // The receiver refuses fragment delimiters on this port
      logic [7:0] unused_delim;
      logic unused_mcrc;

      assign context_valid[p] = mac_valid;
      assign context_word[p] = mac_word.word;
      assign context_stamp[p] = mac_stamp;
      assign unused_delim = mac_word.delim;
      assign unused_mcrc = mac_word.mcrc;
      assign context_valid[NumPorts+p] = 1'b0;
      assign context_word[NumPorts+p] = '0;
      assign context_stamp[NumPorts+p] = '0;
      assign mm_rx_ev[p] = '0;
    end
  end

  // Edit extracted copies like those of any other port
  logic xtr_valid;
  logic xtr_ready;
  gft_word_t xtr_word;
  gft_edit_t xtr_edit;
  logic [LenW-1:0] xtr_len;

  gft_frame_editor #(
      .CFG (CFG),
      .Port(CpuPort)
  ) u_cpu_editor (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_cfg (port_cfg[CpuPort]),
      .in_valid (egress_valid[CpuPort]),
      .in_ready (egress_ready[CpuPort]),
      .in       (egress_word[CpuPort]),
      .in_edit  (egress_edit[CpuPort]),
      .in_len   (egress_len[CpuPort]),
      .in_cut   (1'b0),
      .out_valid(xtr_valid),
      .out_ready(xtr_ready),
      .out      (xtr_word),
      .out_edit (xtr_edit),
      .out_len  (xtr_len)
  );

  // CPU port
  gft_cpu_port #(
      .CFG(CFG)
  ) u_cpu_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (now),
      .s_tdata  (s_tdata),
      .s_tkeep  (s_tkeep),
      .s_tlast  (s_tlast),
      .s_tvalid (s_tvalid),
      .s_tready (s_tready),
      .inj_valid(context_valid[CpuCtx]),
      .inj_ready(cpu_inj_ready),
      .inj      (context_word[CpuCtx]),
      .inj_meta (cpu_inj_meta),
      .inj_stamp(context_stamp[CpuCtx]),
      .xtr_valid(xtr_valid),
      .xtr_ready(xtr_ready),
      .xtr      (xtr_word),
      .xtr_edit (xtr_edit),
      .xtr_len  (xtr_len),
      .m_tdata  (m_tdata),
      .m_tkeep  (m_tkeep),
      .m_tlast  (m_tlast),
      .m_tvalid (m_tvalid),
      .m_tready (m_tready)
  );

  // Parser and buffer writer of each context
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    if (gft_ctx_exists(CFG, c)) begin : g_on
      // The CPU context alone can wait, so its words move on valid and ready
      logic take;
      logic writer_ready;

      assign take = context_valid[c] && ((c != CpuCtx) || writer_ready);
      assign context_take[c] = take;

      gft_parser #(
          .CFG(CFG),
          .Ctx(c)
      ) u_parser (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (take),
          .in       (context_word[c]),
          .in_stamp (context_stamp[c]),
          .in_meta  ((c == CpuCtx) ? cpu_inj_meta : '0),
          .hdr_valid(hdr_valid[c]),
          .hdr_ready(hdr_ready[c]),
          .hdr      (hdr[c]),
          .ts_valid (parser_ts_valid[c]),
          .ts       (parser_ts[c])
      );

      gft_ing_writer #(
          .CFG(CFG),
          .Ctx(c)
      ) u_writer (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (take),
          .in           (context_word[c]),
          .in_stamp     (context_stamp[c]),
          .in_ready     (writer_ready),
          .dec_valid    (dec_valid),
          .dec          (dec),
          .now          (now),
          .port_cfg     (port_cfg[gft_ctx_port(CFG, c)]),
          .alloc_valid  (alloc_valid[c]),
          .alloc_req    (alloc_req[c]),
          .alloc_ready  (alloc_ready[c]),
          .alloc_rsp    (alloc_rsp),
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
          .ref_dec_valid(ref_dec_ing_valid[c]),
          .ref_dec_frame(ref_dec_ing_frame[c]),
          .ref_dec_ready(ref_dec_ing_ready[c]),
          .drop_ev_valid(writer_drop_valid[c]),
          .drop_ev      (writer_drop[c]),
          .charge_valid (charge_valid[c]),
          .charge       (charge[c]),
          .charge_ready (charge_ready[c]),
          .idle         (writer_idle[c])
      );

      if (c == CpuCtx) begin : g_cpu_ready
        assign cpu_inj_ready = writer_ready;
      end
    end else begin : g_off
      // Answers to an absent context go nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_answers;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_answers = alloc_ready[c] || wr_ack[c] || ft_ready[c] || enq_ready[c]
          || ref_dec_ing_ready[c] || end_ready[c] || done_ready[c] || hdr_ready[c]
          || charge_ready[c];
      assign context_take[c] = 1'b0;
      assign writer_idle[c] = 1'b1;
      assign hdr_valid[c] = 1'b0;
      assign hdr[c] = '0;
      assign parser_ts_valid[c] = 1'b0;
      assign parser_ts[c] = '0;
      assign alloc_valid[c] = 1'b0;
      assign alloc_req[c] = '0;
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
      assign end_urgent[c] = 1'b0;
      assign done_valid[c] = 1'b0;
      assign done_msg[c] = '0;
      assign ref_dec_ing_valid[c] = 1'b0;
      assign ref_dec_ing_frame[c] = '0;
      assign writer_drop_valid[c] = 1'b0;
      assign writer_drop[c] = '0;
      assign charge_valid[c] = 1'b0;
      assign charge[c] = '0;
    end
  end

  // Cut-through delay line of each express-capable context
  localparam int unsigned CtDelayW = $clog2(CtMaxDelay + 1);
  logic [CtCycleW-1:0] ct_cycle;
  logic ct_line_valid[NumPorts];
  gft_word_t ct_line_word[NumPorts];
  logic ct_line_slot[NumPorts];
  logic [CtCycleW-1:0] ct_sof_cycle[NumPorts][2];
  logic [CtDelayW-1:0] ct_line_delay[NumPorts];
  gft_ct_sched_t ct_state[NumPorts];
  logic [NumPorts-1:0] ct_hold;
  logic [NumPorts-1:0] ct_claim_valid;
  gft_ct_claim_t ct_claim[NumPorts];
  logic [NumPorts-1:0] ct_stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_cycle <= '0;
    end else begin
      ct_cycle <= ct_cycle + 1'b1;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_ct_line
    gft_ct_delay #(
        .CFG(CFG)
    ) u_ct_delay (
        .clk       (clk),
        .rst_n     (rst_n),
        .cycle     (ct_cycle),
        .delay     (sw_cfg.ct_delay),
        .in_valid  (context_valid[p]),
        .in        (context_word[p]),
        .out_valid (ct_line_valid[p]),
        .out       (ct_line_word[p]),
        .out_slot  (ct_line_slot[p]),
        .line_delay(ct_line_delay[p]),
        .sof_cycle (ct_sof_cycle[p])
    );
  end

  // Cut-through copies sent, and the FRER commits they make
  logic [NumPorts-1:0] ct_good;
  logic [NumPorts-1:0] ct_stomp;
  logic [NumPorts-1:0] ct_truncated;
  logic [NumPorts-1:0] ct_release;
  logic [NumPorts-1:0] mm_frag_ev;
  logic [NumPorts-1:0] mm_hold_ev;
  logic [NumPorts-1:0] mm_abandon_ev;
  logic [NumPorts-1:0] ct_good_frer_valid;
  gft_ct_frer_t ct_good_frer[NumPorts];
  logic ct_frer_valid;
  logic ct_frer_ready;
  gft_ct_frer_t ct_frer;

  gft_ct_frer #(
      .CFG(CFG)
  ) u_ct_frer (
      .clk          (clk),
      .rst_n        (rst_n),
      .good_valid   (ct_good_frer_valid),
      .good         (ct_good_frer),
      .ct_frer_valid(ct_frer_valid),
      .ct_frer_ready(ct_frer_ready),
      .ct_frer      (ct_frer)
  );

  assign ct_release = ct_good | ct_stomp;

  // Header pipeline
  gft_fwd_pipe #(
      .CFG(CFG)
  ) u_fwd_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .sw_cfg              (sw_cfg),
      .port_cfg            (port_cfg),
      .gate                (gate_status[0:NumPorts-1]),
      .cycle               (ct_cycle),
      .ct_sof_cycle        (ct_sof_cycle),
      .ct_line_delay       (ct_line_delay),
      .ct_state            (ct_state),
      .ct_release          (ct_release),
      .ct_hold             (ct_hold),
      .ct_claim_valid      (ct_claim_valid),
      .ct_claim            (ct_claim),
      .ct_stored           (ct_stored),
      .hdr_valid           (hdr_valid),
      .hdr_ready           (hdr_ready),
      .hdr                 (hdr),
      .dec_valid           (dec_valid),
      .dec                 (dec),
      .psfp_req_valid      (psfp_req_valid),
      .psfp_req            (psfp_req),
      .psfp_rsp            (psfp_rsp),
      .frer_req_valid      (frer_req_valid),
      .frer_req            (frer_req),
      .frer_rsp            (frer_rsp),
      .fdb_tbl_req_valid   (tbl_req_valid[TblFdb]),
      .fdb_tbl_req_ready   (tbl_req_ready[TblFdb]),
      .fdb_tbl_req         (tbl_req[TblFdb]),
      .fdb_tbl_rsp_valid   (tbl_rsp_valid[TblFdb]),
      .fdb_tbl_rsp         (tbl_rsp[TblFdb]),
      .vlan_tbl_req_valid  (tbl_req_valid[TblVlan]),
      .vlan_tbl_req_ready  (tbl_req_ready[TblVlan]),
      .vlan_tbl_req        (tbl_req[TblVlan]),
      .vlan_tbl_rsp_valid  (tbl_rsp_valid[TblVlan]),
      .vlan_tbl_rsp        (tbl_rsp[TblVlan]),
      .stream_tbl_req_valid(tbl_req_valid[TblStream]),
      .stream_tbl_req_ready(tbl_req_ready[TblStream]),
      .stream_tbl_req      (tbl_req[TblStream]),
      .stream_tbl_rsp_valid(tbl_rsp_valid[TblStream]),
      .stream_tbl_rsp      (tbl_rsp[TblStream]),
      .learn_drop          (learn_drop)
  );

  // Count dropped learning requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_drops <= '0;
    end else if (learn_drop) begin
      learn_drops <= learn_drops + 32'd1;
    end
  end

  // Stream filter
  gft_psfp #(
      .CFG(CFG)
  ) u_psfp (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (psfp_req_valid),
      .req          (psfp_req),
      .rsp          (psfp_rsp),
      .sg_open      (gate_status[NumPorts].open),
      .charge_valid (charge_valid),
      .charge_ready (charge_ready),
      .charge       (charge),
      .tbl_req_valid(tbl_req_valid[TblPsfp]),
      .tbl_req_ready(tbl_req_ready[TblPsfp]),
      .tbl_req      (tbl_req[TblPsfp]),
      .tbl_rsp_valid(tbl_rsp_valid[TblPsfp]),
      .tbl_rsp      (tbl_rsp[TblPsfp])
  );

  logic frer_latent;

  // Frame replication and elimination
  gft_frer #(
      .CFG(CFG)
  ) u_frer (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .req_valid    (frer_req_valid),
      .req          (frer_req),
      .rsp          (frer_rsp),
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
      .cut_valid    (ct_frer_valid),
      .cut_ready    (ct_frer_ready),
      .cut_msg      (ct_frer),
      .latent_error (frer_latent),
      .tbl_req_valid(tbl_req_valid[TblFrer]),
      .tbl_req_ready(tbl_req_ready[TblFrer]),
      .tbl_req      (tbl_req[TblFrer]),
      .tbl_rsp_valid(tbl_rsp_valid[TblFrer]),
      .tbl_rsp      (tbl_rsp[TblFrer])
  );

  // Cells, frame table and references
  gft_cell_mgr #(
      .CFG(CFG)
  ) u_cell_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cfg         (port_cfg_packed),
      .sw_cfg           (sw_cfg),
      .alloc_valid      (alloc_valid),
      .alloc_req        (alloc_req),
      .alloc_ready      (alloc_ready),
      .alloc_rsp        (alloc_rsp),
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
      .ref_dec_ing_valid(ref_dec_ing_valid),
      .ref_dec_ing_frame(ref_dec_ing_frame),
      .ref_dec_ing_ready(ref_dec_ing_ready),
      .ref_dec_egr_valid(ref_dec_egr_valid),
      .ref_dec_egr_frame(ref_dec_egr_frame),
      .ref_dec_egr_ready(ref_dec_egr_ready),
      .ref_dec_que_valid(ref_dec_que_valid),
      .ref_dec_que_frame(ref_dec_que_frame),
      .ref_dec_que_ready(ref_dec_que_ready),
      .free_cells       (free_cells),
      .port_cells       (cells_used),
      .releasing        (cells_releasing)
  );

  // Egress queues
  gft_queue_mgr #(
      .CFG(CFG)
  ) u_queue_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .sw_cfg       (sw_cfg),
      .port_cfg     (port_cfg_packed),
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
      .ref_dec_valid(ref_dec_que_valid),
      .ref_dec_frame(ref_dec_que_frame),
      .ref_dec_ready(ref_dec_que_ready),
      .drop_ev_valid(queue_drop_valid),
      .drop_ev      (queue_drop),
      .port_busy    (queue_port_busy)
  );

  // Packet memory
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

  // Scheduler and reader of each egress port and the CPU port
  for (genvar e = 0; e < NumEgr; e++) begin : g_egr
    gft_qhead_t class_head[NumClasses];
    logic tx_start;
    logic tx_withheld;
    logic sched_withhold;
    logic tx_free_valid;
    logic [31:0] tx_free_ns;
    gft_gate_status_t sched_gate;
    logic pre_active;
    logic [31:0] pre_frag_end_ns;
    logic [31:0] pre_fin_ns;
    logic sched_pre_pick_valid;
    logic sched_pre_pick_ready;
    gft_pick_t sched_pre_pick;
    logic [1:0] sched_abort;
    logic [31:0] sched_pre_until_ns;
    logic resend_valid;
    logic resend_ready;
    gft_resend_t resend;
    gft_ct_sched_t sched_ct_state;
    logic sched_ct_hold;
    logic sched_ct_claim_valid;
    gft_ct_claim_t sched_ct_claim;
    logic sched_ct_release;
    logic ahead_valid;
    logic [CellW-1:0] ahead_frame;
    logic ahead_ready;

    for (genvar k = 0; k < NumClasses; k++) begin : g_head
      assign class_head[k] = qhead[e][k];
    end

    if (e == CpuPort) begin : g_cpu
      // Extraction has no gates and no transmit MAC
      logic [1:0] unused_abort;
      logic unused_withhold;
      logic [31:0] unused_pre_until_ns;

      assign sched_gate = '0;
      assign tx_start = 1'b0;
      assign tx_withheld = 1'b0;
      assign tx_free_valid = 1'b0;
      assign tx_free_ns = '0;
      assign pre_active = 1'b0;
      assign pre_frag_end_ns = '0;
      assign pre_fin_ns = '0;
      assign unused_abort = sched_abort;
      assign unused_withhold = sched_withhold;
      assign unused_pre_until_ns = sched_pre_until_ns;
    end else begin : g_port
      assign sched_gate = gate_status[e];
      assign tx_start = port_tx_start[e];
      assign tx_withheld = port_tx_withheld[e];
      assign port_withhold[e] = sched_withhold;
      assign tx_free_valid = port_tx_free_valid[e];
      assign tx_free_ns = port_tx_free_ns[e];
      assign pre_active = port_pre_active[e];
      assign pre_frag_end_ns = port_pre_frag_end_ns[e];
      assign pre_fin_ns = port_pre_fin_ns[e];
      assign port_abort[e] = sched_abort;
      assign port_pre_until_ns[e] = sched_pre_until_ns;
    end

    gft_egr_sched #(
        .CFG (CFG),
        .Port(e)
    ) u_sched (
        .clk            (clk),
        .rst_n          (rst_n),
        .qhead          (class_head),
        .gate           (sched_gate),
        .now            (now),
        .step           (step),
        .port_cfg       (port_cfg[e]),
        .tx_start       (tx_start),
        .tx_withheld    (tx_withheld),
        .tx_free_valid  (tx_free_valid),
        .tx_free_ns     (tx_free_ns),
        .pre_active     (pre_active),
        .pre_frag_end_ns(pre_frag_end_ns),
        .pre_fin_ns     (pre_fin_ns),
        .resend_valid   (resend_valid),
        .resend_ready   (resend_ready),
        .resend         (resend),
        .deq_valid      (deq_valid[e]),
        .deq_tc         (deq_tc[e]),
        .pick_valid     (pick_valid[e]),
        .pick_ready     (pick_ready[e]),
        .pick           (pick[e]),
        .ahead_valid    (ahead_valid),
        .ahead_frame    (ahead_frame),
        .ahead_ready    (ahead_ready),
        .pre_pick_valid (sched_pre_pick_valid),
        .pre_pick_ready (sched_pre_pick_ready),
        .pre_pick       (sched_pre_pick),
        .abort          (sched_abort),
        .withhold       (sched_withhold),
        .pre_until_ns   (sched_pre_until_ns),
        .step_ready     (sched_step_ready[e]),
        .ct_state       (sched_ct_state),
        .ct_hold        (sched_ct_hold),
        .ct_claim_valid (sched_ct_claim_valid),
        .ct_claim       (sched_ct_claim),
        .ct_release     (sched_ct_release)
    );

    // Join the cut-through reservation of each Ethernet port
    if (e < NumPorts) begin : g_ct_sched
      assign ct_state[e] = sched_ct_state;
      assign sched_ct_hold = ct_hold[e];
      assign sched_ct_claim_valid = ct_claim_valid[e];
      assign sched_ct_claim = ct_claim[e];
      assign sched_ct_release = ct_release[e];
    end else begin : g_ct_none
      /* verilator lint_off UNUSEDSIGNAL */
      gft_ct_sched_t unused_ct_state;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_ct_state = sched_ct_state;
      assign sched_ct_hold = 1'b0;
      assign sched_ct_claim_valid = 1'b0;
      assign sched_ct_claim = '0;
      assign sched_ct_release = 1'b0;
    end

    if (e < NumPorts && CFG.merge_mask[e%NumPorts]) begin : g_two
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
      logic [1:0] ctx_done_valid;
      logic [1:0] ctx_done_cut;
      // Only the express reader reads ahead
      /* verilator lint_off UNUSEDSIGNAL */
      logic [1:0] ctx_ahead_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sched_pre_pick_ready = ctx_pick_ready[1];
      assign ahead_ready = ctx_ahead_ready[0];
      assign ctx_done_valid = {port_pre_end_valid[e%NumPorts], port_exp_done[e%NumPorts]};
      assign ctx_done_cut = {port_pre_end_cut[e%NumPorts], port_end_cut[e%NumPorts]};

      // Offer the express context's resend first
      assign resend_valid = |ctx_resend_valid;
      assign resend.pre = !ctx_resend_valid[0];
      assign resend.pick = ctx_resend_valid[0] ? ctx_resend[0] : ctx_resend[1];
      assign ctx_resend_ready[0] = resend_ready && ctx_resend_valid[0];
      assign ctx_resend_ready[1] = resend_ready && !ctx_resend_valid[0];

      assign pick_ready[e] = ctx_pick_ready[0];
      assign egress_valid[e] = ctx_out_valid[0];
      assign egress_word[e] = ctx_out[0];
      assign egress_edit[e] = ctx_out_edit[0];
      assign egress_len[e] = ctx_out_len[0];
      assign ctx_out_ready[0] = egress_ready[e];
      assign pre_egress_valid[e%NumPorts] = ctx_out_valid[1];
      assign pre_egress_word[e%NumPorts] = ctx_out[1];
      assign pre_egress_edit[e%NumPorts] = ctx_out_edit[1];
      assign pre_egress_len[e%NumPorts] = ctx_out_len[1];
      assign ctx_out_ready[1] = pre_egress_ready[e%NumPorts];

      for (genvar c = 0; c < 2; c++) begin : g_ctx
        gft_egr_reader #(
            .CFG      (CFG),
            .Port     (e),
            .KeepToEnd(1'b1)
        ) u_reader (
            .clk            (clk),
            .rst_n          (rst_n),
            .port_cfg       (port_cfg[e]),
            .pick_valid     ((c == 0) ? pick_valid[e] : sched_pre_pick_valid),
            .pick_ready     (ctx_pick_ready[c]),
            .pick           ((c == 0) ? pick[e] : sched_pre_pick),
            .ahead_valid    ((c == 0) && ahead_valid),
            .ahead_frame    (ahead_frame),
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
            .resend         (ctx_resend[c])
        );
      end

      gft_egr_share #(
          .CFG(CFG)
      ) u_share (
          .clk                (clk),
          .rst_n              (rst_n),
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
          .ctx_rd_ack         (ctx_rd_ack),
          .ctx_rd_data_valid  (ctx_rd_data_valid),
          .ctx_ref_dec_valid  (ctx_ref_dec_valid),
          .ctx_ref_dec_frame  (ctx_ref_dec_frame),
          .ctx_ref_dec_ready  (ctx_ref_dec_ready),
          .ft_rd_valid        (ft_rd_valid[e]),
          .ft_rd_frame        (ft_rd_frame[e]),
          .ft_rd_ready        (ft_rd_ready[e]),
          .ft_rd_rsp_valid    (ft_rd_rsp_valid[e]),
          .nx_rd_valid        (nx_rd_valid[e]),
          .nx_rd_cell         (nx_rd_cell[e]),
          .nx_rd_ready        (nx_rd_ready[e]),
          .nx_rd_rsp_valid    (nx_rd_rsp_valid[e]),
          .rd_valid           (rd_valid[e]),
          .rd_cell            (rd_cell[e]),
          .rd_beat            (rd_beat[e]),
          .rd_ack             (rd_ack[e]),
          .rd_data_valid      (rd_data_valid[e]),
          .ref_dec_valid      (ref_dec_egr_valid[e]),
          .ref_dec_frame      (ref_dec_egr_frame[e]),
          .ref_dec_ready      (ref_dec_egr_ready[e])
      );
    end else begin : g_one
      gft_pick_t one_resend;
      logic unused_pre_pick;

      // The scheduler offers no preemptable pick on this port
      assign sched_pre_pick_ready = 1'b0;
      assign unused_pre_pick = ^{sched_pre_pick_valid, sched_pre_pick};
      assign resend.pre = 1'b0;
      assign resend.pick = one_resend;

      gft_egr_reader #(
          .CFG      (CFG),
          .Port     (e),
          .KeepToEnd(e != CpuPort)
      ) u_reader (
          .clk            (clk),
          .rst_n          (rst_n),
          .port_cfg       (port_cfg[e]),
          .pick_valid     (pick_valid[e]),
          .pick_ready     (pick_ready[e]),
          .pick           (pick[e]),
          .ahead_valid    (ahead_valid),
          .ahead_frame    (ahead_frame),
          .ahead_ready    (ahead_ready),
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
          .out_valid      (egress_valid[e]),
          .out_ready      (egress_ready[e]),
          .out            (egress_word[e]),
          .out_edit       (egress_edit[e]),
          .out_len        (egress_len[e]),
          .ref_dec_valid  (ref_dec_egr_valid[e]),
          .ref_dec_frame  (ref_dec_egr_frame[e]),
          .ref_dec_ready  (ref_dec_egr_ready[e]),
          .done_valid     ((e != CpuPort) && port_exp_done[e%NumPorts]),
          .done_cut       ((e != CpuPort) && port_end_cut[e%NumPorts]),
          .resend_valid   (resend_valid),
          .resend_ready   (resend_ready),
          .resend         (one_resend)
      );
    end
  end

  // Transmit side of each port
  for (genvar p = 0; p < NumPorts; p++) begin : g_tx
    logic edit_valid;
    logic edit_ready;
    gft_word_t edit_word;
    gft_edit_t edit_info;
    logic [LenW-1:0] edit_len;
    logic mac_valid;
    logic mac_ready;
    gft_word_t mac_word;
    gft_edit_t mac_edit;
    logic [7:0] mac_delim;
    logic mac_abort;
    logic [LenW-1:0] unused_edit_len;
    logic ct_out_valid;
    logic ct_out_ready;
    gft_word_t ct_out_word;
    gft_edit_t ct_out_edit;
    logic [LenW-1:0] ct_out_len;
    logic ct_out_cut;

    // Cut-through copies join the stored stream ahead of the editor
    gft_ct_egress #(
        .CFG (CFG),
        .Port(p)
    ) u_ct_egress (
        .clk         (clk),
        .rst_n       (rst_n),
        .port_cfg    (port_cfg[p]),
        .dec_valid   (dec_valid),
        .dec         (dec),
        .line_valid  (ct_line_valid),
        .line_word   (ct_line_word),
        .line_slot   (ct_line_slot),
        .st_valid    (egress_valid[p]),
        .st_ready    (egress_ready[p]),
        .st_word     (egress_word[p]),
        .st_edit     (egress_edit[p]),
        .st_len      (egress_len[p]),
        .out_valid   (ct_out_valid),
        .out_ready   (ct_out_ready),
        .out         (ct_out_word),
        .out_edit    (ct_out_edit),
        .out_len     (ct_out_len),
        .out_cut     (ct_out_cut),
        .ct_good     (ct_good[p]),
        .ct_stomp    (ct_stomp[p]),
        .ct_truncated(ct_truncated[p]),
        .frer_valid  (ct_good_frer_valid[p]),
        .frer        (ct_good_frer[p])
    );

    gft_frame_editor #(
        .CFG (CFG),
        .Port(p)
    ) u_editor (
        .clk      (clk),
        .rst_n    (rst_n),
        .port_cfg (port_cfg[p]),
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
        .clear    (port_cfg[p].soft_reset),
        .in_valid (ct_out_valid && ct_out_ready && ct_out_word.sof),
        .in_ready (unused_source_room),
        .in_data  (egress_valid[p] && egress_ready[p]),
        .out_valid(source_valid),
        .out_ready(port_end_valid[p]),
        .out_data (from_store),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign port_exp_done[p] = port_end_valid[p] && source_valid && from_store;

    // Count each context's frames whole, ahead of the merge sublayer
    assign tx_tap_take[p]   = edit_valid && edit_ready;
    assign tx_tap_word[p]   = edit_word;
    assign tx_tap_tc[p]     = edit_info.tc;

    if (CFG.merge_mask[p]) begin : g_merge
      // The merge sublayer appends the FCS and the check values of fragments
      logic pre_valid;
      logic pre_ready;
      gft_word_t pre_word;
      gft_edit_t pre_info;
      logic [LenW-1:0] pre_len;
      logic [1:0] unused_cut;

      gft_frame_editor #(
          .CFG (CFG),
          .Port(p)
      ) u_pre_editor (
          .clk      (clk),
          .rst_n    (rst_n),
          .port_cfg (port_cfg[p]),
          .in_valid (pre_egress_valid[p]),
          .in_ready (pre_egress_ready[p]),
          .in       (pre_egress_word[p]),
          .in_edit  (pre_egress_edit[p]),
          .in_len   (pre_egress_len[p]),
          .in_cut   (1'b0),
          .out_valid(pre_valid),
          .out_ready(pre_ready),
          .out      (pre_word),
          .out_edit (pre_info),
          .out_len  (pre_len)
      );

      assign tx_tap_take[NumPorts+p] = pre_valid && pre_ready;
      assign tx_tap_word[NumPorts+p] = pre_word;
      assign tx_tap_tc[NumPorts+p] = pre_info.tc;

      gft_mms_tx #(
          .CFG(CFG)
      ) u_mms_tx (
          .clk            (clk),
          .rst_n          (rst_n),
          .now            (now),
          .port_cfg       (port_cfg[p]),
          .hold           (gate_status[p].hold),
          .abort          (port_abort[p]),
          .line_free_ns   (port_tx_free_ns[p]),
          .pre_until_ns   (port_pre_until_ns[p]),
          .exp_valid      (edit_valid),
          .exp_ready      (edit_ready),
          .exp            (edit_word),
          .exp_edit       (edit_info),
          .pre_valid      (pre_valid),
          .pre_ready      (pre_ready),
          .pre            (pre_word),
          .pre_edit       (pre_info),
          .pre_len        (pre_len),
          .out_valid      (mac_valid),
          .out_ready      (mac_ready),
          .out            (mac_word),
          .out_edit       (mac_edit),
          .out_delim      (mac_delim),
          .mac_abort      (mac_abort),
          .pre_active     (port_pre_active[p]),
          .pre_frag_end_ns(port_pre_frag_end_ns[p]),
          .pre_fin_ns     (port_pre_fin_ns[p]),
          .cut            (unused_cut),
          .hold_start     (mm_hold_ev[p]),
          .abandon        (mm_abandon_ev[p]),
          .pre_end_valid  (port_pre_end_valid[p]),
          .pre_end_cut    (port_pre_end_cut[p])
      );
    end else begin : g_whole
      assign mac_valid  = edit_valid;
      assign edit_ready = mac_ready;
      assign mac_word   = edit_word;
      assign mac_edit   = edit_info;
      assign mac_delim  = DelimExpress;
      logic unused_pre_abort;
      logic [31:0] unused_pre_until_ns;

      assign mac_abort = port_abort[p][0];
      assign unused_pre_abort = port_abort[p][1];
      assign unused_pre_until_ns = port_pre_until_ns[p];
      assign port_pre_active[p] = 1'b0;
      assign port_pre_frag_end_ns[p] = port_tx_free_ns[p];
      assign port_pre_fin_ns[p] = '0;
      assign port_pre_end_valid[p] = 1'b0;
      assign port_pre_end_cut[p] = 1'b0;
      assign mm_hold_ev[p] = 1'b0;
      assign mm_abandon_ev[p] = 1'b0;

      // No preemptable context on this port
      assign pre_egress_valid[p] = 1'b0;
      assign pre_egress_ready[p] = 1'b0;
      assign pre_egress_word[p] = '0;
      assign pre_egress_edit[p] = '0;
      assign pre_egress_len[p] = '0;
      assign tx_tap_take[NumPorts+p] = 1'b0;
      assign tx_tap_word[NumPorts+p] = '0;
      assign tx_tap_tc[NumPorts+p] = '0;

      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pre_egress;
      assign unused_pre_egress = ^{pre_egress_valid[p], pre_egress_word[p], pre_egress_edit[p],
                                   pre_egress_len[p]};
      /* verilator lint_on UNUSEDSIGNAL */
    end

    gft_mac_tx #(
        .CFG      (CFG),
        .AppendFcs(!CFG.merge_mask[p])
    ) u_mac_tx (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (now),
        .port_cfg     (port_cfg[p]),
        .in_valid     (mac_valid),
        .in_ready     (mac_ready),
        .in           (mac_word),
        .in_edit      (mac_edit),
        .in_delim     (mac_delim),
        .abort        (mac_abort),
        .withhold     (port_withhold[p]),
        .tx_data      (tx_data[p]),
        .tx_ctrl      (tx_ctrl[p]),
        .tx_valid     (tx_valid[p]),
        .ts_valid     (tx_ts_valid[p]),
        .ts           (tx_ts[p]),
        .tx_start     (port_tx_start[p]),
        .tx_withheld  (port_tx_withheld[p]),
        .tx_free_valid(port_tx_free_valid[p]),
        .tx_free_ns   (port_tx_free_ns[p]),
        .exp_end_valid(port_end_valid[p]),
        .exp_end_cut  (port_end_cut[p]),
        .cont_sent    (mm_frag_ev[p])
    );
  end

  // Extraction counts as the CPU's transmit
  assign tx_tap_take[CpuCtx] = xtr_valid && xtr_ready;
  assign tx_tap_word[CpuCtx] = xtr_word;
  assign tx_tap_tc[CpuCtx] = xtr_edit.tc;

  // Gate engine of each port, then the stream gate engine
  for (genvar g = 0; g < NumEngines; g++) begin : g_gate

    gft_gate_engine #(
        .CFG     (CFG),
        .NumGates((g == NumPorts) ? CFG.stream_gates : NumClasses)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .now             (now),
        .step            (step),
        .step_ready      (engine_step_ready[g]),
        .gcl_wr_valid    (gcl_wr_valid[g]),
        .gcl_wr_ready    (gcl_wr_ready[g]),
        .gcl_wr          (gcl_wr[g]),
        .gcl_rd_valid    (gcl_rd_valid[g]),
        .gcl_rd_idx      (gcl_rd_idx),
        .gcl_rd_rsp_valid(gcl_rd_rsp_valid[g]),
        .gcl_rd_entry    (gcl_rd_entry[g]),
        .swap_valid      (swap_valid[g]),
        .swap            (swap[g]),
        .status          (commit_status[g]),
        .gate            (gate_status[g])
    );
  end

  gft_gcl_commit #(
      .CFG       (CFG),
      .NumEngines(NumEngines)
  ) u_gcl_commit (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .step      (step),
      .req_valid (commit_valid),
      .req_ready (commit_ready),
      .req_engine(commit_engine),
      .req       (commit),
      .swap_valid(swap_valid),
      .swap      (swap)
  );

  // Timestamp FIFOs
  for (genvar p = 0; p < NumPorts; p++) begin : g_ts
    logic rx_push;
    gft_ts_entry_t rx_entry;

    // Take the express context's event first
    if (CFG.merge_mask[p]) begin : g_merge
      assign rx_push  = parser_ts_valid[p] || parser_ts_valid[NumPorts+p];
      assign rx_entry = parser_ts_valid[p] ? parser_ts[p] : parser_ts[NumPorts+p];
    end else begin : g_whole
      assign rx_push  = parser_ts_valid[p];
      assign rx_entry = parser_ts[p];
    end

    gft_ts_fifo #(
        .CFG(CFG)
    ) u_rx_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rx_push),
        .push      (rx_entry),
        .pop       (ts_pop[p][0]),
        .head      (ts_head[p][0]),
        .count     (ts_count[p][0]),
        .overflow  (ts_lost[p][0])
    );

    gft_ts_fifo #(
        .CFG(CFG)
    ) u_tx_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(tx_ts_valid[p]),
        .push      (tx_ts[p]),
        .pop       (ts_pop[p][1]),
        .head      (ts_head[p][1]),
        .count     (ts_count[p][1]),
        .overflow  (ts_lost[p][1])
    );
  end

  // Register access
  gft_apb_bridge u_apb_bridge (
      .clk      (clk),
      .rst_n    (rst_n),
      .pclk     (pclk),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .req_valid(reg_req_valid),
      .req      (reg_req),
      .rsp_valid(reg_rsp_valid),
      .rsp      (reg_rsp)
  );

  // Port state for the registers. A port in soft reset reads IN_RESET once
  // its writers are idle, no copy is queued for it or held by its reader,
  // and the cell manager has nothing left to free.
  for (genvar p = 0; p <= NumPorts; p++) begin : g_port_state
    localparam int unsigned ExpressCtx = (p == NumPorts) ? CpuCtx : p;
    localparam int unsigned PreemptCtx = (p == NumPorts) ? CpuCtx : NumPorts + p;
    localparam int unsigned CopyW = 3;

    logic [CopyW-1:0] reader_copies;
    logic reader_release;
    logic port_quiet;

    assign reader_release = ref_dec_egr_valid[p] && ref_dec_egr_ready[p];

    // Count the copies the reader has taken and not yet let go
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reader_copies <= '0;
      end else begin
        reader_copies <= reader_copies + CopyW'(deq_valid[p]) - CopyW'(reader_release);
      end
    end

    assign port_quiet = writer_idle[ExpressCtx] && writer_idle[PreemptCtx]
        && !queue_port_busy[p] && (reader_copies == '0) && !deq_valid[p] && !cells_releasing;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_in_reset[p] <= 1'b0;
      end else begin
        port_in_reset[p] <= port_cfg[p].soft_reset && port_quiet;
      end
    end

`ifndef SYNTHESIS
    reader_copies_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(reader_release && !deq_valid[p] && (reader_copies == '0)))
    else $error("gft_switch: port %0d reader released a copy it never took", p);
`endif
  end

  // Port counters, fed by taps on the context streams
  localparam int unsigned NumDropSources = NumCtx + NumEgr;

  logic [NumCtx-1:0] count_rx_valid;
  logic [NumCtx-1:0][LenW-1:0] count_rx_len;
  gft_rx_err_e count_rx_err[NumCtx];
  logic [NumCtx-1:0] count_tx_valid;
  logic [NumCtx-1:0][LenW-1:0] count_tx_len;
  logic [NumCtx-1:0] count_tx_good;
  logic [NumCtx-1:0] count_rx_bcast;
  logic [NumCtx-1:0] count_rx_mcast;
  logic [NumCtx-1:0] count_tx_bcast;
  logic [NumCtx-1:0] count_tx_mcast;
  logic [NumCtx-1:0][ClassW-1:0] count_tx_tc;
  logic [NumDropSources-1:0] count_drop_valid;
  gft_drop_ev_t count_drop[NumDropSources];

  // Statistics events of the transmit path and cut-through, per port
  gft_cnt_ev_t cnt_ev[NumPorts+1];

  for (genvar p = 0; p < NumPorts; p++) begin : g_cnt_ev
    always_comb begin
      cnt_ev[p] = '0;
      cnt_ev[p].mm_fragment = mm_frag_ev[p];
      cnt_ev[p].mm_hold = mm_hold_ev[p];
      cnt_ev[p].mm_abandon = mm_abandon_ev[p];
      cnt_ev[p].ct_sent = ct_good[p];
      cnt_ev[p].ct_stomped = ct_stomp[p];
      cnt_ev[p].ct_truncated = ct_truncated[p];
      cnt_ev[p].ct_stored = ct_stored[p];
    end
  end
  assign cnt_ev[NumPorts] = '0;

  for (genvar c = 0; c < NumCtx; c++) begin : g_count_ctx
    localparam int unsigned CountPort = gft_ctx_port(CFG, c);
    logic unused_rx_good;
    logic [ClassW-1:0] unused_rx_tc;
    gft_rx_err_e unused_tx_err;
    logic tx_clear;
    logic tx_sent_valid;
    logic tx_sent_cut;

    gft_rmon_tap #(
        .FcsBytes((c == CpuCtx) ? 0 : 4)
    ) u_rx_tap (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .take      (context_take[c]),
        .word      (context_word[c]),
        .tc        ('0),
        .sent_valid(1'b0),
        .sent_cut  (1'b0),
        .end_valid (count_rx_valid[c]),
        .end_len   (count_rx_len[c]),
        .end_err   (count_rx_err[c]),
        .end_good  (unused_rx_good),
        .end_bcast (count_rx_bcast[c]),
        .end_mcast (count_rx_mcast[c]),
        .end_tc    (unused_rx_tc)
    );

    // Count a port's frame at its end on the wire, so that a frame cut or
    // abandoned there is not counted
    if (c == CpuCtx) begin : g_cpu_sent
      assign tx_clear = 1'b0;
      assign tx_sent_valid = 1'b0;
      assign tx_sent_cut = 1'b0;
    end else if (c < NumPorts) begin : g_express_sent
      assign tx_clear = port_cfg[CountPort].soft_reset;
      assign tx_sent_valid = port_end_valid[CountPort];
      assign tx_sent_cut = port_end_cut[CountPort];
    end else begin : g_preempt_sent
      assign tx_clear = port_cfg[CountPort].soft_reset;
      assign tx_sent_valid = port_pre_end_valid[CountPort];
      assign tx_sent_cut = port_pre_end_cut[CountPort];
    end

    gft_rmon_tap #(
        .FcsBytes((c == CpuCtx) ? 0 : 4),
        .WaitSent(c != CpuCtx)
    ) u_tx_tap (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (tx_clear),
        .take      (tx_tap_take[c]),
        .word      (tx_tap_word[c]),
        .tc        (tx_tap_tc[c]),
        .sent_valid(tx_sent_valid),
        .sent_cut  (tx_sent_cut),
        .end_valid (count_tx_valid[c]),
        .end_len   (count_tx_len[c]),
        .end_err   (unused_tx_err),
        .end_good  (count_tx_good[c]),
        .end_bcast (count_tx_bcast[c]),
        .end_mcast (count_tx_mcast[c]),
        .end_tc    (count_tx_tc[c])
    );

    assign count_drop_valid[c] = writer_drop_valid[c];
    assign count_drop[c] = writer_drop[c];
  end

  for (genvar e = 0; e < NumEgr; e++) begin : g_count_egr
    assign count_drop_valid[NumCtx+e] = queue_drop_valid[e];
    assign count_drop[NumCtx+e] = queue_drop[e];
  end

  gft_rmon #(
      .CFG           (CFG),
      .NumDropSources(NumDropSources)
  ) u_rmon (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (count_rx_valid),
      .rx_len      (count_rx_len),
      .rx_err      (count_rx_err),
      .rx_bcast    (count_rx_bcast),
      .rx_mcast    (count_rx_mcast),
      .tx_valid    (count_tx_valid),
      .tx_len      (count_tx_len),
      .tx_good     (count_tx_good),
      .tx_bcast    (count_tx_bcast),
      .tx_mcast    (count_tx_mcast),
      .tx_tc       (count_tx_tc),
      .rx_size_ev  (rx_size_ev),
      .mm_rx_ev    (mm_rx_ev),
      .cnt_ev      (cnt_ev),
      .drop_valid  (count_drop_valid),
      .drop_ev     (count_drop),
      .rd_valid    (cnt_rd_valid),
      .rd_port     (cnt_rd_port),
      .rd_counter  (cnt_rd_counter),
      .rd_rsp_valid(cnt_rd_rsp_valid),
      .rd_data     (cnt_rd_data),
      .drop_seen   (drop_seen)
  );

  gft_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (reg_req_valid),
      .req             (reg_req),
      .rsp_valid       (reg_rsp_valid),
      .rsp             (reg_rsp),
      .sw_cfg          (sw_cfg),
      .port_cfg        (port_cfg),
      .tb_ctl          (tb_ctl),
      .now             (now),
      .step            (step),
      .slew_left       (slew_left),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .gcl_wr_valid    (gcl_wr_valid),
      .gcl_wr_ready    (gcl_wr_ready),
      .gcl_wr          (gcl_wr),
      .gcl_rd_valid    (gcl_rd_valid),
      .gcl_rd_idx      (gcl_rd_idx),
      .gcl_rd_rsp_valid(gcl_rd_rsp_valid),
      .gcl_rd_entry    (gcl_rd_entry),
      .commit_valid    (commit_valid),
      .commit_ready    (commit_ready),
      .commit_engine   (commit_engine),
      .commit          (commit),
      .commit_status   (commit_status),
      .gate_status     (gate_status),
      .port_in_reset   (port_in_reset),
      .cells_used      (cells_used),
      .free_cells      (free_cells),
      .learn_drops     (learn_drops),
      .ts_head         (ts_head),
      .ts_count        (ts_count),
      .ts_lost         (ts_lost),
      .ts_pop          (ts_pop),
      .cnt_rd_valid    (cnt_rd_valid),
      .cnt_rd_port     (cnt_rd_port),
      .cnt_rd_counter  (cnt_rd_counter),
      .cnt_rd_rsp_valid(cnt_rd_rsp_valid),
      .cnt_rd_data     (cnt_rd_data),
      .drop_seen       (drop_seen),
      .frer_latent     (frer_latent),
      .irq             (irq)
  );

endmodule
