// Cell manager unit test

module tb_cell_mgr;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned NumEgr = NumPorts + 1;
  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned RowBits = $bits(gft_frame_row_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_cell_mgr: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_cell_mgr: %s", what);
    end
  endtask

  // DUT
  gft_port_cfg_t [NumPorts-1:0] port_cfg;
  logic [NumCtx-1:0] alloc_valid;
  gft_alloc_req_t [NumCtx-1:0] alloc_req;
  logic [NumCtx-1:0] alloc_ready;
  gft_alloc_rsp_t alloc_rsp;
  logic [NumCtx-1:0] ft_valid;
  gft_ft_write_t [NumCtx-1:0] ft_wr;
  logic [NumCtx-1:0] ft_ready;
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
  logic ref_add_valid;
  gft_ref_add_t ref_add;
  logic [NumCtx-1:0] ref_dec_ing_valid;
  logic [NumCtx-1:0][CellW-1:0] ref_dec_ing_frame;
  logic [NumCtx-1:0] ref_dec_ing_ready;
  logic [NumEgr-1:0] ref_dec_egr_valid;
  logic [NumEgr-1:0][CellW-1:0] ref_dec_egr_frame;
  logic [NumEgr-1:0] ref_dec_egr_ready;
  logic ref_dec_que_valid;
  logic [CellW-1:0] ref_dec_que_frame;
  logic ref_dec_que_ready;
  logic [CellW:0] free_cells;
  logic [CFG.num_ports:0][CellW:0] port_cells;

  gft_cell_mgr #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cfg         (port_cfg),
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
      .port_cells       (port_cells)
  );

  // ---------------------------------------------------------------------
  // Model: which cells are held, by which port, and each frame's count

  bit model_held[Cells];
  int model_port_held[NumEgr];
  int model_ref[Cells];
  int model_allocated = 0;
  int model_cells_of[Cells];
  int model_port_of[Cells];
  int unsigned frames_freed = 0;

  function automatic void model_take(int unsigned cell_id, int unsigned port);
    model_held[cell_id] = 1'b1;
    model_port_held[port]++;
    model_allocated++;
  endfunction

  // A frame returns all its cells once its count is zero
  int frame_chain[Cells][$];
  gft_frame_row_t rows[Cells];

  function automatic void model_release(int unsigned frame);
    for (int unsigned i = 0; i < frame_chain[frame].size(); i++) begin
      model_held[frame_chain[frame][i]] = 1'b0;
      model_port_held[model_port_of[frame]]--;
      model_allocated--;
    end
    frames_freed++;
  endfunction

  // ---------------------------------------------------------------------
  // Bus tasks; inputs change at the falling edge, handshakes complete at
  // the rising edge

  task automatic do_alloc(input int unsigned ctx, input logic first, input int unsigned prev,
                          output logic ok, output int unsigned cell_id);
    @(negedge clk);
    alloc_valid[ctx] = 1'b1;
    alloc_req[ctx].first = first;
    alloc_req[ctx].prev = CellW'(prev);
    alloc_req[ctx].port = PortW'(gft_ctx_port(CFG, ctx));
    do @(posedge clk); while (!alloc_ready[ctx]);
    ok = alloc_rsp.ok;
    cell_id = alloc_rsp.cell_id;
    if (ok) begin
      check(!model_held[cell_id], $sformatf("cell %0d handed out while held", cell_id));
      model_take(cell_id, gft_ctx_port(CFG, ctx));
    end
    @(negedge clk);
    alloc_valid[ctx] = 1'b0;
  endtask

  task automatic do_ft_write(input int unsigned ctx, input gft_ft_write_t wr);
    @(negedge clk);
    ft_valid[ctx] = 1'b1;
    ft_wr[ctx] = wr;
    do @(posedge clk); while (!ft_ready[ctx]);
    @(negedge clk);
    ft_valid[ctx] = 1'b0;
  endtask

  // Egress-indexed ports are shared by the context processes
  bit ft_rd_busy  [NumEgr];
  bit nx_rd_busy  [NumEgr];
  bit egr_dec_busy[NumEgr];

  task automatic do_ft_read(input int unsigned egr, input int unsigned frame,
                            output gft_frame_row_t row);
    while (ft_rd_busy[egr]) @(negedge clk);
    ft_rd_busy[egr] = 1'b1;
    @(negedge clk);
    ft_rd_valid[egr] = 1'b1;
    ft_rd_frame[egr] = CellW'(frame);
    do @(posedge clk); while (!ft_rd_ready[egr]);
    @(negedge clk);
    ft_rd_valid[egr] = 1'b0;
    do @(posedge clk); while (!ft_rd_rsp_valid[egr]);
    row = ft_rd_row;
    ft_rd_busy[egr] = 1'b0;
  endtask

  task automatic do_nx_read(input int unsigned egr, input int unsigned cell_id,
                            output int unsigned next);
    while (nx_rd_busy[egr]) @(negedge clk);
    nx_rd_busy[egr] = 1'b1;
    @(negedge clk);
    nx_rd_valid[egr] = 1'b1;
    nx_rd_cell[egr]  = CellW'(cell_id);
    do @(posedge clk); while (!nx_rd_ready[egr]);
    @(negedge clk);
    nx_rd_valid[egr] = 1'b0;
    do @(posedge clk); while (!nx_rd_rsp_valid[egr]);
    next = nx_rd_next;
    nx_rd_busy[egr] = 1'b0;
  endtask

  bit add_busy = 1'b0;
  bit que_busy = 1'b0;

  task automatic do_ref_add(input int unsigned frame, input int unsigned count);
    while (add_busy) @(negedge clk);
    add_busy = 1'b1;
    @(negedge clk);
    ref_add_valid = 1'b1;
    ref_add.frame = CellW'(frame);
    ref_add.count = 5'(count);
    model_ref[frame] += count;
    @(negedge clk);
    ref_add_valid = 1'b0;
    add_busy = 1'b0;
  endtask

  // Source 0 is the writer, 1 an egress reader, 2 the queue manager
  task automatic do_ref_dec(input int unsigned source, input int unsigned index,
                            input int unsigned frame);
    if (source == 2) begin
      while (que_busy) @(negedge clk);
      que_busy = 1'b1;
    end else if (source == 1) begin
      while (egr_dec_busy[index]) @(negedge clk);
      egr_dec_busy[index] = 1'b1;
    end
    @(negedge clk);
    case (source)
      0: begin
        ref_dec_ing_valid[index] = 1'b1;
        ref_dec_ing_frame[index] = CellW'(frame);
        do @(posedge clk); while (!ref_dec_ing_ready[index]);
      end
      1: begin
        ref_dec_egr_valid[index] = 1'b1;
        ref_dec_egr_frame[index] = CellW'(frame);
        do @(posedge clk); while (!ref_dec_egr_ready[index]);
      end
      default: begin
        ref_dec_que_valid = 1'b1;
        ref_dec_que_frame = CellW'(frame);
        do @(posedge clk); while (!ref_dec_que_ready);
      end
    endcase
    model_ref[frame]--;
    check(model_ref[frame] >= 0, $sformatf("frame %0d count below zero", frame));
    if (model_ref[frame] == 0) model_release(frame);
    @(negedge clk);
    case (source)
      0: ref_dec_ing_valid[index] = 1'b0;
      1: begin
        ref_dec_egr_valid[index] = 1'b0;
        egr_dec_busy[index] = 1'b0;
      end
      default: begin
        ref_dec_que_valid = 1'b0;
        que_busy = 1'b0;
      end
    endcase
  endtask

  function automatic gft_frame_row_t random_row();
    logic [RowBits-1:0] bits;
    for (int unsigned i = 0; i < RowBits; i += 32) bits[i+:32] = $urandom;
    return gft_frame_row_t'(bits);
  endfunction

  // Let the free pipeline finish, then compare the count with the model
  task automatic settle_and_count(input string what);
    repeat (40) @(negedge clk);
    check(32'(free_cells) == Cells - model_allocated, $sformatf(
          "%s: free_cells %0d, model %0d", what, free_cells, Cells - model_allocated));
    begin
      int held_sum;
      held_sum = 0;
      for (int p = 0; p <= CFG.num_ports; p++) held_sum += int'(port_cells[p]);
      check(held_sum == model_allocated, $sformatf(
            "%s: port cells %0d, model %0d", what, held_sum, model_allocated));
    end
  endtask

  // ---------------------------------------------------------------------
  // One frame's whole life from one context

  // Builds a frame of up to want cells; returns its head and chain
  task automatic build_frame(input int unsigned ctx, input int unsigned want, output logic any,
                             output int unsigned frame, output logic truncated);
    int chain[$];
    logic ok;
    int unsigned cell_id;
    int unsigned len;
    gft_ft_write_t wr;
    chain.delete();
    any = 1'b0;
    truncated = 1'b0;
    frame = 0;
    for (int unsigned i = 0; i < want; i++) begin
      do_alloc(ctx, i == 0, (i == 0) ? 0 : chain[chain.size()-1], ok, cell_id);
      if (!ok) begin
        truncated = 1'b1;
        break;
      end
      chain.push_back(cell_id);
    end
    if (chain.size() == 0) return;
    any = 1'b1;
    frame = chain[0];
    frame_chain[frame] = chain;
    model_ref[frame] = 1;
    model_port_of[frame] = gft_ctx_port(CFG, ctx);
    model_cells_of[frame] = chain.size();

    // Row length that needs exactly this many cells
    len = (chain.size() - 1) * CellBytes + 1 + $urandom_range(CellBytes - 1);
    if (len > 2047) len = 2047;
    wr.frame = CellW'(frame);
    wr.row = random_row();
    wr.row.len = LenW'(len);
    wr.row.tail = CellW'(chain[chain.size()-1]);
    wr.row.src_port = PortW'(gft_ctx_port(CFG, ctx));
    do_ft_write(ctx, wr);
    rows[frame] = wr.row;
  endtask

  task automatic read_back(input int unsigned egr, input int unsigned frame);
    gft_frame_row_t row;
    int unsigned next;
    int chain[$];
    chain = frame_chain[frame];
    do_ft_read(egr, frame, row);
    check(row == rows[frame], $sformatf("frame %0d row read back", frame));
    for (int unsigned i = 1; i < chain.size(); i++) begin
      do_nx_read(egr, chain[i-1], next);
      check(next == chain[i], $sformatf(
            "frame %0d link %0d: %0d, model %0d", frame, i, next, chain[i]));
    end
  endtask

  task automatic frame_life(input int unsigned ctx, input int unsigned seed_cells);
    logic any;
    logic truncated;
    int unsigned frame;
    int unsigned copies;
    build_frame(ctx, seed_cells, any, frame, truncated);
    if (!any) return;
    copies = truncated ? 0 : $urandom_range(3);
    if (copies != 0) do_ref_add(frame, copies);
    if (copies != 0) read_back($urandom_range(NumEgr - 1), frame);
    repeat ($urandom_range(20)) @(negedge clk);

    // The writer lets go; copies go at random times from random sources
    fork
      do_ref_dec(0, ctx, frame);
      begin
        for (int unsigned i = 0; i < copies; i++) begin
          repeat ($urandom_range(6)) @(negedge clk);
          if ($urandom_range(3) == 0) do_ref_dec(2, 0, frame);
          else do_ref_dec(1, (ctx + i) % NumEgr, frame);
        end
      end
    join
  endtask

  function automatic int unsigned random_cells();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 5) return 1;
    if (pick < 8) return 1 + $urandom_range(3);
    return 1 + $urandom_range(15);
  endfunction

  // One process per context runs a batch of frame lives per phase
  int unsigned phase_go = 0;
  int unsigned phase_lives = 0;
  logic [NumCtx-1:0] phase_done;

  for (genvar g = 0; g < NumCtx; g++) begin : g_ctx
    if (gft_ctx_exists(CFG, g)) begin : g_on
      initial begin
        int unsigned seen;
        seen = 0;
        forever begin
          wait (phase_go != seen);
          seen = phase_go;
          for (int unsigned n = 0; n < phase_lives; n++) begin
            frame_life(g, random_cells());
            repeat ($urandom_range(4)) @(negedge clk);
          end
          phase_done[g] = 1'b1;
        end
      end
    end
  end

  task automatic run_phase(input int unsigned lives);
    for (int unsigned c = 0; c < NumCtx; c++) phase_done[c] = !gft_ctx_exists(CFG, c);
    phase_lives = lives;
    phase_go++;
    wait (&phase_done);
  endtask

  // ---------------------------------------------------------------------
  // Sequence

  initial begin
    int unsigned contexts[$];
    port_cfg = '0;
    // A limit of every cell lets each port use the whole buffer
    for (int p = 0; p < NumPorts; p++) port_cfg[p].cell_limit = (CellW + 1)'(Cells);
    alloc_valid = '0;
    alloc_req = '0;
    ft_valid = '0;
    ft_wr = '0;
    ft_rd_valid = '0;
    ft_rd_frame = '0;
    nx_rd_valid = '0;
    nx_rd_cell = '0;
    ref_add_valid = 1'b0;
    ref_add = '0;
    ref_dec_ing_valid = '0;
    ref_dec_ing_frame = '0;
    ref_dec_egr_valid = '0;
    ref_dec_egr_frame = '0;
    ref_dec_que_valid = 1'b0;
    ref_dec_que_frame = '0;
    for (int unsigned p = 0; p < NumEgr; p++) model_port_held[p] = 0;
    for (int unsigned c = 0; c < Cells; c++) model_ref[c] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    settle_and_count("after reset");

    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (gft_ctx_exists(CFG, c)) contexts.push_back(c);
    end

    // Random allocate, link, read and free from every context at once
    $display("tb_cell_mgr: random traffic on %0d contexts", contexts.size());
    for (int unsigned round = 0; round < 6; round++) begin
      run_phase(12);
      settle_and_count($sformatf("after round %0d", round));
    end
    check(model_allocated == 0, "every frame returned");

    // Multicast: the count must hold the cells until the last copy
    $display("tb_cell_mgr: multicast reference counts");
    begin
      logic any;
      logic truncated;
      int unsigned frame;
      build_frame(0, 3, any, frame, truncated);
      do_ref_add(frame, 5);
      do_ref_dec(0, 0, frame);
      for (int unsigned i = 0; i < 4; i++) do_ref_dec(1, i % NumEgr, frame);
      settle_and_count("one copy left");
      check(model_allocated == 3, "frame still held by its last copy");
      do_ref_dec(2, 0, frame);
      settle_and_count("last copy released");

      // Both decrement ports and an add on one frame in the same cycle
      build_frame(1, 2, any, frame, truncated);
      do_ref_add(frame, 2);
      fork
        do_ref_dec(0, 1, frame);
        do_ref_dec(1, 0, frame);
        do_ref_add(frame, 1);
      join
      settle_and_count("same-cycle add and decrements");
      check(model_allocated == 2, "two copies still hold the frame");
      fork
        do_ref_dec(1, 1, frame);
        do_ref_dec(2, 0, frame);
      join
      settle_and_count("same-cycle last decrements");
      check(model_allocated == 0, "frame freed once");
    end

    // Per-port limit on the cells held by one ingress port
    $display("tb_cell_mgr: port cell limit");
    begin
      int unsigned limit;
      logic ok;
      int unsigned cell_id;
      int heads[$];
      limit = 21;
      port_cfg[1].cell_limit = (CellW + 1)'(limit);
      while (1) begin
        logic any;
        logic truncated;
        int unsigned frame;
        build_frame(1, 4, any, frame, truncated);
        if (any) heads.push_back(frame);
        if (truncated) break;
      end
      check(model_port_held[1] == limit, $sformatf(
            "port 1 holds %0d at refusal, limit %0d", model_port_held[1], limit));
      do_alloc(1, 1'b1, 0, ok, cell_id);
      check(!ok, "new frame refused at the limit");
      do_alloc(0, 1'b1, 0, ok, cell_id);
      check(ok, "another port is not limited");
      if (ok) begin
        frame_chain[cell_id] = '{cell_id};
        model_ref[cell_id] = 1;
        model_port_of[cell_id] = 0;
        rows[cell_id] = random_row();
        rows[cell_id].len = LenW'(1);
        rows[cell_id].tail = CellW'(cell_id);
        rows[cell_id].src_port = '0;
        do_ft_write(0, '{frame: CellW'(cell_id), row: rows[cell_id]});
        do_ref_dec(0, 0, cell_id);
      end
      foreach (heads[i]) do_ref_dec(0, 1, heads[i]);
      settle_and_count("limit frames freed");
      port_cfg[1].cell_limit = (CellW + 1)'(Cells);
    end

    // Out of cells: every cell_id goes, then allocation is refused
    $display("tb_cell_mgr: out of cells");
    begin
      int heads[$];
      int unsigned held;
      held = 0;
      while (1) begin
        logic any;
        logic truncated;
        int unsigned frame;
        build_frame(held % 2, 16, any, frame, truncated);
        if (any) begin
          heads.push_back(frame);
          held += frame_chain[frame].size();
        end
        if (truncated) break;
      end
      check(held == Cells, $sformatf("%0d cells handed out before refusal", held));
      settle_and_count("buffer full");
      check(free_cells == 0, "no free cells");
      foreach (heads[i]) do_ref_dec(1, i % NumEgr, heads[i]);
      settle_and_count("buffer empty again");
    end

    // Cells freed in the list are handed out again and chain correctly
    $display("tb_cell_mgr: reuse of freed cells");
    run_phase(8);
    settle_and_count("after reuse");
    $display("tb_cell_mgr: %0d frames freed", frames_freed);

    $display("tb_cell_mgr: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_cell_mgr: failed");
    $finish;
  end

endmodule
