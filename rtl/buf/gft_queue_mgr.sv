// Queue manager: class queues per egress port, admission and head prefetch

module gft_queue_mgr
  import gft_pkg::*;
#(
    parameter  gft_cfg_t    CFG        = GftCfgBuild,
    parameter  type         enq_req_t  = gft_enq_req_t,
    parameter  type         enq_rsp_t  = gft_enq_rsp_t,
    parameter  type         ref_add_t  = gft_ref_add_t,
    parameter  type         qentry_t   = gft_qentry_t,
    parameter  type         qhead_t    = gft_qhead_t,
    parameter  type         drop_ev_t  = gft_drop_ev_t,
    parameter  type         now_t      = gft_now_t,
    parameter  type         sw_cfg_t   = gft_sw_cfg_t,
    parameter  type         port_cfg_t = gft_port_cfg_t,
    localparam int unsigned NumCtx     = gft_num_ctx(CFG),
    localparam int unsigned NumEgr     = CFG.num_ports + 1,
    localparam int unsigned NumClasses = CFG.num_classes
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tick, the admission settings and the soft resets are used
    input now_t                          now,
    input sw_cfg_t                       sw_cfg,
    input port_cfg_t [CFG.num_ports-1:0] port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Enqueue
    input  logic     [NumCtx-1:0] enq_valid,
    output logic     [NumCtx-1:0] enq_ready,
    input  enq_req_t [NumCtx-1:0] enq_req,
    output logic                  enq_rsp_valid,
    output enq_rsp_t              enq_rsp,
    output logic                  ref_add_valid,
    output ref_add_t              ref_add,

    // Heads and dequeue
    output qhead_t [NumEgr-1:0][NumClasses-1:0] qhead,
    input  logic   [NumEgr-1:0]                 deq_valid,
    input  logic   [NumEgr-1:0][    ClassW-1:0] deq_tc,

    // Drops at the head
    output logic                  ref_dec_valid,
    output logic     [ CellW-1:0] ref_dec_frame,
    input  logic                  ref_dec_ready,
    output logic     [NumEgr-1:0] drop_ev_valid,
    output drop_ev_t [NumEgr-1:0] drop_ev
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned Depth = CFG.queue_depth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned QLenW = $clog2(Depth + 1);
  // The RAM wrapper tiles 65 to 255 rows as one 256-row macro, so such
  // a ring array is given the full 256 rows.
  localparam int unsigned RingRows = NumClasses * Depth;
  localparam int unsigned RamDepth = ((RingRows > 64) && (RingRows < 256)) ? 256 : RingRows;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned CountW = CellW + 1;
  localparam int unsigned SumW = CountW + 6;
  localparam int unsigned ClassIdxW = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned EgrIdxW = $clog2(NumEgr);
  localparam int unsigned RefCountW = $bits(ref_add.count);

  function automatic logic [CountW-1:0] cells_of(logic [LenW-1:0] len);
    return CountW'((32'(len) + CellBytes - 1) / CellBytes);
  endfunction

  function automatic logic [CountW-1:0] min_count(logic [CountW-1:0] a, logic [CountW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------
  // Queue state

  logic [NumEgr-1:0][NumClasses-1:0][QLenW-1:0] qlen;
  logic [NumEgr-1:0][NumClasses-1:0][QLenW-1:0] ram_cnt;
  logic [NumEgr-1:0][NumClasses-1:0][PtrW-1:0] wr_ptr;
  logic [NumEgr-1:0][NumClasses-1:0][PtrW-1:0] rd_ptr;
  logic [NumEgr-1:0][NumClasses-1:0] head_valid;
  qentry_t [NumEgr-1:0][NumClasses-1:0] head;
  logic [NumEgr-1:0][NumClasses-1:0][CountW-1:0] own_cells;
  logic [NumEgr-1:0][NumClasses-1:0][CountW-1:0] shared_cells;
  logic [NumEgr-1:0] pend_valid;
  logic [NumEgr-1:0][ClassIdxW-1:0] pend_class;
  logic [SumW-1:0] shared_used;

  logic [NumEgr-1:0] soft_reset;

  always_comb begin
    soft_reset = '0;
    for (int unsigned p = 0; p < NumPorts; p++) soft_reset[p] = port_cfg[p].soft_reset;
  end

  // ---------------------------------------------------------------------
  // Request stage

  logic [NumCtx-1:0] enq_grant;
  logic [CtxIdxW-1:0] enq_idx;
  logic enq_any;
  logic s1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The source port is not needed for admission
  enq_req_t s1_req;
  /* verilator lint_on UNUSEDSIGNAL */

  gft_buf_arb #(
      .Width(NumCtx)
  ) u_enq_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (enq_valid),
      .advance  (1'b1),
      .grant    (enq_grant),
      .grant_idx(enq_idx),
      .any      (enq_any)
  );

  assign enq_ready = enq_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_req   <= '0;
    end else begin
      s1_valid <= enq_any;
      if (enq_any) s1_req <= enq_req[enq_idx];
    end
  end

  // ---------------------------------------------------------------------
  // Admission of every copy

  logic [CountW-1:0] frame_cells;
  logic [QLenW-1:0] frame_limit;
  logic [ClassIdxW-1:0] s1_class;
  logic [NumEgr-1:0] want;
  logic [NumEgr-1:0] full;
  logic [NumEgr-1:0][CountW-1:0] take_own;
  logic [NumEgr-1:0][CountW-1:0] take_shared;
  logic [NumEgr-1:0] candidate;
  logic [NumEgr-1:0] admit;
  logic [NumEgr-1:0] refuse;
  gft_drop_e [NumEgr-1:0] refuse_reason;
  gft_drop_e first_reason;
  logic [RefCountW-1:0] admit_count;
  logic [SumW-1:0] shared_add;
  qentry_t new_entry;

  assign frame_cells = cells_of(s1_req.len);
  assign s1_class = ClassIdxW'(s1_req.tc);
  assign new_entry.frame = s1_req.frame;
  assign new_entry.len = s1_req.len;
  assign new_entry.tick = s1_req.tick;

  // Frame limit of a queue, at most the ring
  always_comb begin
    frame_limit = QLenW'(Depth);
    if ((sw_cfg.queue_limit != '0) && (32'(sw_cfg.queue_limit) < Depth)) begin
      frame_limit = QLenW'(sw_cfg.queue_limit);
    end
  end

  // Copies that need the shared pool are admitted in port order while
  // their running total fits, so the sum is a prefix and not a chain of
  // decisions.
  always_comb begin
    logic [  SumW-1:0] sum;
    logic [CountW-1:0] room;
    sum = shared_used;
    first_reason = DropNone;
    admit_count = '0;
    shared_add = '0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      want[d] = s1_valid && s1_req.dest[d];
      full[d] = qlen[d][s1_class] >= frame_limit;
      room = (sw_cfg.class_reserve > own_cells[d][s1_class])
          ? sw_cfg.class_reserve - own_cells[d][s1_class] : '0;
      take_own[d] = min_count(frame_cells, room);
      take_shared[d] = frame_cells - take_own[d];
      candidate[d] = want[d] && !soft_reset[d] && !full[d] && (take_shared[d] != '0)
          && !s1_req.yellow;
      if (candidate[d]) sum = sum + SumW'(take_shared[d]);
      admit[d] = want[d] && !soft_reset[d] && !full[d]
          && ((take_shared[d] == '0) || (candidate[d] && (sum <= SumW'(sw_cfg.shared_limit))));
      refuse[d] = want[d] && !admit[d];
      refuse_reason[d] = soft_reset[d] ? DropSoftReset : full[d] ? DropQueueFull : DropClassCells;
      if (admit[d]) begin
        admit_count = admit_count + 1'b1;
        shared_add  = shared_add + SumW'(take_shared[d]);
      end
    end
    for (int d = NumEgr - 1; d >= 0; d--) begin
      if (refuse[d]) first_reason = refuse_reason[d];
    end
  end

  // ---------------------------------------------------------------------
  // Queue RAMs, one per egress port

  logic [NumEgr-1:0] ram_we;
  logic [NumEgr-1:0][RamAddrW-1:0] ram_waddr;
  logic [NumEgr-1:0] ram_re;
  logic [NumEgr-1:0][RamAddrW-1:0] ram_raddr;
  qentry_t [NumEgr-1:0] ram_rdata;
  logic [NumEgr-1:0][NumClasses-1:0] bypass;
  logic [NumEgr-1:0][NumClasses-1:0] refill;
  logic [NumEgr-1:0][ClassIdxW-1:0] refill_class;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      ram_we[d] = 1'b0;
      ram_waddr[d] = '0;
      ram_re[d] = 1'b0;
      ram_raddr[d] = '0;
      refill_class[d] = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        bypass[d][c] = admit[d] && (32'(s1_class) == c) && !head_valid[d][c]
            && (ram_cnt[d][c] == '0) && !(pend_valid[d] && (32'(pend_class[d]) == c));
        refill[d][c] = 1'b0;
      end
      if (admit[d] && !bypass[d][s1_class]) begin
        ram_we[d] = 1'b1;
        ram_waddr[d] = RamAddrW'(32'(s1_class) * Depth + 32'(wr_ptr[d][s1_class]));
      end

      // Refill one empty head per port per cycle, lowest class first
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (!head_valid[d][c] && (ram_cnt[d][c] != '0)
            && !(pend_valid[d] && (32'(pend_class[d]) == c))) begin
          refill_class[d] = ClassIdxW'(c);
          ram_re[d] = 1'b1;
        end
      end
      if (ram_re[d]) begin
        refill[d][refill_class[d]] = 1'b1;
        ram_raddr[d] = RamAddrW'(32'(refill_class[d]) * Depth + 32'(rd_ptr[d][refill_class[d]]));
      end
    end
  end

  for (genvar d = 0; d < NumEgr; d++) begin : g_ram
    gft_ram_2p #(
        .Depth(RamDepth),
        .Width($bits(qentry_t))
    ) u_queue_ram (
        .clk  (clk),
        .we   (ram_we[d]),
        .waddr(ram_waddr[d]),
        .wdata(new_entry),
        .re   (ram_re[d]),
        .raddr(ram_raddr[d]),
        .rdata(ram_rdata[d])
    );
  end

  // ---------------------------------------------------------------------
  // Heads: residence check and presentation

  logic [NumEgr-1:0][NumClasses-1:0] expired;
  logic [NumEgr-1:0][NumClasses-1:0] drop_want;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        expired[d][c] = head_valid[d][c] && (sw_cfg.max_residence != '0)
            && ((now.tick - head[d][c].tick) > sw_cfg.max_residence);
        drop_want[d][c] = head_valid[d][c] && (expired[d][c] || soft_reset[d]);
        qhead[d][c].valid = head_valid[d][c] && !drop_want[d][c];
        qhead[d][c].entry = head[d][c];
      end
    end
  end

  // Pick one head to drop; a port with a refusal this cycle waits because
  // its drop event output is taken
  logic [NumEgr-1:0] drop_port_req;
  logic [NumEgr-1:0][ClassIdxW-1:0] drop_port_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used instead of the one-hot grant
  logic [NumEgr-1:0] drop_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EgrIdxW-1:0] drop_idx;
  logic drop_any;
  logic ds_valid;
  logic [CellW-1:0] ds_frame;
  logic ds_free;
  logic drop_load;
  logic [ClassIdxW-1:0] drop_class;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      drop_port_req[d]   = 1'b0;
      drop_port_class[d] = '0;
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (drop_want[d][c]) begin
          drop_port_req[d]   = !refuse[d];
          drop_port_class[d] = ClassIdxW'(c);
        end
      end
    end
  end

  assign ds_free = !ds_valid || ref_dec_ready;

  gft_buf_arb #(
      .Width(NumEgr)
  ) u_drop_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (drop_port_req),
      .advance  (ds_free),
      .grant    (drop_grant),
      .grant_idx(drop_idx),
      .any      (drop_any)
  );

  assign drop_load = drop_any && ds_free;
  assign drop_class = drop_port_class[drop_idx];
  assign ref_dec_valid = ds_valid;
  assign ref_dec_frame = ds_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_valid <= 1'b0;
      ds_frame <= '0;
    end else if (ds_free) begin
      ds_valid <= drop_load;
      ds_frame <= head[drop_idx][drop_class].frame;
    end
  end

  // ---------------------------------------------------------------------
  // State update

  logic [NumEgr-1:0][NumClasses-1:0] enq_hit;
  logic [NumEgr-1:0][NumClasses-1:0] pop_hit;
  logic [NumEgr-1:0][NumClasses-1:0][CountW-1:0] release_shared;
  logic [NumEgr-1:0][NumClasses-1:0][CountW-1:0] release_own;
  logic [SumW-1:0] shared_release;

  always_comb begin
    shared_release = '0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        logic [CountW-1:0] cells;
        enq_hit[d][c] = admit[d] && (32'(s1_class) == c);
        pop_hit[d][c] = (deq_valid[d] && (32'(deq_tc[d]) == c))
            || (drop_load && (32'(drop_idx) == d) && (32'(drop_class) == c));
        cells = pop_hit[d][c] ? cells_of(head[d][c].len) : '0;
        release_shared[d][c] = min_count(shared_cells[d][c], cells);
        release_own[d][c] = min_count(own_cells[d][c], cells - release_shared[d][c]);
        shared_release = shared_release + SumW'(release_shared[d][c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qlen         <= '0;
      ram_cnt      <= '0;
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      head_valid   <= '0;
      head         <= '0;
      own_cells    <= '0;
      shared_cells <= '0;
      pend_valid   <= '0;
      pend_class   <= '0;
      shared_used  <= '0;
    end else begin
      shared_used <= shared_used + shared_add - shared_release;
      for (int unsigned d = 0; d < NumEgr; d++) begin
        pend_valid[d] <= ram_re[d];
        pend_class[d] <= refill_class[d];
        for (int unsigned c = 0; c < NumClasses; c++) begin
          qlen[d][c] <= qlen[d][c] + QLenW'(enq_hit[d][c]) - QLenW'(pop_hit[d][c]);
          ram_cnt[d][c] <= ram_cnt[d][c] + QLenW'(enq_hit[d][c] && !bypass[d][c])
              - QLenW'(refill[d][c]);
          if (enq_hit[d][c] && !bypass[d][c]) begin
            wr_ptr[d][c] <= (32'(wr_ptr[d][c]) == Depth - 1) ? '0 : wr_ptr[d][c] + 1'b1;
          end
          if (refill[d][c]) begin
            rd_ptr[d][c] <= (32'(rd_ptr[d][c]) == Depth - 1) ? '0 : rd_ptr[d][c] + 1'b1;
          end
          own_cells[d][c] <= own_cells[d][c] + (enq_hit[d][c] ? take_own[d] : '0)
              - release_own[d][c];
          shared_cells[d][c] <= shared_cells[d][c] + (enq_hit[d][c] ? take_shared[d] : '0)
              - release_shared[d][c];

          // Load the head from the request, from the RAM, or empty it
          if (bypass[d][c]) begin
            head_valid[d][c] <= 1'b1;
            head[d][c] <= new_entry;
          end else if (pend_valid[d] && (32'(pend_class[d]) == c)) begin
            head_valid[d][c] <= 1'b1;
            head[d][c] <= ram_rdata[d];
          end else if (pop_hit[d][c]) begin
            head_valid[d][c] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Response, reference add and drop events, registered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_rsp_valid <= 1'b0;
      enq_rsp       <= '0;
      ref_add_valid <= 1'b0;
      ref_add       <= '0;
      drop_ev_valid <= '0;
      drop_ev       <= '0;
    end else begin
      enq_rsp_valid <= s1_valid;
      if (s1_valid) begin
        enq_rsp.ctx      <= s1_req.ctx;
        enq_rsp.admitted <= MaskW'(admit);
        enq_rsp.reason   <= first_reason;
      end
      ref_add_valid <= s1_valid && (admit != '0);
      ref_add.frame <= s1_req.frame;
      ref_add.count <= admit_count;
      for (int unsigned d = 0; d < NumEgr; d++) begin
        drop_ev_valid[d] <= refuse[d] || (drop_load && (32'(drop_idx) == d));
        drop_ev[d].port <= PortW'(d);
        drop_ev[d].reason <= refuse[d] ? refuse_reason[d]
            : soft_reset[d] ? DropSoftReset : DropResidence;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumEgr-1:0][NumClasses-1:0] deq_hit;
  logic [NumEgr-1:0][NumClasses-1:0] presented;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deq_hit[d][c]   = deq_valid[d] && (32'(deq_tc[d]) == c);
        presented[d][c] = qhead[d][c].valid;
      end
    end
  end

  dequeue_of_presented_head :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_hit & ~presented) == '0)
  else $error("gft_queue_mgr: dequeue of a head that was not presented");

  dest_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid |-> ((32'(s1_req.dest) >> NumEgr) == '0));

  class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> (32'(s1_req.tc) < NumClasses));

  shared_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid |-> (shared_used + shared_add <= SumW'(sw_cfg.shared_limit)) || (shared_add == '0));

  ref_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_dec_valid && !ref_dec_ready) |=> ref_dec_valid && $stable(
      ref_dec_frame
  ));

  for (genvar d = 0; d < NumEgr; d++) begin : g_queue_checks
    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      length_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(qlen[d][c]) <= Depth);

      length_adds_up :
      assert property (@(posedge clk) disable iff (!rst_n)
          qlen[d][c] == ram_cnt[d][c] + QLenW'(head_valid[d][c])
          + QLenW'(pend_valid[d] && (32'(pend_class[d]) == c)));
    end
  end
`endif

endmodule
