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
  gft_now_t now_lead;
  gft_step_t step_lead;
  logic step_ready_q;
  gft_now_t now_cpu;
  gft_step_t step_cpu;
  gft_now_t now_fwd;
  gft_now_t now_frer;
  gft_now_t now_queue;
  gft_now_t now_stream_gate;
  gft_step_t step_stream_gate;
  gft_now_t now_commit;
  gft_step_t step_commit;
  gft_now_t now_regs;
  gft_step_t step_regs;
  gft_tb_ctl_t tb_ctl;
  logic [31:0] slew_left;
  logic [NumEngines-1:0] engine_step_ready;
  logic [NumEgr-1:0] sched_step_ready;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t port_cfg[NumPorts+1];
  gft_port_cfg_t [NumPorts:0] port_cfg_all;

  // Buffer admission and the queues also take the CPU port's configuration
  for (genvar p = 0; p <= NumPorts; p++) begin : g_port_cfg_all
    assign port_cfg_all[p] = port_cfg[p];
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
  logic dec_valid;
  gft_decision_t dec;
  logic [MaxClasses-1:0][NumPorts-1:0] ct_held[NumPorts];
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
  logic [NumCtx-1:0] spare_keep;
  logic [NumCtx-1:0] spare_take;
  logic [NumCtx-1:0] spare_ok;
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
  logic [5:0] spare_count;
  logic cells_releasing;
  logic [NumEgr-1:0] queue_port_busy;
  logic [NumCtx-1:0] writer_idle;
  gft_qhead_t [NumEgr-1:0][NumClasses-1:0] qhead;
  logic [NumEgr-1:0] deq_valid;
  logic [NumEgr-1:0][ClassW-1:0] deq_tc;
  logic [NumEgr-1:0] queue_drop_valid;
  gft_drop_ev_t [NumEgr-1:0] queue_drop;

  // Extraction stream from the CPU port's reader
  logic cpu_egress_valid;
  logic cpu_egress_ready;
  gft_word_t cpu_egress_word;
  gft_edit_t cpu_egress_edit;
  logic [LenW-1:0] cpu_egress_len;

  // Frame ends on the wire, per port and context
  logic [NumPorts-1:0] port_end_valid;
  logic [NumPorts-1:0] port_end_cut;
  logic [NumPorts-1:0] port_pre_end_valid;
  logic [NumPorts-1:0] port_pre_end_cut;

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
      .step_ready(step_ready_q),
      .now       (now_lead),
      .step      (step_lead),
      .slew_left (slew_left),
      .pps       (pps)
  );

  // Register the step readiness of every engine and scheduler before the
  // time base, as it gathers them from the whole die
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_ready_q <= 1'b0;
    end else begin
      step_ready_q <= &engine_step_ready && &sched_step_ready;
    end
  end

  // Register the time at the input of each shared unit, as each port slice
  // does at its own. The time base runs one cycle ahead to make up for it.
  gft_time_reg u_time_cpu (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_cpu)
  );

  gft_step_reg u_step_cpu (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step_lead),
      .step   (step_cpu)
  );

  gft_time_reg u_time_fwd (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_fwd)
  );

  gft_time_reg u_time_frer (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_frer)
  );

  gft_time_reg u_time_queue (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_queue)
  );

  gft_time_reg u_time_stream_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_stream_gate)
  );

  gft_step_reg u_step_stream_gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step_lead),
      .step   (step_stream_gate)
  );

  gft_time_reg u_time_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_commit)
  );

  gft_step_reg u_step_commit (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step_lead),
      .step   (step_commit)
  );

  gft_time_reg u_time_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .now_in(now_lead),
      .now   (now_regs)
  );

  gft_step_reg u_step_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .step_in(step_lead),
      .step   (step_regs)
  );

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
      .in_valid (cpu_egress_valid),
      .in_ready (cpu_egress_ready),
      .in       (cpu_egress_word),
      .in_edit  (cpu_egress_edit),
      .in_len   (cpu_egress_len),
      .in_cut   (1'b0),
      .out_valid(xtr_valid),
      .out_ready(xtr_ready),
      .out      (xtr_word),
      .out_edit (xtr_edit),
      .out_len  (xtr_len)
  );

  // CPU port
  logic cpu_sent_valid;
  gft_word_t cpu_sent;
  logic [ClassW-1:0] cpu_sent_tc;
  logic cpu_drop_valid;
  gft_drop_ev_t cpu_drop;
  logic [2*NumPorts-1:0] reader_drop_valid;
  gft_drop_ev_t [2*NumPorts-1:0] reader_drop;

  gft_cpu_port #(
      .CFG(CFG)
  ) u_cpu_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now_cpu),
      .port_cfg   (port_cfg[CpuPort]),
      .s_tdata    (s_tdata),
      .s_tkeep    (s_tkeep),
      .s_tlast    (s_tlast),
      .s_tvalid   (s_tvalid),
      .s_tready   (s_tready),
      .inj_valid  (context_valid[CpuCtx]),
      .inj_ready  (cpu_inj_ready),
      .inj        (context_word[CpuCtx]),
      .inj_meta   (cpu_inj_meta),
      .inj_stamp  (context_stamp[CpuCtx]),
      .xtr_valid  (xtr_valid),
      .xtr_ready  (xtr_ready),
      .xtr        (xtr_word),
      .xtr_edit   (xtr_edit),
      .xtr_len    (xtr_len),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .m_tvalid   (m_tvalid),
      .m_tready   (m_tready),
      .sent_valid (cpu_sent_valid),
      .sent       (cpu_sent),
      .sent_tc    (cpu_sent_tc),
      .drop_ev_valid(cpu_drop_valid),
      .drop_ev      (cpu_drop)
  );

  // Parser and buffer writer of the CPU context, whose words move on valid and ready
  logic cpu_take;
  logic cpu_parser_ts_valid;
  gft_ts_entry_t cpu_parser_ts;
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cpu_ts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpu_hdr_shed;

  assign cpu_take = context_valid[CpuCtx] && cpu_inj_ready;
  assign context_take[CpuCtx] = cpu_take;
  assign unused_cpu_ts = ^{cpu_parser_ts_valid, cpu_parser_ts};

  gft_parser #(
      .CFG(CFG),
      .Ctx(CpuCtx)
  ) u_cpu_parser (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpu_take),
      .in       (context_word[CpuCtx]),
      .in_stamp (context_stamp[CpuCtx]),
      .in_meta  (cpu_inj_meta),
      .hdr_valid(hdr_valid[CpuCtx]),
      .hdr_ready(hdr_ready[CpuCtx]),
      .hdr      (hdr[CpuCtx]),
      .hdr_shed (cpu_hdr_shed),
      .ts_valid (cpu_parser_ts_valid),
      .ts       (cpu_parser_ts)
  );

  gft_ing_writer #(
      .CFG(CFG),
      .Ctx(CpuCtx)
  ) u_cpu_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cpu_take),
      .in           (context_word[CpuCtx]),
      .in_stamp     (context_stamp[CpuCtx]),
      .in_ready     (cpu_inj_ready),
      .in_shed      (cpu_hdr_shed),
      .dec_valid    (dec_valid),
      .dec          (dec),
      /* verilator lint_off PINCONNECTEMPTY */
      .held_copies  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .now          (now_cpu),
      .port_cfg     (port_cfg[CpuPort]),
      .alloc_valid  (alloc_valid[CpuCtx]),
      .alloc_req    (alloc_req[CpuCtx]),
      .alloc_ready  (alloc_ready[CpuCtx]),
      .alloc_rsp    (alloc_rsp),
      .spare_keep   (spare_keep[CpuCtx]),
      .spare_take   (spare_take[CpuCtx]),
      .spare_ok     (spare_ok[CpuCtx]),
      .wr_valid     (wr_valid[CpuCtx]),
      .wr_cell      (wr_cell[CpuCtx]),
      .wr_beat      (wr_beat[CpuCtx]),
      .wr_data      (wr_data[CpuCtx]),
      .wr_ack       (wr_ack[CpuCtx]),
      .ft_valid     (ft_valid[CpuCtx]),
      .ft_wr        (ft_wr[CpuCtx]),
      .ft_ready     (ft_ready[CpuCtx]),
      .enq_valid    (enq_valid[CpuCtx]),
      .enq_req      (enq_req[CpuCtx]),
      .enq_ready    (enq_ready[CpuCtx]),
      .enq_rsp_valid(enq_rsp_valid),
      .enq_rsp      (enq_rsp),
      .end_valid    (end_valid[CpuCtx]),
      .end_msg      (end_msg[CpuCtx]),
      .end_ready    (end_ready[CpuCtx]),
      .end_urgent   (end_urgent[CpuCtx]),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .done_valid   (done_valid[CpuCtx]),
      .done_msg     (done_msg[CpuCtx]),
      .done_ready   (done_ready[CpuCtx]),
      .ref_dec_valid(ref_dec_ing_valid[CpuCtx]),
      .ref_dec_frame(ref_dec_ing_frame[CpuCtx]),
      .ref_dec_ready(ref_dec_ing_ready[CpuCtx]),
      .drop_ev_valid(writer_drop_valid[CpuCtx]),
      .drop_ev      (writer_drop[CpuCtx]),
      .charge_valid (charge_valid[CpuCtx]),
      .charge       (charge[CpuCtx]),
      .charge_ready (charge_ready[CpuCtx]),
      .idle         (writer_idle[CpuCtx])
  );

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
  logic [NumPorts-1:0] ct_drops_owed;
  logic [NumPorts-1:0] ct_drop_valid;
  gft_drop_ev_t [NumPorts-1:0] ct_drop;
  logic ct_frer_valid;
  logic ct_frer_ready;
  logic ct_frer_waiting_valid[NumPorts][gft_frer_pkg::FrerCutQueued];
  gft_ct_frer_t ct_frer_waiting[NumPorts][gft_frer_pkg::FrerCutQueued];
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
      .ct_frer      (ct_frer),
      .waiting_valid(ct_frer_waiting_valid),
      .waiting      (ct_frer_waiting)
  );

  assign ct_release = ct_good | ct_stomp;

  // Header pipeline
  gft_fwd_pipe #(
      .CFG(CFG)
  ) u_fwd_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now_fwd),
      .sw_cfg              (sw_cfg),
      .port_cfg            (port_cfg),
      .gate                (gate_status[0:NumPorts-1]),
      .cycle               (ct_cycle),
      .ct_sof_cycle        (ct_sof_cycle),
      .ct_line_delay       (ct_line_delay),
      .ct_state            (ct_state),
      .ct_held             (ct_held),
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
      .now          (now_frer),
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
      .cut_waiting_valid(ct_frer_waiting_valid),
      .cut_waiting  (ct_frer_waiting),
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
      .port_cfg         (port_cfg_all),
      .sw_cfg           (sw_cfg),
      .alloc_valid      (alloc_valid),
      .alloc_req        (alloc_req),
      .alloc_ready      (alloc_ready),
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
      .spare_count      (spare_count),
      .port_cells       (cells_used),
      .releasing        (cells_releasing)
  );

  // Egress queues
  gft_queue_mgr #(
      .CFG(CFG)
  ) u_queue_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_queue),
      .sw_cfg       (sw_cfg),
      .port_cfg     (port_cfg_all),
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

  // Scheduler and reader of the CPU port, which has no gates and no transmit MAC
  gft_qhead_t cpu_class_head[NumClasses];
  logic cpu_pick_valid;
  logic cpu_pick_ready;
  gft_pick_t cpu_pick;
  logic cpu_resend_valid;
  logic cpu_resend_ready;
  gft_resend_t cpu_resend;
  gft_pick_t cpu_one_resend;
  logic cpu_ahead_valid;
  logic [CellW-1:0] cpu_ahead_frame;
  logic cpu_ahead_ready;
  logic unused_cpu_pre_pick;
  logic cpu_pre_pick_valid;
  gft_pick_t cpu_pre_pick;
  logic cpu_pre_ahead_valid;
  logic [CellW-1:0] cpu_pre_ahead_frame;
  logic [1:0] unused_cpu_abort;
  logic unused_cpu_withhold;
  logic [NumClasses-1:0] cpu_resend_room;
  logic [NumClasses-1:0] cpu_resend_wait;
  logic [NumClasses-1:0] cpu_resend_again;
  logic [31:0] unused_cpu_pre_until_ns;
  logic [NumClasses-1:0] unused_cpu_pre_withhold;
  logic unused_cpu_exp_due;
  /* verilator lint_off UNUSEDSIGNAL */
  gft_ct_sched_t unused_cpu_ct_state;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < NumClasses; k++) begin : g_cpu_head
    assign cpu_class_head[k] = qhead[CpuPort][k];
  end

  assign unused_cpu_pre_pick = ^{cpu_pre_pick_valid, cpu_pre_pick, cpu_pre_ahead_valid,
                                 cpu_pre_ahead_frame};
  assign cpu_resend.pre = 1'b0;
  assign cpu_resend.pick = cpu_one_resend;

  gft_egr_sched #(
      .CFG (CFG),
      .Port(CpuPort)
  ) u_cpu_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .qhead          (cpu_class_head),
      .gate           ('0),
      .now            (now_cpu),
      .step           (step_cpu),
      .port_cfg       (port_cfg[CpuPort]),
      .tx_start       (1'b0),
      .tx_withheld    (1'b0),
      .tx_free_valid  (1'b0),
      .tx_free_ns     ('0),
      .pre_active     (1'b0),
      .pre_start      (1'b0),
      .pre_frag_end_ns('0),
      .pre_fin_ns     ('0),
      .pre_begin      (1'b0),
      .exp_due        (unused_cpu_exp_due),
      .resend_valid   (cpu_resend_valid),
      .resend_ready   (cpu_resend_ready),
      .resend         (cpu_resend),
      .resend_room    (cpu_resend_room),
      .resend_wait    (cpu_resend_wait),
      .resend_again   (cpu_resend_again),
      .deq_valid      (deq_valid[CpuPort]),
      .deq_tc         (deq_tc[CpuPort]),
      .pick_valid     (cpu_pick_valid),
      .pick_ready     (cpu_pick_ready),
      .pick           (cpu_pick),
      .ahead_valid    (cpu_ahead_valid),
      .ahead_frame    (cpu_ahead_frame),
      .ahead_ready    (cpu_ahead_ready),
      .pre_ahead_valid(cpu_pre_ahead_valid),
      .pre_ahead_frame(cpu_pre_ahead_frame),
      .pre_ahead_ready(1'b0),
      .pre_pick_valid (cpu_pre_pick_valid),
      .pre_pick_ready (1'b0),
      .pre_pick       (cpu_pre_pick),
      .abort          (unused_cpu_abort),
      .withhold       (unused_cpu_withhold),
      .pre_until_ns   (unused_cpu_pre_until_ns),
      .pre_withhold   (unused_cpu_pre_withhold),
      .step_ready     (sched_step_ready[CpuPort]),
      .ct_state       (unused_cpu_ct_state),
      .ct_hold        (1'b0),
      .ct_claim_valid (1'b0),
      .ct_claim       ('0),
      .ct_release     (1'b0)
  );

  gft_egr_reader #(
      .CFG      (CFG),
      .Port     (CpuPort),
      .KeepToEnd(1'b0)
  ) u_cpu_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_cfg       (port_cfg[CpuPort]),
      .pick_valid     (cpu_pick_valid),
      .pick_ready     (cpu_pick_ready),
      .pick           (cpu_pick),
      .ahead_valid    (cpu_ahead_valid),
      .ahead_frame    (cpu_ahead_frame),
      .ahead_ready    (cpu_ahead_ready),
      .ft_rd_valid    (ft_rd_valid[CpuPort]),
      .ft_rd_frame    (ft_rd_frame[CpuPort]),
      .ft_rd_ready    (ft_rd_ready[CpuPort]),
      .ft_rd_rsp_valid(ft_rd_rsp_valid[CpuPort]),
      .ft_rd_row      (ft_rd_row),
      .nx_rd_valid    (nx_rd_valid[CpuPort]),
      .nx_rd_cell     (nx_rd_cell[CpuPort]),
      .nx_rd_ready    (nx_rd_ready[CpuPort]),
      .nx_rd_rsp_valid(nx_rd_rsp_valid[CpuPort]),
      .nx_rd_next     (nx_rd_next),
      .rd_valid       (rd_valid[CpuPort]),
      .rd_cell        (rd_cell[CpuPort]),
      .rd_beat        (rd_beat[CpuPort]),
      .rd_ack         (rd_ack[CpuPort]),
      .rd_data_valid  (rd_data_valid[CpuPort]),
      .rd_data        (rd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_lead        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid      (cpu_egress_valid),
      .out_ready      (cpu_egress_ready),
      .out            (cpu_egress_word),
      .out_edit       (cpu_egress_edit),
      .out_len        (cpu_egress_len),
      .ref_dec_valid  (ref_dec_egr_valid[CpuPort]),
      .ref_dec_frame  (ref_dec_egr_frame[CpuPort]),
      .ref_dec_ready  (ref_dec_egr_ready[CpuPort]),
      .done_valid     (1'b0),
      .done_cut       (1'b0),
      .resend_valid   (cpu_resend_valid),
      .resend_ready   (cpu_resend_ready),
      .resend         (cpu_one_resend),
      .resend_free    (cpu_resend_room),
      .resend_classes (cpu_resend_wait),
      .again_classes  (cpu_resend_again),
      .start_valid    (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      // The CPU port counts its own soft reset drops
      .drop_ev_valid  (),
      .drop_ev        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Port slices
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // Context signals of the slice, index 0 express and 1 preemptable
    logic slice_context_valid[2];
    gft_word_t slice_context_word[2];
    gft_ptp_time_t slice_context_stamp[2];
    logic [1:0] slice_context_take;
    logic slice_hdr_valid[2];
    logic slice_hdr_ready[2];
    gft_hdr_t slice_hdr[2];
    logic [1:0] slice_alloc_valid;
    gft_alloc_req_t [1:0] slice_alloc_req;
    logic [1:0] slice_alloc_ready;
    logic [1:0] slice_spare_keep;
    logic [1:0] slice_spare_take;
    logic [1:0] slice_spare_ok;
    logic [1:0] slice_wr_valid;
    logic [1:0][CellW-1:0] slice_wr_cell;
    logic [1:0][BeatW-1:0] slice_wr_beat;
    logic [1:0][BeatBits-1:0] slice_wr_data;
    logic [1:0] slice_wr_ack;
    logic [1:0] slice_ft_valid;
    gft_ft_write_t [1:0] slice_ft_wr;
    logic [1:0] slice_ft_ready;
    logic [1:0] slice_enq_valid;
    gft_enq_req_t [1:0] slice_enq_req;
    logic [1:0] slice_enq_ready;
    logic slice_end_valid[2];
    logic slice_end_ready[2];
    gft_frer_end_t slice_end_msg[2];
    logic slice_end_urgent[2];
    logic slice_done_valid[2];
    logic slice_done_ready[2];
    gft_frer_done_t slice_done_msg[2];
    logic [1:0] slice_ref_dec_valid;
    logic [1:0][CellW-1:0] slice_ref_dec_frame;
    logic [1:0] slice_ref_dec_ready;
    logic [1:0] slice_drop_valid;
    gft_drop_ev_t [1:0] slice_drop;
    logic [1:0] slice_reader_drop_valid;
    gft_drop_ev_t [1:0] slice_reader_drop;
    logic [1:0] slice_charge_valid;
    logic [1:0] slice_charge_ready;
    gft_meter_charge_t [1:0] slice_charge;
    logic [1:0] slice_writer_idle;
    logic slice_tap_take[2];
    gft_word_t slice_tap_word[2];
    logic [ClassW-1:0] slice_tap_tc[2];

    gft_port_slice #(
        .CFG (CFG),
        .Port(p)
    ) u_slice (
        .clk               (clk),
        .rst_n             (rst_n),
        .now               (now_lead),
        .step              (step_lead),
        .port_cfg          (port_cfg[p]),
        .rx_data           (rx_data[p]),
        .rx_ctrl           (rx_ctrl[p]),
        .rx_valid          (rx_valid[p]),
        .tx_data           (tx_data[p]),
        .tx_ctrl           (tx_ctrl[p]),
        .tx_valid          (tx_valid[p]),
        .context_valid     (slice_context_valid),
        .context_word      (slice_context_word),
        .context_stamp     (slice_context_stamp),
        .context_take      (slice_context_take),
        .rx_size_ev        (rx_size_ev[p]),
        .mm_rx_ev          (mm_rx_ev[p]),
        .hdr_valid         (slice_hdr_valid),
        .hdr_ready         (slice_hdr_ready),
        .hdr               (slice_hdr),
        .dec_valid         (dec_valid),
        .dec               (dec),
        .ct_held           (ct_held[p]),
        .alloc_valid       (slice_alloc_valid),
        .alloc_req         (slice_alloc_req),
        .alloc_ready       (slice_alloc_ready),
        .alloc_rsp         (alloc_rsp),
        .spare_keep        (slice_spare_keep),
        .spare_take        (slice_spare_take),
        .spare_ok          (slice_spare_ok),
        .wr_valid          (slice_wr_valid),
        .wr_cell           (slice_wr_cell),
        .wr_beat           (slice_wr_beat),
        .wr_data           (slice_wr_data),
        .wr_ack            (slice_wr_ack),
        .ft_valid          (slice_ft_valid),
        .ft_wr             (slice_ft_wr),
        .ft_ready          (slice_ft_ready),
        .enq_valid         (slice_enq_valid),
        .enq_req           (slice_enq_req),
        .enq_ready         (slice_enq_ready),
        .enq_rsp_valid     (enq_rsp_valid),
        .enq_rsp           (enq_rsp),
        .end_valid         (slice_end_valid),
        .end_ready         (slice_end_ready),
        .end_msg           (slice_end_msg),
        .end_urgent        (slice_end_urgent),
        .verdict_valid     (verdict_valid),
        .verdict           (verdict),
        .done_valid        (slice_done_valid),
        .done_ready        (slice_done_ready),
        .done_msg          (slice_done_msg),
        .ref_dec_ing_valid (slice_ref_dec_valid),
        .ref_dec_ing_frame (slice_ref_dec_frame),
        .ref_dec_ing_ready (slice_ref_dec_ready),
        .writer_drop_valid (slice_drop_valid),
        .writer_drop       (slice_drop),
        .reader_drop_valid (slice_reader_drop_valid),
        .reader_drop       (slice_reader_drop),
        .charge_valid      (slice_charge_valid),
        .charge_ready      (slice_charge_ready),
        .charge            (slice_charge),
        .writer_idle       (slice_writer_idle),
        .qhead             (qhead[p]),
        .deq_valid         (deq_valid[p]),
        .deq_tc            (deq_tc[p]),
        .sched_step_ready  (sched_step_ready[p]),
        .ft_rd_valid       (ft_rd_valid[p]),
        .ft_rd_frame       (ft_rd_frame[p]),
        .ft_rd_ready       (ft_rd_ready[p]),
        .ft_rd_rsp_valid   (ft_rd_rsp_valid[p]),
        .ft_rd_row         (ft_rd_row),
        .nx_rd_valid       (nx_rd_valid[p]),
        .nx_rd_cell        (nx_rd_cell[p]),
        .nx_rd_ready       (nx_rd_ready[p]),
        .nx_rd_rsp_valid   (nx_rd_rsp_valid[p]),
        .nx_rd_next        (nx_rd_next),
        .rd_valid          (rd_valid[p]),
        .rd_cell           (rd_cell[p]),
        .rd_beat           (rd_beat[p]),
        .rd_ack            (rd_ack[p]),
        .rd_data           (rd_data),
        .rd_data_valid     (rd_data_valid[p]),
        .ref_dec_egr_valid (ref_dec_egr_valid[p]),
        .ref_dec_egr_frame (ref_dec_egr_frame[p]),
        .ref_dec_egr_ready (ref_dec_egr_ready[p]),
        .ct_state          (ct_state[p]),
        .ct_hold           (ct_hold[p]),
        .ct_claim_valid    (ct_claim_valid[p]),
        .ct_claim          (ct_claim[p]),
        .ct_release        (ct_release[p]),
        .ct_line_valid     (ct_line_valid),
        .ct_line_word      (ct_line_word),
        .ct_line_slot      (ct_line_slot),
        .ct_good           (ct_good[p]),
        .ct_stomp          (ct_stomp[p]),
        .ct_truncated      (ct_truncated[p]),
        .ct_good_frer_valid(ct_good_frer_valid[p]),
        .ct_good_frer      (ct_good_frer[p]),
        .ct_drops_owed     (ct_drops_owed[p]),
        .ct_drop_valid     (ct_drop_valid[p]),
        .ct_drop           (ct_drop[p]),
        .tx_tap_take       (slice_tap_take),
        .tx_tap_word       (slice_tap_word),
        .tx_tap_tc         (slice_tap_tc),
        .port_end_valid    (port_end_valid[p]),
        .port_end_cut      (port_end_cut[p]),
        .port_pre_end_valid(port_pre_end_valid[p]),
        .port_pre_end_cut  (port_pre_end_cut[p]),
        .mm_frag_ev        (mm_frag_ev[p]),
        .mm_hold_ev        (mm_hold_ev[p]),
        .mm_abandon_ev     (mm_abandon_ev[p]),
        .gcl_wr_valid      (gcl_wr_valid[p]),
        .gcl_wr_ready      (gcl_wr_ready[p]),
        .gcl_wr            (gcl_wr[p]),
        .gcl_rd_valid      (gcl_rd_valid[p]),
        .gcl_rd_idx        (gcl_rd_idx),
        .gcl_rd_rsp_valid  (gcl_rd_rsp_valid[p]),
        .gcl_rd_entry      (gcl_rd_entry[p]),
        .swap_valid        (swap_valid[p]),
        .swap              (swap[p]),
        .commit_status     (commit_status[p]),
        .gate_status       (gate_status[p]),
        .engine_step_ready (engine_step_ready[p]),
        .ts_head           (ts_head[p]),
        .ts_count          (ts_count[p]),
        .ts_lost           (ts_lost[p]),
        .ts_pop            (ts_pop[p]),
        .ts_clear          (port_in_reset[p])
    );

    // Join the slice's two contexts to the switch's context arrays
    for (genvar k = 0; k < 2; k++) begin : g_join
      localparam int unsigned Ctx = k * NumPorts + p;

      assign context_valid[Ctx] = slice_context_valid[k];
      assign context_word[Ctx] = slice_context_word[k];
      assign context_stamp[Ctx] = slice_context_stamp[k];
      assign context_take[Ctx] = slice_context_take[k];
      assign hdr_valid[Ctx] = slice_hdr_valid[k];
      assign slice_hdr_ready[k] = hdr_ready[Ctx];
      assign hdr[Ctx] = slice_hdr[k];
      assign alloc_valid[Ctx] = slice_alloc_valid[k];
      assign alloc_req[Ctx] = slice_alloc_req[k];
      assign slice_alloc_ready[k] = alloc_ready[Ctx];
      assign spare_keep[Ctx] = slice_spare_keep[k];
      assign spare_take[Ctx] = slice_spare_take[k];
      assign slice_spare_ok[k] = spare_ok[Ctx];
      assign wr_valid[Ctx] = slice_wr_valid[k];
      assign wr_cell[Ctx] = slice_wr_cell[k];
      assign wr_beat[Ctx] = slice_wr_beat[k];
      assign wr_data[Ctx] = slice_wr_data[k];
      assign slice_wr_ack[k] = wr_ack[Ctx];
      assign ft_valid[Ctx] = slice_ft_valid[k];
      assign ft_wr[Ctx] = slice_ft_wr[k];
      assign slice_ft_ready[k] = ft_ready[Ctx];
      assign enq_valid[Ctx] = slice_enq_valid[k];
      assign enq_req[Ctx] = slice_enq_req[k];
      assign slice_enq_ready[k] = enq_ready[Ctx];
      assign end_valid[Ctx] = slice_end_valid[k];
      assign slice_end_ready[k] = end_ready[Ctx];
      assign end_msg[Ctx] = slice_end_msg[k];
      assign end_urgent[Ctx] = slice_end_urgent[k];
      assign done_valid[Ctx] = slice_done_valid[k];
      assign slice_done_ready[k] = done_ready[Ctx];
      assign done_msg[Ctx] = slice_done_msg[k];
      assign ref_dec_ing_valid[Ctx] = slice_ref_dec_valid[k];
      assign ref_dec_ing_frame[Ctx] = slice_ref_dec_frame[k];
      assign slice_ref_dec_ready[k] = ref_dec_ing_ready[Ctx];
      assign writer_drop_valid[Ctx] = slice_drop_valid[k];
      assign writer_drop[Ctx] = slice_drop[k];
      assign reader_drop_valid[2*p+k] = slice_reader_drop_valid[k];
      assign reader_drop[2*p+k] = slice_reader_drop[k];
      assign charge_valid[Ctx] = slice_charge_valid[k];
      assign slice_charge_ready[k] = charge_ready[Ctx];
      assign charge[Ctx] = slice_charge[k];
      assign writer_idle[Ctx] = slice_writer_idle[k];
      assign tx_tap_take[Ctx] = slice_tap_take[k];
      assign tx_tap_word[Ctx] = slice_tap_word[k];
      assign tx_tap_tc[Ctx] = slice_tap_tc[k];
    end
  end
  // Extraction counts as the CPU's transmit, at m_* so that a packet cut by
  // a soft reset is not counted
  assign tx_tap_take[CpuCtx] = cpu_sent_valid;
  assign tx_tap_word[CpuCtx] = cpu_sent;
  assign tx_tap_tc[CpuCtx] = cpu_sent_tc;

  // Stream gate engine
  gft_gate_engine #(
      .CFG     (CFG),
      .NumGates(CFG.stream_gates)
  ) u_stream_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now_stream_gate),
      .step            (step_stream_gate),
      .step_ready      (engine_step_ready[NumPorts]),
      .gcl_wr_valid    (gcl_wr_valid[NumPorts]),
      .gcl_wr_ready    (gcl_wr_ready[NumPorts]),
      .gcl_wr          (gcl_wr[NumPorts]),
      .gcl_rd_valid    (gcl_rd_valid[NumPorts]),
      .gcl_rd_idx      (gcl_rd_idx),
      .gcl_rd_rsp_valid(gcl_rd_rsp_valid[NumPorts]),
      .gcl_rd_entry    (gcl_rd_entry[NumPorts]),
      .swap_valid      (swap_valid[NumPorts]),
      .swap            (swap[NumPorts]),
      .status          (commit_status[NumPorts]),
      .gate            (gate_status[NumPorts])
  );
  gft_gcl_commit #(
      .CFG       (CFG),
      .NumEngines(NumEngines)
  ) u_gcl_commit (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now_commit),
      .step      (step_commit),
      .req_valid (commit_valid),
      .req_ready (commit_ready),
      .req_engine(commit_engine),
      .req       (commit),
      .swap_valid(swap_valid),
      .swap      (swap)
  );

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
    // Each reader keeps up to seven copies, and the scheduler holds up to
    // one resend a class besides
    localparam int unsigned CopyW = 5;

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

    // Wait for the drops of the port's cut-through copies to be counted
    logic ct_quiet;
    if (p < NumPorts) begin : g_ct_quiet
      assign ct_quiet = !ct_drops_owed[p];
    end else begin : g_cpu_quiet
      assign ct_quiet = 1'b1;
    end

    assign port_quiet = writer_idle[ExpressCtx] && writer_idle[PreemptCtx]
        && !queue_port_busy[p] && (reader_copies == '0) && !deq_valid[p] && !cells_releasing
        && ct_quiet;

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
  localparam int unsigned NumDropSources = NumCtx + NumEgr + 1 + 3 * NumPorts;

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

  // Count the frames the CPU port drops in soft reset
  assign count_drop_valid[NumCtx+NumEgr] = cpu_drop_valid;
  assign count_drop[NumCtx+NumEgr] = cpu_drop;

  // Count the copies that the port readers drop in soft reset
  for (genvar r = 0; r < 2 * NumPorts; r++) begin : g_count_reader
    assign count_drop_valid[NumCtx+NumEgr+1+r] = reader_drop_valid[r];
    assign count_drop[NumCtx+NumEgr+1+r] = reader_drop[r];
  end

  // Count the cut-through copies that a soft reset drops before their Start
  for (genvar p = 0; p < NumPorts; p++) begin : g_count_ct
    assign count_drop_valid[NumCtx+NumEgr+1+2*NumPorts+p] = ct_drop_valid[p];
    assign count_drop[NumCtx+NumEgr+1+2*NumPorts+p] = ct_drop[p];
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
      .now             (now_regs),
      .step            (step_regs),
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
      .spare_cells     (spare_count),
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
