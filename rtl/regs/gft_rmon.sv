// Port counters and statistics

module gft_rmon
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type drop_ev_t = gft_drop_ev_t,
    parameter type cnt_ev_t = gft_cnt_ev_t,
    parameter int unsigned NumDropSources = 4,
    localparam int unsigned NumPorts = CFG.num_ports + 1,
    localparam int unsigned NumCtx = 2 * CFG.num_ports + 1,
    localparam int unsigned MacPorts = CFG.num_ports
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Frame ends per context
    input  logic            [        NumCtx-1:0]           rx_valid,
    input  logic            [        NumCtx-1:0][LenW-1:0] rx_len,
    input  gft_rx_err_e                                    rx_err      [        NumCtx],
    input  logic            [        NumCtx-1:0]           rx_bcast,
    input  logic            [        NumCtx-1:0]           rx_mcast,
    input  logic            [        NumCtx-1:0]           tx_valid,
    input  logic            [        NumCtx-1:0][LenW-1:0] tx_len,
    input  logic            [        NumCtx-1:0]           tx_good,
    input  logic            [        NumCtx-1:0]           tx_bcast,
    input  logic            [        NumCtx-1:0]           tx_mcast,
    input  logic            [        NumCtx-1:0][ClassW-1:0] tx_tc,
    // Length errors at the MAC: undersize, fragment, long, jabber
    input  logic            [      MacPorts-1:0][     3:0] rx_size_ev,
    // Merge sublayer receive: fragment, reassembled, then the four errors
    input  logic            [      MacPorts-1:0][     5:0] mm_rx_ev,
    // Transmit and cut-through events per port
    input  cnt_ev_t                                        cnt_ev      [      NumPorts],
    // Drops from every source
    input  logic            [NumDropSources-1:0]           drop_valid,
    input  drop_ev_t                                       drop_ev     [NumDropSources],
    // Counter read, answered three cycles later
    input  logic                                           rd_valid,
    input  logic            [         PortW-1:0]           rd_port,
    input  logic            [       CntSelW-1:0]           rd_counter,
    output logic                                           rd_rsp_valid,
    output logic            [              63:0]           rd_data,
    output logic            [      NumPorts-1:0]           drop_seen
);

  localparam int unsigned BasicCounters = 32;
  localparam int unsigned StatCounters = 64;
  localparam int unsigned NumCounters = BasicCounters + StatCounters;
  localparam int unsigned Rows = NumPorts * NumCounters;
  localparam int unsigned AccW = 14;
  localparam int unsigned StatAccW = 10;
  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned NumBands = 7;

  // Pad a macro RAM to the tile depth, because the wrapper cannot tile a shallower one
  localparam int unsigned RamDepth = (Rows <= 64) ? 64 :
                                     (Rows <= 256) ? 256 :
                                     (Rows <= 512) ? 512 :
                                     (Rows <= 1024) ? 1024 :
                                     (Rows <= 2048) ? 2048 : Rows;
  localparam int unsigned RowW = $clog2(RamDepth);

  // Counter numbers
  localparam int unsigned CntRxFrames = 0;
  localparam int unsigned CntRxOctets = 1;
  localparam int unsigned CntTxFrames = 2;
  localparam int unsigned CntTxOctets = 3;
  localparam int unsigned CntRxErrBase = 8;
  localparam int unsigned CntDropBase = 16;
  localparam int unsigned NumDropReasons = BasicCounters - CntDropBase;

  // Statistics numbers, counted from the first statistics counter
  localparam int unsigned StatRxBcast = 0;
  localparam int unsigned StatRxMcast = 1;
  localparam int unsigned StatRxSize = 2;
  localparam int unsigned StatRxBand = 8;
  localparam int unsigned StatTxBcast = 16;
  localparam int unsigned StatTxMcast = 17;
  localparam int unsigned StatTxBand = 24;
  localparam int unsigned StatTxClass = 32;
  localparam int unsigned StatMmTx = 40;
  localparam int unsigned StatMmRx = 44;
  localparam int unsigned StatCt = 56;

  typedef logic [AccW-1:0] acc_t;
  typedef logic [StatAccW-1:0] stat_acc_t;

  function automatic logic [RowW-1:0] row_of(input int unsigned port, input int unsigned counter);
    return RowW'(port * NumCounters + counter);
  endfunction

  // Size band of a length with FCS, NumBands when outside every band
  function automatic int unsigned band_of(input logic [LenW-1:0] len);
    if (len < LenW'(64)) return NumBands;
    if (len == LenW'(64)) return 0;
    if (len < LenW'(128)) return 1;
    if (len < LenW'(256)) return 2;
    if (len < LenW'(512)) return 3;
    if (len < LenW'(1024)) return 4;
    if (len <= LenW'(1518)) return 5;
    if (len <= LenW'(2000)) return 6;
    return NumBands;
  endfunction

  // Decode every drop event to its port and reason, so that each drop
  // counter adds up flags where a chain of indexed updates would be deep
  logic [NumPorts-1:0][NumDropReasons-1:0][NumDropSources-1:0] drop_hit;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 0; r < NumDropReasons; r++) begin
        for (int s = 0; s < NumDropSources; s++) begin
          drop_hit[p][r][s] = drop_valid[s] && (r != int'(DropNone))
              && (32'(drop_ev[s].port) == p) && (int'(drop_ev[s].reason) == r);
        end
      end
    end
  end

  // Size bands per context. The CPU context carries no FCS, and its bands
  // count as if it had one.
  int unsigned rx_band[NumCtx];
  int unsigned tx_band[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rx_band[c] = band_of(rx_len[c] + LenW'((c == 2 * CFG.num_ports) ? 4 : 0));
      tx_band[c] = band_of(tx_len[c] + LenW'((c == 2 * CFG.num_ports) ? 4 : 0));
    end
  end

  // Sum the increments of this cycle per port and counter
  acc_t [NumPorts-1:0][BasicCounters-1:0] inc;
  stat_acc_t [NumPorts-1:0][StatCounters-1:0] stat_inc;

  always_comb begin
    inc = '0;
    for (int p = 0; p < NumPorts; p++) stat_inc[p] = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (gft_ctx_exists(CFG, c) && rx_valid[c]) begin
        if (rx_err[c] == RxOk) begin
          inc[gft_ctx_port(CFG, c)][CntRxFrames] += acc_t'(1);
          inc[gft_ctx_port(CFG, c)][CntRxOctets] += acc_t'(rx_len[c]);
          stat_inc[gft_ctx_port(CFG, c)][StatRxBcast] += stat_acc_t'(rx_bcast[c]);
          stat_inc[gft_ctx_port(CFG, c)][StatRxMcast] += stat_acc_t'(rx_mcast[c]);
        end else if (gft_ctx_port(CFG, c) != MacPorts || rx_err[c] != RxRunt) begin
          // Count a short injection only as its DropShort
          inc[gft_ctx_port(CFG, c)][CntRxErrBase+int'(rx_err[c])] += acc_t'(1);
        end
        if (rx_err[c] == RxOk || rx_err[c] == RxFcs) begin
          for (int unsigned band = 0; band < NumBands; band++) begin
            if (rx_band[c] == band) stat_inc[gft_ctx_port(CFG, c)][StatRxBand+band] += stat_acc_t'(1);
          end
        end
      end
      if (gft_ctx_exists(CFG, c) && tx_valid[c] && tx_good[c]) begin
        inc[gft_ctx_port(CFG, c)][CntTxFrames] += acc_t'(1);
        inc[gft_ctx_port(CFG, c)][CntTxOctets] += acc_t'(tx_len[c]);
        stat_inc[gft_ctx_port(CFG, c)][StatTxBcast] += stat_acc_t'(tx_bcast[c]);
        stat_inc[gft_ctx_port(CFG, c)][StatTxMcast] += stat_acc_t'(tx_mcast[c]);
        for (int unsigned band = 0; band < NumBands; band++) begin
          if (tx_band[c] == band) stat_inc[gft_ctx_port(CFG, c)][StatTxBand+band] += stat_acc_t'(1);
        end
        stat_inc[gft_ctx_port(CFG, c)][StatTxClass+int'(tx_tc[c])] += stat_acc_t'(1);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 1; r < NumDropReasons; r++) begin
        for (int s = 0; s < NumDropSources; s++) begin
          inc[p][CntDropBase+r] = inc[p][CntDropBase+r] + acc_t'(drop_hit[p][r][s]);
        end
      end
      stat_inc[p][StatMmTx+0] = stat_acc_t'(cnt_ev[p].mm_fragment);
      stat_inc[p][StatMmTx+1] = stat_acc_t'(cnt_ev[p].mm_hold);
      stat_inc[p][StatMmTx+2] = stat_acc_t'(cnt_ev[p].mm_abandon);
      stat_inc[p][StatCt+0] = stat_acc_t'(cnt_ev[p].ct_sent);
      stat_inc[p][StatCt+1] = stat_acc_t'(cnt_ev[p].ct_stomped);
      stat_inc[p][StatCt+2] = stat_acc_t'(cnt_ev[p].ct_truncated);
      stat_inc[p][StatCt+3] = stat_acc_t'(cnt_ev[p].ct_stored);
    end
    for (int p = 0; p < MacPorts; p++) begin
      for (int k = 0; k < 4; k++) stat_inc[p][StatRxSize+k] = stat_acc_t'(rx_size_ev[p][k]);
      for (int k = 0; k < 6; k++) stat_inc[p][StatMmRx+k] = stat_acc_t'(mm_rx_ev[p][k]);
    end
  end

  // Report drops per port for the interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_seen <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) drop_seen[p] <= (drop_hit[p] != '0);
    end
  end

  // Flush pipeline: read the row, add the accumulator, write it back
  logic [RowW-1:0] sweep_row;
  logic [PortSelW-1:0] sweep_port;
  logic [CntSelW-1:0] sweep_counter;
  logic sweep_first;
  logic sweep_go;
  logic f1_valid;
  logic [RowW-1:0] f1_row;
  acc_t f1_acc;
  logic f1_zero;
  logic f2_valid;
  logic [RowW-1:0] f2_row;
  acc_t f2_acc;
  logic f2_zero;
  logic [63:0] f2_ram;
  logic [63:0] f2_sum;

  // Software read pipeline
  logic [RowW-1:0] rd_row;
  logic rd_hit_f1;
  logic rd_hit_f2;
  logic rd_row_valid;
  logic r1_use_ram;
  logic [AccW:0] r1_acc;
  logic [63:0] r1_base;
  logic r1_valid;
  logic r2_valid;
  logic r2_use_ram;
  logic [AccW:0] r2_acc;
  logic [63:0] r2_base;
  logic [63:0] r2_ram;

  // RAM ports
  logic ram_re;
  logic [RowW-1:0] ram_raddr;
  logic [63:0] ram_rdata;

  acc_t [NumPorts-1:0][BasicCounters-1:0] acc;
  stat_acc_t [NumPorts-1:0][StatCounters-1:0] stat_acc;
  logic [PortSelW-1:0] read_port;

  assign sweep_go = !rd_valid;
  assign read_port = PortSelW'(rd_port);
  assign rd_row = row_of(32'(rd_port), 32'(rd_counter));
  assign rd_hit_f1 = f1_valid && (f1_row == rd_row);
  assign rd_hit_f2 = f2_valid && (f2_row == rd_row);
  assign rd_row_valid = !sweep_first || (rd_row < sweep_row);
  assign f2_sum = (f2_zero ? 64'h0 : f2_ram) + 64'(f2_acc);

  assign ram_re = rd_valid ? !rd_hit_f2 : 1'b1;
  assign ram_raddr = rd_valid ? rd_row : sweep_row;

  gft_ram_2p #(
      .Depth(RamDepth),
      .Width(64)
  ) u_counters (
      .clk  (clk),
      .we   (f2_valid),
      .waddr(f2_row),
      .wdata(f2_sum),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Select the accumulators of the sweep and of the read
  acc_t sweep_acc;
  acc_t read_acc;

  always_comb begin
    sweep_acc = '0;
    read_acc  = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (32'(sweep_port) == p) begin
        sweep_acc = (sweep_counter < CntSelW'(BasicCounters)) ? acc[p][5'(sweep_counter)] :
            acc_t'(stat_acc[p][6'(sweep_counter - CntSelW'(BasicCounters))]);
      end
      if (32'(read_port) == p) begin
        read_acc = (rd_counter < CntSelW'(BasicCounters)) ? acc[p][5'(rd_counter)] :
            acc_t'(stat_acc[p][6'(rd_counter - CntSelW'(BasicCounters))]);
      end
    end
  end

  // Update the accumulators, emptying the one being flushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
      for (int p = 0; p < NumPorts; p++) stat_acc[p] <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < BasicCounters; k++) begin
          if (sweep_go && 32'(sweep_port) == p && 32'(sweep_counter) == k) begin
            acc[p][k] <= inc[p][k];
          end else begin
            acc[p][k] <= acc[p][k] + inc[p][k];
          end
        end
        for (int k = 0; k < StatCounters; k++) begin
          if (sweep_go && 32'(sweep_port) == p && 32'(sweep_counter) == BasicCounters + k) begin
            stat_acc[p][k] <= stat_inc[p][k];
          end else begin
            stat_acc[p][k] <= stat_acc[p][k] + stat_inc[p][k];
          end
        end
      end
    end
  end

  // Step the sweep and the flush stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row <= '0;
      sweep_port <= '0;
      sweep_counter <= '0;
      sweep_first <= 1'b1;
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
    end else begin
      f1_valid <= sweep_go;
      f2_valid <= f1_valid;
      if (sweep_go) begin
        if (32'(sweep_row) == Rows - 1) begin
          sweep_row <= '0;
          sweep_port <= '0;
          sweep_counter <= '0;
          sweep_first <= 1'b0;
        end else begin
          sweep_row <= sweep_row + 1'b1;
          if (32'(sweep_counter) == NumCounters - 1) begin
            sweep_counter <= '0;
            sweep_port <= sweep_port + 1'b1;
          end else begin
            sweep_counter <= sweep_counter + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_go) begin
      f1_row  <= sweep_row;
      f1_acc  <= sweep_acc;
      f1_zero <= sweep_first;
    end
    f2_row  <= f1_row;
    f2_acc  <= f1_acc;
    f2_zero <= f1_zero;
    f2_ram  <= ram_rdata;
  end

  // Answer a software read three cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      r1_valid <= rd_valid;
      r2_valid <= r1_valid;
      rd_rsp_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      r1_use_ram <= !rd_hit_f2 && (rd_hit_f1 ? !f1_zero : rd_row_valid);
      r1_acc <= (AccW + 1)'(read_acc) + (rd_hit_f1 ? (AccW + 1)'(f1_acc) : '0);
      r1_base <= rd_hit_f2 ? f2_sum : 64'h0;
    end
    r2_use_ram <= r1_use_ram;
    r2_acc <= r1_acc;
    r2_base <= r1_base;
    r2_ram <= ram_rdata;
    if (r2_valid) begin
      rd_data <= (r2_use_ram ? r2_ram : 64'h0) + r2_base + 64'(r2_acc);
    end
  end

`ifndef SYNTHESIS
  // Each accumulator must be flushed before it can wrap
  for (genvar p = 0; p < NumPorts; p++) begin : g_acc_check
    for (genvar k = 0; k < BasicCounters; k++) begin : g_counter
      accumulator_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          (33'(acc[p][k]) + 33'(inc[p][k])) < (33'(1) << AccW))
      else $error("gft_rmon: accumulator of port %0d counter %0d wrapped", p, k);
    end
    for (genvar k = 0; k < StatCounters; k++) begin : g_stat
      stat_accumulator_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          (33'(stat_acc[p][k]) + 33'(stat_inc[p][k])) < (33'(1) << StatAccW))
      else $error("gft_rmon: accumulator of port %0d statistic %0d wrapped", p, k);
    end
  end

  read_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (32'(rd_port) < NumPorts));

  read_counter_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (32'(rd_counter) < NumCounters));

  read_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> !rd_valid);

  sweep_row_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_row == row_of(32'(sweep_port), 32'(sweep_counter)));
`endif

endmodule
