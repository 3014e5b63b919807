// Port counter unit test

module tb_rmon;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned N = CFG.num_ports;
  localparam int unsigned NumPorts = N + 1;
  localparam int unsigned NumCtx = 2 * N + 1;
  localparam int unsigned NumDropSources = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_rmon: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_rmon: %s at %0t", what, $time);
    end
  endtask

  logic [NumCtx-1:0] rx_valid;
  logic [NumCtx-1:0][LenW-1:0] rx_len;
  gft_rx_err_e rx_err[NumCtx];
  logic [NumCtx-1:0] tx_valid;
  logic [NumCtx-1:0][LenW-1:0] tx_len;
  logic [NumCtx-1:0] tx_good;
  logic [NumCtx-1:0] rx_bcast;
  logic [NumCtx-1:0] rx_mcast;
  logic [NumCtx-1:0] tx_bcast;
  logic [NumCtx-1:0] tx_mcast;
  logic [NumCtx-1:0][ClassW-1:0] tx_tc;
  logic [N-1:0][3:0] rx_size_ev;
  logic [N-1:0][5:0] mm_rx_ev;
  gft_cnt_ev_t cnt_ev[NumPorts];
  logic [NumDropSources-1:0] drop_valid;
  gft_drop_ev_t drop_ev[NumDropSources];
  logic rd_valid;
  logic [PortW-1:0] rd_port;
  logic [CntSelW-1:0] rd_counter;
  logic rd_rsp_valid;
  logic [63:0] rd_data;
  logic [NumPorts-1:0] drop_seen;

  gft_rmon #(
      .CFG           (CFG),
      .NumDropSources(NumDropSources)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_valid),
      .rx_len      (rx_len),
      .rx_err      (rx_err),
      .rx_bcast    (rx_bcast),
      .rx_mcast    (rx_mcast),
      .tx_valid    (tx_valid),
      .tx_len      (tx_len),
      .tx_good     (tx_good),
      .tx_bcast    (tx_bcast),
      .tx_mcast    (tx_mcast),
      .tx_tc       (tx_tc),
      .rx_size_ev  (rx_size_ev),
      .mm_rx_ev    (mm_rx_ev),
      .cnt_ev      (cnt_ev),
      .drop_valid  (drop_valid),
      .drop_ev     (drop_ev),
      .rd_valid    (rd_valid),
      .rd_port     (rd_port),
      .rd_counter  (rd_counter),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_data     (rd_data),
      .drop_seen   (drop_seen)
  );

  // Model: 64-bit counters per port in the map's numbering
  longint unsigned cycle = 0;
  longint unsigned rx_free[NumPorts];
  longint unsigned tx_free[NumPorts];
  localparam int unsigned NumCounters = 96;
  localparam int unsigned Rows = NumPorts * NumCounters;
  logic [63:0] model[NumPorts][NumCounters];
  longint unsigned ev_free[NumPorts];
  logic [NumPorts-1:0] model_drop;

  function automatic int unsigned port_of(input int unsigned ctx);
    if (ctx < N) return ctx;
    if (ctx < 2 * N) return ctx - N;
    return N;
  endfunction

  function automatic logic ctx_exists(input int unsigned ctx);
    if (ctx < N || ctx == 2 * N) return 1'b1;
    return CFG.merge_mask[ctx-N];
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < NumCounters; k++) model[p][k] = '0;
      rx_free[p] = 0;
      tx_free[p] = 0;
      ev_free[p] = 0;
    end
  endfunction

  // Draw this cycle's events and add them to the model. A port ends at most
  // one frame per direction per wire time, (20 + length) x 0.64 cycles.
  int unsigned event_rate = 20;

  function automatic longint unsigned wire_cycles(input int unsigned len);
    return longint'((20 + len) * 64 / 100);
  endfunction

  // Size band of a length with FCS, -1 outside every band
  function automatic int band_of(input int unsigned len);
    if (len < 64) return -1;
    if (len == 64) return 0;
    if (len < 128) return 1;
    if (len < 256) return 2;
    if (len < 512) return 3;
    if (len < 1024) return 4;
    if (len <= 1518) return 5;
    if (len <= 2000) return 6;
    return -1;
  endfunction

  task automatic draw_events();
    model_drop = '0;
    cycle++;
    for (int c = 0; c < NumCtx; c++) begin
      int unsigned p;
      p = port_of(c);
      rx_valid[c] = ctx_exists(c) && (cycle >= rx_free[p]) && ($urandom_range(event_rate - 1) == 0);
      rx_err[c] = ($urandom_range(3) == 0) ? gft_rx_err_e'($urandom_range(1, 6)) : RxOk;
      rx_len[c] = LenW'((rx_err[c] == RxOk) ? $urandom_range(64, 2000) : $urandom_range(1, 2047));
      tx_valid[c] = ctx_exists(c) && (cycle >= tx_free[p]) && ($urandom_range(event_rate - 1) == 0);
      tx_len[c] = LenW'($urandom_range(64, 2000));
      tx_good[c] = ($urandom_range(7) != 0);
      rx_bcast[c] = ($urandom_range(3) == 0);
      rx_mcast[c] = !rx_bcast[c] && ($urandom_range(2) == 0);
      tx_bcast[c] = ($urandom_range(3) == 0);
      tx_mcast[c] = !tx_bcast[c] && ($urandom_range(2) == 0);
      tx_tc[c] = ClassW'($urandom_range(CFG.num_classes - 1));
      if (rx_valid[c]) begin
        int band;
        band = band_of(rx_len[c] + ((c == 2 * N) ? 4 : 0));
        rx_free[p] = cycle + wire_cycles(rx_len[c]);
        if (rx_err[c] == RxOk) begin
          model[p][0] += 1;
          model[p][1] += 64'(rx_len[c]);
          if (rx_bcast[c]) model[p][32+0] += 1;
          if (rx_mcast[c]) model[p][32+1] += 1;
        end else if (!(c == 2 * N && rx_err[c] == RxRunt)) begin
          // a short injection counts only as DropShort
          model[p][8+int'(rx_err[c])] += 1;
        end
        if ((rx_err[c] == RxOk || rx_err[c] == RxFcs) && band >= 0) model[p][32+8+band] += 1;
      end
      if (tx_valid[c]) begin
        int band;
        band = band_of(tx_len[c] + ((c == 2 * N) ? 4 : 0));
        tx_free[p] = cycle + wire_cycles(tx_len[c]);
        if (tx_good[c]) begin
          model[p][2] += 1;
          model[p][3] += 64'(tx_len[c]);
          if (tx_bcast[c]) model[p][32+16] += 1;
          if (tx_mcast[c]) model[p][32+17] += 1;
          if (band >= 0) model[p][32+24+band] += 1;
          model[p][32+32+int'(tx_tc[c])] += 1;
        end
      end
    end

    // Port events, at most one set per port in a minimum frame time
    for (int p = 0; p < NumPorts; p++) begin
      bit fire;
      fire = (cycle >= ev_free[p]) && ($urandom_range(event_rate - 1) == 0);
      cnt_ev[p] = fire ? gft_cnt_ev_t'($urandom) : '0;
      if (p < N) begin
        rx_size_ev[p] = fire ? 4'($urandom) : '0;
        mm_rx_ev[p] = fire ? 6'($urandom) : '0;
        for (int k = 0; k < 4; k++) if (rx_size_ev[p][k]) model[p][32+2+k] += 1;
        for (int k = 0; k < 6; k++) if (mm_rx_ev[p][k]) model[p][32+44+k] += 1;
      end
      if (fire) ev_free[p] = cycle + 18;
      if (cnt_ev[p].mm_fragment) model[p][32+40] += 1;
      if (cnt_ev[p].mm_hold) model[p][32+41] += 1;
      if (cnt_ev[p].mm_abandon) model[p][32+42] += 1;
      if (cnt_ev[p].ct_sent) model[p][32+56] += 1;
      if (cnt_ev[p].ct_stomped) model[p][32+57] += 1;
      if (cnt_ev[p].ct_truncated) model[p][32+58] += 1;
      if (cnt_ev[p].ct_stored) model[p][32+59] += 1;
    end
    for (int s = 0; s < NumDropSources; s++) begin
      drop_valid[s] = ($urandom_range(3) == 0);
      drop_ev[s].port = PortW'($urandom_range(N));
      drop_ev[s].reason = gft_drop_e'($urandom_range(15));
      if (drop_valid[s] && drop_ev[s].reason != DropNone) begin
        model[drop_ev[s].port][16+int'(drop_ev[s].reason)] += 1;
        model_drop[drop_ev[s].port] = 1'b1;
      end
    end
  endtask

  task automatic quiet();
    rx_valid   = '0;
    tx_valid   = '0;
    drop_valid = '0;
    model_drop = '0;
    rx_size_ev = '0;
    mm_rx_ev   = '0;
    for (int p = 0; p < NumPorts; p++) cnt_ev[p] = '0;
  endtask

  // Reads: expected value is the model before this cycle's events
  typedef struct {
    int unsigned port;
    int unsigned counter;
    logic [63:0] expected;
  } read_t;

  read_t reads[$];
  int unsigned bypass_reads = 0;

  always @(posedge clk) begin
    if (rst_n && rd_rsp_valid) begin
      check(reads.size() != 0, "answer without a read");
      if (reads.size() != 0) begin
        read_t r;
        r = reads.pop_front();
        check(rd_data == r.expected, $sformatf(
              "port %0d counter %0d read %0d, expected %0d", r.port, r.counter, rd_data, r.expected
              ));
      end
    end
  end

  logic [NumPorts-1:0] drop_expected;

  always @(posedge clk) begin
    if (rst_n) begin
      check(drop_seen == drop_expected, "drop_seen");
      drop_expected <= model_drop;
    end else begin
      drop_expected <= '0;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned read_gap);
    int unsigned gap;
    gap = 0;
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      rd_valid = 1'b0;
      if (gap == 0) begin
        read_t r;
        int unsigned row;
        if ($urandom_range(2) == 0) begin
          // Aim at a row in the flush pipeline
          row = (32'(u_dut.sweep_row) + 2 * Rows - $urandom_range(1, 2)) % Rows;
          bypass_reads++;
        end else begin
          row = $urandom_range(Rows - 1);
        end
        r.port = row / NumCounters;
        r.counter = row % NumCounters;
        r.expected = model[r.port][r.counter];
        reads.push_back(r);
        rd_valid = 1'b1;
        rd_port = PortW'(r.port);
        rd_counter = CntSelW'(r.counter);
        gap = $urandom_range(1, read_gap);
      end else begin
        gap--;
      end
      draw_events();
    end
    @(negedge clk);
    rd_valid = 1'b0;
    quiet();
    repeat (5) @(negedge clk);
  endtask

  // Read every counter and compare
  task automatic read_all();
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < NumCounters; k++) begin
        read_t r;
        @(negedge clk);
        r.port = p;
        r.counter = k;
        r.expected = model[p][k];
        reads.push_back(r);
        rd_valid = 1'b1;
        rd_port = PortW'(p);
        rd_counter = CntSelW'(k);
        @(negedge clk);
        rd_valid = 1'b0;
      end
    end
    repeat (5) @(negedge clk);
    check(reads.size() == 0, "reads left unanswered");
  endtask

  // Preset counters near 2^32 and 2^64 in the RAM, so that the flush and
  // read sums carry into the high word and wrap. The testbench writes the
  // RAM model directly, once every accumulator has been flushed, away from
  // the rows in the flush pipeline.
  localparam int unsigned PresetRows = (Rows < 1024) ? Rows : 1024;
  int unsigned presets = 0;
  int unsigned carries = 0;
  int unsigned preset_row[$];
  bit preset_used[int unsigned];
  logic [31:0] preset_high_word[$];

  task automatic preset_high(input int unsigned count);
    quiet();
    repeat (Rows + 10) @(negedge clk);
    for (int n = 0; n < count; n++) begin
      int unsigned row;
      logic [63:0] value;
      do row = $urandom_range(PresetRows - 1); while (preset_used.exists(row));
      preset_used[row] = 1'b1;
      value[63:32] = ($urandom_range(4) == 0) ? 32'hffff_ffff : 32'($urandom_range(3));
      value[31:0] = 32'hffff_ffff - 32'($urandom_range(200));
      while ((((32'(u_dut.sweep_row) + Rows - row) % Rows) < 8) ||
             (((row + Rows - 32'(u_dut.sweep_row)) % Rows) < 8)) begin
        @(negedge clk);
      end
      u_dut.u_counters.g_macros.g_row[0].g_col[0].u_tile.mem[row] = value[31:0];
      u_dut.u_counters.g_macros.g_row[0].g_col[1].u_tile.mem[row] = value[63:32];
      model[row/NumCounters][row%NumCounters] = value;
      preset_row.push_back(row);
      preset_high_word.push_back(value[63:32]);
      presets++;
      @(negedge clk);
    end
  endtask

  initial begin
    rd_valid = 1'b0;
    rd_port = '0;
    rd_counter = '0;
    quiet();
    for (int c = 0; c < NumCtx; c++) begin
      rx_len[c]  = '0;
      rx_err[c]  = RxOk;
      tx_len[c]  = '0;
      tx_good[c] = 1'b0;
    end
    rx_bcast = '0;
    rx_mcast = '0;
    tx_bcast = '0;
    tx_mcast = '0;
    tx_tc = '0;
    for (int s = 0; s < NumDropSources; s++) drop_ev[s] = '0;
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Reads and events from the first cycle, while the first sweep clears the RAM
    $display("tb_rmon: first sweep");
    run(Rows + 100, 4);

    $display("tb_rmon: random events and reads");
    run(20000, 8);
    read_all();

    $display("tb_rmon: reads every other cycle");
    run(20000, 1);
    read_all();

    $display("tb_rmon: heavy events");
    event_rate = 1;
    run(10000, 6);
    read_all();
    event_rate = 20;

    $display("tb_rmon: counts above 2^32 and wrapping at 2^64");
    preset_high(200);
    read_all();
    run(20000, 4);
    read_all();
    foreach (preset_row[i]) begin
      if (model[preset_row[i]/NumCounters][preset_row[i]%NumCounters][63:32] != preset_high_word[i])
        carries++;
    end
    $display("tb_rmon: %0d of %0d preset counters carried into the high word", carries, presets);

    // Reset under traffic clears every counter
    $display("tb_rmon: reset");
    fork
      run(3000, 3);
      begin
        repeat (1500) @(posedge clk);
        #2 rst_n = 1'b0;
      end
    join
    reads.delete();
    clear_model();
    quiet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    read_all();
    run(5000, 4);
    read_all();

    check(bypass_reads > 1000, "reads aimed at the flush pipeline");
    check(carries > 10, $sformatf("only %0d preset counters carried into the high word", carries));
    $display("tb_rmon: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_rmon: failed");
    $finish;
  end

endmodule
