// Register block

module gft_regs
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type req_t = gft_reg_req_t,
    parameter type rsp_t = gft_reg_rsp_t,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    parameter type gcl_write_t = gft_gcl_write_t,
    parameter type commit_t = gft_commit_t,
    parameter type commit_status_t = gft_commit_status_t,
    parameter type gate_status_t = gft_gate_status_t,
    parameter type ts_entry_t = gft_ts_entry_t,
    localparam int unsigned NumPorts = CFG.num_ports,
    localparam int unsigned NumEngines = CFG.num_ports + 1,
    localparam int unsigned NumTables = 5,
    localparam int unsigned TsCountW = $clog2(CFG.ts_fifo_depth + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Register access
    input  logic                                     req_valid,
    input  req_t                                     req,
    output logic                                     rsp_valid,
    output rsp_t                                     rsp,
    // Configuration
    output gft_sw_cfg_t                              sw_cfg,
    output gft_port_cfg_t                            port_cfg        [NumPorts+1],
    output gft_tb_ctl_t                              tb_ctl,
    // Time base state, of which only the PTP time and the step's apply are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_now_t                                 now,
    input  gft_step_t                                step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [          31:0]          slew_left,
    // Table commands
    output logic           [ NumTables-1:0]          tbl_req_valid,
    input  logic           [ NumTables-1:0]          tbl_req_ready,
    output tbl_req_t                                 tbl_req         [ NumTables],
    input  logic           [ NumTables-1:0]          tbl_rsp_valid,
    input  tbl_rsp_t                                 tbl_rsp         [ NumTables],
    // Gate control lists and commits
    output logic           [NumEngines-1:0]          gcl_wr_valid,
    input  logic           [NumEngines-1:0]          gcl_wr_ready,
    output gcl_write_t                               gcl_wr          [NumEngines],
    output logic           [NumEngines-1:0]          gcl_rd_valid,
    output logic           [   GclIdxW-1:0]          gcl_rd_idx,
    input  logic           [NumEngines-1:0]          gcl_rd_rsp_valid,
    input  gft_gcl_entry_t                           gcl_rd_entry    [NumEngines],
    output logic                                     commit_valid,
    input  logic                                     commit_ready,
    output logic           [     PortW-1:0]          commit_engine,
    output commit_t                                  commit,
    input  commit_status_t                           commit_status   [NumEngines],
    input  gate_status_t                             gate_status     [NumEngines],
    // Port state
    input  logic           [    NumPorts:0]          port_in_reset,
    input  logic           [    NumPorts:0][CellW:0] cells_used,
    input  logic           [       CellW:0]          free_cells,
    input  logic           [           5:0]          spare_cells,
    input  logic           [          31:0]          learn_drops,
    // Timestamp FIFOs, index 0 receive and 1 transmit
    input  ts_entry_t                                ts_head         [  NumPorts][2],
    input  logic           [  TsCountW-1:0]          ts_count        [  NumPorts][2],
    input  logic           [  NumPorts-1:0][    1:0] ts_lost,
    output logic           [  NumPorts-1:0][    1:0] ts_pop,
    // Counters
    output logic                                     cnt_rd_valid,
    output logic           [     PortW-1:0]          cnt_rd_port,
    output logic           [ CntSelW-1:0]          cnt_rd_counter,
    input  logic                                     cnt_rd_rsp_valid,
    input  logic           [          63:0]          cnt_rd_data,
    input  logic           [    NumPorts:0]          drop_seen,
    input  logic                                     frer_latent,
    output logic                                     irq
);

  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned NumCells = gft_num_cells(CFG);
  localparam logic [CellW:0] ResetReserve = (CellW + 1)'(32);
  localparam logic [CellW:0] ResetShared = (CellW + 1)'(NumCells - 32 * NumClasses);
  localparam logic [39:0] ResetIncr = 40'h0C_8000_0000;
  localparam int unsigned NsPerSecond = 1_000_000_000;

  // Address ranges
  localparam logic [15:0] GclWindowBase = 16'h0200;
  localparam logic [15:0] GclEngineEnd = 16'(32'h0400 + 32'h40 * NumEngines);
  localparam logic [15:0] PortBase = 16'h1000;
  localparam logic [15:0] PortEnd = 16'(32'h1000 + 32'h200 * (NumPorts + 1));
  localparam logic [15:0] StatBase = 16'h8000;
  localparam logic [15:0] StatEnd = 16'(32'h8000 + 32'h200 * (NumPorts + 1));

  // Local registers
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrBuild0 = 16'h0008;
  localparam logic [15:0] AddrBuild1 = 16'h000c;
  localparam logic [15:0] AddrBuild2 = 16'h0010;
  localparam logic [15:0] AddrBuild3 = 16'h0014;
  localparam logic [15:0] AddrScratch = 16'h0018;
  localparam logic [15:0] AddrSwTick = 16'h0040;
  localparam logic [15:0] AddrSwResidence = 16'h0044;
  localparam logic [15:0] AddrSwCells = 16'h0048;
  localparam logic [15:0] AddrSwQueue = 16'h004c;
  localparam logic [15:0] AddrSwFwd = 16'h0050;
  localparam logic [15:0] AddrSwFreeCells = 16'h0060;
  localparam logic [15:0] AddrSwLearnDrops = 16'h0064;
  localparam logic [15:0] AddrSwSpareCells = 16'h0068;
  localparam logic [15:0] AddrTbIncrFrac = 16'h0080;
  localparam logic [15:0] AddrTbIncrNs = 16'h0084;
  localparam logic [15:0] AddrTbStepLo = 16'h0088;
  localparam logic [15:0] AddrTbStepHi = 16'h008c;
  localparam logic [15:0] AddrTbLoadSecLo = 16'h0090;
  localparam logic [15:0] AddrTbLoadSecHi = 16'h0094;
  localparam logic [15:0] AddrTbLoadNs = 16'h0098;
  localparam logic [15:0] AddrTbSlew = 16'h009c;
  localparam logic [15:0] AddrTbCtrl = 16'h00a0;
  localparam logic [15:0] AddrTbStatus = 16'h00a4;
  localparam logic [15:0] AddrTbTimeNs = 16'h00a8;
  localparam logic [15:0] AddrTbTimeSecLo = 16'h00ac;
  localparam logic [15:0] AddrTbTimeSecHi = 16'h00b0;
  localparam logic [15:0] AddrIrqStatus = 16'h00c0;
  localparam logic [15:0] AddrIrqEnable = 16'h00c4;
  localparam logic [15:0] AddrIrqSwap = 16'h00c8;
  localparam logic [15:0] AddrIrqSwapEnable = 16'h00cc;
  localparam logic [15:0] AddrIrqTs = 16'h00d0;
  localparam logic [15:0] AddrIrqTsEnable = 16'h00d4;
  localparam logic [15:0] AddrIrqDrop = 16'h00d8;
  localparam logic [15:0] AddrIrqDropEnable = 16'h00dc;
  localparam logic [15:0] AddrTblCmd = 16'h0100;
  localparam logic [15:0] AddrTblStatus = 16'h0104;
  localparam logic [15:0] AddrTblData0 = 16'h0110;
  localparam logic [15:0] AddrTblData5 = 16'h0124;

  // Build constants
  localparam logic [31:0] IdValue = 32'h4746_5453;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [31:0] Build0Value = {
    9'd0, 7'(CFG.frer_history), 4'd0, 4'(CFG.num_classes), 3'd0, 5'(CFG.num_ports)
  };
  localparam logic [31:0] Build1Value = {7'd0, 9'(CFG.num_streams), 5'd0, 11'(CFG.gcl_depth)};
  localparam logic [31:0] Build2Value = {5'd0, 11'(NumCells), CFG.merge_mask};
  localparam logic [31:0] Build3Value = {
    3'd0, 5'(CFG.stream_rules), 4'd0, 4'(CFG.fdb_ways), 3'd0, 13'(CFG.fdb_entries)
  };

  // Interrupt sources: table done, step done, swaps, drops, timestamps
  localparam int unsigned SrcLatent = 2;
  localparam int unsigned SrcSwap = 3;
  localparam int unsigned SrcDrop = SrcSwap + NumEngines;
  localparam int unsigned SrcTsRx = SrcDrop + NumPorts + 1;
  localparam int unsigned SrcTsTx = SrcTsRx + NumPorts;
  localparam int unsigned NumSources = SrcTsTx + NumPorts;
  localparam logic [NumSources-1:0] LevelMask = {{(2 * NumPorts) {1'b1}}, {SrcTsRx{1'b0}}};

  // Table select and allowed operations, by gft_tbl_op_e value
  localparam logic [7:0][7:0] TblOps = {
    8'b0000_0000,
    8'b0000_0000,
    8'b0000_0000,
    8'b0000_0011,  // FRER: read, write
    8'b0000_0011,  // stream filter: read, write
    8'b0000_1111,  // stream: read, write, add, delete
    8'b0000_0011,  // VLAN: read, write
    8'b0001_1101  // FDB: read, add, delete, flush
  };

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Request stage
  logic stage_valid;
  req_t req_q;
  logic [31:0] wmask;
  logic [31:0] wbits;
  logic full_write;
  logic to_gcl;
  logic to_port;
  logic local_hit;
  logic local_access;
  logic local_err;
  logic [31:0] local_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      req_q <= req;
    end
  end

  assign wmask = byte_mask(req_q.strb);
  assign wbits = req_q.wdata & wmask;
  assign full_write = (req_q.strb == 4'b1111);

  assign to_gcl = (req_q.addr >= GclWindowBase && req_q.addr < GclEngineEnd);
  assign to_port = (req_q.addr >= PortBase && req_q.addr < PortEnd) ||
      (req_q.addr >= StatBase && req_q.addr < StatEnd);

  // Sub-blocks
  logic gcl_req_valid;
  logic gcl_rsp_valid;
  rsp_t gcl_rsp;
  logic port_req_valid;
  logic port_rsp_valid;
  rsp_t port_rsp;
  logic [NumEngines-1:0] swap_event;

  assign gcl_req_valid  = stage_valid && to_gcl && (req_q.addr[1:0] == 2'b00);
  assign port_req_valid = stage_valid && to_port && (req_q.addr[1:0] == 2'b00);

  gft_regs_gcl #(
      .CFG            (CFG),
      .req_t          (req_t),
      .rsp_t          (rsp_t),
      .gcl_write_t    (gcl_write_t),
      .commit_t       (commit_t),
      .commit_status_t(commit_status_t),
      .gate_status_t  (gate_status_t)
  ) u_gcl (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (gcl_req_valid),
      .req          (req_q),
      .rsp_valid    (gcl_rsp_valid),
      .rsp          (gcl_rsp),
      .gcl_wr_valid (gcl_wr_valid),
      .gcl_wr_ready (gcl_wr_ready),
      .gcl_wr       (gcl_wr),
      .gcl_rd_valid (gcl_rd_valid),
      .gcl_rd_idx   (gcl_rd_idx),
      .gcl_rd_rsp_valid(gcl_rd_rsp_valid),
      .gcl_rd_entry (gcl_rd_entry),
      .commit_valid (commit_valid),
      .commit_ready (commit_ready),
      .commit_engine(commit_engine),
      .commit       (commit),
      .commit_status(commit_status),
      .gate_status  (gate_status),
      .swap_event   (swap_event)
  );

  gft_regs_port #(
      .CFG       (CFG),
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .ts_entry_t(ts_entry_t)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (port_req_valid),
      .req             (req_q),
      .rsp_valid       (port_rsp_valid),
      .rsp             (port_rsp),
      .port_cfg        (port_cfg),
      .port_in_reset   (port_in_reset),
      .cells_used      (cells_used),
      .ts_head         (ts_head),
      .ts_count        (ts_count),
      .ts_lost         (ts_lost),
      .ts_pop          (ts_pop),
      .cnt_rd_valid    (cnt_rd_valid),
      .cnt_rd_port     (cnt_rd_port),
      .cnt_rd_counter  (cnt_rd_counter),
      .cnt_rd_rsp_valid(cnt_rd_rsp_valid),
      .cnt_rd_data     (cnt_rd_data)
  );

  // Switch configuration
  logic [31:0] scratch;
  logic [15:0] tick_div;
  logic [15:0] age_period;
  logic [TickW-1:0] max_residence;
  logic [CellW:0] class_reserve;
  logic [CellW:0] shared_limit;
  logic [7:0] queue_limit;
  logic [7:0] ct_mask;
  logic [7:0] ct_delay;
  logic learn_en;

  // Time base
  logic [31:0] incr_frac_stage;
  logic [39:0] incr;
  logic [63:0] step_ns;
  logic [47:0] load_sec;
  logic [29:0] load_ns;
  logic [31:0] slew_ns;
  logic step_busy;
  logic step_req;
  logic load_req;
  logic slew_req;
  logic [47:0] time_sec_latch;

  // Interrupts
  logic [NumSources-1:0] irq_src;
  logic [NumSources-1:0] irq_status;
  logic [NumSources-1:0] irq_enable;
  logic irq_enable_we;
  logic [NumSources-1:0] irq_enable_mask;
  logic [NumSources-1:0] irq_enable_wdata;
  logic irq_clear_we;
  logic [NumSources-1:0] irq_clear_bits;
  logic [NumPorts-1:0] ts_rx_ready;
  logic [NumPorts-1:0] ts_tx_ready;

  // Table commands
  logic [2:0] tbl_op;
  logic [2:0] tbl_sel;
  logic [15:0] tbl_index;
  logic [5:0][31:0] tbl_data;
  logic tbl_busy;
  logic tbl_err;
  logic tbl_starting;
  logic tbl_done;

  // Decode a local access
  logic [31:0] merged;
  logic [31:0] stored;
  logic write_ok;
  logic do_tbl_cmd;
  logic do_tb_ctrl;
  logic [2:0] tbl_cmd_sel;
  logic [2:0] tbl_cmd_op;
  logic tbl_cmd_legal;
  logic [2:0] tb_ctrl_bits;
  logic time_read;
  logic [2:0] data_word;

  always_comb begin
    merged = 32'h0;
    stored = 32'h0;
    local_hit = 1'b1;
    local_err = 1'b0;
    local_rdata = 32'h0;
    do_tbl_cmd = 1'b0;
    do_tb_ctrl = 1'b0;
    time_read = 1'b0;
    tbl_cmd_sel = req_q.wdata[6:4];
    tbl_cmd_op = req_q.wdata[2:0];
    tbl_cmd_legal = (32'(tbl_cmd_sel) < NumTables) && TblOps[tbl_cmd_sel[2:0]][tbl_cmd_op];
    tb_ctrl_bits = req_q.wdata[2:0];
    data_word = 3'((req_q.addr - AddrTblData0) >> 2);

    unique case (req_q.addr)
      AddrId: local_rdata = IdValue;
      AddrVersion: local_rdata = VersionValue;
      AddrBuild0: local_rdata = Build0Value;
      AddrBuild1: local_rdata = Build1Value;
      AddrBuild2: local_rdata = Build2Value;
      AddrBuild3: local_rdata = Build3Value;
      AddrScratch: local_rdata = scratch;
      AddrSwTick: local_rdata = {age_period, tick_div};
      AddrSwResidence: local_rdata = 32'(max_residence);
      AddrSwCells: local_rdata = {5'd0, shared_limit, 5'd0, class_reserve};
      AddrSwQueue: local_rdata = {24'd0, queue_limit};
      AddrSwFwd: local_rdata = {15'd0, learn_en, ct_delay, ct_mask};
      AddrSwFreeCells: local_rdata = 32'(free_cells);
      AddrSwLearnDrops: local_rdata = learn_drops;
      AddrSwSpareCells: local_rdata = 32'(spare_cells);
      AddrTbIncrFrac: local_rdata = incr_frac_stage;
      AddrTbIncrNs: local_rdata = {24'd0, incr[39:32]};
      AddrTbStepLo: local_rdata = step_ns[31:0];
      AddrTbStepHi: local_rdata = step_ns[63:32];
      AddrTbLoadSecLo: local_rdata = load_sec[31:0];
      AddrTbLoadSecHi: local_rdata = {16'd0, load_sec[47:32]};
      AddrTbLoadNs: local_rdata = {2'd0, load_ns};
      AddrTbSlew: local_rdata = slew_left;
      AddrTbCtrl: local_rdata = 32'h0;
      AddrTbStatus: local_rdata = {30'd0, slew_left != 32'h0, step_busy};
      AddrTbTimeNs: begin
        local_rdata = {2'd0, now.ptp.ns};
        time_read   = !req_q.write;
      end
      AddrTbTimeSecLo: local_rdata = time_sec_latch[31:0];
      AddrTbTimeSecHi: local_rdata = {16'd0, time_sec_latch[47:32]};
      AddrIrqStatus: local_rdata = 32'(irq_status[2:0]);
      AddrIrqEnable: local_rdata = 32'(irq_enable[2:0]);
      AddrIrqSwap: local_rdata = 32'(irq_status[SrcSwap+:NumEngines]);
      AddrIrqSwapEnable: local_rdata = 32'(irq_enable[SrcSwap+:NumEngines]);
      AddrIrqTs:
      local_rdata = {16'(irq_status[SrcTsTx+:NumPorts]), 16'(irq_status[SrcTsRx+:NumPorts])};
      AddrIrqTsEnable:
      local_rdata = {16'(irq_enable[SrcTsTx+:NumPorts]), 16'(irq_enable[SrcTsRx+:NumPorts])};
      AddrIrqDrop: local_rdata = 32'(irq_status[SrcDrop+:NumPorts+1]);
      AddrIrqDropEnable: local_rdata = 32'(irq_enable[SrcDrop+:NumPorts+1]);
      AddrTblCmd: local_rdata = {tbl_index, 9'd0, tbl_sel, 1'b0, tbl_op};
      AddrTblStatus: local_rdata = {30'd0, tbl_err, tbl_busy || tbl_starting};
      default: begin
        if (req_q.addr >= AddrTblData0 && req_q.addr <= AddrTblData5) begin
          local_rdata = tbl_data[(data_word>3'd5)?3'd5 : data_word];
        end else begin
          local_hit = 1'b0;
        end
      end
    endcase

    stored = (req_q.addr == AddrTbSlew) ? slew_ns : local_rdata;
    merged = (stored & ~wmask) | wbits;
    if (req_q.addr[1:0] != 2'b00 || !local_hit) begin
      local_err = 1'b1;
    end else if (req_q.write) begin
      unique case (req_q.addr)
        AddrId, AddrVersion, AddrBuild0, AddrBuild1, AddrBuild2, AddrBuild3, AddrSwFreeCells,
            AddrSwLearnDrops, AddrSwSpareCells, AddrTbStatus, AddrTbTimeNs, AddrTbTimeSecLo, AddrTbTimeSecHi,
            AddrIrqTs, AddrTblStatus:
        local_err = 1'b1;
        AddrTbIncrNs: local_err = !full_write;
        AddrTbLoadNs: local_err = (32'(merged[29:0]) >= NsPerSecond);
        AddrTbCtrl: begin
          local_err = !full_write || ($countones(tb_ctrl_bits) > 1) ||
              ((tb_ctrl_bits[0] || tb_ctrl_bits[1]) && step_busy);
          do_tb_ctrl = !local_err;
        end
        AddrTblCmd: begin
          local_err  = !full_write || tbl_busy || tbl_starting || !tbl_cmd_legal;
          do_tbl_cmd = !local_err;
        end
        default: begin
          if (req_q.addr >= AddrTblData0 && req_q.addr <= AddrTblData5) begin
            local_err = tbl_busy || tbl_starting;
          end
        end
      endcase
    end
  end

  assign local_access = stage_valid && !to_gcl && !to_port;
  assign write_ok = local_access && req_q.write && !local_err;

  // Update the switch configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch <= '0;
      tick_div <= 16'd80;
      age_period <= '0;
      max_residence <= '0;
      class_reserve <= ResetReserve;
      shared_limit <= ResetShared;
      queue_limit <= 8'(CFG.queue_depth);
      ct_mask <= '0;
      ct_delay <= 8'(CFG.ct_delay);
      learn_en <= 1'b1;
    end else if (write_ok) begin
      unique case (req_q.addr)
        AddrScratch: scratch <= merged;
        AddrSwTick: {age_period, tick_div} <= merged;
        AddrSwResidence: max_residence <= merged[TickW-1:0];
        AddrSwCells: begin
          class_reserve <= merged[CellW:0];
          shared_limit  <= merged[16+:CellW+1];
        end
        AddrSwQueue: queue_limit <= merged[7:0];
        AddrSwFwd: begin
          ct_mask  <= merged[7:0];
          ct_delay <= merged[15:8];
          learn_en <= merged[16];
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    sw_cfg = '0;
    sw_cfg.tick_div = tick_div;
    sw_cfg.age_period = age_period;
    sw_cfg.max_residence = max_residence;
    sw_cfg.class_reserve = class_reserve;
    sw_cfg.shared_limit = shared_limit;
    sw_cfg.queue_limit = (32'(queue_limit) > CFG.queue_depth) ? 8'(CFG.queue_depth) : queue_limit;
    sw_cfg.ct_mask = ct_mask;
    sw_cfg.ct_delay = ct_delay;
    sw_cfg.learn_en = learn_en;
  end

  // Update the time base registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_frac_stage <= ResetIncr[31:0];
      incr <= ResetIncr;
      step_ns <= '0;
      load_sec <= '0;
      load_ns <= '0;
      slew_ns <= '0;
      step_busy <= 1'b0;
      step_req <= 1'b0;
      load_req <= 1'b0;
      slew_req <= 1'b0;
      time_sec_latch <= '0;
    end else begin
      step_req <= do_tb_ctrl && write_ok && tb_ctrl_bits[0];
      load_req <= do_tb_ctrl && write_ok && tb_ctrl_bits[1];
      slew_req <= do_tb_ctrl && write_ok && tb_ctrl_bits[2];
      if (step.apply) begin
        step_busy <= 1'b0;
      end
      if (do_tb_ctrl && write_ok && (tb_ctrl_bits[0] || tb_ctrl_bits[1])) begin
        step_busy <= 1'b1;
      end
      if (local_access && time_read) begin
        time_sec_latch <= now.ptp.sec;
      end
      if (write_ok) begin
        unique case (req_q.addr)
          AddrTbIncrFrac: incr_frac_stage <= merged;
          AddrTbIncrNs: incr <= {merged[7:0], incr_frac_stage};
          AddrTbStepLo: step_ns[31:0] <= merged;
          AddrTbStepHi: step_ns[63:32] <= merged;
          AddrTbLoadSecLo: load_sec[31:0] <= merged;
          AddrTbLoadSecHi: load_sec[47:32] <= merged[15:0];
          AddrTbLoadNs: load_ns <= merged[29:0];
          AddrTbSlew: slew_ns <= merged;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    tb_ctl = '0;
    tb_ctl.incr = incr;
    tb_ctl.step_req = step_req;
    tb_ctl.step_ns = step_ns;
    tb_ctl.load_req = load_req;
    tb_ctl.load_time.sec = load_sec;
    tb_ctl.load_time.ns = load_ns;
    tb_ctl.slew_req = slew_req;
    tb_ctl.slew_ns = slew_ns;
  end

  // Collect the interrupt sources
  for (genvar p = 0; p < NumPorts; p++) begin : g_ts_ready
    assign ts_rx_ready[p] = (ts_count[p][0] != '0);
    assign ts_tx_ready[p] = (ts_count[p][1] != '0);
  end

  always_comb begin
    irq_src = '0;
    irq_src[0] = tbl_done;
    irq_src[1] = step.apply;
    irq_src[SrcLatent] = frer_latent;
    irq_src[SrcSwap+:NumEngines] = swap_event;
    irq_src[SrcDrop+:NumPorts+1] = drop_seen;
    irq_src[SrcTsRx+:NumPorts] = ts_rx_ready;
    irq_src[SrcTsTx+:NumPorts] = ts_tx_ready;

    irq_enable_we = write_ok;
    irq_enable_mask = '0;
    irq_enable_wdata = '0;
    irq_clear_we = write_ok;
    irq_clear_bits = '0;
    unique case (req_q.addr)
      AddrIrqEnable: begin
        irq_enable_mask[2:0]  = wmask[2:0];
        irq_enable_wdata[2:0] = req_q.wdata[2:0];
      end
      AddrIrqSwapEnable: begin
        irq_enable_mask[SrcSwap+:NumEngines]  = wmask[NumEngines-1:0];
        irq_enable_wdata[SrcSwap+:NumEngines] = req_q.wdata[NumEngines-1:0];
      end
      AddrIrqTsEnable: begin
        irq_enable_mask[SrcTsRx+:NumPorts]  = wmask[NumPorts-1:0];
        irq_enable_wdata[SrcTsRx+:NumPorts] = req_q.wdata[NumPorts-1:0];
        irq_enable_mask[SrcTsTx+:NumPorts]  = wmask[16+:NumPorts];
        irq_enable_wdata[SrcTsTx+:NumPorts] = req_q.wdata[16+:NumPorts];
      end
      AddrIrqDropEnable: begin
        irq_enable_mask[SrcDrop+:NumPorts+1]  = wmask[NumPorts:0];
        irq_enable_wdata[SrcDrop+:NumPorts+1] = req_q.wdata[NumPorts:0];
      end
      AddrIrqStatus: irq_clear_bits[2:0] = wbits[2:0];
      AddrIrqSwap: irq_clear_bits[SrcSwap+:NumEngines] = wbits[NumEngines-1:0];
      AddrIrqDrop: irq_clear_bits[SrcDrop+:NumPorts+1] = wbits[NumPorts:0];
      default: ;
    endcase
  end

  gft_irq_ctrl #(
      .NumSources(NumSources),
      .LevelMask (LevelMask)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .src         (irq_src),
      .enable_we   (irq_enable_we),
      .enable_mask (irq_enable_mask),
      .enable_wdata(irq_enable_wdata),
      .clear_we    (irq_clear_we),
      .clear_bits  (irq_clear_bits),
      .status      (irq_status),
      .enable      (irq_enable),
      .irq         (irq)
  );

  // Run table commands
  gft_regs_table #(
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (write_ok && do_tbl_cmd),
      .cmd_sel      (tbl_cmd_sel),
      .cmd_op       (tbl_cmd_op),
      .cmd_index    (req_q.wdata[31:16]),
      .data_we      (write_ok && req_q.addr >= AddrTblData0 && req_q.addr <= AddrTblData5),
      .data_word    (data_word),
      .data_wdata   (merged),
      .op           (tbl_op),
      .sel          (tbl_sel),
      .index        (tbl_index),
      .data         (tbl_data),
      .busy         (tbl_busy),
      .err          (tbl_err),
      .starting     (tbl_starting),
      .done         (tbl_done),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  // Respond
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      rsp_valid <= 1'b0;
      if (stage_valid && (to_gcl || to_port) && req_q.addr[1:0] != 2'b00) begin
        rsp_valid <= 1'b1;
        rsp.err   <= 1'b1;
        rsp.rdata <= '0;
      end else if (local_access) begin
        rsp_valid <= 1'b1;
        rsp.err   <= local_err;
        rsp.rdata <= (local_err || req_q.write) ? 32'h0 : local_rdata;
      end else if (gcl_rsp_valid) begin
        rsp_valid <= 1'b1;
        rsp <= gcl_rsp;
      end else if (port_rsp_valid) begin
        rsp_valid <= 1'b1;
        rsp <= port_rsp;
      end
    end
  end

`ifndef SYNTHESIS
  logic [7:0] open_requests;

  // Count requests without a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_requests <= '0;
    end else begin
      open_requests <= open_requests + 8'(req_valid) - 8'(rsp_valid);
    end
  end

  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) open_requests <= 8'd1)
  else $error("gft_regs: a request arrived before the last one was answered");

  classes_power_of_two :
  assert property (@(posedge clk) (NumClasses & (NumClasses - 1)) == 0);
`endif

endmodule
