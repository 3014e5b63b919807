// Proof harnesses under random stimulus with the properties as concurrent SVA

module tb_formal_sva;
  import gft_pkg::*;
  import gft_formal_pkg::*;

  localparam gft_cfg_t CellCfg = FormalCellCfg;
  localparam int unsigned NumPorts = CellCfg.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CellCfg);
  localparam int unsigned Cells = gft_num_cells(CellCfg);
  localparam int unsigned CellCycles = 40000;
  localparam int unsigned GateCycles = 40000;
  localparam int unsigned GateIdxW = $clog2(FormalGateCfg.gcl_depth);
  localparam int unsigned FrerCycles = 30000;
  localparam int unsigned FrerPaths = 3;

  logic clk = 1'b0;
  logic cell_rst_n = 1'b0;
  logic gate_rst_n = 1'b0;
  logic frer_rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (CellCycles + GateCycles + FrerCycles + 2000) @(posedge clk);
    $fatal(1, "tb_formal_sva: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_formal_sva: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Cell manager harness with random requests

  gft_port_cfg_t [NumPorts:0] port_cfg;
  logic [NumCtx-1:0] alloc_go;
  logic [NumCtx-1:0] end_go;
  logic [NumCtx-1:0] release_go;
  logic [NumCtx-1:0][5:0] len_pick;
  logic [NumCtx-1:0] add_go;
  logic [2:0] add_pick;
  logic drop_go;
  logic [2:0] drop_src;
  logic [3:0] drop_frame;

  gft_cell_mgr_formal u_cell (
      .clk       (clk),
      .rst_n     (cell_rst_n),
      .port_cfg  (port_cfg),
      .alloc_go  (alloc_go),
      .end_go    (end_go),
      .release_go(release_go),
      .len_pick  (len_pick),
      .add_go    (add_go),
      .add_pick  (add_pick),
      .drop_go   (drop_go),
      .drop_src  (drop_src),
      .drop_frame(drop_frame)
  );

  bind gft_cell_mgr_formal gft_cell_mgr_sva #(
      .Cells      (Cells),
      .IdW        (IdW),
      .ReturnBound(ReturnBound)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .free_cells(free_cells),
      .held_count(ghost_held_count),
      .held(ghost_held),
      .alloc_ok(alloc_ok),
      .alloc_cell_id(alloc_rsp.cell_id),
      .ret_fire(ret_fire),
      .ret_frame(ret_frame),
      .ret_cells(5'(ret_cells)),
      .zero(ghost_zero),
      .writer(ghost_writer),
      .cells_of(ghost_cells_of),
      .pipe_busy(pipe_busy),
      .rams_clear(rams_clear),
      .held_total(ghost_held_total),
      .invariants   (inv_fresh && inv_prefetch && inv_list && inv_frames && inv_counts
                     && inv_writers && inv_pipeline && inv_timer && inv_census)
  );

  // Draw a bit that is set with the given chance in percent
  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic cell_drive(input int unsigned busy);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].cell_limit = chance(10) ? (CellW + 1)'($urandom_range(8, 1)) : '1;
    end
    // Leave the CPU port unlimited, drawing no random number
    port_cfg[NumPorts] = '0;
    port_cfg[NumPorts].cell_limit = '1;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      alloc_go[c] = chance(busy);
      end_go[c] = chance(20);
      release_go[c] = chance(30);
      len_pick[c] = 6'($urandom);
      add_go[c] = chance(50);
    end
    add_pick = 3'($urandom);
    drop_go = chance(70);
    drop_src = 3'($urandom_range(4));
    drop_frame = 4'($urandom);
  endtask

  // ---------------------------------------------------------------------
  // Gate engine harness with random lists and commits

  logic [47:0] time_start;
  logic rate_pick;
  logic write_go;
  logic [GateIdxW-1:0] write_idx;
  logic [7:0] write_gates;
  logic [1:0] write_op;
  logic [31:0] write_interval;
  logic commit_go;
  logic [GateIdxW:0] commit_len;
  logic [31:0] commit_cycle;
  logic [31:0] commit_ext;
  logic [31:0] commit_lead;

  gft_gate_engine_formal u_gate (
      .clk           (clk),
      .rst_n         (gate_rst_n),
      .time_start    (time_start),
      .rate_pick     (rate_pick),
      .write_go      (write_go),
      .write_idx     (write_idx),
      .write_gates   (write_gates),
      .write_op      (write_op),
      .write_interval(write_interval),
      .commit_go     (commit_go),
      .commit_len    (commit_len),
      .commit_cycle  (commit_cycle),
      .commit_ext    (commit_ext),
      .commit_lead   (commit_lead)
  );

  bind gft_gate_engine_formal gft_gate_engine_sva #(
      .IdxW(IdxW)
  ) u_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .pending        (status.pending),
      .swapped        (status.swapped),
      .open           (gate.open),
      .swap_seen      (swap_seen),
      .gates_from_list(gates_from_list),
      .new_entry0     (MaxGates'(ghost_bank[list_bank][0])),
      .ram_we         (u_dut.ram_we && !u_dut.clearing),
      .ram_addr       (u_dut.ram_addr),
      .list_bank      (list_bank),
      .ghost_pending  (ghost_pending),
      .banks_match    (inv_ram),
      .reads_match    (inv_reads),
      .running_match  (inv_main),
      .pending_match  (inv_first),
      .status_match   (inv_status)
  );

  task automatic gate_drive();
    time_start = {16'h0, $urandom};
    rate_pick = 1'($urandom);
    write_go = chance(40);
    write_idx = GateIdxW'($urandom);
    write_gates = 8'($urandom);
    write_op = 2'($urandom);
    write_interval = $urandom_range(600, 90);
    commit_go = chance(4);
    commit_len = (GateIdxW + 1)'($urandom_range(FormalGateCfg.gcl_depth, 1));
    commit_cycle = $urandom_range(4000, 90);
    commit_ext = $urandom_range(500);
    commit_lead = $urandom_range(3000);
  endtask

  // ---------------------------------------------------------------------
  // FRER harness with random paths, losses and admission

  logic [2:0] frer_hist_pick;
  logic frer_header_go;
  logic [1:0] frer_header_path;
  logic [3:0] frer_seq_pick;
  logic frer_rtag_pick;
  logic frer_stream_pick;
  logic [FrerPaths-1:0] frer_end_go;
  logic [FrerPaths-1:0] frer_good_pick;
  logic [FrerPaths-1:0] frer_done_go;
  logic [FrerPaths-1:0] frer_admit_pick;
  logic [FrerPaths-1:0] frer_bad_pick;
  logic frer_cut_pick;
  logic [FrerPaths-1:0] frer_cut_good_pick;
  logic frer_leave_go;
  logic [1:0] frer_leave_path;
  int unsigned seq_base;

  gft_frer_formal #(
      .CutCommits(1'b1)
  ) u_frer (
      .clk        (clk),
      .rst_n      (frer_rst_n),
      .hist_pick  (frer_hist_pick),
      .header_go  (frer_header_go),
      .header_path(frer_header_path),
      .seq_pick   (frer_seq_pick),
      .rtag_pick  (frer_rtag_pick),
      .stream_pick(frer_stream_pick),
      .end_go     (frer_end_go),
      .good_pick  (frer_good_pick),
      .done_go    (frer_done_go),
      .admit_pick (frer_admit_pick),
      .bad_pick   (frer_bad_pick),
      .cut_pick   (frer_cut_pick),
      .cut_good_pick(frer_cut_good_pick),
      .leave_go   (frer_leave_go),
      .leave_path (frer_leave_path)
  );

  bind gft_frer_formal gft_frer_sva #(
      .NumPaths    (NumPaths),
      .Window      (Window),
      .ReleaseBound(ReleaseBound)
  ) u_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .verdict_seen   (verdict_seen),
      .verdict_pass   (verdict.pass),
      .verdict_good   (verdict_good),
      .verdict_recover(verdict_recover),
      .verdict_parked (verdict_role == FrerParked),
      .verdict_given_up(verdict_given_up),
      .verdict_index  (verdict_index),
      .verdict_behind (verdict_behind),
      .committed      (committed),
      .passed_open    (passed_open_any),
      .cut_delivered  (cut_delivered),
      .verdict_cut_left(verdict_cut_left),
      .cut_once       (cut_once),
      .kept_for_cut   (kept_for_cut),
      .kept_released  (kept_released),
      .commit_fire    (commit_fire),
      .records_owned  (records_owned),
      .slot_free      (slot_free),
      .record_valid   (record_valid)
  );

  // Numbers climb slowly through the window, each path sending most of them
  task automatic frer_drive();
    frer_hist_pick = 3'($urandom);
    frer_header_go = chance(60);
    frer_header_path = 2'($urandom_range(FrerPaths - 1));
    frer_seq_pick = 4'((seq_base >> 4) + $urandom_range(2));
    frer_rtag_pick = chance(95);
    frer_stream_pick = chance(5);
    frer_end_go = FrerPaths'($urandom);
    frer_good_pick = {chance(85), chance(85), chance(85)};
    frer_done_go = FrerPaths'($urandom);
    frer_admit_pick = {chance(90), chance(90), chance(90)};
    frer_bad_pick = {chance(10), chance(10), chance(10)};
    frer_cut_pick = chance(40);
    frer_cut_good_pick = {chance(70), chance(70), chance(70)};
    frer_leave_go = chance(50);
    frer_leave_path = 2'($urandom_range(FrerPaths - 1));
    seq_base = (seq_base + 1) % 256;
  endtask

  // ---------------------------------------------------------------------
  // Run the harnesses, each with one reset under traffic

  int unsigned refills;
  int unsigned live_swaps;
  int unsigned cut_commits;
  int unsigned kept_commits;

  always @(posedge clk) begin
    if (frer_rst_n && u_frer.cut_valid && u_frer.cut_ready) begin
      cut_commits++;
      for (int unsigned i = 0; i < u_frer.NumRec; i++) begin
        if (u_frer.unit_rec[i].valid && (u_frer.unit_rec[i].state == gft_frer_pkg::RecCut) &&
            (u_frer.rec_ctx(i) == 32'(u_frer.cut_msg.ctx)) &&
            (u_frer.unit_rec[i].seq == u_frer.cut_msg.seq)) begin
          kept_commits++;
        end
      end
    end
    if (cell_rst_n && u_cell.u_dut.refill_read) refills++;
    if (gate_rst_n && u_gate.swap_seen && u_gate.ghost_active) live_swaps++;
  end

  initial begin
    process::self().srandom(32'd20261220);
    refills = 0;
    live_swaps = 0;
    cut_commits = 0;
    kept_commits = 0;
    cell_drive(0);
    gate_drive();

    // Cell manager
    $display("tb_formal_sva: cell manager, %0d cells, %0d cycles", Cells, CellCycles);
    repeat (3) @(negedge clk);
    cell_rst_n = 1'b1;
    for (int unsigned i = 0; i < CellCycles; i++) begin
      @(negedge clk);
      cell_drive((i % 4000 < 2000) ? 60 : 15);
      if (i == CellCycles / 2) begin
        cell_rst_n = 1'b0;
        @(negedge clk);
        cell_rst_n = 1'b1;
      end
      if (i % 10000 == 9999) begin
        $display("tb_formal_sva: cell cycle %0d, %0d allocations, %0d returns", i + 1,
                 u_cell.u_sva.allocs, u_cell.u_sva.returns);
      end
    end
    cell_drive(0);
    repeat (400) @(negedge clk);

    check(u_cell.u_sva.allocs >= 2000, $sformatf("only %0d allocations", u_cell.u_sva.allocs));
    check(u_cell.u_sva.returns >= 500, $sformatf("only %0d returns", u_cell.u_sva.returns));
    check(refills >= 500, $sformatf("only %0d refills from the free list", refills));
    check(u_cell.u_sva.failures == 0, $sformatf("%0d cell property failures", u_cell.u_sva.failures
          ));
    checks += u_cell.u_sva.allocs + u_cell.u_sva.returns;

    // Gate engine
    $display("tb_formal_sva: gate engine, depth %0d, %0d cycles", FormalGateCfg.gcl_depth,
             GateCycles);
    @(negedge clk);
    gate_rst_n = 1'b1;
    for (int unsigned i = 0; i < GateCycles; i++) begin
      @(negedge clk);
      gate_drive();
      if (i == GateCycles / 2) begin
        gate_rst_n = 1'b0;
        @(negedge clk);
        gate_rst_n = 1'b1;
      end
      if (i % 10000 == 9999) begin
        $display("tb_formal_sva: gate cycle %0d, %0d swaps, %0d admin writes", i + 1,
                 u_gate.u_sva.swaps, u_gate.u_sva.writes);
      end
    end

    check(u_gate.u_sva.swaps >= 20, $sformatf("only %0d swaps", u_gate.u_sva.swaps));
    check(live_swaps >= 10, $sformatf("only %0d swaps of a running list", live_swaps));
    check(u_gate.u_sva.writes >= 200, $sformatf("only %0d admin writes", u_gate.u_sva.writes));
    check(u_gate.u_sva.failures == 0, $sformatf("%0d gate property failures", u_gate.u_sva.failures
          ));
    checks += u_gate.u_sva.swaps + u_gate.u_sva.writes;

    // FRER, restarted every 1,000 cycles because the numbers run out
    $display("tb_formal_sva: FRER, history %0d, %0d cycles", FormalFrerCfg.frer_history,
             FrerCycles);
    seq_base = 0;
    frer_drive();
    for (int unsigned i = 0; i < FrerCycles; i++) begin
      @(negedge clk);
      frer_rst_n = (i % 1000) >= 2;
      if ((i % 1000) == 0) seq_base = 0;
      frer_drive();
      if (i % 10000 == 9999) begin
        $display("tb_formal_sva: FRER cycle %0d, %0d passes, %0d commits", i + 1,
                 u_frer.u_sva.passes, u_frer.u_sva.commits);
      end
    end

    check(u_frer.u_sva.commits >= 300, $sformatf("only %0d commits", u_frer.u_sva.commits));
    check(u_frer.u_sva.good_discards >= 50, $sformatf(
          "only %0d good copies discarded", u_frer.u_sva.good_discards));
    check(u_frer.u_sva.parked_passes >= 5, $sformatf(
          "only %0d parked copies passed", u_frer.u_sva.parked_passes));
    check(u_frer.u_sva.given_up >= 5, $sformatf(
          "only %0d parked copies given up", u_frer.u_sva.given_up));
    $display("tb_formal_sva: FRER, %0d cut-through commits, %0d of kept records", cut_commits,
             kept_commits);
    check(cut_commits >= 100, $sformatf("only %0d cut-through commits", cut_commits));
    check(kept_commits >= 10, $sformatf("only %0d commits of kept records", kept_commits));
    check(u_frer.u_sva.failures == 0, $sformatf("%0d FRER property failures", u_frer.u_sva.failures
          ));
    checks += u_frer.u_sva.passes + u_frer.u_sva.good_discards;

    $display("tb_formal_sva: %0d passed, %0d failed", checks - errors, errors);
    if (errors > 0) $fatal(1, "tb_formal_sva: %0d failed", errors);
    $finish;
  end

endmodule
