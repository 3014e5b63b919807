// Cell manager unit test

module tb_cell_mgr;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned NumEgr = NumPorts + 1;
  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned NumClasses = CFG.num_classes;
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
  gft_port_cfg_t [NumPorts:0] port_cfg;
  gft_sw_cfg_t sw_cfg;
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
  logic [5:0] spare_count;
  logic [CFG.num_ports:0][CellW:0] port_cells;
  logic [NumCtx-1:0] spare_keep = '0;
  logic [NumCtx-1:0] spare_take = '0;
  logic [NumCtx-1:0] spare_ok;

  gft_cell_mgr #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cfg         (port_cfg),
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

  // Class charges: a frame's cells count to its class once it is charged
  int model_class[NumClasses];
  bit model_charged[Cells];
  int model_class_of[Cells];
  int unsigned class_grants = 0;
  int unsigned class_refusals = 0;

  // Charge state of the frame each context is building
  bit ctx_charged[NumCtx];
  int unsigned ctx_class[NumCtx];
  bit ctx_yellow[NumCtx];
  bit last_port_full = 1'b0;

  // The class rule, exact while no other class request is in flight
  function automatic bit class_passes(int unsigned tc, bit yellow);
    int pool;
    pool = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (model_class[c] > int'(sw_cfg.class_reserve)) pool += model_class[c] - int'(sw_cfg.class_reserve);
    end
    return (model_class[tc] < int'(sw_cfg.class_reserve))
        || (!yellow && (pool < int'(sw_cfg.shared_limit)));
  endfunction

  // Whether the expected class outcome can be judged from the model
  bit class_exact = 1'b0;

  function automatic void model_take(int unsigned cell_id, int unsigned port);
    model_held[cell_id] = 1'b1;
    model_port_held[port]++;
    model_allocated++;
  endfunction

  // A frame returns all its cells once its count is zero. A spare given back (port -1) was
  // already counted free.
  int frame_chain[Cells][$];
  gft_frame_row_t rows[Cells];

  function automatic void model_release(int unsigned frame);
    for (int unsigned i = 0; i < frame_chain[frame].size(); i++) begin
      model_held[frame_chain[frame][i]] = 1'b0;
      if (model_port_of[frame] >= 0) begin
        model_port_held[model_port_of[frame]]--;
        model_allocated--;
      end
    end
    if (model_charged[frame]) model_class[model_class_of[frame]] -= frame_chain[frame].size();
    model_charged[frame] = 1'b0;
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
    alloc_req[ctx].charge = 1'b0;
    alloc_req[ctx].charged = ctx_charged[ctx];
    alloc_req[ctx].tc = ClassW'(ctx_class[ctx]);
    alloc_req[ctx].yellow = ctx_yellow[ctx];
    alloc_req[ctx].held = '0;
    do @(posedge clk); while (!alloc_ready[ctx]);
    ok = alloc_rsp.ok;
    cell_id = alloc_rsp.cell_id;
    last_port_full = alloc_rsp.port_full;
    if (ctx_charged[ctx] && class_exact) begin
      check(!class_passes(ctx_class[ctx], ctx_yellow[ctx]) == !ok || !ok && alloc_rsp.port_full,
            $sformatf("charged cell of class %0d: granted %0d, class rule %0d", ctx_class[ctx], ok,
                      class_passes(ctx_class[ctx], ctx_yellow[ctx])));
    end
    if (ok) begin
      check(!model_held[cell_id], $sformatf("cell %0d handed out while held", cell_id));
      model_take(cell_id, gft_ctx_port(CFG, ctx));
      if (ctx_charged[ctx]) model_class[ctx_class[ctx]]++;
    end
    @(negedge clk);
    alloc_valid[ctx] = 1'b0;
  endtask

  // Class charge of the cells held at the decision
  task automatic do_charge(input int unsigned ctx, input int unsigned tc, input bit yellow,
                           input int unsigned held, output logic ok);
    bit expect_ok;
    @(negedge clk);
    alloc_valid[ctx] = 1'b1;
    alloc_req[ctx] = '0;
    alloc_req[ctx].port = PortW'(gft_ctx_port(CFG, ctx));
    alloc_req[ctx].charge = 1'b1;
    alloc_req[ctx].tc = ClassW'(tc);
    alloc_req[ctx].yellow = yellow;
    alloc_req[ctx].held = 5'(held);
    do @(posedge clk); while (!alloc_ready[ctx]);
    ok = alloc_rsp.ok;
    expect_ok = class_passes(tc, yellow);
    if (class_exact) begin
      check(ok == expect_ok, $sformatf(
            "charge of %0d cells to class %0d yellow %0d: granted %0d, model %0d", held, tc,
            yellow, ok, expect_ok));
    end
    if (ok) begin
      model_class[tc] += held;
      class_grants++;
    end else begin
      class_refusals++;
    end
    @(negedge clk);
    alloc_valid[ctx] = 1'b0;
  endtask

  // Keep and take spare cells in one cycle, with the answers to the takes
  task automatic do_spare(input logic [NumCtx-1:0] keep, input logic [NumCtx-1:0] take,
                          output logic [NumCtx-1:0] ok);
    @(negedge clk);
    spare_keep = keep;
    spare_take = take;
    @(posedge clk);
    ok = spare_ok;
    @(negedge clk);
    spare_keep = '0;
    spare_take = '0;
  endtask

  // A spare counts as free and leaves its port, but stays out of the free list
  function automatic void model_keep(int unsigned port);
    model_port_held[port]--;
    model_allocated--;
  endfunction

  function automatic void model_reuse(int unsigned cell_id, int unsigned port);
    model_port_held[port]++;
    model_allocated++;
    frame_chain[cell_id] = '{cell_id};
    model_ref[cell_id] = 1;
    model_port_of[cell_id] = port;
    model_charged[cell_id] = 1'b0;
  endfunction

  // Write a one-cell frame's row and drop the writer's reference
  task automatic free_one_cell(input int unsigned ctx, input int unsigned cell_id);
    frame_chain[cell_id] = '{cell_id};
    model_ref[cell_id] = 1;
    model_port_of[cell_id] = gft_ctx_port(CFG, ctx);
    model_charged[cell_id] = 1'b0;
    rows[cell_id] = random_row();
    rows[cell_id].len = LenW'(1);
    rows[cell_id].tail = CellW'(cell_id);
    rows[cell_id].src_port = PortW'(gft_ctx_port(CFG, ctx));
    do_ft_write(ctx, '{frame: CellW'(cell_id), row: rows[cell_id], charged: 1'b0, tc: '0});
    do_ref_dec(0, ctx, cell_id);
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
    ctx_charged[ctx] = 1'b0;
    for (int unsigned i = 0; i < want; i++) begin
      // The decision comes after a random number of cells
      if (i != 0 && !ctx_charged[ctx] && charge_rate != 0 && $urandom_range(99) < charge_rate) begin
        do_charge(ctx, ctx_class[ctx], ctx_yellow[ctx], chain.size(), ok);
        if (!ok) begin
          truncated = 1'b1;
          break;
        end
        ctx_charged[ctx] = 1'b1;
      end
      do_alloc(ctx, i == 0, (i == 0) ? 0 : chain[chain.size()-1], ok, cell_id);
      if (!ok) begin
        truncated = 1'b1;
        break;
      end
      chain.push_back(cell_id);
    end
    // A frame that ended before its decision is charged at its end
    if (!truncated && chain.size() != 0 && !ctx_charged[ctx] && charge_rate != 0) begin
      do_charge(ctx, ctx_class[ctx], ctx_yellow[ctx], chain.size(), ok);
      ctx_charged[ctx] = ok;
    end
    if (chain.size() == 0) return;
    any = 1'b1;
    frame = chain[0];
    frame_chain[frame] = chain;
    model_ref[frame] = 1;
    model_port_of[frame] = gft_ctx_port(CFG, ctx);
    model_cells_of[frame] = chain.size();
    model_charged[frame] = ctx_charged[ctx];
    model_class_of[frame] = ctx_class[ctx];

    // Row length that needs exactly this many cells
    len = (chain.size() - 1) * CellBytes + 1 + $urandom_range(CellBytes - 1);
    if (len > 2047) len = 2047;
    wr.frame = CellW'(frame);
    wr.row = random_row();
    wr.row.len = LenW'(len);
    wr.row.tail = CellW'(chain[chain.size()-1]);
    wr.row.src_port = PortW'(gft_ctx_port(CFG, ctx));
    wr.charged = ctx_charged[ctx];
    wr.tc = ClassW'(ctx_class[ctx]);
    ctx_charged[ctx] = 1'b0;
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

  int unsigned charge_rate = 0;

  task automatic frame_life(input int unsigned ctx, input int unsigned seed_cells);
    logic any;
    logic truncated;
    int unsigned frame;
    int unsigned copies;
    ctx_class[ctx] = $urandom_range(NumClasses - 1);
    ctx_yellow[ctx] = ($urandom_range(3) == 0);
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

  // A frame whose first cell is charged to tc at once, then grown to at
  // most max_cells; a refused charge leaves it with its first cell
  task automatic class_frame(input int unsigned ctx, input int unsigned tc, input bit yellow,
                             input int unsigned max_cells, output int unsigned head,
                             output int unsigned cells, output bit charged);
    logic ok;
    int unsigned cell_id;
    ctx_class[ctx] = tc;
    ctx_yellow[ctx] = yellow;
    ctx_charged[ctx] = 1'b0;
    do_alloc(ctx, 1'b1, 0, ok, head);
    check(ok, $sformatf("first cell for context %0d", ctx));
    frame_chain[head] = '{head};
    do_charge(ctx, tc, yellow, 1, ok);
    charged = ok;
    ctx_charged[ctx] = ok;
    while (charged && frame_chain[head].size() < max_cells) begin
      do_alloc(ctx, 1'b0, frame_chain[head][frame_chain[head].size()-1], ok, cell_id);
      if (!ok) break;
      frame_chain[head].push_back(cell_id);
    end
    cells = frame_chain[head].size();
    ctx_charged[ctx] = 1'b0;
    model_ref[head] = 1;
    model_port_of[head] = gft_ctx_port(CFG, ctx);
    model_charged[head] = charged;
    model_class_of[head] = tc;
  endtask

  task automatic free_class_frame(input int unsigned head);
    gft_ft_write_t wr;
    wr.frame = CellW'(head);
    wr.row = random_row();
    wr.row.len = LenW'(frame_chain[head].size() * CellBytes);
    wr.row.tail = CellW'(frame_chain[head][frame_chain[head].size()-1]);
    wr.row.src_port = PortW'(model_port_of[head]);
    wr.charged = model_charged[head];
    wr.tc = ClassW'(model_class_of[head]);
    rows[head] = wr.row;
    do_ft_write(0, wr);
    do_ref_dec(0, 0, head);
  endtask

  // ---------------------------------------------------------------------
  // Sequence

  initial begin
    int unsigned contexts[$];
    port_cfg = '0;
    sw_cfg = '0;
    sw_cfg.class_reserve = '1;
    for (int unsigned c = 0; c < NumClasses; c++) model_class[c] = 0;
    for (int unsigned x = 0; x < NumCtx; x++) begin
      ctx_charged[x] = 1'b0;
      ctx_class[x] = 0;
      ctx_yellow[x] = 1'b0;
    end
    // A limit of every cell lets each port use the whole buffer
    for (int p = 0; p <= NumPorts; p++) port_cfg[p].cell_limit = (CellW + 1)'(Cells);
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
      int unsigned copies_max;
      // Add no more copies than the build has egress ports
      copies_max = (NumEgr < 5) ? NumEgr : 5;
      build_frame(0, 3, any, frame, truncated);
      do_ref_add(frame, copies_max);
      do_ref_dec(0, 0, frame);
      for (int unsigned i = 0; i < copies_max - 1; i++) do_ref_dec(1, i % NumEgr, frame);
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
      check(last_port_full, "refusal at the limit names the port limit");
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
        do_ft_write(0, '{frame: CellW'(cell_id), row: rows[cell_id], charged: 1'b0, tc: '0});
        do_ref_dec(0, 0, cell_id);
      end
      foreach (heads[i]) do_ref_dec(0, 1, heads[i]);
      settle_and_count("limit frames freed");
      port_cfg[1].cell_limit = (CellW + 1)'(Cells);
    end

    // Spare cells: a kept cell counts as free and is handed to no one else, and a frame that
    // starts in it is judged against the port limit after the cycle's grant and the takes before
    $display("tb_cell_mgr: spare cells");
    begin
      int unsigned ctx_a;
      int unsigned ctx_b;
      int unsigned cell_a;
      int unsigned cell_b;
      int unsigned cell_c;
      logic ok;
      logic [NumCtx-1:0] take_ok;
      logic [NumCtx-1:0] pair;
      int unsigned listed;
      ctx_a = 1;
      ctx_b = NumPorts + 1;
      do_alloc(ctx_a, 1'b1, 0, ok, cell_a);
      check(ok, "first cell of the spare granted");
      do_spare(NumCtx'(1) << ctx_a, '0, take_ok);
      model_keep(1);
      settle_and_count("cell kept as a spare");
      check(port_cells[1] == 0, $sformatf("port 1 shows %0d cells with only a spare", port_cells[1]));

      // Traffic from every context never gets the spare
      run_phase(4);
      settle_and_count("traffic around a spare");

      // At the limit the take is refused and the spare stays
      port_cfg[1].cell_limit = (CellW + 1)'(1);
      do_alloc(ctx_a, 1'b1, 0, ok, cell_b);
      check(ok, "one cell below the limit granted");
      do_spare('0, NumCtx'(1) << ctx_a, take_ok);
      check(!take_ok[ctx_a], "take refused at the port limit");
      free_one_cell(ctx_a, cell_b);
      settle_and_count("limit frame freed");
      do_spare('0, NumCtx'(1) << ctx_a, take_ok);
      check(take_ok[ctx_a], "take below the port limit granted");
      if (take_ok[ctx_a]) model_reuse(cell_a, 1);
      settle_and_count("frame started in the spare");
      check(port_cells[1] == 1, $sformatf("port 1 shows %0d cells after the take", port_cells[1]));

      // A cell kept and taken again in one cycle is judged without itself
      do_spare(NumCtx'(1) << ctx_a, NumCtx'(1) << ctx_a, take_ok);
      check(take_ok[ctx_a], "same-cycle keep and take granted at a limit of 1");
      settle_and_count("same-cycle keep and take");
      free_one_cell(ctx_a, cell_a);
      settle_and_count("spare frame freed");

      // Two contexts of one port take in the same cycle with room for one
      if (gft_ctx_exists(CFG, ctx_b)) begin
        port_cfg[1].cell_limit = (CellW + 1)'(Cells);
        do_alloc(ctx_a, 1'b1, 0, ok, cell_a);
        do_alloc(ctx_b, 1'b1, 0, ok, cell_c);
        pair = (NumCtx'(1) << ctx_a) | (NumCtx'(1) << ctx_b);
        do_spare(pair, '0, take_ok);
        model_keep(1);
        model_keep(1);
        settle_and_count("two spares of one port");
        port_cfg[1].cell_limit = (CellW + 1)'(1);
        do_spare('0, pair, take_ok);
        check(take_ok[ctx_a] && !take_ok[ctx_b], $sformatf(
              "takes of one port in one cycle with room for one: %b", take_ok & pair));
        if (take_ok[ctx_a]) model_reuse(cell_a, 1);
        settle_and_count("one of two takes granted");
        free_one_cell(ctx_a, cell_a);
        settle_and_count("first spare frame freed");
        do_spare('0, NumCtx'(1) << ctx_b, take_ok);
        check(take_ok[ctx_b], "second spare taken once the port has room");
        if (take_ok[ctx_b]) model_reuse(cell_c, 1);
        free_one_cell(ctx_b, cell_c);
        settle_and_count("both spare frames freed");
      end
      port_cfg[1].cell_limit = (CellW + 1)'(Cells);
      check(model_allocated == 0, "every spare frame returned");

      // A spare given back by a row of no port leaves the spares for the free list, and no
      // port count moves
      do_alloc(ctx_a, 1'b1, 0, ok, cell_a);
      check(ok, "first cell of the spare to give back granted");
      do_spare(NumCtx'(1) << ctx_a, '0, take_ok);
      model_keep(1);
      settle_and_count("cell kept as a spare to give back");
      check(spare_count == 6'd1, $sformatf("spare count %0d with one spare", spare_count));
      listed = 32'(free_cells) - 32'(spare_count);
      frame_chain[cell_a] = '{cell_a};
      model_ref[cell_a] = 1;
      model_port_of[cell_a] = -1;
      model_charged[cell_a] = 1'b0;
      rows[cell_a] = random_row();
      rows[cell_a].len = LenW'(CellBytes);
      rows[cell_a].tail = CellW'(cell_a);
      rows[cell_a].src_port = SparePort;
      do_ft_write(ctx_a, '{frame: CellW'(cell_a), row: rows[cell_a], charged: 1'b0, tc: '0});
      do_ref_dec(0, ctx_a, cell_a);
      settle_and_count("spare given back");
      check(spare_count == 6'd0, $sformatf("spare count %0d after the spare was given back",
                                           spare_count));
      check(32'(free_cells) - 32'(spare_count) == listed + 1, $sformatf(
            "%0d cells on the free list after the spare was given back, %0d before",
            32'(free_cells) - 32'(spare_count), listed));
      check(port_cells[1] == 0, $sformatf("port 1 shows %0d cells after the spare was given back",
                                          port_cells[1]));
    end

    // The CPU port's limit holds for its injections like any other port's
    $display("tb_cell_mgr: CPU port cell limit");
    begin
      int unsigned cpu_ctx;
      int unsigned limit;
      logic ok;
      int unsigned cell_id;
      int heads[$];
      cpu_ctx = gft_cpu_ctx(CFG);
      limit = 2;
      port_cfg[NumPorts].cell_limit = (CellW + 1)'(limit);
      for (int n = 0; n < 4; n++) begin
        logic any;
        logic truncated;
        int unsigned frame;
        build_frame(cpu_ctx, 1, any, frame, truncated);
        if (any) heads.push_back(frame);
      end
      check(model_port_held[NumPorts] == limit, $sformatf(
            "CPU port holds %0d cells after four one-cell frames, limit %0d",
            model_port_held[NumPorts], limit));
      check(heads.size() == limit, $sformatf("%0d of four CPU frames admitted, %0d expected",
                                             heads.size(), limit));
      do_alloc(cpu_ctx, 1'b1, 0, ok, cell_id);
      check(!ok && last_port_full, "CPU frame at the limit refused by the port limit");
      if (ok) begin
        model_ref[cell_id] = 1;
        model_port_of[cell_id] = NumPorts;
        frame_chain[cell_id] = '{cell_id};
        rows[cell_id] = random_row();
        rows[cell_id].len = LenW'(1);
        rows[cell_id].tail = CellW'(cell_id);
        do_ft_write(cpu_ctx, '{frame: CellW'(cell_id), row: rows[cell_id], charged: 1'b0, tc: '0});
        heads.push_back(cell_id);
      end
      foreach (heads[i]) do_ref_dec(0, cpu_ctx, heads[i]);
      settle_and_count("CPU frames freed");
      port_cfg[NumPorts].cell_limit = (CellW + 1)'(Cells);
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

    // Class reserve, shared pool and yellow frames, one request at a time
    $display("tb_cell_mgr: class reserve and shared pool");
    begin
      int unsigned frames[$];
      int unsigned head;
      int unsigned cells;
      bit charged;
      int unsigned tc_a;
      int unsigned tc_b;
      tc_a = NumClasses - 1;
      tc_b = 0;
      sw_cfg.class_reserve = 11'd3;
      sw_cfg.shared_limit = 11'd4;
      class_exact = 1'b1;
      repeat (4) @(negedge clk);

      // A yellow frame stops at the reserve while the pool has room
      class_frame(1, tc_b, 1'b1, 16, head, cells, charged);
      check(charged && cells == 3, $sformatf("yellow frame holds %0d cells, reserve 3", cells));
      frames.push_back(head);

      // A green frame of the same class goes on into the pool
      class_frame(2, tc_b, 1'b0, 1, head, cells, charged);
      check(charged, "green frame charged into the pool");
      frames.push_back(head);

      // Another class fills its reserve and the rest of the pool
      class_frame(0, tc_a, 1'b0, 16, head, cells, charged);
      check(charged && cells == 6, $sformatf("second class holds %0d cells, reserve 3 and pool 3",
                                             cells));
      check(!last_port_full, "class refusal does not name the port limit");
      frames.push_back(head);

      // A full pool refuses a charge that the reserve does not cover
      class_frame(3, tc_a, 1'b0, 1, head, cells, charged);
      check(!charged, "charge refused with the pool full");
      frames.push_back(head);
      if (NumClasses > 2) begin
        class_frame(4, 1, 1'b0, 1, head, cells, charged);
        check(charged, "a class below its reserve is charged with the pool full");
        frames.push_back(head);
      end

      // Frees return the class cells, after which the pool has room again
      foreach (frames[i]) free_class_frame(frames[i]);
      settle_and_count("class frames freed");
      for (int unsigned c = 0; c < NumClasses; c++) begin
        check(model_class[c] == 0, $sformatf("model class %0d empty", c));
      end
      class_frame(3, tc_a, 1'b0, 16, head, cells, charged);
      check(charged && cells == 7, $sformatf("after the frees the class takes %0d cells", cells));
      free_class_frame(head);
      settle_and_count("class test done");
      class_exact = 1'b0;
    end

    // Random charges under contention, held to the design's own checks
    $display("tb_cell_mgr: class charges under contention");
    sw_cfg.class_reserve = 11'(Cells / (2 * NumClasses));
    sw_cfg.shared_limit = 11'(Cells / 4);
    charge_rate = 30;
    run_phase(8);
    settle_and_count("after class traffic");
    for (int unsigned c = 0; c < NumClasses; c++) begin
      check(model_class[c] == 0, $sformatf("class %0d charge returned, model %0d", c, model_class[c]));
    end
    $display("tb_cell_mgr: %0d class grants, %0d class refusals", class_grants, class_refusals);
    $display("tb_cell_mgr: %0d frames freed", frames_freed);

    $display("tb_cell_mgr: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_cell_mgr: failed");
    $finish;
  end

endmodule
