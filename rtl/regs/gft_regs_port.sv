// Port registers, timestamps and counters

module gft_regs_port
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type req_t = gft_reg_req_t,
    parameter type rsp_t = gft_reg_rsp_t,
    parameter type ts_entry_t = gft_ts_entry_t,
    localparam int unsigned NumPorts = CFG.num_ports,
    localparam int unsigned TsCountW = $clog2(CFG.ts_fifo_depth + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  req_valid,
    input  req_t                                  req,
    output logic                                  rsp_valid,
    output rsp_t                                  rsp,
    output gft_port_cfg_t                         port_cfg        [NumPorts+1],
    input  logic          [  NumPorts:0]          port_in_reset,
    input  logic          [  NumPorts:0][CellW:0] cells_used,
    input  ts_entry_t                             ts_head         [  NumPorts][2],
    input  logic          [TsCountW-1:0]          ts_count        [  NumPorts][2],
    input  logic          [NumPorts-1:0][    1:0] ts_lost,
    output logic          [NumPorts-1:0][    1:0] ts_pop,
    output logic                                  cnt_rd_valid,
    output logic          [   PortW-1:0]          cnt_rd_port,
    output logic          [ CntSelW-1:0]          cnt_rd_counter,
    input  logic                                  cnt_rd_rsp_valid,
    input  logic          [        63:0]          cnt_rd_data
);

  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned PortSelW = $clog2(NumPorts + 1);
  localparam int unsigned TsRows = 2 * NumPorts;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned TsRowW = PortIdxW + 1;
  localparam logic [15:0] PortBase = 16'h1000;
  localparam logic [15:0] StatBase = 16'h8000;
  localparam logic [ClassW-1:0] ClassMask = ClassW'(NumClasses - 1);

  // Offsets in a port block
  localparam logic [8:0] OffCtrl = 9'h000;
  localparam logic [8:0] OffStatus = 9'h004;
  localparam logic [8:0] OffVlan = 9'h008;
  localparam logic [8:0] OffPcpMap = 9'h00c;
  localparam logic [8:0] OffLatency = 9'h010;
  localparam logic [8:0] OffPreempt = 9'h014;
  localparam logic [8:0] OffCellLimit = 9'h018;
  localparam logic [8:0] OffCellsUsed = 9'h01c;
  localparam logic [8:0] OffTsRxPop = 9'h020;
  localparam logic [8:0] OffTsRxSecLo = 9'h024;
  localparam logic [8:0] OffTsRxSecHi = 9'h028;
  localparam logic [8:0] OffTsTxPop = 9'h030;
  localparam logic [8:0] OffTsTxNs = 9'h03c;
  localparam logic [8:0] OffCounters = 9'h100;
  localparam logic [8:0] OffMaxSdu = 9'h0e0;
  localparam int unsigned MaxSduRegs = MaxClasses / 2;
  localparam logic [15:0] ResetMaxSdu = 16'd1518;
  localparam logic [8:0] OffCbsFirst = 9'h040;
  localparam logic [8:0] OffCbsLast = 9'h07c;

  // Reset map: PCP i goes to class i x C / 8
  function automatic logic [23:0] reset_pcp_map();
    logic [23:0] map;
    for (int unsigned i = 0; i < 8; i++) begin
      map[3*i+:3] = 3'(i * NumClasses / 8);
    end
    return map;
  endfunction

  localparam logic [23:0] ResetPcpMap = reset_pcp_map();

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Queue max SDU fields of the build's classes
  function automatic logic [31:0] max_sdu_mask(input int unsigned index);
    logic [31:0] mask;
    mask = '0;
    if (2 * index < NumClasses) mask[10:0] = '1;
    if (2 * index + 1 < NumClasses) mask[26:16] = '1;
    return mask;
  endfunction

  // Basic counters are 0 to 31, port statistics 32 to 95
  function automatic logic counter_listed(input logic [CntSelW-1:0] k);
    logic [5:0] stat;
    stat = 6'(k - CntSelW'(32));
    if (k < CntSelW'(32)) return (k <= 3) || (k >= 9 && k <= 14) || (k >= 17);
    return (stat <= 6'd5) || (stat >= 6'd8 && stat <= 6'd14) || (stat == 6'd16) ||
        (stat == 6'd17) || (stat >= 6'd24 && stat <= 6'd30) ||
        (stat >= 6'd32 && 32'(stat) < 32 + NumClasses) || (stat >= 6'd40 && stat <= 6'd42) ||
        (stat >= 6'd44 && stat <= 6'd49) || (stat >= 6'd56 && stat <= 6'd59);
  endfunction

  typedef enum logic [2:0] {
    StIdle,
    StDecode,
    StTsWait,
    StTsUse,
    StCntWait
  } state_e;

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
  } stamp_t;

  state_e state;
  req_t req_q;
  logic [31:0] wmask;
  logic [31:0] wbits;

  // Stored fields per port
  logic [NumPorts:0][2:0] ctrl;
  logic [NumPorts:0][14:0] vlan;
  logic [NumPorts:0][23:0] pcp_map;
  logic [NumPorts:0][31:0] latency;
  logic [NumPorts:0][10:0] preempt;
  logic [NumPorts:0][10:0] cell_limit;
  logic [NumPorts:0][MaxSduRegs-1:0][31:0] max_sdu;
  logic is_max_sdu;
  logic [1:0] max_sdu_index;
  gft_cbs_slope_t [NumPorts:0] cbs_slope;
  gft_cbs_hi_t [NumPorts:0] cbs_hi_credit;

  // Timestamp state
  logic [NumPorts-1:0][1:0] ts_overflow;
  logic [TsRows-1:0] ts_written;
  logic ts_ram_req;
  logic ts_ram_we;
  logic [TsRowW-1:0] ts_ram_addr;
  stamp_t ts_ram_wdata;
  stamp_t ts_ram_rdata;
  stamp_t ts_ram_q;

  // Counter high word latch
  logic latch_valid;
  logic [PortSelW-1:0] latch_port;
  logic [CntSelW-1:0] latch_counter;
  logic [31:0] latch_high;

  // Decode the held request
  logic [15:0] block_offset;
  logic [PortSelW-1:0] port;
  logic [PortIdxW-1:0] port_index;
  logic [8:0] offset;
  logic cpu_port;
  logic is_counter;
  logic is_stat;
  logic [CntSelW-1:0] counter;
  logic high_word;
  logic is_ts_time;
  logic is_ts_pop;
  logic ts_dir;
  logic [TsRowW-1:0] ts_row;
  logic ts_ready;
  logic [31:0] stored;
  logic [31:0] merged;
  logic direct_err;
  logic [31:0] direct_rdata;
  logic is_cbs;
  logic cbs_hi;
  logic [ClassW-1:0] cbs_class;

  assign wmask = byte_mask(req_q.strb);
  assign wbits = req_q.wdata & wmask;
  assign is_stat = req_q.addr[15];
  assign block_offset = req_q.addr - (is_stat ? StatBase : PortBase);
  assign port = PortSelW'(block_offset >> 9);
  assign offset = req_q.addr[8:0];
  assign cpu_port = (32'(port) == NumPorts);
  assign port_index = cpu_port ? '0 : PortIdxW'(port);
  assign is_counter = is_stat || (offset >= OffCounters);
  assign counter = is_stat ? CntSelW'(32) + CntSelW'(offset[8:3]) : CntSelW'(offset[7:3]);
  assign high_word = offset[2];
  assign is_ts_pop = !is_stat && !cpu_port && (offset == OffTsRxPop || offset == OffTsTxPop);
  assign is_ts_time = !is_stat && !cpu_port && (offset > OffTsRxPop && offset <= OffTsTxNs) &&
      !is_ts_pop;
  assign ts_dir = (offset >= OffTsTxPop);
  assign is_max_sdu = !is_stat && (offset >= OffMaxSdu) && (offset < OffMaxSdu + 9'(4 * MaxSduRegs));
  assign max_sdu_index = 2'(offset[3:2]);
  assign is_cbs = !is_stat && !cpu_port && offset >= OffCbsFirst && offset <= OffCbsLast &&
      32'(offset[4:2]) < NumClasses;
  assign cbs_hi = offset[5];
  assign cbs_class = offset[4:2];

  assign ts_row = {port_index, ts_dir};

  // Select the addressed FIFO by a loop, because the count of ports is not a power of two
  logic [TsCountW-1:0] sel_ts_count;
  logic sel_ts_overflow;
  ts_entry_t sel_ts_head;

  always_comb begin
    sel_ts_count = '0;
    sel_ts_overflow = 1'b0;
    sel_ts_head = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (32'(port_index) == p) begin
        sel_ts_count = ts_count[p][ts_dir];
        sel_ts_overflow = ts_overflow[p][ts_dir];
        sel_ts_head = ts_head[p][ts_dir];
      end
    end
  end

  logic sel_ts_written;

  always_comb begin
    sel_ts_written = 1'b0;
    for (int unsigned r = 0; r < TsRows; r++) if (32'(ts_row) == r) sel_ts_written = ts_written[r];
  end

  assign ts_ready = !cpu_port && (sel_ts_count != '0);

  // Select the addressed port's registers
  logic [2:0] sel_ctrl;
  logic sel_in_reset;
  logic [14:0] sel_vlan;
  logic [23:0] sel_pcp_map;
  logic [31:0] sel_latency;
  logic [10:0] sel_preempt;
  logic [10:0] sel_cell_limit;
  logic [CellW:0] sel_cells_used;
  logic [MaxSduRegs-1:0][31:0] sel_max_sdu;
  gft_cbs_slope_t sel_cbs_slope;
  gft_cbs_hi_t sel_cbs_hi_credit;

  always_comb begin
    sel_ctrl = '0;
    sel_in_reset = 1'b0;
    sel_vlan = '0;
    sel_pcp_map = '0;
    sel_latency = '0;
    sel_preempt = '0;
    sel_cell_limit = '0;
    sel_cells_used = '0;
    sel_max_sdu = '0;
    sel_cbs_slope = '0;
    sel_cbs_hi_credit = '0;
    for (int unsigned p = 0; p <= NumPorts; p++) begin
      if (32'(port) == p) begin
        sel_ctrl = ctrl[p];
        sel_in_reset = port_in_reset[p];
        sel_vlan = vlan[p];
        sel_pcp_map = pcp_map[p];
        sel_latency = latency[p];
        sel_preempt = preempt[p];
        sel_cell_limit = cell_limit[p];
        sel_cells_used = cells_used[p];
        sel_max_sdu = max_sdu[p];
        sel_cbs_slope = cbs_slope[p];
        sel_cbs_hi_credit = cbs_hi_credit[p];
      end
    end
  end

  always_comb begin
    stored = 32'h0;
    direct_err = 1'b0;
    unique case (offset)
      OffCtrl: stored = 32'(sel_ctrl);
      OffStatus: begin
        stored = {30'd0, !cpu_port && CFG.merge_mask[4'(port_index)], sel_in_reset};
        direct_err = req_q.write;
      end
      OffVlan: stored = 32'(sel_vlan);
      OffPcpMap: stored = 32'(sel_pcp_map);
      OffLatency: begin
        stored = sel_latency;
        direct_err = cpu_port;
      end
      OffPreempt: begin
        stored = 32'(sel_preempt);
        direct_err = cpu_port;
      end
      OffCellLimit: stored = 32'(sel_cell_limit);
      OffCellsUsed: begin
        stored = 32'(sel_cells_used);
        direct_err = req_q.write;
      end
      default: begin
        direct_err = !(is_ts_pop || is_ts_time || is_counter || is_max_sdu) || req_q.write;
        if (is_max_sdu) begin
          stored = sel_max_sdu[max_sdu_index];
          direct_err = cpu_port;
        end else if (is_cbs) begin
          stored = cbs_hi ? 32'(sel_cbs_hi_credit[cbs_class])
                          : 32'(sel_cbs_slope[cbs_class]);
          direct_err = 1'b0;
        end
      end
    endcase
    // The statistics block holds counters only
    if (is_stat) begin
      stored = 32'h0;
      direct_err = req_q.write;
    end
    merged = (stored & ~wmask) | wbits;
    if (is_cbs && !cbs_hi && req_q.write && merged > 32'(CbsSlopeMax)) begin
      direct_err = 1'b1;
    end
    if (offset == OffPreempt && req_q.write && merged[8] && !CFG.merge_mask[4'(port_index)]) begin
      direct_err = 1'b1;
    end
    direct_rdata = stored;
    if (is_ts_pop) begin
      direct_rdata = {
        ts_ready,
        sel_ts_overflow,
        10'd0,
        ts_ready ? sel_ts_head.msg_type : 4'd0,
        ts_ready ? sel_ts_head.seq_id : 16'd0
      };
    end
  end

  // Time of a popped entry
  gft_ram_1p #(
      .Depth(TsRows),
      .Width($bits(stamp_t))
  ) u_stamps (
      .clk  (clk),
      .req  (ts_ram_req),
      .we   (ts_ram_we),
      .addr (ts_ram_addr),
      .wdata(ts_ram_wdata),
      .rdata(ts_ram_rdata)
  );

  logic pop_now;
  logic [NumPorts-1:0][1:0] pop_bits;
  logic [NumPorts-1:0][1:0] ts_held;
  logic latch_hit;
  logic [31:0] stamp_rdata;

  assign pop_now = (state == StDecode) && !direct_err && is_ts_pop && ts_ready;
  assign ts_ram_req = (state == StDecode) && !direct_err && (pop_now || is_ts_time);
  assign ts_ram_we = pop_now;
  assign ts_ram_addr = ts_row;
  assign ts_ram_wdata.sec = sel_ts_head.time_stamp.sec;
  assign ts_ram_wdata.ns = sel_ts_head.time_stamp.ns;

  always_comb begin
    pop_bits = '0;
    pop_bits[port_index][ts_dir] = pop_now;
  end

  // Clear the overflow flags of a port held in soft reset with its FIFOs
  always_comb begin
    for (int p = 0; p < NumPorts; p++) ts_held[p] = {2{port_in_reset[p]}};
  end

  assign latch_hit = latch_valid && high_word && (latch_port == port) && (latch_counter == counter);

  always_comb begin
    stamp_rdata = 32'h0;
    if (sel_ts_written) begin
      unique case (offset)
        OffTsRxSecLo, OffTsRxSecLo + 9'h010: stamp_rdata = ts_ram_q.sec[31:0];
        OffTsRxSecHi, OffTsRxSecHi + 9'h010: stamp_rdata = {16'd0, ts_ram_q.sec[47:32]};
        default: stamp_rdata = {2'd0, ts_ram_q.ns};
      endcase
    end
  end

  // Step through one access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      rsp_valid <= 1'b0;
      rsp <= '0;
      ts_pop <= '0;
      ts_overflow <= '0;
      ts_written <= '0;
      latch_valid <= 1'b0;
      latch_port <= '0;
      latch_counter <= '0;
      latch_high <= '0;
      cnt_rd_valid <= 1'b0;
      cnt_rd_port <= '0;
      cnt_rd_counter <= '0;
      for (int p = 0; p <= NumPorts; p++) begin
        ctrl[p] <= '0;
        vlan[p] <= 15'h0001;
        pcp_map[p] <= ResetPcpMap;
        latency[p] <= '0;
        preempt[p] <= 11'h0ff;
        cell_limit[p] <= 11'h400;
        for (int i = 0; i < MaxSduRegs; i++) begin
          max_sdu[p][i] <= max_sdu_mask(i) & {2{ResetMaxSdu}};
        end
      end
      for (int p = 0; p <= NumPorts; p++) begin
        for (int c = 0; c < MaxClasses; c++) begin
          cbs_slope[p][c] <= '0;
          cbs_hi_credit[p][c] <= CbsHiW'(4096);
        end
      end
    end else begin
      rsp_valid <= 1'b0;
      cnt_rd_valid <= 1'b0;
      ts_pop <= pop_bits;
      ts_overflow <= (ts_overflow & ~pop_bits & ~ts_held) | ts_lost;

      unique case (state)
        StIdle: begin
          if (req_valid) begin
            state <= StDecode;
          end
        end

        StDecode: begin
          state <= StIdle;
          if (direct_err) begin
            rsp_valid <= 1'b1;
            rsp.err   <= 1'b1;
            rsp.rdata <= 32'h0;
          end else if (is_ts_time) begin
            state <= StTsWait;
          end else if (is_counter) begin
            if (!counter_listed(counter) || latch_hit) begin
              rsp_valid <= 1'b1;
              rsp.err <= 1'b0;
              rsp.rdata <= latch_hit ? latch_high : 32'h0;
              latch_valid <= !high_word;
              latch_port <= port;
              latch_counter <= counter;
              latch_high <= 32'h0;
            end else begin
              cnt_rd_valid <= 1'b1;
              cnt_rd_port <= PortW'(port);
              cnt_rd_counter <= counter;
              state <= StCntWait;
            end
          end else begin
            rsp_valid <= 1'b1;
            rsp.err   <= 1'b0;
            rsp.rdata <= req_q.write ? 32'h0 : direct_rdata;
            if (pop_now) begin
              ts_written[ts_row] <= 1'b1;
            end
            if (req_q.write) begin
              unique case (offset)
                OffCtrl: ctrl[port] <= merged[2:0];
                OffVlan: vlan[port] <= merged[14:0];
                OffPcpMap: pcp_map[port] <= merged[23:0];
                OffLatency: latency[port] <= merged;
                OffPreempt: preempt[port] <= merged[10:0];
                OffCellLimit: cell_limit[port] <= merged[10:0];
                default: begin
                  if (is_max_sdu) begin
                    max_sdu[port][max_sdu_index] <= merged & max_sdu_mask(32'(max_sdu_index));
                  end else if (is_cbs && cbs_hi) begin
                    cbs_hi_credit[port][cbs_class] <= merged[CbsHiW-1:0];
                  end else if (is_cbs) begin
                    cbs_slope[port][cbs_class] <= merged[CbsSlopeW-1:0];
                  end
                end
              endcase
            end
          end
        end

        StTsWait: begin
          state <= StTsUse;
        end

        StTsUse: begin
          rsp_valid <= 1'b1;
          rsp.err <= 1'b0;
          rsp.rdata <= stamp_rdata;
          state <= StIdle;
        end

        StCntWait: begin
          if (cnt_rd_rsp_valid) begin
            rsp_valid <= 1'b1;
            rsp.err <= 1'b0;
            rsp.rdata <= high_word ? cnt_rd_data[63:32] : cnt_rd_data[31:0];
            latch_valid <= !high_word;
            latch_port <= port;
            latch_counter <= counter;
            latch_high <= cnt_rd_data[63:32];
            state <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase
    end
  end

  // Keep a copy of each stamp read
  always_ff @(posedge clk) begin
    if (state == StTsWait) begin
      ts_ram_q <= ts_ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      req_q <= req;
    end
  end

  // Drive the port configuration
  for (genvar p = 0; p <= NumPorts; p++) begin : g_port_cfg
    always_comb begin
      port_cfg[p] = '0;
      port_cfg[p].enable = ctrl[p][0];
      port_cfg[p].soft_reset = ctrl[p][1];
      port_cfg[p].ingress_filter = ctrl[p][2];
      for (int i = 0; i < 8; i++) begin
        port_cfg[p].pcp_map[i] = pcp_map[p][3*i+:3] & ClassMask;
      end
      port_cfg[p].pvid = vlan[p][11:0];
      port_cfg[p].default_pcp = vlan[p][14:12];
      port_cfg[p].cell_limit = cell_limit[p];
      for (int c = 0; c < MaxClasses; c++) begin
        port_cfg[p].ct_max_sdu[c] = max_sdu[p][c/2][16*(c%2)+:LenW];
      end
      if (p < NumPorts) begin
        port_cfg[p].rx_latency_ns = latency[p][15:0];
        port_cfg[p].tx_latency_ns = latency[p][31:16];
        port_cfg[p].express_mask = preempt[p][7:0];
        port_cfg[p].preempt_en = preempt[p][8];
        port_cfg[p].min_frag = preempt[p][10:9];
        port_cfg[p].cbs_slope = cbs_slope[p];
        port_cfg[p].cbs_hi_credit = cbs_hi_credit[p];
      end else begin
        port_cfg[p].express_mask = '1;
      end
    end
  end

`ifndef SYNTHESIS
  counter_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_rsp_valid |-> (state == StCntWait));

  pop_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_bits != '0) |-> ts_ready);
`endif

endmodule
