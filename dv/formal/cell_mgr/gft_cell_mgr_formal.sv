// Cell manager proof harness

module gft_cell_mgr_formal
  import gft_pkg::*;
  import gft_formal_pkg::*;
#(
    parameter  gft_cfg_t    CFG         = FormalCellCfg,
    parameter  int unsigned ReturnBound = gft_num_cells(CFG) + 3,
    localparam int unsigned NumPorts    = CFG.num_ports,
    localparam int unsigned NumCtx      = gft_num_ctx(CFG),
    localparam int unsigned NumEgr      = NumPorts + 1,
    localparam int unsigned NumDrop     = NumEgr + 1,
    localparam int unsigned Cells       = gft_num_cells(CFG),
    localparam int unsigned IdW         = $clog2(Cells),
    localparam int unsigned DropIdxW    = $clog2(NumDrop)
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input gft_port_cfg_t [  NumPorts:0]      port_cfg,
    input logic          [  NumCtx-1:0]      alloc_go,
    input logic          [  NumCtx-1:0]      end_go,
    input logic          [  NumCtx-1:0]      release_go,
    input logic          [  NumCtx-1:0][5:0] len_pick,
    input logic          [  NumCtx-1:0]      add_go,
    input logic          [         2:0]      add_pick,
    input logic                              drop_go,
    input logic          [DropIdxW-1:0]      drop_src,
    input logic          [     IdW-1:0]      drop_frame
);

  localparam int unsigned RefW = $clog2(NumEgr + 2);
  localparam int unsigned GhostRefW = RefW + 1;
  localparam int unsigned FrameCellsW = LenW - 6;

  typedef enum logic [2:0] {
    CtxIdle,
    CtxAlloc,
    CtxBuild,
    CtxWrite,
    CtxWritten,
    CtxRelease
  } ctx_state_e;

  // Unit under proof
  logic [NumCtx-1:0] alloc_valid;
  gft_alloc_req_t [NumCtx-1:0] alloc_req;
  logic [NumCtx-1:0] alloc_ready;
  gft_alloc_rsp_t alloc_rsp;
  logic [NumCtx-1:0] ft_valid;
  gft_ft_write_t [NumCtx-1:0] ft_wr;
  logic [NumCtx-1:0] ft_ready;
  logic [NumEgr-1:0] ft_rd_ready;
  logic [NumEgr-1:0] ft_rd_rsp_valid;
  gft_frame_row_t ft_rd_row;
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
  gft_sw_cfg_t sw_cfg;
  logic [NumCtx-1:0] spare_keep;
  logic [NumCtx-1:0] spare_take;
  logic [NumCtx-1:0] spare_ok;

  // Frames are never charged to a class here, so the class rule is left open
  always_comb begin
    sw_cfg = '0;
    sw_cfg.class_reserve = '1;
  end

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
      .ft_rd_valid      ('0),
      .ft_rd_frame      ('0),
      .ft_rd_ready      (ft_rd_ready),
      .ft_rd_rsp_valid  (ft_rd_rsp_valid),
      .ft_rd_row        (ft_rd_row),
      .nx_rd_valid      ('0),
      .nx_rd_cell       ('0),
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
      /* verilator lint_off PINCONNECTEMPTY */
      .port_cells       (),
      .releasing        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------
  // Writers: one frame at a time per context, as the interface allows

  ctx_state_e [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0][IdW-1:0] ctx_head;
  logic [NumCtx-1:0][IdW-1:0] ctx_tail;
  logic [NumCtx-1:0][FrameCellsW-1:0] ctx_cells;
  logic [NumCtx-1:0][LenW-1:0] ctx_len;
  logic [NumCtx-1:0] ctx_added;
  // A port context may keep the only cell of its frame as a spare instead of
  // writing the frame, and start its next frame in it
  logic [NumCtx-1:0] ctx_spare;

  logic [NumCtx-1:0] alloc_fire;
  logic alloc_any;
  logic alloc_ok;
  logic alloc_first;
  logic [IdW-1:0] alloc_cell;
  logic [IdW-1:0] alloc_head;
  logic [NumCtx-1:0] add_can;
  logic [NumCtx-1:0] add_fire;
  logic [2:0] add_count;
  logic [IdW-1:0] alloc_prev;
  logic [PortW-1:0] alloc_port;
  logic [NumCtx-1:0] ctx_owns;

  function automatic logic writer_on(int unsigned ctx);
    return gft_ctx_exists(CFG, ctx);
  endfunction

  // Keep a one-cell frame when the end draws the top length bit
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      spare_keep[c] = writer_on(c) && (c != gft_cpu_ctx(CFG)) && (ctx_state[c] == CtxBuild)
          && end_go[c] && len_pick[c][5] && (ctx_cells[c] == FrameCellsW'(1)) && !ctx_spare[c];
      spare_take[c] = writer_on(c) && ctx_spare[c] && (ctx_state[c] == CtxIdle) && alloc_go[c];
    end
  end

  // Drive the requests from the context states
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      alloc_valid[c] = writer_on(c) && (ctx_state[c] == CtxAlloc);
      alloc_req[c] = '0;
      alloc_req[c].first = (ctx_cells[c] == '0);
      alloc_req[c].prev = CellW'(ctx_tail[c]);
      alloc_req[c].port = PortW'(gft_ctx_port(CFG, c));
      ft_valid[c] = writer_on(c) && (ctx_state[c] == CtxWrite);
      ft_wr[c] = '0;
      ft_wr[c].frame = CellW'(ctx_head[c]);
      ft_wr[c].row.len = ctx_len[c];
      ft_wr[c].row.tail = CellW'(ctx_tail[c]);
      ft_wr[c].row.src_port = PortW'(gft_ctx_port(CFG, c));
      ref_dec_ing_valid[c] = writer_on(c) && (ctx_state[c] == CtxRelease);
      ref_dec_ing_frame[c] = CellW'(ctx_head[c]);
      alloc_fire[c] = alloc_valid[c] && alloc_ready[c];
    end
  end

  assign alloc_any  = (alloc_fire != '0);
  assign alloc_ok   = alloc_any && alloc_rsp.ok;
  assign alloc_cell = alloc_rsp.cell_id[IdW-1:0];

  always_comb begin
    alloc_first = 1'b0;
    alloc_head  = '0;
    alloc_prev  = '0;
    alloc_port  = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_owns[c] = ((ctx_state[c] != CtxIdle) && (ctx_cells[c] != '0)) || ctx_spare[c];
      if (alloc_fire[c]) begin
        alloc_first = alloc_req[c].first;
        alloc_head  = ctx_head[c];
        alloc_prev  = ctx_tail[c];
        alloc_port  = alloc_req[c].port;
      end
    end
  end

  // Add the admitted copies once, while the writer still holds its reference
  always_comb begin
    add_fire = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      add_can[c] = writer_on(c) && !ctx_added[c] &&
          ((ctx_state[c] == CtxWritten) || (ctx_state[c] == CtxRelease));
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (add_go[c] && add_can[c]) add_fire = NumCtx'(1) << c;
    end
  end

  assign add_count = (32'(add_pick) < NumEgr) ? add_pick + 3'd1 : 3'd1;

  always_comb begin
    ref_add_valid = (add_fire != '0);
    ref_add = '0;
    ref_add.count = 5'(add_count);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (add_fire[c]) ref_add.frame = CellW'(ctx_head[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state <= '{default: CtxIdle};
      ctx_head  <= '0;
      ctx_tail  <= '0;
      ctx_cells <= '0;
      ctx_len   <= '0;
      ctx_added <= '0;
      ctx_spare <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (add_fire[c]) ctx_added[c] <= 1'b1;
        if (!writer_on(c)) begin
          ctx_state[c] <= CtxIdle;
          ctx_spare[c] <= 1'b0;
        end else
          case (ctx_state[c])
            CtxIdle: begin
              if (spare_take[c]) begin
                // A refused take leaves the spare in place
                if (spare_ok[c]) begin
                  ctx_state[c] <= CtxBuild;
                  ctx_spare[c] <= 1'b0;
                  ctx_added[c] <= 1'b0;
                end
              end else if (alloc_go[c] && !ctx_spare[c]) begin
                ctx_state[c] <= CtxAlloc;
                ctx_cells[c] <= '0;
                ctx_added[c] <= 1'b0;
              end
            end
            CtxAlloc: begin
              if (alloc_ready[c]) begin
                if (alloc_rsp.ok) begin
                  if (ctx_cells[c] == '0) ctx_head[c] <= alloc_cell;
                  ctx_tail[c]  <= alloc_cell;
                  ctx_cells[c] <= ctx_cells[c] + 1'b1;
                  ctx_state[c] <= CtxBuild;
                end else begin
                  ctx_state[c] <= (ctx_cells[c] == '0) ? CtxIdle : CtxBuild;
                end
              end
            end
            CtxBuild: begin
              if (spare_keep[c]) begin
                ctx_state[c] <= CtxIdle;
                ctx_spare[c] <= 1'b1;
              end else if (end_go[c]) begin
                ctx_state[c] <= CtxWrite;
                ctx_len[c]   <= LenW'(32'(ctx_cells[c]) * CellBytes - 1 - 32'(len_pick[c]));
              end else if (alloc_go[c]) begin
                ctx_state[c] <= CtxAlloc;
              end
            end
            CtxWrite: begin
              if (ft_ready[c]) ctx_state[c] <= CtxWritten;
            end
            CtxWritten: begin
              if (release_go[c]) ctx_state[c] <= CtxRelease;
            end
            CtxRelease: begin
              if (ref_dec_ing_ready[c]) ctx_state[c] <= CtxIdle;
            end
            default: begin
              ctx_state[c] <= CtxIdle;
            end
          endcase
      end
    end
  end

  // ---------------------------------------------------------------------
  // Ghost model: where every cell is, the chain of every frame, the count
  // of every frame and where a released frame waits in the free pipeline

  typedef enum logic [1:0] {
    LocFresh,
    LocPrefetch,
    LocList,
    LocHeld
  } loc_e;

  typedef enum logic [1:0] {
    StageQueue0,
    StageQueue1,
    StageRead,
    StageReturn
  } stage_e;

  loc_e [Cells-1:0] ghost_loc;
  logic [Cells-1:0][2:0] ghost_slot;
  logic [Cells-1:0][IdW-1:0] ghost_rank;
  logic [Cells-1:0][IdW-1:0] ghost_frame;
  logic [Cells-1:0][IdW-1:0] ghost_pos;
  logic [Cells-1:0][IdW-1:0] ghost_next;
  logic [Cells-1:0][IdW-1:0] ghost_tail;
  logic [Cells-1:0][4:0] ghost_cells;
  logic [Cells-1:0][PortW-1:0] ghost_port;
  logic [Cells-1:0][GhostRefW-1:0] ghost_count;
  logic [Cells-1:0] ghost_writer;
  logic [Cells-1:0] ghost_written;
  stage_e [Cells-1:0] ghost_stage;
  logic [Cells-1:0][1:0] ghost_stage_slot;
  logic [4:0] ret_wait;
  logic [4:0] ghost_held_total;

  logic [Cells-1:0] ghost_held;
  logic [Cells-1:0] ghost_head;
  logic [Cells-1:0] ghost_spare;
  logic [Cells-1:0] ghost_zero;
  logic [Cells-1:0][GhostRefW-1:0] ghost_claimed;
  logic [Cells-1:0][GhostRefW-1:0] ghost_dec;
  logic [Cells-1:0][4:0] ghost_cells_of;
  logic [4:0] ghost_held_count;

  // Return of a frame's chain to the free list
  logic ret_fire;
  logic [IdW-1:0] ret_frame;
  logic [FrameCellsW-1:0] ret_cells;

  assign ret_fire  = u_dut.free_fire;
  assign ret_frame = u_dut.f2_frame[IdW-1:0];
  assign ret_cells = u_dut.f2_entry.cells;

  // Reader and queue drops: requester NumEgr is the queue manager
  logic [NumDrop-1:0] drop_valid;
  logic [NumDrop-1:0][IdW-1:0] drop_cell;
  logic [NumDrop-1:0] drop_ready;
  logic [NumDrop-1:0] drop_fire;
  logic drop_start;

  assign ref_dec_egr_valid = drop_valid[NumEgr-1:0];
  assign ref_dec_que_valid = drop_valid[NumEgr];
  assign ref_dec_que_frame = CellW'(drop_cell[NumEgr]);
  assign drop_ready = {ref_dec_que_ready, ref_dec_egr_ready};
  assign drop_fire = drop_valid & drop_ready;

  always_comb begin
    for (int unsigned e = 0; e < NumEgr; e++) ref_dec_egr_frame[e] = CellW'(drop_cell[e]);
  end

  // Count the frame's cells, its claims and this cycle's decrements
  always_comb begin
    ghost_held_count = '0;
    for (int unsigned f = 0; f < Cells; f++) begin
      ghost_held[f] = (ghost_loc[f] == LocHeld);
      ghost_spare[f] = 1'b0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_spare[c] && (ctx_head[c] == IdW'(f))) ghost_spare[f] = 1'b1;
      end
      // A spare counts as free
      ghost_held_count += 5'(ghost_held[f] && !ghost_spare[f]);
    end
    for (int unsigned f = 0; f < Cells; f++) begin
      ghost_head[f] = ghost_held[f] && (ghost_frame[f] == IdW'(f));
      ghost_zero[f] = ghost_head[f] && (ghost_count[f] == '0);
      ghost_cells_of[f] = '0;
      ghost_claimed[f] = '0;
      ghost_dec[f] = '0;
      for (int unsigned c = 0; c < Cells; c++) begin
        if (ghost_held[c] && (ghost_frame[c] == IdW'(f))) ghost_cells_of[f] += 5'd1;
      end
      for (int unsigned r = 0; r < NumDrop; r++) begin
        if (drop_valid[r] && (drop_cell[r] == IdW'(f))) ghost_claimed[f] += GhostRefW'(1);
        if (drop_fire[r] && (drop_cell[r] == IdW'(f))) ghost_dec[f] += GhostRefW'(1);
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ref_dec_ing_valid[c] && ref_dec_ing_ready[c] && (ctx_head[c] == IdW'(f))) begin
          ghost_dec[f] += GhostRefW'(1);
        end
      end
    end
  end

  // A drop may name only a copy that no other drop has claimed
  assign drop_start = drop_go && (32'(drop_src) < NumDrop) && !drop_valid[drop_src]
      && ghost_head[drop_frame]
      && (ghost_count[drop_frame] > GhostRefW'(ghost_writer[drop_frame]) + ghost_claimed[drop_frame]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= '0;
      drop_cell  <= '0;
    end else begin
      drop_valid <= drop_valid & ~drop_fire;
      if (drop_start) begin
        drop_valid[drop_src] <= 1'b1;
        drop_cell[drop_src]  <= drop_frame;
      end
    end
  end

  // Mirror the unit's internal moves; the invariants below tie each
  // ghost location to the unit's own storage
  logic list_pop;
  logic [IdW-1:0] list_base;
  logic [IdW-1:0] pf_in_cell;
  logic [IdW-1:0] take_frame;
  logic [IdW-1:0] move_frame;

  assign list_pop   = u_dut.refill_read || u_dut.refill_last;
  assign list_base  = IdW'(u_dut.ram_len) - IdW'(list_pop);
  assign pf_in_cell = u_dut.pf_in[IdW-1:0];
  assign take_frame = u_dut.fq_frame[u_dut.fq_sel][IdW-1:0];
  assign move_frame = u_dut.f1_frame[IdW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_loc <= '{default: LocFresh};
      ghost_slot <= '0;
      ghost_rank <= '0;
      ghost_frame <= '0;
      ghost_pos <= '0;
      ghost_next <= '0;
      ghost_tail <= '0;
      ghost_cells <= '0;
      ghost_port <= '0;
      ghost_count <= '0;
      ghost_writer <= '0;
      ghost_written <= '0;
      ghost_stage <= '{default: StageQueue0};
      ghost_stage_slot <= '0;
    end else begin
      for (int unsigned f = 0; f < Cells; f++) begin
        // Follow the counts and the writer's reference
        ghost_count[f] <= ghost_count[f] - ghost_dec[f] +
            ((ref_add_valid && (ref_add.frame == CellW'(f))) ? GhostRefW'(ref_add.count) : '0);
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (ref_dec_ing_valid[c] && ref_dec_ing_ready[c] && (ctx_head[c] == IdW'(f))) begin
            ghost_writer[f] <= 1'b0;
          end
          if (ft_valid[c] && ft_ready[c] && (ctx_head[c] == IdW'(f))) begin
            ghost_written[f] <= 1'b1;
          end
        end

        // Shift the free list up by one on a refill
        if ((ghost_loc[f] == LocList) && list_pop) ghost_rank[f] <= ghost_rank[f] - 1'b1;

        // Append the returned chain in chain order
        if (ret_fire && ghost_held[f] && (ghost_frame[f] == ret_frame)) begin
          ghost_loc[f]  <= LocList;
          ghost_rank[f] <= list_base + ghost_pos[f];
        end
      end

      // Refill the prefetch from the fresh cells or the list head
      if (u_dut.pf_push) begin
        ghost_loc[pf_in_cell]  <= LocPrefetch;
        ghost_slot[pf_in_cell] <= 3'(u_dut.u_prefetch.wr_ptr);
      end

      // Hand out one cell and link it behind its frame's tail
      if (alloc_ok) begin
        ghost_loc[alloc_cell] <= LocHeld;
        if (alloc_first) begin
          ghost_frame[alloc_cell] <= alloc_cell;
          ghost_pos[alloc_cell] <= '0;
          ghost_tail[alloc_cell] <= alloc_cell;
          ghost_cells[alloc_cell] <= 5'd1;
          ghost_port[alloc_cell] <= alloc_port;
          ghost_count[alloc_cell] <= GhostRefW'(1);
          ghost_writer[alloc_cell] <= 1'b1;
          ghost_written[alloc_cell] <= 1'b0;
        end else begin
          ghost_frame[alloc_cell] <= alloc_head;
          ghost_pos[alloc_cell]   <= ghost_pos[alloc_prev] + 1'b1;
          ghost_next[alloc_prev]  <= alloc_cell;
          ghost_tail[alloc_head]  <= alloc_cell;
          ghost_cells[alloc_head] <= ghost_cells[alloc_head] + 5'd1;
        end
      end

      // Walk released frames through the free pipeline
      if (u_dut.fq_push[0]) begin
        ghost_stage[u_dut.fq_in[0][IdW-1:0]] <= StageQueue0;
        ghost_stage_slot[u_dut.fq_in[0][IdW-1:0]] <= 2'(u_dut.g_free_queue[0].u_free_queue.wr_ptr);
      end
      if (u_dut.fq_push[1]) begin
        ghost_stage[u_dut.fq_in[1][IdW-1:0]] <= StageQueue1;
        ghost_stage_slot[u_dut.fq_in[1][IdW-1:0]] <= 2'(u_dut.g_free_queue[1].u_free_queue.wr_ptr);
      end
      if (u_dut.fq_take) ghost_stage[take_frame] <= StageRead;
      if (u_dut.f1_move) ghost_stage[move_frame] <= StageReturn;
    end
  end

  // Time the free pipeline: while it holds a frame, one returns at least
  // every ReturnBound cycles
  logic pipe_busy;

  assign pipe_busy = (u_dut.fq_valid != '0) || u_dut.f1_valid || u_dut.f2_valid;

  // Count the cells handed out and not yet returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_held_total <= '0;
    end else begin
      ghost_held_total <= ghost_held_total + 5'(alloc_ok) + 5'($countones(spare_ok))
          - 5'($countones(spare_keep)) - (ret_fire ? ghost_cells[ret_frame] : 5'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_wait <= '0;
    end else if (ret_fire || !pipe_busy) begin
      ret_wait <= '0;
    end else if (ret_wait != '1) begin
      ret_wait <= ret_wait + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Properties in the form the proof reads

  logic conserved;
  logic handed_fresh;
  logic returned_whole;
  logic returned_in_time;
  logic rams_clear;

  assign conserved = 32'(free_cells) + 32'(ghost_held_total) == Cells;
  assign handed_fresh = !alloc_ok || ((32'(alloc_rsp.cell_id) < Cells) && !ghost_held[alloc_cell]);
  assign returned_whole = !ret_fire || (ghost_zero[ret_frame] && !ghost_writer[ret_frame]
      && (5'(ret_cells) == ghost_cells[ret_frame]));
  assign returned_in_time = 32'(ret_wait) < ReturnBound;

  assign rams_clear = !(u_dut.nx_we && u_dut.nx_re
      && (u_dut.nx_waddr[IdW-1:0] == u_dut.nx_raddr[IdW-1:0]))
      && !(u_dut.ts_we && u_dut.fq_take
      && (u_dut.ts_waddr[IdW-1:0] == u_dut.fq_frame[u_dut.fq_sel][IdW-1:0]));

  // ---------------------------------------------------------------------
  // Invariants that make the properties inductive

  localparam int unsigned PfDepth = 8;
  localparam int unsigned FqDepth = 4;

  logic inv_fresh;
  logic inv_prefetch;
  logic [3:0] inv_prefetch_fault;
  logic inv_list;
  logic [6:0] inv_list_fault;
  logic inv_frames;
  logic [14:0] inv_frames_fault;
  logic inv_counts;
  logic [5:0] inv_counts_fault;
  logic inv_writers;
  logic [13:0] inv_writers_fault;
  logic inv_pipeline;
  logic [13:0] inv_pipeline_fault;
  logic inv_timer;

  function automatic logic [IdW-1:0] cut(logic [CellW-1:0] value);
    return value[IdW-1:0];
  endfunction

  function automatic logic narrow(logic [CellW-1:0] value);
    return (value >> IdW) == '0;
  endfunction

  localparam int unsigned ClassIdxW = (CFG.num_classes > 1) ? $clog2(CFG.num_classes) : 1;

  typedef struct packed {
    logic [CellW-1:0]       tail;
    logic [FrameCellsW-1:0] cells;
    logic [PortW-1:0]       port;
    logic                   charged;
    logic [ClassIdxW-1:0]   tc;
  } tail_entry_t;

  // A FIFO's pointers differ by its count
  function automatic logic fifo_sane(logic [2:0] wr, logic [2:0] rd, logic [3:0] count,
                                     int unsigned depth);
    return (32'(count) <= depth) && (((32'(wr) + depth - 32'(rd)) & (depth - 1))
        == (32'(count) & (depth - 1))) && (32'(wr) < depth) && (32'(rd) < depth);
  endfunction

  logic [CellW-1:0] next_mem[Cells];
  tail_entry_t ts_mem[Cells];
  tail_entry_t [Cells-1:0] ts_want;
  logic [CellW-1:0] pf_mem[PfDepth];
  logic [1:0][FqDepth-1:0][CellW-1:0] fq_mem;
  logic [1:0][1:0] fq_rd;
  logic [1:0][2:0] fq_count;

  always_comb begin
    for (int unsigned i = 0; i < Cells; i++) begin
      next_mem[i] = u_dut.u_next.g_flops.mem[i];
      ts_mem[i] = u_dut.u_tail_store.g_flops.mem[i];
      ts_want[i].tail = CellW'(ghost_tail[i]);
      ts_want[i].cells = FrameCellsW'(ghost_cells[i]);
      ts_want[i].port = ghost_port[i];
      // Frames are never charged to a class here
      ts_want[i].charged = 1'b0;
      ts_want[i].tc = '0;
    end
    for (int unsigned i = 0; i < PfDepth; i++) pf_mem[i] = u_dut.u_prefetch.entries[i];
    for (int unsigned i = 0; i < FqDepth; i++) begin
      fq_mem[0][i] = u_dut.g_free_queue[0].u_free_queue.entries[i];
      fq_mem[1][i] = u_dut.g_free_queue[1].u_free_queue.entries[i];
    end
    fq_rd[0] = u_dut.g_free_queue[0].u_free_queue.rd_ptr;
    fq_rd[1] = u_dut.g_free_queue[1].u_free_queue.rd_ptr;
    fq_count[0] = u_dut.g_free_queue[0].u_free_queue.count;
    fq_count[1] = u_dut.g_free_queue[1].u_free_queue.count;
  end

  // Fresh cells are exactly those at or above the fresh pointer
  always_comb begin
    inv_fresh = 32'(u_dut.fresh_next) <= Cells;
    for (int unsigned c = 0; c < Cells; c++) begin
      if ((ghost_loc[c] == LocFresh) != (c >= 32'(u_dut.fresh_next))) inv_fresh = 1'b0;
    end
  end

  // Each prefetched cell sits in its own live slot of the prefetch FIFO
  always_comb begin
    inv_prefetch_fault = '0;
    for (int unsigned c = 0; c < Cells; c++) begin
      if (ghost_loc[c] == LocPrefetch) begin
        if (pf_mem[ghost_slot[c]] != CellW'(c)) inv_prefetch_fault[0] = 1'b1;
        if (32'(3'(ghost_slot[c] - 3'(u_dut.u_prefetch.rd_ptr))) >= 32'(u_dut.pf_count)) begin
          inv_prefetch_fault[1] = 1'b1;
        end
      end
    end
    for (int unsigned j = 0; j < PfDepth; j++) begin
      if ((32'(3'(3'(j) - 3'(u_dut.u_prefetch.rd_ptr))) < 32'(u_dut.pf_count)) && (!narrow(
              pf_mem[j]
          ) || (ghost_loc[cut(
              pf_mem[j]
          )] != LocPrefetch) || (ghost_slot[cut(
              pf_mem[j]
          )] != 3'(j)))) begin
        inv_prefetch_fault[2] = 1'b1;
      end
    end
    if (!fifo_sane(u_dut.u_prefetch.wr_ptr, u_dut.u_prefetch.rd_ptr, u_dut.pf_count, PfDepth)) begin
      inv_prefetch_fault[3] = 1'b1;
    end
    inv_prefetch = (inv_prefetch_fault == '0);
  end

  // The free list runs from the head through the next pointers in rank order
  always_comb begin
    logic [CellW-1:0] head;
    inv_list_fault = '0;
    head = u_dut.head_pending ? u_dut.nx_rdata : u_dut.free_head;
    for (int unsigned c = 0; c < Cells; c++) begin
      if (ghost_loc[c] == LocList) begin
        if (32'(ghost_rank[c]) >= 32'(u_dut.ram_len)) inv_list_fault[0] = 1'b1;
        if (32'(ghost_rank[c]) + 1 < 32'(u_dut.ram_len)) begin
          if (!narrow(
                  next_mem[c]
              ) || (ghost_loc[cut(
                  next_mem[c]
              )] != LocList) || (ghost_rank[cut(
                  next_mem[c]
              )] != ghost_rank[c] + 1'b1)) begin
            inv_list_fault[1] = 1'b1;
          end
        end
        for (int unsigned d = c + 1; d < Cells; d++) begin
          if ((ghost_loc[d] == LocList) && (ghost_rank[d] == ghost_rank[c]))
            inv_list_fault[2] = 1'b1;
        end
      end
    end
    if (u_dut.ram_len != '0) begin
      if (!narrow(head) || (ghost_loc[cut(head)] != LocList) || (ghost_rank[cut(head)] != '0)) begin
        inv_list_fault[4] = 1'b1;
      end
      if (!narrow(
              u_dut.free_tail
          ) || (ghost_loc[cut(
              u_dut.free_tail
          )] != LocList) || (32'(ghost_rank[cut(
              u_dut.free_tail
          )]) + 1 != 32'(u_dut.ram_len))) begin
        inv_list_fault[5] = 1'b1;
      end
    end else if (u_dut.head_pending) begin
      inv_list_fault[6] = 1'b1;
    end
    inv_list = (inv_list_fault == '0);
  end

  // Every held cell belongs to a chain that starts at its frame's head
  always_comb begin
    inv_frames_fault = '0;
    for (int unsigned c = 0; c < Cells; c++) begin
      if (ghost_held[c]) begin
        if (!ghost_head[ghost_frame[c]]) inv_frames_fault[0] = 1'b1;
        if ((ghost_frame[c] == IdW'(c)) != (ghost_pos[c] == '0)) inv_frames_fault[1] = 1'b1;
        if (32'(ghost_pos[c]) >= 32'(ghost_cells[ghost_frame[c]])) inv_frames_fault[2] = 1'b1;
        if (32'(ghost_pos[c]) + 1 < 32'(ghost_cells[ghost_frame[c]])) begin
          if ((next_mem[c] != CellW'(ghost_next[c])) || !ghost_held[ghost_next[c]]
              || (ghost_frame[ghost_next[c]] != ghost_frame[c])
              || (ghost_pos[ghost_next[c]] != ghost_pos[c] + 1'b1)) begin
            inv_frames_fault[3] = 1'b1;
          end
        end
      end
      // Positions within one frame are distinct
      for (int unsigned d = c + 1; d < Cells; d++) begin
        if (ghost_held[c] && ghost_held[d] && (ghost_frame[c] == ghost_frame[d])
            && (ghost_pos[c] == ghost_pos[d])) begin
          inv_frames_fault[14] = 1'b1;
        end
      end
      if (ghost_head[c]) begin
        if (!ghost_held[ghost_tail[c]] || (ghost_frame[ghost_tail[c]] != IdW'(c))
            || (32'(ghost_pos[ghost_tail[c]]) + 1 != 32'(ghost_cells[c]))) begin
          inv_frames_fault[5] = 1'b1;
        end
        if (32'(ghost_port[c]) >= NumEgr) inv_frames_fault[6] = 1'b1;
      end
    end
    inv_frames = (inv_frames_fault == '0);
  end

  // Counts match the unit's and every claim is covered
  always_comb begin
    inv_counts_fault = '0;
    for (int unsigned c = 0; c < Cells; c++) begin
      if (32'(u_dut.u_refs.count[c]) != (ghost_head[c] ? 32'(ghost_count[c]) : 0))
        inv_counts_fault[0] = 1'b1;
      if (ghost_head[c]) begin
        if (32'(ghost_count[c]) > NumEgr + 1) inv_counts_fault[1] = 1'b1;
        if (32'(ghost_count[c]) < 32'(ghost_writer[c]) + 32'(ghost_claimed[c]))
          inv_counts_fault[2] = 1'b1;
        if (!ghost_written[c] && (ghost_count[c] != GhostRefW'(ghost_writer[c])))
          inv_counts_fault[3] = 1'b1;
      end else if (ghost_claimed[c] != '0) begin
        inv_counts_fault[4] = 1'b1;
      end
    end
    if (32'(u_dut.spare_cells) != $countones(ctx_spare)) inv_counts_fault[5] = 1'b1;
    inv_counts = (inv_counts_fault == '0);
  end

  // Each writer's frame is its own, open, and described by its registers
  always_comb begin
    inv_writers_fault = '0;
    for (int unsigned f = 0; f < Cells; f++) begin
      logic owned;
      owned = 1'b0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_owns[c] && (ctx_head[c] == IdW'(f))) owned = 1'b1;
      end
      if (ghost_head[f] && (ghost_writer[f] != owned)) inv_writers_fault[0] = 1'b1;
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (!writer_on(c) && (ctx_state[c] != CtxIdle)) inv_writers_fault[1] = 1'b1;
      if (ctx_owns[c]) begin
        if (!ghost_head[ctx_head[c]] || !ghost_writer[ctx_head[c]]) inv_writers_fault[2] = 1'b1;
        if (5'(ctx_cells[c]) != ghost_cells[ctx_head[c]]) inv_writers_fault[3] = 1'b1;
        if (ctx_tail[c] != ghost_tail[ctx_head[c]]) inv_writers_fault[4] = 1'b1;
        if (32'(ghost_port[ctx_head[c]]) != gft_ctx_port(CFG, c)) inv_writers_fault[5] = 1'b1;
        if (ghost_written[ctx_head[c]] !=
            ((ctx_state[c] == CtxWritten) || (ctx_state[c] == CtxRelease))) begin
          inv_writers_fault[6] = 1'b1;
        end
        if (!ctx_added[c] && (ghost_count[ctx_head[c]] != GhostRefW'(1)))
          inv_writers_fault[7] = 1'b1;
        if ((ctx_state[c] == CtxWrite) && ((32'(ctx_len[c]) + CellBytes - 1 < 32'(ctx_cells[c])
            * CellBytes) || (32'(ctx_len[c]) >= 32'(ctx_cells[c]) * CellBytes))) begin
          inv_writers_fault[8] = 1'b1;
        end
        for (int unsigned d = c + 1; d < NumCtx; d++) begin
          if (ctx_owns[d] && (ctx_head[d] == ctx_head[c])) inv_writers_fault[9] = 1'b1;
        end
      end else if (ctx_state[c] != CtxIdle && ctx_state[c] != CtxAlloc) begin
        inv_writers_fault[10] = 1'b1;
      end
      if (ctx_added[c] && !((ctx_state[c] == CtxWritten) || (ctx_state[c] == CtxRelease))
          && (ctx_state[c] != CtxIdle)) begin
        inv_writers_fault[11] = 1'b1;
      end
      if (ctx_state[c] > CtxRelease) inv_writers_fault[12] = 1'b1;
      // A spare belongs to an idle port context that kept its one-cell frame unwritten
      if (ctx_spare[c] && (!writer_on(c) || (c == gft_cpu_ctx(CFG)) || (ctx_state[c] != CtxIdle)
          || (ctx_cells[c] != FrameCellsW'(1)) || ctx_added[c])) begin
        inv_writers_fault[13] = 1'b1;
      end
    end
    inv_writers = (inv_writers_fault == '0);
  end

  // Released frames sit once each in the free queues or the two stages
  always_comb begin
    inv_pipeline_fault = '0;
    for (int unsigned f = 0; f < Cells; f++) begin
      if (ghost_head[f] && !ghost_writer[f] && !ghost_written[f]) inv_pipeline_fault[0] = 1'b1;
      if (ghost_zero[f]) begin
        if (ghost_writer[f]) inv_pipeline_fault[1] = 1'b1;
        case (ghost_stage[f])
          StageQueue0, StageQueue1: begin
            logic q;
            q = (ghost_stage[f] == StageQueue1);
            if (fq_mem[q][ghost_stage_slot[f]] != CellW'(f)) inv_pipeline_fault[2] = 1'b1;
            if (32'(2'(ghost_stage_slot[f] - fq_rd[q])) >= 32'(fq_count[q]))
              inv_pipeline_fault[3] = 1'b1;
          end
          StageRead: begin
            if (!u_dut.f1_valid || (u_dut.f1_frame != CellW'(f))) inv_pipeline_fault[4] = 1'b1;
            if (u_dut.ts_rdata != ts_want[f]) inv_pipeline_fault[5] = 1'b1;
          end
          default: begin
            if (!u_dut.f2_valid || (u_dut.f2_frame != CellW'(f))) inv_pipeline_fault[6] = 1'b1;
            if (u_dut.f2_entry != ts_want[f]) inv_pipeline_fault[7] = 1'b1;
          end
        endcase
      end
      if (ghost_head[f] && ghost_written[f] && (ts_mem[f] != ts_want[f]))
        inv_pipeline_fault[8] = 1'b1;
    end
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned j = 0; j < FqDepth; j++) begin
        if ((32'(2'(2'(j) - fq_rd[q])) < 32'(fq_count[q])) && (!narrow(
                fq_mem[q][j]
            ) || !ghost_zero[cut(
                fq_mem[q][j]
            )] || (ghost_stage[cut(
                fq_mem[q][j]
            )] != ((q == 1) ? StageQueue1 : StageQueue0)) || (ghost_stage_slot[cut(
                fq_mem[q][j]
            )] != 2'(j)))) begin
          inv_pipeline_fault[13] = 1'b1;
        end
      end
    end
    if (!fifo_sane(
            u_dut.g_free_queue[0].u_free_queue.wr_ptr, fq_rd[0], fq_count[0], FqDepth
        ) || !fifo_sane(
            u_dut.g_free_queue[1].u_free_queue.wr_ptr, fq_rd[1], fq_count[1], FqDepth
        )) begin
      inv_pipeline_fault[9] = 1'b1;
    end
    if (u_dut.f1_valid && !(narrow(
            u_dut.f1_frame
        ) && ghost_zero[move_frame] && (ghost_stage[move_frame] == StageRead))) begin
      inv_pipeline_fault[11] = 1'b1;
    end
    if (u_dut.f2_valid && !(narrow(
            u_dut.f2_frame
        ) && ghost_zero[ret_frame] && (ghost_stage[ret_frame] == StageReturn))) begin
      inv_pipeline_fault[12] = 1'b1;
    end
    inv_pipeline = (inv_pipeline_fault == '0);
  end

  // The frames' cell counts add up to the cells held. This gives the
  // solver the count outright, because deriving it from the locations is a
  // pigeonhole argument that no solver finished.
  logic [31:0] frame_cells_sum;
  logic inv_census;

  always_comb begin
    frame_cells_sum = '0;
    for (int unsigned f = 0; f < Cells; f++) begin
      if (ghost_head[f] && !ghost_spare[f]) frame_cells_sum += 32'(ghost_cells[f]);
    end
    inv_census = (frame_cells_sum == 32'(ghost_held_total));
  end

  // Each waiting cycle either fills a stage or links a cell, so the
  // fill stages left plus the free cells bound the wait
  logic [5:0] stages_left;

  assign stages_left = u_dut.f2_valid ? 6'd0 : u_dut.f1_valid ? 6'd1 : 6'd2;
  assign inv_timer = !pipe_busy ? (ret_wait == '0)
      : (32'(ret_wait) + 32'(stages_left) + 32'(free_cells) - 32'(u_dut.spare_cells) <= Cells + 2);

  logic all_ok;
  assign all_ok = conserved && handed_fresh && returned_whole && returned_in_time && rams_clear
      && inv_fresh && inv_prefetch && inv_list && inv_frames && inv_counts && inv_writers
      && inv_pipeline && inv_timer && inv_census;

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

`ifdef GFT_STEP
  // Step from any state that meets every property and invariant. The
  // registers start free, so the first cycle stands for every such state,
  // and a first cycle in reset stands for the base case.
  logic [13:0] step_parts;
  logic [13:0] step_checked;

  assign step_parts = {inv_census, inv_timer, inv_pipeline, inv_writers, inv_counts, inv_frames,
      inv_list, inv_prefetch, inv_fresh, rams_clear, returned_in_time, returned_whole,
      handed_fresh, conserved};
  always_comb if (!started && rst_n) assume (all_ok);

`ifdef GFT_STEP_CHECK
  assign step_checked = 14'(`GFT_STEP_CHECK);

  always_comb if (started && rst_n) step_held : assert ((step_parts | ~step_checked) == '1);
`else
  // Check each fault of every part as an assertion of its own. The solver
  // then takes them one at a time, which at 8 cells is far faster than
  // their conjunction.
  logic [67:0] step_faults;

  assign step_checked = '1;
  assign step_faults = {!conserved, !handed_fresh, !returned_whole, !returned_in_time, !rams_clear,
      !inv_fresh, inv_prefetch_fault, inv_list_fault, inv_frames_fault, inv_counts_fault,
      inv_writers_fault, inv_pipeline_fault, !inv_timer, !inv_census};

  for (genvar i = 0; i < $bits(step_faults); i++) begin : g_step
    always_comb if (started && rst_n) step_fault_clear : assert (!step_faults[i]);
  end
`endif
`else
  // Start every trace in reset
  always_comb if (!started) assume (!rst_n);
`endif

`ifdef GFT_STEP
`elsif GFT_COVER
  // Reach a refill from the RAM list and a second use of a returned cell
  logic [Cells-1:0] ever_returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ever_returned <= '0;
    end else begin
      for (int unsigned c = 0; c < Cells; c++) begin
        if (ret_fire && ghost_held[c] && (ghost_frame[c] == ret_frame)) ever_returned[c] <= 1'b1;
      end
    end
  end

  always_comb if (rst_n) cover_list_refill : cover (u_dut.refill_read);
  always_comb if (rst_n) cover_cell_reused : cover (alloc_ok && ever_returned[alloc_cell]);
`elsif GFT_ONE_ASSERT
  // One output lets the engine use every invariant at once
  always_comb
    if (rst_n)
      all_properties :
      assert (conserved && handed_fresh && returned_whole
      && returned_in_time && rams_clear && inv_fresh && inv_prefetch && inv_list && inv_frames
      && inv_counts && inv_writers && inv_pipeline && inv_timer && inv_census);
`elsif GFT_PROPERTIES_ONLY
  always_comb if (rst_n) cell_conservation : assert (conserved);
  always_comb if (rst_n) cell_handed_once : assert (handed_fresh);
  always_comb if (rst_n) frame_returned_whole : assert (returned_whole);
  always_comb if (rst_n) frame_returned_in_time : assert (returned_in_time);
  always_comb if (rst_n) ram_no_collision : assert (rams_clear);
`else
  always_comb if (rst_n) cell_conservation : assert (conserved);
  always_comb if (rst_n) cell_handed_once : assert (handed_fresh);
  always_comb if (rst_n) frame_returned_whole : assert (returned_whole);
  always_comb if (rst_n) frame_returned_in_time : assert (returned_in_time);
  always_comb if (rst_n) ram_no_collision : assert (rams_clear);
  always_comb if (rst_n) inv_fresh_cells : assert (inv_fresh);
  always_comb if (rst_n) inv_prefetch_cells : assert (inv_prefetch);
  always_comb if (rst_n) inv_free_list : assert (inv_list);
  always_comb if (rst_n) inv_frame_chains : assert (inv_frames);
  always_comb if (rst_n) inv_reference_counts : assert (inv_counts);
  always_comb if (rst_n) inv_writer_frames : assert (inv_writers);
  always_comb if (rst_n) inv_free_pipeline : assert (inv_pipeline);
  always_comb if (rst_n) inv_return_timer : assert (inv_timer);
  always_comb if (rst_n) inv_cell_census : assert (inv_census);
`endif
`endif

endmodule
