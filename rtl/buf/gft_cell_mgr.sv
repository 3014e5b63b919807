// Cell manager: free list, cell chains and frame table

module gft_cell_mgr
  import gft_pkg::*;
#(
    parameter  gft_cfg_t    CFG         = GftCfgBuild,
    parameter  type         alloc_req_t = gft_alloc_req_t,
    parameter  type         alloc_rsp_t = gft_alloc_rsp_t,
    parameter  type         ft_write_t  = gft_ft_write_t,
    parameter  type         frame_row_t = gft_frame_row_t,
    parameter  type         ref_add_t   = gft_ref_add_t,
    parameter  type         port_cfg_t  = gft_port_cfg_t,
    parameter  type         sw_cfg_t    = gft_sw_cfg_t,
    localparam int unsigned NumCtx      = gft_num_ctx(CFG),
    localparam int unsigned NumEgr      = CFG.num_ports + 1
) (
    input logic clk,
    input logic rst_n,

    input port_cfg_t [CFG.num_ports:0] port_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the class reserve and the shared limit are used
    input sw_cfg_t                     sw_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation
    input  logic       [NumCtx-1:0] alloc_valid,
    input  alloc_req_t [NumCtx-1:0] alloc_req,
    output logic       [NumCtx-1:0] alloc_ready,
    output alloc_rsp_t              alloc_rsp,

    // Spare cells of the port contexts: a kept cell leaves its port, and a
    // frame that starts in it is judged against the port limit
    input  logic [NumCtx-1:0] spare_keep,
    input  logic [NumCtx-1:0] spare_take,
    output logic [NumCtx-1:0] spare_ok,

    // Frame table writes from the writers
    input  logic      [NumCtx-1:0] ft_valid,
    input  ft_write_t [NumCtx-1:0] ft_wr,
    output logic      [NumCtx-1:0] ft_ready,

    // Frame table reads for the readers
    input  logic       [NumEgr-1:0]            ft_rd_valid,
    input  logic       [NumEgr-1:0][CellW-1:0] ft_rd_frame,
    output logic       [NumEgr-1:0]            ft_rd_ready,
    output logic       [NumEgr-1:0]            ft_rd_rsp_valid,
    output frame_row_t                         ft_rd_row,

    // Next-pointer reads for the readers
    input  logic [NumEgr-1:0]            nx_rd_valid,
    input  logic [NumEgr-1:0][CellW-1:0] nx_rd_cell,
    output logic [NumEgr-1:0]            nx_rd_ready,
    output logic [NumEgr-1:0]            nx_rd_rsp_valid,
    output logic [ CellW-1:0]            nx_rd_next,

    // References
    input  logic                             ref_add_valid,
    input  ref_add_t                         ref_add,
    input  logic     [NumCtx-1:0]            ref_dec_ing_valid,
    input  logic     [NumCtx-1:0][CellW-1:0] ref_dec_ing_frame,
    output logic     [NumCtx-1:0]            ref_dec_ing_ready,
    input  logic     [NumEgr-1:0]            ref_dec_egr_valid,
    input  logic     [NumEgr-1:0][CellW-1:0] ref_dec_egr_frame,
    output logic     [NumEgr-1:0]            ref_dec_egr_ready,
    input  logic                             ref_dec_que_valid,
    input  logic     [ CellW-1:0]            ref_dec_que_frame,
    output logic                             ref_dec_que_ready,

    output logic [CellW:0] free_cells,
    output logic [5:0] spare_count,
    output logic [NumEgr-1:0][CellW:0] port_cells,

    // Frames on their way back to the free list
    output logic releasing
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned ClassIdxW = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned CountW = CellW + 1;
  localparam int unsigned PoolW = CountW + $clog2(NumClasses + 1);
  localparam int unsigned FrameCellsW = LenW - 6;
  localparam int unsigned PrefetchDepth = 8;
  localparam int unsigned FreeDepth = 4;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned EgrIdxW = $clog2(NumEgr);
  localparam int unsigned RowBits = $bits(frame_row_t);
  localparam int unsigned SpareW = $clog2(NumCtx + 1);

  typedef struct packed {
    logic [CellW-1:0]       tail;
    logic [FrameCellsW-1:0] cells;
    logic [PortW-1:0]       port;
    logic                   charged;
    logic [ClassIdxW-1:0]   tc;
  } tail_entry_t;

  // ---------------------------------------------------------------------
  // Free list state

  logic [CountW-1:0] fresh_next;
  logic [CellW-1:0] free_head;
  logic [CellW-1:0] free_tail;
  logic [CountW-1:0] ram_len;
  logic head_pending;

  logic pf_push;
  logic pf_in_ready;
  logic [CellW-1:0] pf_in;
  logic pf_valid;
  logic pf_pop;
  logic [CellW-1:0] pf_cell;
  logic [$clog2(PrefetchDepth+1)-1:0] pf_count;

  gft_fifo #(
      .T    (logic [CellW-1:0]),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pf_push),
      .in_ready (pf_in_ready),
      .in_data  (pf_in),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data (pf_cell),
      .count    (pf_count)
  );

  logic [NumEgr-1:0][CountW-1:0] held;

  // ---------------------------------------------------------------------
  // Allocation

  logic none_left;
  logic [NumCtx-1:0] limit_hit;
  logic [NumCtx-1:0] alloc_can;
  logic [NumCtx-1:0] alloc_grant;
  logic [CtxIdxW-1:0] alloc_idx;
  logic alloc_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The yellow flag is judged on each request ahead of the pick
  alloc_req_t alloc_win;
  /* verilator lint_on UNUSEDSIGNAL */
  logic alloc_ok;
  logic link_we;

  // Class charges
  logic [NumClasses-1:0][CountW-1:0] class_cells;
  logic [NumClasses-1:0] class_under;
  logic pool_open;
  logic class_hold;
  logic charge_ok;
  logic class_add;
  logic [ClassIdxW-1:0] win_class;

  assign none_left = !pf_valid && (32'(fresh_next) == Cells) && (ram_len == '0) && !head_pending;

  // Check the ingress port's cell limit, the CPU port's included. The class
  // flags are a cycle old, so a request that touches the class counts waits
  // out the cycle after a class grant.
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      limit_hit[c] = 1'b0;
      for (int unsigned p = 0; p < NumEgr; p++) begin
        if ((32'(alloc_req[c].port) == p) && (held[p] >= port_cfg[p].cell_limit)) begin
          limit_hit[c] = 1'b1;
        end
      end
      if (alloc_req[c].charge) begin
        alloc_can[c] = alloc_valid[c] && !class_hold;
      end else begin
        alloc_can[c] = alloc_valid[c] && (limit_hit[c] || pf_valid || none_left)
            && !(alloc_req[c].charged && class_hold);
      end
    end
  end

  gft_buf_arb #(
      .Width(NumCtx)
  ) u_alloc_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (alloc_can),
      .advance  (1'b1),
      .grant    (alloc_grant),
      .grant_idx(alloc_idx),
      .any      (alloc_any)
  );

  assign alloc_ready = alloc_grant;

  // Judge every request as if it won, so that the grant only picks a verdict.
  // A charge passes below the class reserve, or for a green frame while the
  // shared pool has room.
  logic [NumCtx-1:0] class_pass;
  logic [NumCtx-1:0] charge_pass;
  logic [NumCtx-1:0] alloc_pass;
  logic [NumCtx-1:0] add_pass;
  logic [NumCtx-1:0] link_pass;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      class_pass[c] = class_under[ClassIdxW'(alloc_req[c].tc)]
          || (!alloc_req[c].yellow && pool_open);
      charge_pass[c] = alloc_req[c].charge && class_pass[c];
      alloc_pass[c] = !alloc_req[c].charge && pf_valid && !limit_hit[c]
          && (!alloc_req[c].charged || class_pass[c]);
      add_pass[c] = charge_pass[c] || (alloc_pass[c] && alloc_req[c].charged);
      link_pass[c] = alloc_pass[c] && !alloc_req[c].first;
    end
  end

  // Select the granted context by a loop, because the count of contexts is
  // not a power of two. Outside the contexts the verdicts are those of an
  // empty request.
  logic alloc_limit;
  logic charge_win;
  logic alloc_win_ok;
  logic add_win;
  logic link_win;

  always_comb begin
    alloc_win = '0;
    alloc_limit = 1'b0;
    charge_win = 1'b0;
    alloc_win_ok = pf_valid;
    add_win = 1'b0;
    link_win = pf_valid;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (32'(alloc_idx) == c) begin
        alloc_win = alloc_req[c];
        alloc_limit = limit_hit[c];
        charge_win = charge_pass[c];
        alloc_win_ok = alloc_pass[c];
        add_win = add_pass[c];
        link_win = link_pass[c];
      end
    end
  end

  assign win_class = ClassIdxW'(alloc_win.tc);
  assign charge_ok = alloc_any && charge_win;
  assign alloc_ok = alloc_any && alloc_win_ok;
  assign class_add = alloc_any && add_win;
  assign alloc_rsp.ok = alloc_win.charge ? charge_ok : alloc_ok;
  assign alloc_rsp.port_full = alloc_limit && !none_left;
  assign alloc_rsp.cell_id = pf_valid ? pf_cell : '0;
  assign pf_pop = alloc_ok;

  // Link the new cell behind the previous one of its frame
  assign link_we = alloc_any && link_win;

  // ---------------------------------------------------------------------
  // Next-pointer RAM: one write (link or free) and one read (refill or
  // reader) per cycle

  logic nx_we;
  logic [CellW-1:0] nx_waddr;
  logic [CellW-1:0] nx_wdata;
  logic nx_re;
  logic [CellW-1:0] nx_raddr;
  logic [CellW-1:0] nx_rdata;

  gft_ram_2p #(
      .Depth(Cells),
      .Width(CellW)
  ) u_next (
      .clk  (clk),
      .we   (nx_we),
      .waddr(nx_waddr),
      .wdata(nx_wdata),
      .re   (nx_re),
      .raddr(nx_raddr),
      .rdata(nx_rdata)
  );

  // ---------------------------------------------------------------------
  // Free pipeline: zero counts queue up, the tail store gives the chain's
  // tail, length and port, then one write returns the chain

  logic [1:0] fq_push;
  logic [1:0] fq_ready;
  logic [1:0][CellW-1:0] fq_in;
  logic [1:0] fq_valid;
  logic [1:0] fq_pop;
  logic [1:0][CellW-1:0] fq_frame;
  logic fq_turn;

  for (genvar q = 0; q < 2; q++) begin : g_free_queue
    gft_fifo #(
        .T    (logic [CellW-1:0]),
        .Depth(FreeDepth)
    ) u_free_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (fq_push[q]),
        .in_ready (fq_ready[q]),
        .in_data  (fq_in[q]),
        .out_valid(fq_valid[q]),
        .out_ready(fq_pop[q]),
        .out_data (fq_frame[q]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The fill level of a free queue is not needed
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  logic f1_valid;
  logic [CellW-1:0] f1_frame;
  logic f2_valid;
  logic [CellW-1:0] f2_frame;
  tail_entry_t f2_entry;
  logic free_fire;
  logic f2_free;
  logic f1_move;
  logic f1_free;
  logic fq_take;
  logic fq_sel;

  logic ts_we;
  logic [CellW-1:0] ts_waddr;
  tail_entry_t ts_wdata;
  tail_entry_t ts_rdata;

  assign free_fire = f2_valid && !link_we;
  assign f2_free   = !f2_valid || free_fire;
  assign f1_move   = f1_valid && f2_free;
  assign f1_free   = !f1_valid || f1_move;

  // Alternate between the two free queues
  always_comb begin
    fq_sel = fq_turn;
    if (!fq_valid[fq_turn]) fq_sel = !fq_turn;
  end

  assign fq_take   = f1_free && (fq_valid != '0);
  assign fq_pop[0] = fq_take && !fq_sel;
  assign fq_pop[1] = fq_take && fq_sel;

  gft_ram_2p #(
      .Depth(Cells),
      .Width($bits(tail_entry_t))
  ) u_tail_store (
      .clk  (clk),
      .we   (ts_we),
      .waddr(ts_waddr),
      .wdata(ts_wdata),
      .re   (fq_take),
      .raddr(fq_frame[fq_sel]),
      .rdata(ts_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_turn  <= 1'b0;
      f1_valid <= 1'b0;
      f1_frame <= '0;
      f2_valid <= 1'b0;
      f2_frame <= '0;
      f2_entry <= '0;
    end else begin
      if (fq_take) begin
        fq_turn <= !fq_sel;
      end
      if (f1_free) begin
        f1_valid <= fq_take;
        f1_frame <= fq_frame[fq_sel];
      end
      if (f1_move) begin
        f2_valid <= 1'b1;
        f2_frame <= f1_frame;
        f2_entry <= ts_rdata;
      end else if (free_fire) begin
        f2_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Refill of the prefetch: never-used cells first, then the RAM list

  logic refill_fresh;
  logic refill_read;
  logic refill_last;
  logic list_empty_append;
  logic last_alone;
  logic [CountW-1:0] ram_len_kept;
  logic [CountW-1:0] ram_len_freed;

  assign refill_fresh = pf_in_ready && (32'(fresh_next) < Cells);
  assign refill_read = pf_in_ready && !refill_fresh && !head_pending && (ram_len >= CountW'(2));
  assign last_alone = pf_in_ready && !refill_fresh && !head_pending && (ram_len == CountW'(1));
  assign refill_last = last_alone && !free_fire;
  assign pf_push = refill_fresh || refill_read || refill_last;
  assign pf_in = refill_fresh ? CellW'(fresh_next) : free_head;
  assign list_empty_append = free_fire && (ram_len == '0);

  // Make the list length with and without a returned chain, because the
  // link write that holds back a return comes late in the cycle
  assign ram_len_kept = ram_len - CountW'(refill_read || last_alone);
  assign ram_len_freed = (ram_len == '0) ? CountW'(f2_entry.cells)
      : ram_len - CountW'(refill_read) + CountW'(f2_entry.cells);

  // Reader next-pointer requests take the read port when the refill does not
  logic [NumEgr-1:0] nx_grant;
  logic [EgrIdxW-1:0] nx_idx;
  logic nx_any;
  logic nx_fire;

  gft_buf_arb #(
      .Width(NumEgr)
  ) u_nx_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (nx_rd_valid),
      .advance  (!refill_read),
      .grant    (nx_grant),
      .grant_idx(nx_idx),
      .any      (nx_any)
  );

  assign nx_fire = nx_any && !refill_read;
  assign nx_rd_ready = refill_read ? '0 : nx_grant;
  assign nx_re = refill_read || nx_fire;
  logic [CellW-1:0] nx_cell;

  always_comb begin
    nx_cell = '0;
    for (int unsigned e = 0; e < NumEgr; e++) if (32'(nx_idx) == e) nx_cell = nx_rd_cell[e];
  end

  assign nx_raddr = refill_read ? free_head : nx_cell;

  // One write: a link has priority over a free
  always_comb begin
    nx_we = 1'b0;
    nx_waddr = '0;
    nx_wdata = '0;
    if (link_we) begin
      nx_we = 1'b1;
      nx_waddr = alloc_win.prev;
      nx_wdata = pf_cell;
    end else if (free_fire && !list_empty_append) begin
      nx_we = 1'b1;
      nx_waddr = free_tail;
      nx_wdata = f2_frame;
    end
  end

  // Free list registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next   <= '0;
      free_head    <= '0;
      free_tail    <= '0;
      ram_len      <= '0;
      head_pending <= 1'b0;
    end else begin
      if (refill_fresh) begin
        fresh_next <= fresh_next + 1'b1;
      end

      // Take the new head straight from the RAM output
      if (head_pending) begin
        free_head <= nx_rdata;
      end
      head_pending <= refill_read;

      if (list_empty_append) begin
        free_head <= f2_frame;
      end
      if (free_fire) begin
        free_tail <= f2_entry.tail;
      end
      ram_len <= free_fire ? ram_len_freed : ram_len_kept;
    end
  end

  // Judge the spare takes in context order, each with the counts after this
  // cycle's grant, the kept cells and the takes before it. The kept cells,
  // the grant and the takes move a port's count by at most PortCtx cells
  // down or PortCtx + 1 up, so every moved count and its compare with the
  // limit are made from the registers ahead of the grant. The grant and the
  // link write that holds back a free only pick among them at the end,
  // because they come late in the cycle.
  localparam int unsigned PortCtx = 2;
  localparam int unsigned Shifts = 2 * PortCtx + 2;

  logic [NumEgr-1:0][Shifts-1:0][CountW-1:0] held_shift;
  logic [NumEgr-1:0][Shifts-1:0][CountW-1:0] freed_shift;
  logic [NumEgr-1:0][Shifts-1:0] shift_under;
  logic [1:0][NumCtx-1:0] spare_pass;
  logic [1:0][NumEgr-1:0][CountW-1:0] held_pick;
  logic [1:0][NumEgr-1:0][CountW-1:0] freed_pick;
  logic [NumEgr-1:0] grant_here;
  logic [NumEgr-1:0] free_here;
  logic [SpareW-1:0] spare_cells;
  logic [SpareW-1:0] keep_count;
  logic [SpareW-1:0] take_count;

  // Move each count by every offset and compare it with the limit
  always_comb begin
    for (int unsigned p = 0; p < NumEgr; p++) begin
      for (int unsigned k = 0; k < Shifts; k++) begin
        held_shift[p][k] = held[p] + CountW'(k) - CountW'(PortCtx);
        freed_shift[p][k] = held_shift[p][k] - CountW'(f2_entry.cells);
        shift_under[p][k] = held_shift[p][k] < port_cfg[p].cell_limit;
      end
    end
  end

  // Walk the contexts without and with a grant on their port, the offset
  // kept as a one-hot mark
  always_comb begin
    logic [NumEgr-1:0][Shifts-1:0] mark;
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned p = 0; p < NumEgr; p++) mark[p] = Shifts'(1) << (PortCtx + g);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        for (int unsigned p = 0; p < NumEgr; p++) begin
          if ((gft_ctx_port(CFG, c) == p) && spare_keep[c]) mark[p] = mark[p] >> 1;
        end
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        spare_pass[g][c] = 1'b0;
        for (int unsigned p = 0; p < NumEgr; p++) begin
          if ((gft_ctx_port(CFG, c) == p) && spare_take[c]
              && ((mark[p] & shift_under[p]) != '0)) begin
            spare_pass[g][c] = 1'b1;
            mark[p] = mark[p] << 1;
          end
        end
      end
      for (int unsigned p = 0; p < NumEgr; p++) begin
        held_pick[g][p] = '0;
        freed_pick[g][p] = '0;
        for (int unsigned k = 0; k < Shifts; k++) begin
          if (mark[p][k]) begin
            held_pick[g][p] = held_shift[p][k];
            freed_pick[g][p] = freed_shift[p][k];
          end
        end
      end
    end
  end

  // Pick by the grant and the free of this cycle
  always_comb begin
    keep_count = '0;
    take_count = '0;
    for (int unsigned p = 0; p < NumEgr; p++) begin
      grant_here[p] = alloc_ok && (32'(alloc_win.port) == p);
      free_here[p] = f2_valid && (32'(f2_entry.port) == p);
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      spare_ok[c] = 1'b0;
      for (int unsigned p = 0; p < NumEgr; p++) begin
        if (gft_ctx_port(CFG, c) == p) spare_ok[c] = spare_pass[grant_here[p]][c];
      end
      keep_count = keep_count + SpareW'(spare_keep[c]);
      take_count = take_count + SpareW'(spare_ok[c]);
    end
  end

  // A spare given back comes as a one-cell frame of no port, and leaves the spares when it
  // reaches the free list, so the free count does not move
  logic spare_back;

  assign spare_back = free_fire && (f2_entry.port == SparePort);

  // Cells held per ingress port, spares left out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      spare_cells <= '0;
    end else begin
      for (int unsigned p = 0; p < NumEgr; p++) begin
        held[p] <= (free_here[p] && !link_we) ? freed_pick[grant_here[p]][p]
            : held_pick[grant_here[p]][p];
      end
      spare_cells <= spare_cells + keep_count - take_count - SpareW'(spare_back);
    end
  end

  assign port_cells = held;
  assign spare_count = 6'(spare_cells);
  assign releasing = (fq_valid != '0) || f1_valid || f2_valid;

  // Cells charged per class. The counts with the added and with the freed
  // cells are made ahead of the grant and the link write, which pick one.
  logic [CountW-1:0] class_amount;
  logic [NumClasses-1:0][CountW-1:0] class_freed;
  logic [NumClasses-1:0][CountW-1:0] class_next;

  assign class_amount = alloc_win.charge ? CountW'(alloc_win.held) : CountW'(1);

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_freed[c] = class_cells[c] - CountW'(f2_entry.cells);
      case ({class_add && (32'(win_class) == c),
             free_fire && f2_entry.charged && (32'(f2_entry.tc) == c)})
        2'b10:   class_next[c] = class_cells[c] + class_amount;
        2'b01:   class_next[c] = class_freed[c];
        2'b11:   class_next[c] = class_freed[c] + class_amount;
        default: class_next[c] = class_cells[c];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_cells <= '0;
      class_hold  <= 1'b0;
    end else begin
      class_hold  <= class_add;
      class_cells <= class_next;
    end
  end

  // Flag the classes below their reserve and a shared pool with room
  logic [NumClasses-1:0][PoolW-1:0] pool_part;
  logic [PoolW-1:0] pool_used;

  // Sum the cells above the reserve in a tree of pairs
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      pool_part[c] = (class_cells[c] > sw_cfg.class_reserve) ?
          PoolW'(class_cells[c] - sw_cfg.class_reserve) : '0;
    end
    for (int unsigned step = 1; step < NumClasses; step *= 2) begin
      for (int unsigned c = 0; c + step < NumClasses; c += 2 * step) begin
        pool_part[c] = pool_part[c] + pool_part[c+step];
      end
    end
    pool_used = pool_part[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_under <= '0;
      pool_open   <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        class_under[c] <= class_cells[c] < sw_cfg.class_reserve;
      end
      pool_open <= pool_used < PoolW'(sw_cfg.shared_limit);
    end
  end
  // A spare holds no frame and counts as free
  assign free_cells = CountW'(pf_count) + ram_len + (CountW'(Cells) - fresh_next)
      + CountW'(spare_cells);

  // ---------------------------------------------------------------------
  // Frame table and tail store writes

  logic [NumCtx-1:0] ft_grant;
  logic [CtxIdxW-1:0] ft_idx;
  logic ft_any;
  ft_write_t ft_win;

  gft_buf_arb #(
      .Width(NumCtx)
  ) u_ft_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ft_valid),
      .advance  (1'b1),
      .grant    (ft_grant),
      .grant_idx(ft_idx),
      .any      (ft_any)
  );

  assign ft_ready = ft_grant;

  always_comb begin
    ft_win = '0;
    for (int unsigned c = 0; c < NumCtx; c++) if (32'(ft_idx) == c) ft_win = ft_wr[c];
  end

  assign ts_we = ft_any;
  assign ts_waddr = ft_win.frame;
  assign ts_wdata.tail = ft_win.row.tail;
  assign ts_wdata.cells = FrameCellsW'((32'(ft_win.row.len) + CellBytes - 1) / CellBytes);
  assign ts_wdata.port = ft_win.row.src_port;
  assign ts_wdata.charged = ft_win.charged;
  assign ts_wdata.tc = ClassIdxW'(ft_win.tc);

  // Frame table reads for the readers
  logic [NumEgr-1:0] ftr_grant;
  logic [EgrIdxW-1:0] ftr_idx;
  logic ftr_any;
  logic [RowBits-1:0] ft_rdata;
  logic ftr_q;
  logic [EgrIdxW-1:0] ftr_egr_q;
  logic ftr_rsp_q;
  logic [EgrIdxW-1:0] ftr_rsp_egr_q;

  gft_buf_arb #(
      .Width(NumEgr)
  ) u_ft_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ft_rd_valid),
      .advance  (1'b1),
      .grant    (ftr_grant),
      .grant_idx(ftr_idx),
      .any      (ftr_any)
  );

  assign ft_rd_ready = ftr_grant;

  logic [CellW-1:0] ftr_frame;

  always_comb begin
    ftr_frame = '0;
    for (int unsigned e = 0; e < NumEgr; e++) if (32'(ftr_idx) == e) ftr_frame = ft_rd_frame[e];
  end

  gft_ram_2p #(
      .Depth(Cells),
      .Width(RowBits)
  ) u_frame_table (
      .clk  (clk),
      .we   (ft_any),
      .waddr(ft_win.frame),
      .wdata(ft_win.row),
      .re   (ftr_any),
      .raddr(ftr_frame),
      .rdata(ft_rdata)
  );

  // Register the read data and name its receiver
  logic nx_q;
  logic [EgrIdxW-1:0] nx_egr_q;
  logic nx_rsp_q;
  logic [EgrIdxW-1:0] nx_rsp_egr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftr_q         <= 1'b0;
      ftr_egr_q     <= '0;
      ftr_rsp_q     <= 1'b0;
      ftr_rsp_egr_q <= '0;
      nx_q          <= 1'b0;
      nx_egr_q      <= '0;
      nx_rsp_q      <= 1'b0;
      nx_rsp_egr_q  <= '0;
    end else begin
      ftr_q         <= ftr_any;
      ftr_egr_q     <= ftr_idx;
      ftr_rsp_q     <= ftr_q;
      ftr_rsp_egr_q <= ftr_egr_q;
      nx_q          <= nx_fire;
      nx_egr_q      <= nx_idx;
      nx_rsp_q      <= nx_q;
      nx_rsp_egr_q  <= nx_egr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ftr_q) begin
      ft_rd_row <= ft_rdata;
    end
    if (nx_q) begin
      nx_rd_next <= nx_rdata;
    end
  end

  always_comb begin
    ft_rd_rsp_valid = '0;
    nx_rd_rsp_valid = '0;
    if (ftr_rsp_q) ft_rd_rsp_valid[ftr_rsp_egr_q] = 1'b1;
    if (nx_rsp_q) nx_rd_rsp_valid[nx_rsp_egr_q] = 1'b1;
  end

  // ---------------------------------------------------------------------
  // Reference counts

  gft_cell_refs #(
      .CFG      (CFG),
      .ref_add_t(ref_add_t)
  ) u_refs (
      .clk              (clk),
      .rst_n            (rst_n),
      .set_valid        (alloc_ok && alloc_win.first),
      .set_frame        (pf_cell),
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
      .zero_ready       (fq_ready),
      .zero_valid       (fq_push),
      .zero_frame       (fq_in)
  );

`ifndef SYNTHESIS
  // Every cell is free or held by a port
  logic [31:0] held_sum;

  always_comb begin
    held_sum = '0;
    for (int unsigned p = 0; p < NumEgr; p++) held_sum += 32'(held[p]);
  end

  logic [31:0] class_sum;

  always_comb begin
    class_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) class_sum += 32'(class_cells[c]);
  end

  class_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) class_sum <= held_sum)
  else $error("gft_cell_mgr: %0d cells charged to classes, %0d held", class_sum, held_sum);

  class_release_covered :
  assert property (@(posedge clk) disable iff (!rst_n) (free_fire && f2_entry.charged) |->
      (class_cells[f2_entry.tc] >= CountW'(f2_entry.cells)));

  charge_of_held_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_any && alloc_win.charge) |-> (alloc_win.held != '0) && !alloc_win.first);

  class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_any && (alloc_win.charge || alloc_win.charged)) |-> (32'(alloc_win.tc) < NumClasses));

  cell_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_cells) + held_sum == Cells)
  else $error("gft_cell_mgr: %0d free and %0d held of %0d cells", free_cells, held_sum, Cells);

  refill_head_not_tail :
  assert property (@(posedge clk) disable iff (!rst_n) refill_read |-> (free_head != free_tail));

  // A kept cell is held by its port, and a frame starts only in a spare that was kept
  logic [NumEgr-1:0][CountW-1:0] held_keep;
  logic keeps_held;

  always_comb begin
    keeps_held = 1'b1;
    for (int unsigned p = 0; p < NumEgr; p++) begin
      held_keep[p] = held[p];
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if ((gft_ctx_port(CFG, c) == p) && spare_keep[c]) held_keep[p] = held_keep[p] - 1'b1;
      end
      if (held_keep[p] > held[p]) keeps_held = 1'b0;
    end
  end

  spare_of_held_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      keeps_held && (32'(spare_cells) + 32'(keep_count) >= 32'(take_count) + 32'(spare_back)))
  else $error("gft_cell_mgr: spare kept with no cell held, or taken or given back with none kept");

  spare_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_back |-> (f2_entry.cells == FrameCellsW'(1)) && !f2_entry.charged);

  spare_on_port_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !spare_keep[gft_cpu_ctx(CFG)] && !spare_take[gft_cpu_ctx(CFG)]);

  alloc_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ok |-> (32'(alloc_win.port) <= NumPorts));

  alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid[0] && !alloc_ready[0]) |=> alloc_valid[0] && $stable(
      alloc_req[0]
  ));

  ft_write_before_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ft_any && fq_take && (ft_win.frame == fq_frame[fq_sel])));

  // Free list counters stay within the buffer
  free_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(fresh_next) <= Cells) && (32'(pf_count) <= PrefetchDepth) && (32'(free_cells) <= Cells))
  else $error("gft_cell_mgr: %0d fresh, %0d prefetched, %0d free", fresh_next, pf_count, free_cells);

  list_read_needs_list :
  assert property (@(posedge clk) disable iff (!rst_n) head_pending |-> (ram_len != '0));

  list_head_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ram_len != '0) && !head_pending) |-> (32'(free_head) < Cells) && (32'(free_tail) < Cells));

  // Check the cells and frames in flight: each prefetched cell and each
  // frame on its way back is a real cell, is there once and has no
  // reference left
  logic [PrefetchDepth-1:0] pf_live;
  logic [1:0][FreeDepth-1:0] fq_live;
  logic prefetch_sane;
  logic release_sane;

  always_comb begin
    prefetch_sane = 1'b1;
    for (int unsigned j = 0; j < PrefetchDepth; j++) begin
      pf_live[j] = ((j + PrefetchDepth - 32'(u_prefetch.rd_ptr)) % PrefetchDepth) < 32'(pf_count);
    end
    for (int unsigned j = 0; j < PrefetchDepth; j++) begin
      if (pf_live[j]) begin
        if (32'(u_prefetch.entries[j]) >= Cells) prefetch_sane = 1'b0;
        else if (u_refs.count[u_prefetch.entries[j]] != '0) prefetch_sane = 1'b0;
        for (int unsigned k = j + 1; k < PrefetchDepth; k++) begin
          if (pf_live[k] && (u_prefetch.entries[k] == u_prefetch.entries[j])) prefetch_sane = 1'b0;
        end
      end
    end
  end

  always_comb begin
    logic [2*FreeDepth+1:0] pipe_valid;
    logic [2*FreeDepth+1:0][CellW-1:0] pipe_frame;
    release_sane = 1'b1;
    for (int unsigned j = 0; j < FreeDepth; j++) begin
      fq_live[0][j] = ((j + FreeDepth - 32'(g_free_queue[0].u_free_queue.rd_ptr)) % FreeDepth)
          < 32'(g_free_queue[0].u_free_queue.count);
      fq_live[1][j] = ((j + FreeDepth - 32'(g_free_queue[1].u_free_queue.rd_ptr)) % FreeDepth)
          < 32'(g_free_queue[1].u_free_queue.count);
      pipe_valid[j] = fq_live[0][j];
      pipe_frame[j] = g_free_queue[0].u_free_queue.entries[j];
      pipe_valid[FreeDepth+j] = fq_live[1][j];
      pipe_frame[FreeDepth+j] = g_free_queue[1].u_free_queue.entries[j];
    end
    pipe_valid[2*FreeDepth] = f1_valid;
    pipe_frame[2*FreeDepth] = f1_frame;
    pipe_valid[2*FreeDepth+1] = f2_valid;
    pipe_frame[2*FreeDepth+1] = f2_frame;
    for (int unsigned j = 0; j < 2 * FreeDepth + 2; j++) begin
      if (pipe_valid[j]) begin
        if (32'(pipe_frame[j]) >= Cells) release_sane = 1'b0;
        else if (u_refs.count[pipe_frame[j]] != '0) release_sane = 1'b0;
        for (int unsigned k = j + 1; k < 2 * FreeDepth + 2; k++) begin
          if (pipe_valid[k] && (pipe_frame[k] == pipe_frame[j])) release_sane = 1'b0;
        end
      end
    end
  end

  prefetch_cells_free :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_sane)
  else $error("gft_cell_mgr: a prefetched cell is out of range, held or there twice");

  released_frames_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_sane)
  else $error("gft_cell_mgr: a frame on its way back is out of range, counted or there twice");

  returned_chain_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_fire |-> (f2_entry.cells != '0) && (32'(f2_entry.cells) + 32'(ram_len) <= Cells))
  else $error("gft_cell_mgr: frame %0d returns %0d cells onto %0d", f2_frame, f2_entry.cells,
              ram_len);
`endif

endmodule
