// Register block unit test

module tb_regs;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned N = CFG.num_ports;
  localparam int unsigned NumEngines = N + 1;
  localparam int unsigned NumTables = 5;
  localparam int unsigned Depth = CFG.gcl_depth;
  localparam int unsigned TsCountW = $clog2(CFG.ts_fifo_depth + 1);
  localparam int unsigned MaxResponse = 48;
  localparam int unsigned TableInitCycles = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_regs: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_regs: %s at %0t", what, $time);
    end
  endtask

  // Device under test
  logic req_valid;
  gft_reg_req_t req;
  logic rsp_valid;
  gft_reg_rsp_t rsp;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t port_cfg[N+1];
  gft_tb_ctl_t tb_ctl;
  gft_now_t now;
  gft_step_t step;
  logic [31:0] slew_left;
  logic [NumTables-1:0] tbl_req_valid;
  logic [NumTables-1:0] tbl_req_ready;
  gft_tbl_req_t tbl_req[NumTables];
  logic [NumTables-1:0] tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp[NumTables];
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
  gft_commit_status_t commit_status[NumEngines];
  gft_gate_status_t gate_status[NumEngines];
  logic [N:0] port_in_reset;
  logic [N:0][CellW:0] cells_used;
  logic [CellW:0] free_cells;
  logic [5:0] spare_cells;
  logic [31:0] learn_drops;
  gft_ts_entry_t ts_head[N][2];
  logic [TsCountW-1:0] ts_count[N][2];
  logic [N-1:0][1:0] ts_lost;
  logic [N-1:0][1:0] ts_pop;
  logic cnt_rd_valid;
  logic [PortW-1:0] cnt_rd_port;
  logic [CntSelW-1:0] cnt_rd_counter;
  logic cnt_rd_rsp_valid;
  logic [63:0] cnt_rd_data;
  logic [N:0] drop_seen;
  logic frer_latent;
  logic irq;

  gft_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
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
      .spare_cells     (spare_cells),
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

  // Register access on the core side, one at a time
  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic err, output logic [31:0] rdata);
    int unsigned waited;
    @(negedge clk);
    req_valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = write ? strb : 4'b0000;
    @(negedge clk);
    req_valid = 1'b0;
    waited = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > MaxResponse) begin
        check(1'b0, $sformatf("no response to 0x%04h", addr));
        err   = 1'b1;
        rdata = '0;
        return;
      end
    end
    err   = rsp.err;
    rdata = rsp.rdata;
    if (err) check(rdata == '0, $sformatf("read data with an error at 0x%04h", addr));
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    logic [31:0] rdata;
    access (1'b1, addr, data, 4'hf, err, rdata);
    check(!err, $sformatf("write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task automatic wr_strb(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic err;
    logic [31:0] rdata;
    access (1'b1, addr, data, strb, err, rdata);
    check(!err, $sformatf("write 0x%08h/%h to 0x%04h refused", data, strb, addr));
  endtask

  task automatic wr_err(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        input string why);
    logic err;
    logic [31:0] rdata;
    access (1'b1, addr, data, strb, err, rdata);
    check(err, $sformatf("write to 0x%04h not refused: %s", addr, why));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    access (1'b0, addr, '0, 4'h0, err, data);
    check(!err, $sformatf("read of 0x%04h refused", addr));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf(
          "%s at 0x%04h read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic rd_err(input logic [15:0] addr, input string why);
    logic err;
    logic [31:0] data;
    access (1'b0, addr, '0, 4'h0, err, data);
    check(err, $sformatf("read of 0x%04h not refused: %s", addr, why));
  endtask

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Addresses from the register map
  function automatic logic [15:0] engine_addr(input int unsigned e, input logic [7:0] offset);
    return 16'(32'h0400 + 32'h40 * e + 32'(offset));
  endfunction

  function automatic logic [15:0] port_addr(input int unsigned p, input logic [11:0] offset);
    return 16'(32'h1000 + 32'h200 * p + 32'(offset));
  endfunction

  // Build constants of the map, per build
  logic [31:0] exp_build[4];
  logic [31:0] exp_sw_cells;
  logic [31:0] exp_sw_fwd;
  logic [31:0] exp_pcp_map;

  initial begin
    unique case (N)
      3: begin
        exp_build = '{32'h00020203, 32'h00100008, 32'h04000001, 32'h10041000};
        exp_sw_cells = 32'h03C00020;
        exp_sw_fwd = 32'h00012200;
      end
      16: begin
        exp_build = '{32'h00400410, 32'h01000400, 32'h04003FFF, 32'h10041000};
        exp_sw_cells = 32'h03800020;
        exp_sw_fwd = 32'h00012F00;
      end
      default: begin
        exp_build = '{32'h00200808, 32'h00800100, 32'h0400003F, 32'h10041000};
        exp_sw_cells = 32'h03000020;
        exp_sw_fwd = 32'h00012700;
      end
    endcase
    unique case (CFG.num_classes)
      2: exp_pcp_map = 32'h00249000;
      4: exp_pcp_map = 32'h006D2240;
      default: exp_pcp_map = 32'h00FAC688;
    endcase
  end

  // Plain read-write registers: address, reset value and stored bits
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] bits;
  } plain_t;

  plain_t plain[$];
  logic [31:0] shadow[logic [15:0]];

  function automatic logic [31:0] engine_bits();
    return 32'((64'd1 << NumEngines) - 1);
  endfunction

  function automatic logic [31:0] port_bits();
    return 32'((64'd1 << N) - 1);
  endfunction

  function automatic void add_plain(input logic [15:0] addr, input logic [31:0] reset,
                                    input logic [31:0] bits);
    plain_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.bits  = bits;
    plain.push_back(entry);
    shadow[addr] = reset;
  endfunction

  function automatic void build_plain();
    add_plain(16'h0018, 32'h0, 32'hFFFF_FFFF);
    add_plain(16'h0040, 32'h0000_0050, 32'hFFFF_FFFF);
    add_plain(16'h0044, 32'h0, 32'h0000_FFFF);
    add_plain(16'h0048, exp_sw_cells, 32'h07FF_07FF);
    add_plain(16'h004C, 32'h0000_0040, 32'h0000_00FF);
    add_plain(16'h0050, exp_sw_fwd, 32'h0001_FFFF);
    add_plain(16'h0080, 32'h8000_0000, 32'hFFFF_FFFF);
    add_plain(16'h0088, 32'h0, 32'hFFFF_FFFF);
    add_plain(16'h008C, 32'h0, 32'hFFFF_FFFF);
    add_plain(16'h0090, 32'h0, 32'hFFFF_FFFF);
    add_plain(16'h0094, 32'h0, 32'h0000_FFFF);
    add_plain(16'h00C4, 32'h0, 32'h0000_0007);
    add_plain(16'h00CC, 32'h0, engine_bits());
    add_plain(16'h00D4, 32'h0, port_bits() | (port_bits() << 16));
    add_plain(16'h00DC, 32'h0, 32'((64'd1 << (N + 1)) - 1));
    for (int unsigned w = 0; w < 6; w++) add_plain(16'(32'h0110 + 4 * w), 32'h0, 32'hFFFF_FFFF);
    add_plain(16'h0208, 32'h0, 32'h0000_FFFF);
    add_plain(16'h020C, 32'h0, 32'hFFFF_FFFF);
    for (int unsigned e = 0; e < NumEngines; e++) begin
      add_plain(engine_addr(e, 8'h00), 32'h0, 32'h0000_07FF);
      add_plain(engine_addr(e, 8'h04), 32'h0, 32'hFFFF_FFFF);
      add_plain(engine_addr(e, 8'h08), 32'h0, 32'h0000_FFFF);
      add_plain(engine_addr(e, 8'h10), 32'h0, 32'hFFFF_FFFF);
      add_plain(engine_addr(e, 8'h14), 32'h0, 32'hFFFF_FFFF);
    end
    for (int unsigned p = 0; p <= N; p++) begin
      add_plain(port_addr(p, 12'h000), 32'h0, 32'h0000_0007);
      add_plain(port_addr(p, 12'h008), 32'h0000_0001, 32'h0000_7FFF);
      add_plain(port_addr(p, 12'h00C), exp_pcp_map, 32'h00FF_FFFF);
      add_plain(port_addr(p, 12'h018), 32'h0000_0400, 32'h0000_07FF);
      if (p < N) begin
        add_plain(port_addr(p, 12'h010), 32'h0, 32'hFFFF_FFFF);
        add_plain(port_addr(p, 12'h014), 32'h0000_00FF,
                  CFG.merge_mask[p] ? 32'h0000_07FF : 32'h0000_06FF);
      end
    end
  endfunction

  // Stand-ins around the register block
  int unsigned table_age = 0;
  logic [NumTables-1:0] table_busy;
  gft_tbl_req_t table_seen[NumTables][$];
  gft_tbl_rsp_t table_answer[NumTables];
  int unsigned table_delay[NumTables];
  logic table_err_next;
  gft_gcl_write_t gcl_seen[NumEngines][$];
  gft_commit_t commit_seen[NumEngines][$];
  logic [63:0] counter_value[N+1][96];

  // Counters 0 to 31 are the basic set, 32 to 95 the port statistics
  function automatic logic [15:0] counter_addr(input int unsigned p, input int unsigned k,
                                               input bit high);
    if (k < 32) return 16'(32'h1000 + 32'h200 * p + 32'h100 + 8 * k + (high ? 4 : 0));
    return 16'(32'h8000 + 32'h200 * p + 8 * (k - 32) + (high ? 4 : 0));
  endfunction

  function automatic logic counter_listed(input int unsigned k);
    int unsigned stat;
    if (k < 32) return (k <= 3) || (k >= 9 && k <= 14) || (k >= 17);
    stat = k - 32;
    return (stat <= 5) || (stat >= 8 && stat <= 14) || stat == 16 || stat == 17 ||
        (stat >= 24 && stat <= 30) || (stat >= 32 && stat < 32 + CFG.num_classes) ||
        (stat >= 40 && stat <= 42) || (stat >= 44 && stat <= 49) || (stat >= 56 && stat <= 59);
  endfunction
  gft_ts_entry_t ts_queue[N][2][$];
  int unsigned step_pulses = 0;
  int unsigned load_pulses = 0;
  int unsigned slew_pulses = 0;
  logic [63:0] last_step_ns;
  gft_ptp_time_t last_load_time;
  logic [31:0] last_slew_ns;
  int unsigned gcl_ready_chance = 50;
  logic table_slow = 1'b0;
  logic last_table_err = 1'b0;

  // Table stand-in: ready after its clear, one command at a time
  for (genvar t = 0; t < NumTables; t++) begin : g_table
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_busy[t] <= 1'b0;
        tbl_rsp_valid[t] <= 1'b0;
        tbl_rsp[t] <= '0;
        table_delay[t] = 0;
      end else begin
        tbl_rsp_valid[t] <= 1'b0;
        if (tbl_req_valid[t] && tbl_req_ready[t]) begin
          table_seen[t].push_back(tbl_req[t]);
          table_busy[t] <= 1'b1;
          table_delay[t] = table_slow ? 30 : $urandom_range(1, 6);
        end else if (table_busy[t]) begin
          if (table_delay[t] == 0) begin
            table_busy[t] <= 1'b0;
            tbl_rsp_valid[t] <= 1'b1;
            tbl_rsp[t] <= table_answer[t];
          end else begin
            table_delay[t] = table_delay[t] - 1;
          end
        end
      end
    end
    assign tbl_req_ready[t] = rst_n && (table_age > TableInitCycles + 7 * t) && !table_busy[t];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_age <= 0;
    else if (table_age < 1000) table_age <= table_age + 1;
  end

  // Gate engine stand-ins take admin writes after a random wait of at
  // most 20 cycles
  int unsigned gcl_waited = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_wr_ready <= '0;
      gcl_waited = 0;
    end else begin
      gcl_waited = (gcl_wr_valid != '0) ? gcl_waited + 1 : 0;
      for (int e = 0; e < NumEngines; e++) begin
        if (gcl_wr_valid[e] && gcl_wr_ready[e]) gcl_seen[e].push_back(gcl_wr[e]);
        gcl_wr_ready[e] <= ($urandom_range(99) < gcl_ready_chance) || (gcl_waited > 20);
      end
    end
  end

  // Gate engine stand-ins answer admin reads from the entries written to
  // them, after 3 to 40 cycles
  gft_gcl_entry_t admin_entry[NumEngines][int unsigned];
  int unsigned gcl_reads = 0;

  always @(posedge clk) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (rst_n && gcl_wr_valid[e] && gcl_wr_ready[e]) admin_entry[e][gcl_wr[e].idx] = gcl_wr[e].entry;
    end
  end

  initial begin
    gcl_rd_rsp_valid = '0;
    foreach (gcl_rd_entry[e]) gcl_rd_entry[e] = '0;
    forever begin
      @(posedge clk);
      for (int e = 0; e < NumEngines; e++) begin
        if (rst_n && gcl_rd_valid[e]) begin
          int unsigned idx;
          int unsigned engine;
          idx = gcl_rd_idx;
          engine = e;
          gcl_reads++;
          fork
            begin
              repeat ($urandom_range(3, 40)) @(posedge clk);
              gcl_rd_entry[engine] <= admin_entry[engine].exists(idx) ? admin_entry[engine][idx] : '0;
              gcl_rd_rsp_valid[engine] <= 1'b1;
              @(posedge clk);
              gcl_rd_rsp_valid[engine] <= 1'b0;
            end
          join_none
        end
      end
    end
  end

  // Commit unit stand-in: pending from the cycle after it accepts
  logic [NumEngines-1:0] swap_request;
  gft_ptp_time_t swap_time_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ready <= 1'b0;
      for (int e = 0; e < NumEngines; e++) commit_status[e] <= '0;
    end else begin
      commit_ready <= ($urandom_range(2) == 0);
      if (commit_valid && commit_ready) begin
        commit_seen[commit_engine].push_back(commit);
        commit_status[commit_engine].pending <= 1'b1;
        commit_status[commit_engine].swapped <= 1'b0;
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (swap_request[e]) begin
          commit_status[e].pending   <= 1'b0;
          commit_status[e].swapped   <= 1'b1;
          commit_status[e].swap_time <= swap_time_request;
        end
      end
    end
  end

  // Counter stand-in answers three cycles after each read
  logic [2:0] cnt_pipe;
  logic [PortW-1:0] cnt_port_pipe[3];
  logic [CntSelW-1:0] cnt_counter_pipe[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_pipe <= '0;
      cnt_rd_rsp_valid <= 1'b0;
      cnt_rd_data <= '0;
    end else begin
      cnt_pipe <= {cnt_pipe[1:0], cnt_rd_valid};
      cnt_port_pipe[0] <= cnt_rd_port;
      cnt_counter_pipe[0] <= cnt_rd_counter;
      for (int s = 1; s < 3; s++) begin
        cnt_port_pipe[s] <= cnt_port_pipe[s-1];
        cnt_counter_pipe[s] <= cnt_counter_pipe[s-1];
      end
      cnt_rd_rsp_valid <= cnt_pipe[2];
      cnt_rd_data <= counter_value[cnt_port_pipe[2]][cnt_counter_pipe[2]];
    end
  end

  // Timestamp FIFO stand-ins
  always_comb begin
    for (int p = 0; p < N; p++) begin
      for (int d = 0; d < 2; d++) begin
        ts_count[p][d] = TsCountW'(ts_queue[p][d].size());
        ts_head[p][d]  = (ts_queue[p][d].size() != 0) ? ts_queue[p][d][0] : '0;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < N; p++) begin
      for (int d = 0; d < 2; d++) begin
        if (ts_pop[p][d]) begin
          check(ts_queue[p][d].size() != 0, "pop of an empty timestamp FIFO");
          if (ts_queue[p][d].size() != 0) void'(ts_queue[p][d].pop_front());
        end
      end
    end
  end

  // Time base requests
  always @(posedge clk) begin
    if (rst_n && tb_ctl.step_req) begin
      step_pulses++;
      last_step_ns = tb_ctl.step_ns;
    end
    if (rst_n && tb_ctl.load_req) begin
      load_pulses++;
      last_load_time = tb_ctl.load_time;
    end
    if (rst_n && tb_ctl.slew_req) begin
      slew_pulses++;
      last_slew_ns = tb_ctl.slew_ns;
    end
  end

  task automatic pulse_drop(input int unsigned p);
    @(negedge clk);
    drop_seen[p] = 1'b1;
    @(negedge clk);
    drop_seen = '0;
  endtask

  task automatic pulse_apply();
    @(negedge clk);
    step.apply   = 1'b1;
    step.pending = 1'b0;
    @(negedge clk);
    step.apply = 1'b0;
  endtask

  task automatic swap(input int unsigned e, input gft_ptp_time_t at);
    @(negedge clk);
    swap_request[e]   = 1'b1;
    swap_time_request = at;
    @(negedge clk);
    swap_request = '0;
  endtask

  // Checks of the broadcasts against the shadow copy
  task automatic check_outputs();
    logic [31:0] tick;
    logic [31:0] cells;
    logic [31:0] fwd;
    logic [ 7:0] queue;
    tick  = shadow[16'h0040];
    cells = shadow[16'h0048];
    queue = shadow[16'h004C][7:0];
    fwd   = shadow[16'h0050];
    check(sw_cfg.tick_div == tick[15:0] && sw_cfg.age_period == tick[31:16], "sw_cfg tick fields");
    check(sw_cfg.max_residence == shadow[16'h0044][15:0], "sw_cfg max_residence");
    check(sw_cfg.class_reserve == cells[10:0] && sw_cfg.shared_limit == cells[26:16],
          "sw_cfg cell fields");
    check(sw_cfg.queue_limit == ((queue > 8'd64) ? 8'd64 : queue), $sformatf(
          "sw_cfg queue_limit %0d for %0d", sw_cfg.queue_limit, queue));
    check(sw_cfg.ct_mask == fwd[7:0] && sw_cfg.ct_delay == fwd[15:8] && sw_cfg.learn_en == fwd[16],
          "sw_cfg forwarding fields");
    for (int unsigned p = 0; p <= N; p++) begin
      logic [31:0] ctrl;
      logic [31:0] vlan;
      logic [31:0] map;
      ctrl = shadow[port_addr(p, 12'h000)];
      vlan = shadow[port_addr(p, 12'h008)];
      map  = shadow[port_addr(p, 12'h00C)];
      check(
          port_cfg[p].enable == ctrl[0] && port_cfg[p].soft_reset == ctrl[1] &&
                port_cfg[p].ingress_filter == ctrl[2],
          $sformatf("port %0d control", p));
      check(port_cfg[p].pvid == vlan[11:0] && port_cfg[p].default_pcp == vlan[14:12], $sformatf(
            "port %0d VLAN", p));
      for (int unsigned i = 0; i < 8; i++) begin
        check(32'(port_cfg[p].pcp_map[i]) == (32'(map[3*i+:3]) % CFG.num_classes), $sformatf(
              "port %0d class of PCP %0d", p, i));
      end
      check(32'(port_cfg[p].cell_limit) == 32'(shadow[port_addr(p, 12'h018)][10:0]), $sformatf(
            "port %0d cell limit", p));
      if (p < N) begin
        logic [31:0] latency;
        logic [31:0] preempt;
        latency = shadow[port_addr(p, 12'h010)];
        preempt = shadow[port_addr(p, 12'h014)];
        check(
            port_cfg[p].rx_latency_ns == latency[15:0] &&
                  port_cfg[p].tx_latency_ns == latency[31:16],
            $sformatf("port %0d latency", p));
        check(
            port_cfg[p].express_mask == preempt[7:0] && port_cfg[p].preempt_en == preempt[8] &&
                  port_cfg[p].min_frag == preempt[10:9],
            $sformatf("port %0d preemption", p));
      end
    end
  endtask

  // Stimulus
  initial begin
    logic [31:0] data;
    logic err;

    req_valid = 1'b0;
    req = '0;
    now = '0;
    step = '0;
    slew_left = '0;
    swap_request = '0;
    swap_time_request = '0;
    port_in_reset = '0;
    free_cells = 11'h400;
    spare_cells = '0;
    learn_drops = '0;
    ts_lost = '0;
    drop_seen = '0;
    frer_latent = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      gate_status[e] = '0;
      gate_status[e].open = 16'hFFFF;
    end
    for (int p = 0; p <= N; p++) begin
      cells_used[p] = '0;
      for (int k = 0; k < 96; k++) counter_value[p][k] = {$urandom, $urandom};
    end
    for (int t = 0; t < NumTables; t++) table_answer[t] = '0;
    build_plain();

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Table status shows BUSY until every table has cleared
    $display("tb_regs: table clear after reset");
    rd_expect(16'h0104, 32'h1, "TBL_STATUS during the table clear");
    wr_err(16'h0110, 32'h1234, 4'hf, "table data while busy");
    while (table_age <= TableInitCycles + 7 * NumTables) @(negedge clk);
    repeat (4) @(negedge clk);
    rd_expect(16'h0104, 32'h0, "TBL_STATUS after the table clear");

    // Reset values
    $display("tb_regs: reset values");
    rd_expect(16'h0000, 32'h47465453, "ID");
    rd_expect(16'h0004, 32'h00000100, "VERSION");
    for (int b = 0; b < 4; b++) rd_expect(16'(8 + 4 * b), exp_build[b], "BUILD");
    rd_expect(16'h0060, 32'h00000400, "SW_FREE_CELLS");
    rd_expect(16'h0064, 32'h0, "SW_LEARN_DROPS");
    rd_expect(16'h0068, 32'h0, "SW_SPARE_CELLS");
    rd_expect(16'h0084, 32'h0000000C, "TB_INCR_NS");
    rd_expect(16'h0098, 32'h0, "TB_LOAD_NS");
    rd_expect(16'h009C, 32'h0, "TB_SLEW");
    rd_expect(16'h00A0, 32'h0, "TB_CTRL");
    rd_expect(16'h00A4, 32'h0, "TB_STATUS");
    rd_expect(16'h00AC, 32'h0, "TB_TIME_SEC_LO");
    rd_expect(16'h00B0, 32'h0, "TB_TIME_SEC_HI");
    rd_expect(16'h00C0, 32'h0, "IRQ_STATUS");
    rd_expect(16'h00C8, 32'h0, "IRQ_SWAP");
    rd_expect(16'h00D0, 32'h0, "IRQ_TS");
    rd_expect(16'h00D8, 32'h0, "IRQ_DROP");
    rd_expect(16'h0100, 32'h0, "TBL_CMD");
    for (int unsigned a = 16'h0200; a <= 16'h0210; a += 4) rd_expect(16'(a), 32'h0, "GCL window");
    for (int unsigned e = 0; e < NumEngines; e++) begin
      for (int unsigned o = 0; o <= 8'h28; o += 4)
      rd_expect(engine_addr(e, 8'(o)), 32'h0, "engine");
      rd_expect(engine_addr(e, 8'h2C), 32'h0000FFFF, "GCL_GATE_STATE");
    end
    for (int unsigned p = 0; p <= N; p++) begin
      rd_expect(port_addr(p, 12'h004), (p < N && CFG.merge_mask[p]) ? 32'h2 : 32'h0, "PORT_STATUS");
      rd_expect(port_addr(p, 12'h01C), 32'h0, "PORT_CELLS_USED");
      if (p < N) begin
        for (int unsigned o = 12'h024; o <= 12'h03C; o += 4) begin
          if (o != 12'h030) rd_expect(port_addr(p, 12'(o)), 32'h0, "timestamp");
        end
      end
    end
    foreach (plain[i]) rd_expect(plain[i].addr, plain[i].reset, "reset value");
    check(tb_ctl.incr == 40'h0C_8000_0000, "reset increment");
    check(!tb_ctl.step_req && !tb_ctl.load_req && !tb_ctl.slew_req, "no time base request");
    check(irq == 1'b0, "irq low after reset");
    check_outputs();

    // Read-write registers with random strobes
    $display("tb_regs: read-write registers");
    for (int unsigned n = 0; n < 6 * plain.size(); n++) begin
      plain_t entry;
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] expected;
      entry = plain[$urandom_range(plain.size()-1)];
      value = $urandom;
      strb  = 4'($urandom_range(1, 15));
      // Keep preemption off the ports without a merge sublayer
      if (entry.addr >= 16'h1000 && entry.addr[8:0] == 9'h014) begin
        if (!CFG.merge_mask[(32'(entry.addr)-32'h1000)/32'h200]) value[8] = 1'b0;
      end
      expected = ((shadow[entry.addr] & ~strobe_bits(strb)) | (value & strobe_bits(strb))) &
          entry.bits;
      wr_strb(entry.addr, value, strb);
      shadow[entry.addr] = expected;
      rd_expect(entry.addr, expected, "read back");
    end
    check_outputs();

    // Writes to read-only registers change nothing
    $display("tb_regs: read-only registers and unmapped addresses");
    begin
      logic [15:0] read_only[$];
      read_only = '{
          16'h0000,
          16'h0004,
          16'h0008,
          16'h000C,
          16'h0010,
          16'h0014,
          16'h0060,
          16'h0064,
          16'h0068,
          16'h00A4,
          16'h00AC,
          16'h00B0,
          16'h00D0,
          16'h0104
      };
      for (int unsigned e = 0; e < NumEngines; e++) begin
        for (int unsigned o = 8'h1C; o <= 8'h2C; o += 4) read_only.push_back(engine_addr(e, 8'(o)));
      end
      for (int unsigned p = 0; p <= N; p++) begin
        read_only.push_back(port_addr(p, 12'h004));
        read_only.push_back(port_addr(p, 12'h01C));
        read_only.push_back(port_addr(p, 12'(12'h104 + 8 * $urandom_range(31))));
        if (p < N) begin
          read_only.push_back(port_addr(p, 12'h024));
          read_only.push_back(port_addr(p, 12'h03C));
        end
      end
      foreach (read_only[i]) wr_err(read_only[i], $urandom, 4'hf, "read-only register");
      rd_expect(16'h0000, 32'h47465453, "ID after a write");
    end

    // Unmapped and misaligned addresses
    begin
      logic [15:0] holes[$];
      holes = '{
          16'h001C,
          16'h003C,
          16'h0054,
          16'h005C,
          16'h006C,
          16'h00B4,
          16'h00E0,
          16'h0108,
          16'h010C,
          16'h0128,
          16'h0140,
          16'h0218,
          16'h0300,
          16'h03FC,
          16'h0FFC,
          16'hFFFC
      };
      holes.push_back(engine_addr(NumEngines, 8'h00));
      holes.push_back(port_addr(N + 1, 12'h000));
      holes.push_back(port_addr(N, 12'h010));
      holes.push_back(port_addr(N, 12'h014));
      holes.push_back(port_addr(N, 12'h020));
      holes.push_back(port_addr(N, 12'h030));
      holes.push_back(port_addr(0, 12'h080));
      holes.push_back(port_addr(0, 12'h0C0));
      holes.push_back(port_addr(0, 12'h0FC));
      holes.push_back(engine_addr(0, 8'h30));
      foreach (holes[i]) begin
        rd_err(holes[i], "unmapped");
        wr_err(holes[i], $urandom, 4'hf, "unmapped");
      end
      rd_err(16'h0019, "misaligned");
      wr_err(16'h001A, 32'h1, 4'hf, "misaligned");
      rd_err(16'h0401, "misaligned");
      rd_err(16'h1002, "misaligned");
      rd_expect(16'h0018, shadow[16'h0018], "SCRATCH after misaligned write");
    end

    // Values the map marks as errors
    $display("tb_regs: field errors");
    wr_err(16'h0098, 32'd1_000_000_000, 4'hf, "load ns of 10^9");
    wr(16'h0098, 32'd999_999_999);
    rd_expect(16'h0098, 32'd999_999_999, "TB_LOAD_NS");
    wr_err(16'h0084, 32'h0D, 4'h1, "partial increment write");
    wr_err(16'h00A0, 32'h3, 4'hf, "two time base actions");
    wr_err(16'h00A0, 32'h1, 4'h1, "partial action write");
    wr_err(16'h0200, 32'(NumEngines), 4'hf, "engine above N");
    // A 10-bit index cannot reach a depth of 1,024
    if (Depth < 1024) wr_err(16'h0204, 32'(Depth), 4'hf, "index at the depth");
    else wr(16'h0204, 32'(Depth));
    rd_expect(16'h0204, 32'h0, "GCL_INDEX");
    wr_err(16'h0210, 32'h3, 4'hf, "operation 3");
    for (int unsigned p = 0; p < N; p++) begin
      if (!CFG.merge_mask[p]) wr_err(port_addr(p, 12'h014), 32'h1FF, 4'hf, "preemption off merge");
    end
    for (int unsigned e = 0; e < NumEngines; e++) begin
      wr_err(engine_addr(e, 8'h0C), 32'd1_000_000_000, 4'hf, "base ns of 10^9");
    end
    check_outputs();

    // Time base
    $display("tb_regs: time base");
    begin
      logic [63:0] step_value;
      int unsigned pulses_before;
      wr(16'h0080, 32'h7FFFA999);
      check(tb_ctl.incr == 40'h0C_8000_0000, "increment waits for the ns write");
      wr(16'h0084, 32'h0000000C);
      check(tb_ctl.incr == 40'h0C_7FFF_A999, "ptp_adjust(-412) increment");
      rd_expect(16'h0080, 32'h7FFFA999, "TB_INCR_FRAC");
      shadow[16'h0080] = 32'h7FFFA999;

      step_value = {$urandom, $urandom};
      wr(16'h0088, step_value[31:0]);
      wr(16'h008C, step_value[63:32]);
      shadow[16'h0088] = step_value[31:0];
      shadow[16'h008C] = step_value[63:32];
      pulses_before = step_pulses;
      wr(16'h00A0, 32'h1);
      repeat (2) @(negedge clk);
      check(step_pulses == pulses_before + 1 && last_step_ns == step_value, "step request");
      rd_expect(16'h00A4, 32'h1, "STEP_BUSY");
      wr_err(16'h00A0, 32'h1, 4'hf, "step while busy");
      wr_err(16'h00A0, 32'h2, 4'hf, "load while busy");
      pulse_apply();
      rd_expect(16'h00A4, 32'h0, "STEP_BUSY after the apply");
      rd_expect(16'h00C0, 32'h2, "STEP_DONE");
      wr(16'h00C0, 32'h2);
      rd_expect(16'h00C0, 32'h0, "STEP_DONE cleared");

      // A latent error pulse sets FRER_LATENT and raises the line when enabled
      wr(16'h00C4, 32'h0);
      wr(16'h00CC, 32'h0);
      wr(16'h00D4, 32'h0);
      wr(16'h00DC, 32'h0);
      @(negedge clk);
      frer_latent = 1'b1;
      @(negedge clk);
      frer_latent = 1'b0;
      rd_expect(16'h00C0, 32'h4, "FRER_LATENT");
      check(!irq, "no interrupt while FRER_LATENT is disabled");
      wr(16'h00C4, 32'h4);
      repeat (2) @(negedge clk);
      check(irq, "interrupt with FRER_LATENT enabled");
      wr(16'h00C0, 32'h4);
      rd_expect(16'h00C0, 32'h0, "FRER_LATENT cleared");
      wr(16'h00C4, 32'h0);

      wr(16'h0090, 32'h89ABCDEF);
      wr(16'h0094, 32'h00004567);
      wr(16'h0098, 32'd123456789);
      shadow[16'h0090] = 32'h89ABCDEF;
      shadow[16'h0094] = 32'h00004567;
      pulses_before = load_pulses;
      wr(16'h00A0, 32'h2);
      repeat (2) @(negedge clk);
      check(
          load_pulses == pulses_before + 1 && last_load_time.sec == 48'h4567_89AB_CDEF &&
                last_load_time.ns == 30'd123456789,
          "load request");
      pulse_apply();

      wr(16'h009C, 32'hFFFF_FC18);
      pulses_before = slew_pulses;
      wr(16'h00A0, 32'h4);
      repeat (2) @(negedge clk);
      check(slew_pulses == pulses_before + 1 && last_slew_ns == 32'hFFFF_FC18, "slew request");
      slew_left = 32'h0000_0123;
      rd_expect(16'h009C, 32'h0000_0123, "slew still to apply");
      rd_expect(16'h00A4, 32'h2, "SLEW_BUSY");
      slew_left = '0;
      rd_expect(16'h00A4, 32'h0, "slew done");
      pulses_before = step_pulses + load_pulses + slew_pulses;
      wr(16'h00A0, 32'h0);
      repeat (2) @(negedge clk);
      check(step_pulses + load_pulses + slew_pulses == pulses_before,
            "no request for a zero TB_CTRL");

      now.ptp.sec = 48'h0123_4567_89AB;
      now.ptp.ns  = 30'd987654321;
      rd_expect(16'h00A8, 32'd987654321, "TB_TIME_NS");
      now.ptp.sec = 48'h0;
      rd_expect(16'h00AC, 32'h456789AB, "latched seconds low");
      rd_expect(16'h00B0, 32'h00000123, "latched seconds high");
    end

    // Interrupt registers and the line
    $display("tb_regs: interrupts");
    begin
      int unsigned p;
      foreach (shadow[a]) begin
        if (a == 16'h00C4 || a == 16'h00CC || a == 16'h00D4 || a == 16'h00DC) begin
          wr(a, 32'h0);
          shadow[a] = 32'h0;
        end
      end
      wr(16'h00C0, 32'hFFFF_FFFF);
      wr(16'h00C8, 32'hFFFF_FFFF);
      wr(16'h00D8, 32'hFFFF_FFFF);
      rd_expect(16'h00C0, 32'h0, "IRQ_STATUS cleared");
      rd_expect(16'h00C8, 32'h0, "IRQ_SWAP cleared");
      check(irq == 1'b0, "irq with every enable clear");
      p = $urandom_range(N);
      pulse_drop(p);
      rd_expect(16'h00D8, 32'(1) << p, "IRQ_DROP");
      check(irq == 1'b0, "irq masked");
      wr(16'h00DC, 32'(1) << p);
      shadow[16'h00DC] = 32'(1) << p;
      repeat (2) @(negedge clk);
      check(irq == 1'b1, "irq for an enabled drop");
      wr_strb(16'h00D8, 32'hFFFF_FFFF, 4'b0000);
      rd_expect(16'h00D8, 32'(1) << p, "W1C with no bytes enabled");
      wr(16'h00D8, 32'hFFFF_FFFF);
      repeat (2) @(negedge clk);
      rd_expect(16'h00D8, 32'h0, "IRQ_DROP cleared");
      check(irq == 1'b0, "irq after the clear");

      // Timestamp bits follow the FIFOs
      p = $urandom_range(N - 1);
      ts_queue[p][1].push_back('{time_stamp: '{sec: 48'h1, ns: 30'h2}, seq_id: 16'h3,
                               msg_type: 4'h4});
      repeat (3) @(negedge clk);
      rd_expect(16'h00D0, 32'(1) << (16 + p), "IRQ_TS transmit bit");
      wr(16'h00D4, 32'(1) << (16 + p));
      shadow[16'h00D4] = 32'(1) << (16 + p);
      repeat (2) @(negedge clk);
      check(irq == 1'b1, "irq for a timestamp");
      rd_expect(port_addr(p, 12'h030), 32'h8004_0003, "TS_TX_POP");
      repeat (3) @(negedge clk);
      rd_expect(16'h00D0, 32'h0, "IRQ_TS after the pop");
      check(irq == 1'b0, "irq after the pop");
      wr(16'h00D4, 32'h0);
      shadow[16'h00D4] = 32'h0;
    end

    // Timestamp pops
    $display("tb_regs: timestamp FIFOs");
    for (int unsigned n = 0; n < 40; n++) begin
      int unsigned p;
      int unsigned d;
      gft_ts_entry_t entry;
      logic [11:0] pop_offset;
      p = $urandom_range(N - 1);
      d = $urandom_range(1);
      pop_offset = d ? 12'h030 : 12'h020;
      entry.time_stamp.sec = {16'($urandom), $urandom};
      entry.time_stamp.ns = 30'($urandom_range(999_999_999));
      entry.seq_id = 16'($urandom);
      entry.msg_type = 4'($urandom);
      if ($urandom_range(3) == 0) begin
        // Empty FIFO: VALID clear and the time registers kept
        logic [31:0] kept;
        rd(port_addr(p, pop_offset + 12'h004), kept);
        if (ts_queue[p][d].size() == 0) begin
          rd_expect(port_addr(p, pop_offset), 32'h0, "pop of an empty FIFO");
          rd_expect(port_addr(p, pop_offset + 12'h004), kept, "time kept after an empty pop");
        end
      end else begin
        logic overflow;
        overflow = ($urandom_range(3) == 0);
        ts_queue[p][d].push_back(entry);
        if (overflow) begin
          @(negedge clk);
          ts_lost[p][d] = 1'b1;
          @(negedge clk);
          ts_lost = '0;
        end
        while (ts_queue[p][d].size() > 1) void'(ts_queue[p][d].pop_front());
        rd_expect(port_addr(p, pop_offset), {1'b1, overflow, 10'd0, entry.msg_type, entry.seq_id},
                  "TS pop");
        rd_expect(port_addr(p, pop_offset + 12'h004), entry.time_stamp.sec[31:0], "TS seconds low");
        rd_expect(port_addr(p, pop_offset + 12'h008), 32'(entry.time_stamp.sec[47:32]),
                  "TS seconds high");
        rd_expect(port_addr(p, pop_offset + 12'h00C), 32'(entry.time_stamp.ns), "TS ns");
        rd_expect(port_addr(p, pop_offset), 32'h0, "FIFO empty after the pop");
      end
    end

    // Counters: the low word latches the high word of the same counter
    $display("tb_regs: counters");
    for (int unsigned n = 0; n < 200; n++) begin
      int unsigned p;
      int unsigned k;
      logic listed;
      logic [63:0] value;
      p = $urandom_range(N);
      k = $urandom_range(95);
      listed = counter_listed(k);
      value = listed ? counter_value[p][k] : 64'h0;
      rd_expect(counter_addr(p, k, 0), value[31:0], "counter low word");
      if ($urandom_range(1)) begin
        // The high word was latched by the low read
        counter_value[p][k] = counter_value[p][k] + 64'h1_0000_0000;
        rd_expect(counter_addr(p, k, 1), value[63:32], "latched high word");
        value = listed ? counter_value[p][k] : 64'h0;
        rd_expect(counter_addr(p, k, 1), value[63:32], "unlatched high word");
      end else begin
        int unsigned other;
        other = (k + 1 + $urandom_range(94)) % 96;
        counter_value[p][k] = counter_value[p][k] + 64'h1_0000_0000;
        rd(counter_addr(p, other, 0), data);
        value = listed ? counter_value[p][k] : 64'h0;
        rd_expect(counter_addr(p, k, 1), value[63:32], "high word after another read");
      end
    end

    // The statistics block refuses writes and ends past the CPU port
    wr_err(counter_addr(0, 32, 0), 32'h1, 4'hf, "write to a statistics counter");
    rd_err(16'(32'h8000 + 32'h200 * (N + 1)), "statistics of a port above N");

    // Port state inputs
    for (int unsigned p = 0; p <= N; p++) begin
      cells_used[p] = 11'($urandom);
      port_in_reset[p] = 1'($urandom);
    end
    free_cells  = 11'($urandom);
    spare_cells = 6'($urandom);
    learn_drops = $urandom;
    @(negedge clk);
    rd_expect(16'h0060, 32'(free_cells), "SW_FREE_CELLS");
    rd_expect(16'h0068, 32'(spare_cells), "SW_SPARE_CELLS");
    rd_expect(16'h0064, learn_drops, "SW_LEARN_DROPS");
    for (int unsigned p = 0; p <= N; p++) begin
      rd_expect(port_addr(p, 12'h01C), 32'(cells_used[p]), "PORT_CELLS_USED");
      rd_expect(port_addr(p, 12'h004), {30'd0, p < N && CFG.merge_mask[p], port_in_reset[p]},
                "PORT_STATUS");
    end

    // Table commands
    $display("tb_regs: table commands");
    for (int unsigned n = 0; n < 120; n++) begin
      int unsigned t;
      int unsigned op;
      logic legal;
      logic [5:0][31:0] words;
      logic [15:0] index;
      t  = $urandom_range(7);
      op = $urandom_range(7);
      unique case (t)
        0: legal = (op == 0 || op == 2 || op == 3 || op == 4);
        1, 3, 4: legal = (op == 0 || op == 1);
        2: legal = (op <= 3);
        default: legal = 1'b0;
      endcase
      if (n % 3 != 0 && !legal) continue;
      for (int w = 0; w < 6; w++) begin
        words[w] = $urandom;
        wr(16'(32'h0110 + 4 * w), words[w]);
        shadow[16'(32'h0110+4*w)] = words[w];
      end
      index = 16'($urandom);
      if (!legal) begin
        wr_err(16'h0100, {index, 9'd0, 3'(t), 1'b0, 3'(op)}, 4'hf, "unsupported table command");
        rd_expect(16'h0104, {30'd0, last_table_err, 1'b0}, "status kept after a refused command");
        continue;
      end
      if (t < NumTables) begin
        table_answer[t].err  = ($urandom_range(3) == 0);
        table_answer[t].data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      end
      wr_err(16'h0100, {index, 9'd0, 3'(t), 1'b0, 3'(op)}, 4'h7, "partial command write");
      table_slow = (n % 2 == 0);
      wr(16'h0100, {index, 9'd0, 3'(t), 1'b0, 3'(op)});
      rd(16'h0104, data);
      check(data[0] || !table_slow, "BUSY while the table works");
      if (table_slow) begin
        wr_err(16'h0100, {index, 9'd0, 3'(t), 1'b0, 3'(op)}, 4'hf, "command while busy");
        wr_err(16'h0114, 32'h0, 4'hf, "data while busy");
      end
      do rd(16'h0104, data); while (data[0]);
      check(data[1] == table_answer[t].err, "table error flag");
      last_table_err = table_answer[t].err;
      check(table_seen[t].size() == 1, $sformatf(
            "table %0d got %0d commands", t, table_seen[t].size()));
      if (table_seen[t].size() != 0) begin
        gft_tbl_req_t seen;
        seen = table_seen[t].pop_front();
        check(seen.op == gft_tbl_op_e'(op) && seen.index == index && seen.data == words,
              "table command fields");
      end
      for (int u = 0; u < NumTables; u++)
      check(table_seen[u].size() == 0, "command to another table");
      rd_expect(16'h0100, {index, 9'd0, 3'(t), 1'b0, 3'(op)}, "TBL_CMD read back");
      for (int w = 0; w < 6; w++) begin
        rd_expect(16'(32'h0110 + 4 * w), (op == 0) ? table_answer[t].data[32*w+:32] : words[w],
                  "table data after command");
        shadow[16'(32'h0110+4*w)] = (op == 0) ? table_answer[t].data[32*w+:32] : words[w];
      end
      rd(16'h00C0, data);
      check(data[0], "TBL_DONE");
      wr(16'h00C0, 32'h1);
    end

    // Admin entry writes
    $display("tb_regs: gate control list writes");
    for (int unsigned n = 0; n < 60; n++) begin
      int unsigned e;
      int unsigned idx;
      logic [15:0] gates;
      logic [31:0] interval;
      int unsigned op;
      gcl_ready_chance = (n % 2) ? 90 : 10;
      e = $urandom_range(N);
      idx = (n % 5 == 0) ? Depth - 1 : $urandom_range(Depth - 1);
      gates = 16'($urandom);
      interval = $urandom;
      op = $urandom_range(2);
      wr(16'h0200, 32'(e));
      wr(16'h0204, 32'(idx));
      wr(16'h0208, 32'(gates));
      wr(16'h020C, interval);
      wr_err(16'h0210, 32'(op), 4'h1, "partial GCL_WRITE");
      wr(16'h0210, 32'(op));
      check(gcl_seen[e].size() == 1, "one admin write");
      if (gcl_seen[e].size() != 0) begin
        gft_gcl_write_t seen;
        seen = gcl_seen[e].pop_front();
        check(
            32'(seen.idx) == idx && seen.entry.gates == gates && seen.entry.interval_ns == interval &&
                  seen.entry.op == gft_gate_op_e'(op),
            "admin write fields");
      end
      rd_expect(16'h0204, (idx == Depth - 1) ? 32'h0 : 32'(idx + 1), "GCL_INDEX advanced");
      rd_expect(16'h0210, 32'(op), "GCL_WRITE read back");
      shadow[16'h0208] = 32'(gates);
      shadow[16'h020C] = interval;
    end
    gcl_ready_chance = 50;

    // Admin entry reads through the window
    $display("tb_regs: gate control list reads");
    for (int unsigned n = 0; n < 40; n++) begin
      int unsigned e;
      int unsigned idx;
      int unsigned reads_before;
      gft_gcl_entry_t want;
      e = $urandom_range(N);
      if (admin_entry[e].num() == 0) continue;
      void'(admin_entry[e].first(idx));
      for (int skip = $urandom_range(admin_entry[e].num() - 1); skip > 0; skip--) begin
        void'(admin_entry[e].next(idx));
      end
      want = admin_entry[e][idx];
      reads_before = gcl_reads;
      wr(16'h0200, 32'(e));
      wr(16'h0204, 32'(idx));
      wr_err(16'h0214, 32'h1, 4'h1, "partial GCL_READ");
      wr(16'h0214, 32'h1);
      check(gcl_reads == reads_before + 1, "one admin read per GCL_READ");
      rd_expect(16'h0208, 32'(want.gates), "GCL_GATES of the entry read");
      rd_expect(16'h020C, want.interval_ns, "GCL_INTERVAL of the entry read");
      rd_expect(16'h0210, 32'(want.op), "GCL_WRITE holds the operation read");
      rd_expect(16'h0204, (idx == Depth - 1) ? 32'h0 : 32'(idx + 1), "GCL_INDEX advanced by a read");
      rd_expect(16'h0214, 32'h0, "GCL_READ reads zero");
      shadow[16'h0208] = 32'(want.gates);
      shadow[16'h020C] = want.interval_ns;
    end
    check(gcl_reads > 10, $sformatf("%0d admin reads", gcl_reads));

    // Commits
    $display("tb_regs: commits");
    for (int unsigned n = 0; n < 24; n++) begin
      int unsigned e;
      logic [10:0] len;
      logic [47:0] sec;
      logic [29:0] ns;
      logic [31:0] cycle;
      logic [31:0] ext;
      gft_ptp_time_t at;
      e = $urandom_range(N);
      len = 11'($urandom_range(1, Depth));
      sec = {16'($urandom), $urandom};
      ns = 30'($urandom_range(999_999_999));
      cycle = (n == 3) ? 32'h0 : 32'd250000;
      ext = 32'd2000;
      // extensions on both sides of the cycle time
      if (n == 9) ext = cycle;
      if (n == 11) ext = cycle - 1;
      if (n == 13) ext = 32'hffff_ffff;
      if (n == 5) len = 11'd0;
      if (n == 7) len = 11'(Depth + 1);
      wr(engine_addr(e, 8'h00), 32'(len));
      wr(engine_addr(e, 8'h04), sec[31:0]);
      wr(engine_addr(e, 8'h08), 32'(sec[47:32]));
      wr(engine_addr(e, 8'h0C), 32'(ns));
      wr(engine_addr(e, 8'h10), cycle);
      wr(engine_addr(e, 8'h14), ext);
      shadow[engine_addr(e, 8'h00)] = 32'(len);
      shadow[engine_addr(e, 8'h04)] = sec[31:0];
      shadow[engine_addr(e, 8'h08)] = 32'(sec[47:32]);
      shadow[engine_addr(e, 8'h10)] = cycle;
      shadow[engine_addr(e, 8'h14)] = ext;
      rd_expect(engine_addr(e, 8'h0C), 32'(ns), "GCL_BASE_NS");
      if (cycle == 0 || len == 0 || 32'(len) > Depth || ext >= cycle) begin
        wr_err(engine_addr(e, 8'h18), 32'h1, 4'hf, "commit of an invalid list");
        rd(engine_addr(e, 8'h1C), data);
        check(!data[0], "no pending after a refused commit");
        continue;
      end
      wr_err(engine_addr(e, 8'h18), 32'h1, 4'h3, "partial commit write");
      wr(engine_addr(e, 8'h18), 32'h1);
      rd(engine_addr(e, 8'h1C), data);
      check(data[0] && !data[1], "PENDING after the commit");
      wr_err(engine_addr(e, 8'h18), 32'h1, 4'hf, "second commit");
      wr(16'h0200, 32'(e));
      wr_err(16'h0210, 32'h0, 4'hf, "admin write while pending");
      // Admin fields may change after the commit without changing it
      wr(engine_addr(e, 8'h10), 32'd1);
      shadow[engine_addr(e, 8'h10)] = 32'd1;
      while (commit_seen[e].size() == 0) @(negedge clk);
      begin
        gft_commit_t seen;
        seen = commit_seen[e].pop_front();
        check(
            seen.base.sec == sec && seen.base.ns == ns && seen.cycle_ns == cycle &&
                  seen.ext_ns == ext && seen.len == len,
            "commit fields");
      end
      rd(engine_addr(e, 8'h1C), data);
      check(data[0] && !data[1], "PENDING while the engine waits");
      at.sec = {16'($urandom), $urandom};
      at.ns  = 30'($urandom_range(999_999_999));
      swap(e, at);
      @(negedge clk);
      rd_expect(engine_addr(e, 8'h1C), 32'h6, "SWAPPED and ACTIVE");
      rd_expect(engine_addr(e, 8'h20), at.sec[31:0], "swap seconds low");
      rd_expect(engine_addr(e, 8'h24), 32'(at.sec[47:32]), "swap seconds high");
      rd_expect(engine_addr(e, 8'h28), 32'(at.ns), "swap ns");
      rd(16'h00C8, data);
      check(data[e], "IRQ_SWAP bit");
      wr(16'h00C8, 32'(1) << e);
      rd(16'h00C8, data);
      check(!data[e], "IRQ_SWAP cleared");
    end
    for (int e = 0; e < NumEngines; e++) check(commit_seen[e].size() == 0, "unexpected commit");

    // Gate states
    for (int unsigned e = 0; e < NumEngines; e++) begin
      gate_status[e].open = 16'($urandom);
      gate_status[e].hold = 1'($urandom);
      @(negedge clk);
      rd_expect(engine_addr(e, 8'h2C), {15'd0, gate_status[e].hold, gate_status[e].open},
                "GCL_GATE_STATE");
    end

    // Everything written earlier is still there
    $display("tb_regs: final read back");
    foreach (plain[i]) rd_expect(plain[i].addr, shadow[plain[i].addr], "final value");
    check_outputs();

    // Reset under traffic restores every reset value
    $display("tb_regs: reset");
    fork
      begin
        repeat (50) wr(16'h0018, $urandom);
      end
      begin
        repeat ($urandom_range(5, 30)) @(negedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    check(rst_n == 1'b0, "reset asserted under traffic");
    @(negedge clk);
    req_valid = 1'b0;
    check(rsp_valid == 1'b0, "no response in reset");
    @(negedge clk);
    rst_n = 1'b1;
    foreach (plain[i]) shadow[plain[i].addr] = plain[i].reset;
    while (table_age <= TableInitCycles + 7 * NumTables) @(negedge clk);
    repeat (4) @(negedge clk);
    foreach (plain[i]) rd_expect(plain[i].addr, plain[i].reset, "value after reset");
    check_outputs();

    $display("tb_regs: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_regs: failed");
    $finish;
  end

endmodule
