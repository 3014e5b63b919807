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
    input port_cfg_t [    NumEgr-1:0] port_cfg,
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
    output drop_ev_t [NumEgr-1:0] drop_ev,

    // Copies held for each egress port, queued or on their way to a drop
    output logic [NumEgr-1:0] port_busy
);

  localparam int unsigned Depth = CFG.queue_depth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned QLenW = $clog2(Depth + 1);
  // The RAM wrapper tiles 65 to 255 rows as one 256-row macro, so such
  // a ring array is given the full 256 rows.
  localparam int unsigned RingRows = NumClasses * Depth;
  localparam int unsigned RamDepth = ((RingRows > 64) && (RingRows < 256)) ? 256 : RingRows;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned ClassIdxW = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned EgrIdxW = $clog2(NumEgr);
  localparam int unsigned RefCountW = $bits(ref_add.count);

  // Edits are decided only for copies of 22 bytes or more, and a short
  // result is padded to 60 bytes, as the frame editor does
  localparam int unsigned MinEditBytes = 22;
  localparam int unsigned MinOutBytes = MinFrameBytes - 4;
  localparam int unsigned EditW = LenW + 2;

  function automatic logic [LenW-1:0] padded(logic [EditW-1:0] len);
    return (len < EditW'(MinOutBytes)) ? LenW'(MinOutBytes) : LenW'(len);
  endfunction

  // ---------------------------------------------------------------------
  // Queue state

  logic [NumEgr-1:0][NumClasses-1:0][QLenW-1:0] qlen;
  logic [NumEgr-1:0][NumClasses-1:0][QLenW-1:0] ram_cnt;
  logic [NumEgr-1:0][NumClasses-1:0][PtrW-1:0] wr_ptr;
  logic [NumEgr-1:0][NumClasses-1:0][PtrW-1:0] rd_ptr;
  logic [NumEgr-1:0][NumClasses-1:0] head_valid;
  qentry_t [NumEgr-1:0][NumClasses-1:0] head;
  logic [NumEgr-1:0] pend_valid;
  logic [NumEgr-1:0][ClassIdxW-1:0] pend_class;

  logic [NumEgr-1:0] soft_reset;

  always_comb begin
    soft_reset = '0;
    for (int unsigned p = 0; p < NumEgr; p++) soft_reset[p] = port_cfg[p].soft_reset;
  end

  // ---------------------------------------------------------------------
  // Request stage

  logic [NumCtx-1:0] enq_clash;
  logic [NumCtx-1:0] enq_open;
  logic [NumCtx-1:0] enq_grant;
  logic [CtxIdxW-1:0] enq_idx;
  logic enq_any;
  logic s1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The source port and the yellow bit are not needed for admission
  enq_req_t s1_req;
  enq_req_t enq_win;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold back a request that meets the one in s1 on a queue. Admission
  // reads the queue counts one cycle before it writes them, so two
  // requests in flight must never share a class queue.
  always_comb begin
    for (int unsigned x = 0; x < NumCtx; x++) begin
      enq_clash[x] = s1_valid && (enq_req[x].tc == s1_req.tc)
          && ((enq_req[x].dest & s1_req.dest) != '0);
      enq_open[x] = enq_valid[x] && !enq_clash[x];
    end
  end

  gft_buf_arb #(
      .Width(NumCtx)
  ) u_enq_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (enq_open),
      .advance  (1'b1),
      .grant    (enq_grant),
      .grant_idx(enq_idx),
      .any      (enq_any)
  );

  assign enq_ready = enq_grant;

  // Select the granted context by a loop, because the count of contexts is not a power of two
  always_comb begin
    enq_win = '0;
    for (int unsigned c = 0; c < NumCtx; c++) if (32'(enq_idx) == c) enq_win = enq_req[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_req   <= '0;
    end else begin
      s1_valid <= enq_any;
      if (enq_any) begin
        s1_req <= enq_win;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Admission, first stage: the queue limit and soft reset of every copy

  logic [QLenW-1:0] frame_limit;
  logic [ClassIdxW-1:0] s1_class;
  logic [NumEgr-1:0] want;
  logic [NumEgr-1:0] full;
  logic [NumEgr-1:0] blocked;
  gft_drop_e [NumEgr-1:0] block_reason;

  assign s1_class = ClassIdxW'(s1_req.tc);

  // Register the admission settings, so that a write takes effect a cycle
  // later and the admission paths start at flops
  logic [TickW-1:0] max_residence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_limit   <= QLenW'(Depth);
      max_residence <= '0;
    end else begin
      frame_limit <= QLenW'(Depth);
      if ((sw_cfg.queue_limit != '0) && (32'(sw_cfg.queue_limit) < Depth)) begin
        frame_limit <= QLenW'(sw_cfg.queue_limit);
      end
      max_residence <= sw_cfg.max_residence;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      want[d] = s1_valid && s1_req.dest[d];
      full[d] = qlen[d][s1_class] >= frame_limit;
      blocked[d] = soft_reset[d] || full[d];
      block_reason[d] = soft_reset[d] ? DropSoftReset : DropQueueFull;
    end
  end

  // Work out the edited length with and without a pushed tag. A strip
  // is decided only for a frame with an R-tag, so it always removes one.
  logic edit_on;
  logic [EditW-1:0] edit_base;
  logic [LenW-1:0] len_plain;
  logic [LenW-1:0] len_pushed;

  assign edit_on = (s1_req.trap == TrapNone) && (32'(s1_req.len) >= MinEditBytes);

  always_comb begin
    edit_base = EditW'(s1_req.len);
    if (edit_on && s1_req.vlan_tagged) edit_base = edit_base - EditW'(4);
    if (edit_on && s1_req.rtag_op == RtagInsert) edit_base = edit_base + EditW'(6);
    if (edit_on && s1_req.rtag_op == RtagStrip) edit_base = edit_base - EditW'(6);
  end

  assign len_plain  = padded(edit_base);
  assign len_pushed = edit_on ? padded(edit_base + EditW'(4)) : len_plain;

  logic s2_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The source port and the yellow bit are not needed for admission
  enq_req_t s2_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumEgr-1:0] s2_want;
  logic [NumEgr-1:0] s2_blocked;
  gft_drop_e [NumEgr-1:0] s2_reason;
  logic [LenW-1:0] s2_len_plain;
  logic [LenW-1:0] s2_len_pushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid       <= 1'b0;
      s2_req         <= '0;
      s2_want        <= '0;
      s2_blocked     <= '0;
      s2_reason      <= {NumEgr{DropNone}};
      s2_len_plain   <= '0;
      s2_len_pushed  <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_req         <= s1_req;
        s2_want        <= want;
        s2_blocked     <= blocked;
        s2_reason      <= block_reason;
        s2_len_plain   <= len_plain;
        s2_len_pushed  <= len_pushed;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Admission, second stage: decide and name the first refusal

  logic [ClassIdxW-1:0] s2_class;
  logic [NumEgr-1:0] admit;
  logic [NumEgr-1:0] refuse;
  gft_drop_e first_reason;
  logic [RefCountW-1:0] admit_count;
  qentry_t [NumEgr-1:0] new_entry;

  assign s2_class = ClassIdxW'(s2_req.tc);

  // Build each port's entry with its own edited length
  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      new_entry[d].frame = s2_req.frame;
      new_entry[d].len = s2_req.len;
      new_entry[d].tick = s2_req.tick;
      new_entry[d].edit_len = s2_req.untag[d] ? s2_len_plain : s2_len_pushed;
    end
  end

  always_comb begin
    first_reason = DropNone;
    admit_count  = '0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      admit[d] = s2_valid && s2_want[d] && !s2_blocked[d];
      refuse[d] = s2_valid && s2_want[d] && s2_blocked[d];
      if (admit[d]) admit_count = admit_count + 1'b1;
    end
    for (int d = NumEgr - 1; d >= 0; d--) begin
      if (refuse[d]) first_reason = s2_reason[d];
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
        bypass[d][c] = admit[d] && (32'(s2_class) == c) && !head_valid[d][c]
            && (ram_cnt[d][c] == '0) && !(pend_valid[d] && (32'(pend_class[d]) == c));
        refill[d][c] = 1'b0;
      end
      if (admit[d] && !bypass[d][s2_class]) begin
        ram_we[d] = 1'b1;
        ram_waddr[d] = RamAddrW'(32'(s2_class) * Depth + 32'(wr_ptr[d][s2_class]));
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
        .wdata(new_entry[d]),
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
        expired[d][c] = head_valid[d][c] && (max_residence != '0)
            && ((now.tick - head[d][c].tick) > max_residence);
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

  // Select the dropping port the same way
  logic [CellW-1:0] drop_frame;

  always_comb begin
    drop_class = '0;
    drop_frame = '0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      if (32'(drop_idx) == d) begin
        drop_class = drop_port_class[d];
        drop_frame = head[d][drop_port_class[d]].frame;
      end
    end
  end

  assign ref_dec_valid = ds_valid;
  assign ref_dec_frame = ds_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_valid <= 1'b0;
      ds_frame <= '0;
    end else if (ds_free) begin
      ds_valid <= drop_load;
      ds_frame <= drop_frame;
    end
  end

  // ---------------------------------------------------------------------
  // State update

  logic [NumEgr-1:0][NumClasses-1:0] enq_hit;
  logic [NumEgr-1:0][NumClasses-1:0] pop_hit;
  logic [NumEgr-1:0][NumClasses-1:0] deq_hit;
  logic [NumEgr-1:0][NumClasses-1:0] drop_hit;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        enq_hit[d][c] = admit[d] && (32'(s2_class) == c);
        deq_hit[d][c] = deq_valid[d] && (32'(deq_tc[d]) == c);
        drop_hit[d][c] = drop_load && (32'(drop_idx) == d) && (32'(drop_class) == c);
        pop_hit[d][c] = deq_hit[d][c] || drop_hit[d][c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qlen             <= '0;
      ram_cnt          <= '0;
      wr_ptr           <= '0;
      rd_ptr           <= '0;
      head_valid       <= '0;
      head             <= '0;
      pend_valid       <= '0;
      pend_class       <= '0;
    end else begin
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

          // Load the head from the request, from the RAM, or empty it
          if (bypass[d][c]) begin
            head_valid[d][c] <= 1'b1;
            head[d][c] <= new_entry[d];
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

  // Flag the ports that still hold copies. The drop stage is charged to
  // every port, because it does not keep the port of its frame.
  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      port_busy[d] = ds_valid || (s2_valid && s2_want[d]) || (s1_valid && s1_req.dest[d]);
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (qlen[d][c] != '0) port_busy[d] = 1'b1;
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
      enq_rsp_valid <= s2_valid;
      if (s2_valid) begin
        enq_rsp.ctx      <= s2_req.ctx;
        enq_rsp.admitted <= MaskW'(admit);
        enq_rsp.reason   <= first_reason;
      end
      ref_add_valid <= s2_valid && (admit != '0);
      ref_add.frame <= s2_req.frame;
      ref_add.count <= admit_count;
      for (int unsigned d = 0; d < NumEgr; d++) begin
        drop_ev_valid[d] <= refuse[d] || (drop_load && (32'(drop_idx) == d));
        // A class refusal counts at the ingress port, the others at the egress port
        drop_ev[d].port <= PortW'(d);
        drop_ev[d].reason <= refuse[d] ? s2_reason[d] : soft_reset[d] ? DropSoftReset : DropResidence;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumEgr-1:0][NumClasses-1:0] presented;

  always_comb begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        presented[d][c] = qhead[d][c].valid;
      end
    end
  end

  dequeue_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_hit & drop_hit) == '0);

  dequeue_of_presented_head :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_hit & ~presented) == '0)
  else $error("gft_queue_mgr: dequeue of a head that was not presented");

  dest_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid |-> ((32'(s1_req.dest) >> NumEgr) == '0));

  class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> (32'(s1_req.tc) < NumClasses));

  no_queue_in_both_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s1_valid && s2_valid) |-> (s1_req.tc != s2_req.tc) || ((s1_req.dest & s2_req.dest) == '0));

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
