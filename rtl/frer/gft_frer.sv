// Frame replication and elimination

module gft_frer
  import gft_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type req_t = gft_frer_req_t,
    parameter type rsp_t = gft_frer_rsp_t,
    parameter type end_t = gft_frer_end_t,
    parameter type verdict_t = gft_frer_verdict_t,
    parameter type done_t = gft_frer_done_t,
    parameter type dec_t = gft_decision_t,
    parameter type cut_t = gft_ct_frer_t,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    parameter type now_t = gft_now_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG)
) (
    input  logic     clk,
    input  logic     rst_n,
    input  now_t     now,
    // Header side
    input  logic     req_valid,
    input  req_t     req,
    output rsp_t     rsp,
    // End and done messages per context
    input  logic     end_valid    [NumCtx],
    output logic     end_ready    [NumCtx],
    input  end_t     end_msg      [NumCtx],
    input  logic     end_urgent   [NumCtx],
    output logic     verdict_valid,
    output verdict_t verdict,
    input  logic     done_valid   [NumCtx],
    output logic     done_ready   [NumCtx],
    input  done_t    done_msg     [NumCtx],
    // Decisions, read for the frames that cut through
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     dec_valid,
    input  dec_t     dec,
    /* verilator lint_on UNUSEDSIGNAL */
    // Good cut-through copies
    input  logic     cut_valid,
    output logic     cut_ready,
    input  cut_t     cut_msg,
    // Latent error found, one-cycle pulse
    output logic     latent_error,
    // Table commands
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp
);

  localparam int unsigned NumRing = FrerRecPerCtx * NumCtx;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumRec = NumRing + FrerAsidePerCtx * NumPorts;
  localparam int unsigned CutPlaces = FrerRecPerCtx + FrerAsidePerCtx;
  localparam int unsigned RecW = FrerRecIdxW;
  localparam int unsigned NumStreams = CFG.num_streams;
  localparam int unsigned RowIdxW = $clog2(NumStreams);
  localparam int unsigned RowW = gft_frer_row_bits(CFG.frer_history);
  localparam int unsigned NumReq = 2 * NumCtx + 1;
  localparam int unsigned ReqW = $clog2(NumReq + 1);
  localparam int unsigned TblReq = 2 * NumCtx;
  localparam int unsigned SweepWait = 7;
  localparam int unsigned RecIdxW = $clog2(NumRec);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  gft_frer_rec_t records[NumRec];
  logic [FrerCutHoldW-1:0] cut_timer[NumRec];

  // Record of the next header, the next end and the last end of each context
  logic [FrerRecKW-1:0] alloc_k[NumCtx];
  logic [FrerRecKW-1:0] end_k[NumCtx];
  logic [FrerRecKW-1:0] done_k[NumCtx];

  // Cut-through commits and records whose wait for one ran out
  logic cut_take;
  logic cut_hit;
  logic [RecW-1:0] cut_rec;
  logic [NumRec-1:0] expired;
  logic expire_req;
  logic expire_take;
  logic [RecW-1:0] expire_rec;
  logic expire_in_flight;
  logic [FrerRecPerCtx-1:0] dec_cut;

  // Issue stage signals
  logic [NumReq-1:0] requests;
  logic [NumReq-1:0] urgent;
  logic urgent_any;
  logic [NumReq-1:0] pool;
  logic [NumReq-1:0] later;
  logic [NumReq-1:0] grant;
  logic [ReqW-1:0] grant_index;
  logic [ReqW-1:0] rr_ptr;
  logic [RowIdxW-1:0] sweep_ptr;
  logic clearing;
  logic a_table;
  gft_frer_op_t a_op;
  gft_frer_op_t table_op;

  // Pipeline registers
  logic b_valid;
  gft_frer_op_t b_op;
  logic c_valid;
  gft_frer_op_t c_op;
  logic d_valid;
  gft_frer_op_t d_op;
  logic [RowW-1:0] d_read;
  logic e_write;
  logic [StreamW-1:0] e_stream;
  logic [RowW-1:0] e_row;
  rsp_t e_rsp;
  logic e_verdict_valid;
  verdict_t e_verdict;
  logic e_table;
  tbl_rsp_t e_tbl_rsp;
  logic w1_valid;
  logic [StreamW-1:0] w1_stream;
  logic [RowW-1:0] w1_row;
  logic w2_valid;
  logic [StreamW-1:0] w2_stream;
  logic [RowW-1:0] w2_row;

  // Only the coarse tick of the time broadcast is used
  /* verilator lint_off UNUSEDSIGNAL */
  now_t now_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TickW-1:0] tick;
  logic [$clog2(LatentUnitTicks)-1:0] latent_prescale;
  logic [LatentTimeW-1:0] latent_time;
  logic d_latent_error;

  // Sweep slots kept free of messages
  logic [2:0] sweep_wait;
  logic sweep_forced;

  // Row RAM
  logic ram_re;
  logic [RowW-1:0] ram_rdata;

  // Records of the next operation, found a stage ahead
  logic c_cut_found;
  logic [RecW-1:0] c_cut_rec;
  logic [RecW-1:0] c_rec;
  logic [RecW-1:0] c_alloc_next;
  logic [RecW-1:0] c_aside[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] c_aside_free;
  logic [RecW-1:0] d_aside_at[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] d_aside_open;

  // Execute stage signals
  logic [RecW-1:0] d_rec;
  logic d_cut_live;
  logic d_cut_wait;
  logic [RecW-1:0] d_aside;
  logic d_aside_free;
  logic d_set_aside;
  logic d_release_cut;
  logic [RowW-1:0] d_row;
  logic d_from_e;
  logic d_from_w1;
  logic d_from_w2;
  logic [RowW-1:0] d_row_next;
  gft_frer_rec_t self_rec;
  logic [StreamW-1:0] key_stream;
  logic [SeqW-1:0] key_seq;
  logic [NumRec-1:0] match;
  logic [NumRec-1:0] lost;
  logic match_any;
  logic match_multi;
  logic partner_lost;
  rsp_t d_rsp;
  logic d_alloc;
  gft_frer_role_e d_alloc_role;
  logic d_pass;
  logic d_late_rogue;
  logic d_leave_valid;
  logic [SeqW-1:0] d_leave_first;
  logic [SeqW-1:0] d_leave_span;
  logic [NumRec-1:0] leaving;
  tbl_rsp_t d_tbl_rsp;

  function automatic logic [RecW-1:0] rec_index(int unsigned ctx, logic [FrerRecKW-1:0] k);
    return RecW'(FrerRecPerCtx * ctx + 32'(k));
  endfunction

  // The places aside of the express contexts follow every ring. Any other
  // context is mapped onto the first one's, and has_places masks them off.
  function automatic logic has_places(int unsigned ctx);
    return ctx < NumPorts;
  endfunction

  function automatic logic [RecW-1:0] aside_index(int unsigned ctx, int unsigned j);
    return RecW'(NumRing + FrerAsidePerCtx * (has_places(ctx) ? ctx : 0) + j);
  endfunction

  // Records a cut-through commit can name: the ring, then the places aside
  function automatic logic [RecW-1:0] cut_index(int unsigned ctx, int unsigned k);
    return (k >= FrerRecPerCtx) ? aside_index(ctx, k - FrerRecPerCtx) :
        rec_index(ctx, FrerRecKW'(k));
  endfunction

  function automatic logic [FrerRecKW-1:0] next_k(logic [FrerRecKW-1:0] k);
    return (32'(k) == FrerRecPerCtx - 1) ? '0 : k + 1'b1;
  endfunction

  assign now_unused = now;
  assign tick = now.tick;

  // Collect end, done and table requests. An end message of a parked copy
  // waits while its accepted copy is still pending, unless its context
  // runs out of room and marks it urgent.
  always_comb begin
    urgent = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      logic [RecIdxW-1:0] index;
      index = RecIdxW'(rec_index(i, end_k[i]));
      requests[i] = end_valid[i] && (end_urgent[i] ||
          !(records[index].valid && (records[index].role == FrerParked) &&
            (records[index].state != RecLost)));
      urgent[i] = end_valid[i] && end_urgent[i];
      requests[NumCtx+i] = done_valid[i];
    end
    requests[TblReq] = tbl_req_valid && !clearing;
    urgent_any = (urgent != '0);
  end

  // Find the record a cut-through commit names, in the ring or aside
  always_comb begin
    cut_hit = 1'b0;
    cut_rec = '0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      logic [RecW-1:0] candidate;
      logic [RecIdxW-1:0] index;
      candidate = cut_index(32'(cut_msg.ctx), k);
      index = RecIdxW'(candidate);
      if ((k < FrerRecPerCtx || has_places(32'(cut_msg.ctx))) &&
          records[index].valid && (records[index].role == FrerAccepted) &&
          (records[index].seq == cut_msg.seq) && (records[index].slot == cut_msg.slot)) begin
        cut_hit = 1'b1;
        cut_rec = candidate;
      end
    end
  end

  // Release one record at a time whose wait for a cut-through copy ran out
  always_comb begin
    expire_rec = '0;
    for (int i = NumRec - 1; i >= 0; i--) begin
      expired[i] = records[i].valid && (records[i].state == RecCut) && (cut_timer[i] == '0);
      if (expired[i]) expire_rec = RecW'(i);
    end
    expire_in_flight = (b_valid && (b_op.kind == OpCut) && !b_op.flag) ||
        (c_valid && (c_op.kind == OpCut) && !c_op.flag) ||
        (d_valid && (d_op.kind == OpCut) && !d_op.flag);
    expire_req = (expired != '0) && !expire_in_flight;
  end

  // Urgent ends go first, then cut-through commits, expiry and the round
  // robin. A commit goes ahead of an expiry, which only waits the longer.
  assign cut_take = cut_valid && !req_valid && !sweep_forced && !urgent_any;
  assign expire_take = expire_req && !req_valid && !sweep_forced && !urgent_any && !cut_valid;
  assign cut_ready = cut_take;

  // Round-robin grant from the pointer, only when no header arrives
  always_comb begin
    logic [NumReq-1:0] first;
    logic [NumReq-1:0] pick;
    for (int unsigned i = 0; i < NumReq; i++) begin
      later[i] = (i >= 32'(rr_ptr));
    end
    pool = urgent_any ? urgent : requests;
    first = pool & later;
    pick = (first != '0) ? first : pool;
    grant = (req_valid || sweep_forced || expire_take || cut_take) ? '0 : (pick & (~pick + 1'b1));
    grant_index = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (grant[i]) grant_index = ReqW'(i);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      end_ready[i]  = grant[i];
      done_ready[i] = grant[NumCtx+i];
    end
  end
  // Show ready while idle once the rows are clear, so that software sees
  // the table come out of its reset sweep
  assign tbl_req_ready = tbl_req_valid ? grant[TblReq] : !clearing;
  assign a_table = grant[TblReq];

  // Count the latent test time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latent_prescale <= '0;
      latent_time <= '0;
    end else if (now.tick_pulse) begin
      latent_prescale <= latent_prescale + 1'b1;
      if (latent_prescale == '1) latent_time <= latent_time + 1'b1;
    end
  end

  // Give the sweep a cycle after SweepWait cycles without one, so that
  // every row is visited within a bounded time under full load
  assign sweep_forced = (sweep_wait == 3'(SweepWait));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wait <= '0;
    end else if (!req_valid && (grant == '0) && !expire_take && !cut_take) begin
      sweep_wait <= '0;
    end else if (!sweep_forced) begin
      sweep_wait <= sweep_wait + 1'b1;
    end
  end

  // After reset the sweeper clears every row before tables are served, and
  // a header meanwhile sees its stream as off


  // Decode a table command
  always_comb begin
    logic [15:0] stream_index;
    gft_frer_cfg_t cfg;
    table_op = '0;
    table_op.kind = OpTable;
    table_op.tbl_write = (tbl_req.op == TblWrite);
    table_op.tbl_counter = tbl_req.index[15];
    table_op.tbl_select = tbl_req.index[2:0];
    stream_index = tbl_req.index[15] ? {4'd0, tbl_req.index[14:3]} : {1'b0, tbl_req.index[14:0]};
    cfg = gft_frer_cfg_t'(tbl_req.data[FrerCfgW-1:0]);
    table_op.tbl_cfg = cfg;
    table_op.stream = StreamW'(stream_index);
    table_op.tbl_err = (tbl_req.op != TblRead && tbl_req.op != TblWrite) ||
        (32'(stream_index) >= NumStreams) ||
        (tbl_req.index[15] && (tbl_req.index[2:0] == 3'd7)) ||
        (!tbl_req.index[15] && table_op.tbl_write && (cfg.mode == FrerModeRecover) &&
         ((cfg.hist_len < 2) || (32'(cfg.hist_len) > CFG.frer_history))) ||
        (!tbl_req.index[15] && table_op.tbl_write && cfg.latent_en && (cfg.latent_paths < 2));
    table_op.has_row = !table_op.tbl_err;
  end

  // Form the operation of this cycle
  always_comb begin
    a_op = '0;
    if (req_valid) begin
      a_op.kind = OpHeader;
      a_op.req = gft_frer_req_t'(req);
      a_op.ctx = (32'(req.ctx) < NumCtx) ? req.ctx : '0;
      a_op.stream = req.stream;
      a_op.seq = req.seq;
      a_op.has_row = req.stream_valid && !req.discard && !clearing &&
          (32'(req.stream) < NumStreams);
    end else if (expire_take) begin
      a_op.kind = OpCut;
      a_op.rec = expire_rec;
      a_op.stream = records[RecIdxW'(expire_rec)].stream;
      a_op.seq = records[RecIdxW'(expire_rec)].seq;
    end else if (cut_take) begin
      a_op.kind = OpCut;
      a_op.ctx = cut_msg.ctx;
      a_op.rec = cut_rec;
      a_op.slot = cut_msg.slot;
      a_op.seq = cut_msg.seq;
      a_op.flag = 1'b1;
      a_op.stream = records[RecIdxW'(cut_rec)].stream;
      a_op.has_row = cut_hit;
    end else if (grant_index < ReqW'(NumCtx) && grant != '0) begin
      a_op.kind = OpEnd;
      a_op.ctx = CtxW'(grant_index);
      a_op.rec = rec_index(32'(grant_index), end_k[CtxIdxW'(grant_index)]);
      a_op.flag = end_msg[CtxIdxW'(grant_index)].good;
      a_op.stream = records[RecIdxW'(a_op.rec)].stream;
      a_op.seq = records[RecIdxW'(a_op.rec)].seq;
      a_op.has_row = 1'b1;
    end else if (grant_index < ReqW'(TblReq) && grant != '0) begin
      a_op.kind = OpDone;
      a_op.ctx = CtxW'(grant_index - ReqW'(NumCtx));
      a_op.rec = rec_index(32'(grant_index) - NumCtx, done_k[CtxIdxW'(grant_index-ReqW'(NumCtx))]);
      a_op.flag = done_msg[CtxIdxW'(grant_index-ReqW'(NumCtx))].admitted;
      a_op.stream = records[RecIdxW'(a_op.rec)].stream;
      a_op.seq = records[RecIdxW'(a_op.rec)].seq;
      a_op.has_row = 1'b1;
    end else if (a_table) begin
      a_op = table_op;
    end else begin
      a_op.kind = OpSweep;
      a_op.stream = StreamW'(sweep_ptr);
      a_op.flag = clearing;
      a_op.has_row = 1'b1;
    end
  end

  // Issue and advance the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= '0;
      sweep_ptr <= '0;
      clearing <= 1'b1;
      b_valid <= 1'b0;
    end else begin
      b_valid <= 1'b1;
      if (grant != '0) begin
        rr_ptr <= (32'(grant_index) == NumReq - 1) ? '0 : grant_index + 1'b1;
      end
      if (!req_valid && (grant == '0) && !expire_take && !cut_take) begin
        sweep_ptr <= (32'(sweep_ptr) == NumStreams - 1) ? '0 : sweep_ptr + 1'b1;
        if (32'(sweep_ptr) == NumStreams - 1) clearing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    b_op <= a_op;
  end

  // Ends and done messages of a context come in header order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        end_k[i]  <= '0;
        done_k[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (grant[i]) begin
          end_k[i]  <= next_k(end_k[i]);
          done_k[i] <= end_k[i];
        end
      end
    end
  end

  // Read the row; a read of the row being written is left to the bypass
  assign ram_re = b_valid && b_op.has_row && !(e_write && (e_stream == b_op.stream));

  gft_ram_2p #(
      .Depth(NumStreams),
      .Width(RowW)
  ) u_rows (
      .clk  (clk),
      .we   (e_write),
      .waddr(RowIdxW'(e_stream)),
      .wdata(e_row),
      .re   (ram_re),
      .raddr(RowIdxW'(b_op.stream)),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_op   <= b_op;
    d_op   <= c_op;
    d_read <= ram_rdata;
  end

  // Look up the record of a commit again, since an end or done message ahead
  // of it can have moved that record aside after the issue stage
  always_comb begin
    c_cut_found = 1'b0;
    c_cut_rec = c_op.rec;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      logic [RecW-1:0] candidate;
      logic [RecIdxW-1:0] index;
      candidate = cut_index(32'(c_op.ctx), k);
      index = RecIdxW'(candidate);
      if (!c_cut_found && (k < FrerRecPerCtx || has_places(32'(c_op.ctx))) &&
          records[index].valid && (records[index].role == FrerAccepted) &&
          (records[index].seq == c_op.seq) && (records[index].slot == c_op.slot)) begin
        c_cut_found = 1'b1;
        c_cut_rec = candidate;
      end
    end
  end

  // Name the record and the free places aside of the next operation. A
  // header takes its context's next record as it stands after every earlier
  // update, which the operation leaving the execute stage can still move.
  always_comb begin
    if (c_op.kind == OpHeader) begin
      c_rec = rec_index(32'(c_op.ctx), alloc_k[CtxIdxW'(c_op.ctx)]);
    end else if ((c_op.kind == OpCut) && c_op.flag) begin
      c_rec = c_cut_rec;
    end else begin
      c_rec = c_op.rec;
    end
    c_alloc_next = rec_index(32'(c_op.ctx), next_k(alloc_k[CtxIdxW'(c_op.ctx)]));
    for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
      c_aside[j] = aside_index(32'(c_op.ctx), j);
      c_aside_free[j] = has_places(32'(c_op.ctx)) && !records[RecIdxW'(c_aside[j])].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_rec <= '0;
      d_aside_open <= '0;
      for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
        d_aside_at[j] <= '0;
      end
    end else begin
      if ((c_op.kind == OpHeader) && d_valid && (d_op.kind == OpHeader) && d_alloc &&
          (d_op.ctx == c_op.ctx)) begin
        d_rec <= c_alloc_next;
      end else if ((c_op.kind == OpCut) && c_op.flag && d_valid && d_set_aside &&
                   (d_rec == c_cut_rec)) begin
        d_rec <= d_aside;
      end else begin
        d_rec <= c_rec;
      end
      for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
        d_aside_at[j] <= c_aside[j];
        if (c_aside_free[j]) begin
          d_aside_open[j] <= !(d_valid && d_set_aside && (d_aside == c_aside[j]));
        end else begin
          d_aside_open[j] <= has_places(32'(c_op.ctx)) && d_release_cut && (d_rec == c_aside[j]);
        end
      end
    end
  end

  // Match the next row read against the writes it will meet, a cycle early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_from_e  <= 1'b0;
      d_from_w1 <= 1'b0;
      d_from_w2 <= 1'b0;
    end else begin
      d_from_e  <= d_valid && d_op.has_row && (d_op.stream == c_op.stream);
      d_from_w1 <= e_write && (e_stream == c_op.stream);
      d_from_w2 <= w1_valid && (w1_stream == c_op.stream);
    end
  end

  // Take the newest copy of the row
  always_comb begin
    if (d_from_e) begin
      d_row = e_row;
    end else if (d_from_w1) begin
      d_row = w1_row;
    end else if (d_from_w2) begin
      d_row = w2_row;
    end else begin
      d_row = d_read;
    end
  end

  // Compare the number with every pending record
  assign self_rec = records[RecIdxW'(d_rec)];

  assign d_cut_live = (d_op.kind == OpCut) && d_op.flag && d_op.has_row && self_rec.valid &&
      (self_rec.stream == d_op.stream) && (self_rec.seq == d_op.seq) &&
      (self_rec.role == FrerAccepted) &&
      (self_rec.state != RecLost) && !self_rec.committed;

  // A frame whose stored copies failed or were all refused waits for its
  // cut-through copies
  assign d_cut_wait = ((d_op.kind == OpEnd) || (d_op.kind == OpDone)) && !d_op.flag &&
      self_rec.cut && (self_rec.role == FrerAccepted) && !self_rec.committed &&
      (self_rec.state == ((d_op.kind == OpEnd) ? RecWait : RecPassed));

  // Move a record that starts its wait to a free place aside, so that its
  // place in the ring serves the next headers
  always_comb begin
    d_aside = d_aside_at[0];
    d_aside_free = 1'b0;
    for (int j = FrerAsidePerCtx - 1; j >= 0; j--) begin
      if (d_aside_open[j]) begin
        d_aside = d_aside_at[j];
        d_aside_free = 1'b1;
      end
    end
  end

  assign d_set_aside = d_cut_wait && d_aside_free;

  // A commit or an expiry that releases a waiting record
  assign d_release_cut = d_valid && (d_op.kind == OpCut) && self_rec.valid &&
      (self_rec.state == RecCut) && (d_cut_live || !d_op.flag);

  // The stream and number of a record are read at issue, because they stay
  // fixed while it is pending, and keep the record lookup off this stage
  always_comb begin
    key_stream = d_op.stream;
    key_seq = d_op.seq;
    for (int unsigned i = 0; i < NumRec; i++) begin
      match[i] = records[i].valid && (records[i].stream == key_stream) &&
          (records[i].seq == key_seq) &&
          ((d_op.kind == OpHeader) || (RecW'(i) != d_rec));
      lost[i] = (records[i].state == RecLost);
    end
    match_any = (match != '0);
    match_multi = ((match & (match - 1'b1)) != '0);
    partner_lost = ((match & lost) != '0);
  end

  gft_frer_update #(
      .CFG      (CFG),
      .rsp_t    (rsp_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (d_valid),
      .op          (d_op),
      .row_in      (d_row),
      .tick        (tick),
      .latent_time (latent_time),
      .match_any   (match_any),
      .match_multi (match_multi),
      .partner_lost(partner_lost),
      .self_valid  (self_rec.valid),
      .self_state  (self_rec.state),
      .self_committed(self_rec.committed),
      .self_parked (self_rec.role == FrerParked),
      .self_lost_counted(self_rec.lost_counted),
      .cut_commit  (d_cut_live),
      .row_out     (d_row_next),
      .rsp         (d_rsp),
      .alloc       (d_alloc),
      .alloc_role  (d_alloc_role),
      .pass        (d_pass),
      .late_rogue  (d_late_rogue),
      .leave_valid (d_leave_valid),
      .leave_first (d_leave_first),
      .leave_span  (d_leave_span),
      .latent_error(d_latent_error),
      .tbl_rsp     (d_tbl_rsp)
  );

  // Mark the records of frames that cut through
  always_comb begin
    for (int unsigned k = 0; k < FrerRecPerCtx; k++) begin
      logic [RecIdxW-1:0] index;
      index = RecIdxW'(rec_index(32'(dec.ctx), FrerRecKW'(k)));
      dec_cut[k] = dec_valid && (32'(dec.ctx) < NumCtx) && (dec.frer_role == FrerAccepted) &&
          (dec.ct_mask != '0) && records[index].valid && (records[index].state == RecWait) &&
          (records[index].slot == dec.slot) && (records[index].seq == dec.seq);
    end
  end

  // Find the pending numbers that a commit counts lost
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      logic [SeqW-1:0] offset;
      offset = records[i].seq - d_leave_first;
      leaving[i] = d_leave_valid && records[i].valid && (records[i].stream == d_op.stream) &&
          (offset < d_leave_span);
    end
  end

  // Update the pending records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        records[i] <= '0;
      end
      for (int unsigned i = 0; i < NumCtx; i++) begin
        alloc_k[i] <= '0;
      end
    end else begin
      if (d_valid) begin
        case (d_op.kind)
          OpHeader: begin
            if (d_alloc) begin
              records[RecIdxW'(d_rec)].valid <= 1'b1;
              records[RecIdxW'(d_rec)].stream <= d_op.req.stream;
              records[RecIdxW'(d_rec)].seq <= d_op.req.seq;
              records[RecIdxW'(d_rec)].slot <= d_op.req.slot;
              records[RecIdxW'(d_rec)].role <= d_alloc_role;
              records[RecIdxW'(d_rec)].state <= RecWait;
              records[RecIdxW'(d_rec)].cut <= 1'b0;
              records[RecIdxW'(d_rec)].committed <= 1'b0;
              records[RecIdxW'(d_rec)].lost_counted <= 1'b0;
              alloc_k[CtxIdxW'(d_op.ctx)] <= next_k(alloc_k[CtxIdxW'(d_op.ctx)]);
            end
          end
          OpEnd: begin
            if (d_pass) begin
              records[RecIdxW'(d_rec)].state <= RecPassed;
            end else if (d_set_aside) begin
              records[RecIdxW'(d_aside)] <= self_rec;
              records[RecIdxW'(d_aside)].state <= RecCut;
              records[RecIdxW'(d_rec)].valid <= 1'b0;
            end else if (d_cut_wait) begin
              records[RecIdxW'(d_rec)].state <= RecCut;
            end else begin
              records[RecIdxW'(d_rec)].valid <= 1'b0;
              if (self_rec.role == FrerAccepted) begin
                for (int unsigned i = 0; i < NumRec; i++) begin
                  if (match[i]) records[i].role <= FrerAccepted;
                end
              end
            end
          end
          OpDone: begin
            if (d_set_aside) begin
              records[RecIdxW'(d_aside)] <= self_rec;
              records[RecIdxW'(d_aside)].state <= RecCut;
              records[RecIdxW'(d_rec)].valid <= 1'b0;
            end else if (d_cut_wait) begin
              records[RecIdxW'(d_rec)].state <= RecCut;
            end else begin
              records[RecIdxW'(d_rec)].valid <= 1'b0;
              for (int unsigned i = 0; i < NumRec; i++) begin
                if (match[i]) begin
                  records[i].role <= FrerAccepted;
                  if (d_op.flag) records[i].state <= RecLost;
                end
              end
            end
          end
          // A good cut-through copy commits at once and makes its partners
          // lost. A record whose wait ran out is released like a failed end.
          OpCut: begin
            if (d_cut_live) begin
              records[RecIdxW'(d_rec)].committed <= 1'b1;
              if (self_rec.state == RecCut) records[RecIdxW'(d_rec)].valid <= 1'b0;
              for (int unsigned i = 0; i < NumRec; i++) begin
                if (match[i]) begin
                  records[i].role  <= FrerAccepted;
                  records[i].state <= RecLost;
                end
              end
            end else if (!d_op.flag && self_rec.valid && (self_rec.state == RecCut)) begin
              records[RecIdxW'(d_rec)].valid <= 1'b0;
              for (int unsigned i = 0; i < NumRec; i++) begin
                if (match[i]) records[i].role <= FrerAccepted;
              end
            end
          end
          default: ;
        endcase
      end

      for (int unsigned i = 0; i < NumRec; i++) begin
        if (leaving[i]) records[i].lost_counted <= 1'b1;
      end

      for (int unsigned k = 0; k < FrerRecPerCtx; k++) begin
        if (dec_cut[k]) records[RecIdxW'(rec_index(32'(dec.ctx), FrerRecKW'(k)))].cut <= 1'b1;
      end
    end
  end

  // Count down the wait for a cut-through copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        cut_timer[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        if (d_valid && d_cut_wait && ((d_set_aside ? d_aside : d_rec) == RecW'(i))) begin
          cut_timer[i] <= FrerCutHoldW'(FrerCutHold);
        end else if (cut_timer[i] != '0) begin
          cut_timer[i] <= cut_timer[i] - 1'b1;
        end
      end
    end
  end

  // Write stage and the rows kept for the bypass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_write <= 1'b0;
      latent_error <= 1'b0;
      e_verdict_valid <= 1'b0;
      e_table <= 1'b0;
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      e_write <= d_valid && d_op.has_row;
      latent_error <= d_valid && d_latent_error;
      e_verdict_valid <= d_valid && (d_op.kind == OpEnd);
      e_table <= d_valid && (d_op.kind == OpTable);
      w1_valid <= e_write;
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e_stream <= d_op.stream;
    e_row <= d_row_next;
    if (d_valid && (d_op.kind == OpHeader)) begin
      e_rsp <= d_rsp;
    end
    e_verdict.ctx <= d_op.ctx;
    e_verdict.slot <= self_rec.slot;
    e_verdict.pass <= d_pass;
    e_verdict.rogue <= d_late_rogue;
    e_tbl_rsp <= d_tbl_rsp;
    w1_stream <= e_stream;
    w1_row <= e_row;
    w2_stream <= w1_stream;
    w2_row <= w1_row;
  end

  assign rsp = e_rsp;
  assign verdict_valid = e_verdict_valid;
  assign verdict = e_verdict;
  assign tbl_rsp_valid = e_table;
  assign tbl_rsp = e_tbl_rsp;

`ifndef SYNTHESIS
  // Every record has an index in the operation
  if (NumRec > (1 << RecW)) begin : g_record_index
    $error("gft_frer: %0d records do not fit a %0d-bit record index", NumRec, RecW);
  end

  // Records chosen a stage ahead agree with the records as they stand
  header_record :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid && (d_op.kind == OpHeader) |->
      d_rec == rec_index(32'(d_op.ctx), alloc_k[CtxIdxW'(d_op.ctx)]))
  else $error("gft_frer: header of context %0d given record %0d", d_op.ctx, d_rec);

  for (genvar j = 0; j < FrerAsidePerCtx; j++) begin : g_aside
    aside_open_is_free :
    assert property (@(posedge clk) disable iff (!rst_n) d_valid && d_aside_open[j] |->
        !records[RecIdxW'(d_aside_at[j])].valid &&
        (d_aside_at[j] == aside_index(32'(d_op.ctx), j)))
    else $error("gft_frer: place aside %0d of context %0d taken as free", j, d_op.ctx);
  end

  // Both places aside of a context in use
  aside_full :
  cover property (@(posedge clk) disable iff (!rst_n) d_valid && d_cut_wait && !d_aside_free);

  // Headers of one stream in consecutive cycles, served by the bypass
  header_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      d_valid && c_valid && (d_op.kind == OpHeader) && (c_op.kind == OpHeader) &&
      d_op.has_row && c_op.has_row && (c_op.stream == d_op.stream));

  header_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req.stream_valid |-> 32'(req.ctx) < NumCtx);

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_req_valid && !tbl_req_ready) |=> tbl_req_valid && $stable(
      tbl_req
  ))
  else $error("gft_frer: table request dropped or changed while stalled");

  // A number has at most one partner copy pending
  one_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpEnd || d_op.kind == OpDone) |-> !match_multi)
  else $error("gft_frer: record %0d has two partner records", d_rec);


  for (genvar i = 0; i < NumCtx; i++) begin : g_handshakes
    end_t  end_seen;
    done_t done_seen;
    end_t  end_last;
    done_t done_last;
    assign end_seen  = end_msg[i];
    assign done_seen = done_msg[i];

    // Keep last cycle's messages; the simulator's $stable misreads these
    always_ff @(posedge clk) begin
      end_last  <= end_seen;
      done_last <= done_seen;
    end

    end_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (end_valid[i] && !end_ready[i]) |=> end_valid[i] && (end_seen == end_last))
    else $error("gft_frer: end message of context %0d dropped or changed", i);

    done_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (done_valid[i] && !done_ready[i]) |=> done_valid[i] && (done_seen == done_last))
    else $error("gft_frer: done message of context %0d dropped or changed", i);

    end_context :
    assert property (@(posedge clk) disable iff (!rst_n) end_valid[i] |-> 32'(end_seen.ctx) == i);

    urgent_with_end :
    assert property (@(posedge clk) disable iff (!rst_n) end_urgent[i] |-> end_valid[i])
    else $error("gft_frer: context %0d marks an end urgent without one", i);

    // Ends come in header order, so the next record is the frame's own
    end_names_its_record :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] |->
        records[RecIdxW'(rec_index(i, end_k[i]))].valid &&
        (records[RecIdxW'(rec_index(i, end_k[i]))].slot == end_seen.slot))
    else $error("gft_frer: end message of context %0d does not match its next record", i);

    done_context :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[i] |-> 32'(done_seen.ctx) == i);
  end

  // Remember the numbers released when their wait ran out
  logic [NumRec-1:0] expired_once;
  logic [SeqW-1:0] expired_seq[NumRec];
  logic late_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_once <= '0;
    end else if (d_valid) begin
      if ((d_op.kind == OpHeader) && d_alloc) begin
        expired_once[RecIdxW'(d_rec)] <= 1'b0;
      end
      if ((d_op.kind == OpCut) && !d_op.flag && self_rec.valid && (self_rec.state == RecCut)) begin
        expired_once[RecIdxW'(d_rec)] <= 1'b1;
        expired_seq[RecIdxW'(d_rec)]  <= self_rec.seq;
      end
    end
  end

  always_comb begin
    late_cut = 1'b0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      logic [RecIdxW-1:0] index;
      index = RecIdxW'(cut_index(32'(cut_msg.ctx), k));
      if ((k < FrerRecPerCtx || has_places(32'(cut_msg.ctx))) && expired_once[index] &&
          (expired_seq[index] == cut_msg.seq))
        late_cut = 1'b1;
    end
  end

  cut_within_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take && !cut_hit |-> !late_cut)
  else $error("gft_frer: cut-through copy of number %0d came after its wait ran out", cut_msg.seq);

  // Check again at execute, for a commit issued while its record's expiry
  // was still in the pipeline
  logic d_late_cut;

  always_comb begin
    d_late_cut = 1'b0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      logic [RecIdxW-1:0] index;
      index = RecIdxW'(cut_index(32'(d_op.ctx), k));
      if ((k < FrerRecPerCtx || has_places(32'(d_op.ctx))) && expired_once[index] &&
          (expired_seq[index] == d_op.seq))
        d_late_cut = 1'b1;
    end
  end

  cut_within_wait_execute :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpCut) && d_op.flag && d_op.has_row && !d_cut_live |-> !d_late_cut)
  else $error("gft_frer: cut-through copy of number %0d met its record's expiry", d_op.seq);

  // Every row is visited again in time for the latent test bound of 4,096
  // cycles, less the three stages from issue to execute
  localparam int unsigned SweepRoundBound = 4093;
  logic [12:0] sweep_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_round <= '0;
    end else if (!req_valid && (grant == '0) && !expire_take && !cut_take &&
                 (32'(sweep_ptr) == NumStreams - 1)) begin
      sweep_round <= '0;
    end else if (sweep_round != '1) begin
      sweep_round <= sweep_round + 1'b1;
    end
  end

  sweep_round_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sweep_round) <= SweepRoundBound)
  else $error("gft_frer: no sweep of row %0d for %0d cycles", sweep_ptr, sweep_round);

  bypass_matches_writes :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |->
      (d_from_e == (e_write && (e_stream == d_op.stream))) &&
      (d_from_w1 == (w1_valid && (w1_stream == d_op.stream))) &&
      (d_from_w2 == (w2_valid && (w2_stream == d_op.stream))))
  else $error("gft_frer: early bypass select disagrees with the writes");
`endif

endmodule
