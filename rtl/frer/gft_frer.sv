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
    localparam int unsigned NumCtx = gft_num_ctx(CFG),
    localparam int unsigned NumPorts = CFG.num_ports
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
    // Commits still to come, by context and slot ({ctx, slot})
    input  logic [2*NumPorts-1:0] cut_waiting,
    // Latent error found, one-cycle pulse
    output logic     latent_error,
    // Table commands
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp
);

  localparam int unsigned RecW = FrerRecIdxW;
  localparam int unsigned NumStreams = CFG.num_streams;
  localparam int unsigned RowIdxW = $clog2(NumStreams);
  localparam int unsigned RowW = gft_frer_row_bits(CFG.frer_history);
  localparam int unsigned NumReq = 2 * NumCtx + 1;
  localparam int unsigned ReqW = $clog2(NumReq + 1);
  localparam int unsigned TblReq = 2 * NumCtx;
  localparam int unsigned SweepWait = 7;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  // Records as the issue stage sees them
  logic end_take[NumCtx];
  logic end_slot[NumCtx];
  logic end_hold[NumCtx];
  logic [RecW-1:0] end_rec[NumCtx];
  logic [RecW-1:0] done_rec[NumCtx];
  logic [RecW-1:0] issue_rec;
  logic [StreamW-1:0] issue_stream;
  logic [SeqW-1:0] issue_seq;
  logic expire_any;
  logic end_good;
  logic end_bad;
  logic done_admitted;

  // Cut-through commits and records whose wait for one ran out
  logic cut_take;
  logic cut_hit;
  logic [RecW-1:0] cut_rec;
  logic expire_req;
  logic expire_take;
  logic [RecW-1:0] expire_rec;
  logic expire_in_flight;
  logic [2*NumPorts-1:0] commit_held;
  logic commits_first;

  // Ends of frames that ended bad, taken beside the pipeline
  logic [NumCtx-1:0] side_want;
  logic [NumCtx-1:0] side_grant;
  logic [CtxIdxW-1:0] side_ptr;
  logic side_take;
  logic [RecW-1:0] side_rec;
  logic [2:0] side_valid_pipe;
  logic [RecW-1:0] side_rec_pipe[3];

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

  // Execute stage signals
  logic [RowW-1:0] d_row;
  logic d_from_e;
  logic d_from_w1;
  logic d_from_w2;
  logic [RowW-1:0] d_row_next;
  // The update reads the record's state, role and counts, the verdict its slot
  /* verilator lint_off UNUSEDSIGNAL */
  gft_frer_rec_t self_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic match_any;
  logic match_multi;
  logic partner_lost;
  logic d_cut_live;
  rsp_t d_rsp;
  logic d_alloc;
  gft_frer_role_e d_alloc_role;
  logic d_alloc_rogue;
  logic d_pass;
  logic d_late_rogue;
  logic d_leave_valid;
  logic [SeqW-1:0] d_leave_first;
  logic [SeqW-1:0] d_leave_span;
  tbl_rsp_t d_tbl_rsp;

  assign now_unused = now;
  assign tick = now.tick;

  // Collect end, done and table requests. An end message of a parked copy
  // waits while its accepted copy is still pending, unless its context
  // runs out of room and marks it urgent.
  always_comb begin
    urgent = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      requests[i] = end_valid[i] && !end_msg[i].ended_bad && (end_urgent[i] || !end_hold[i]);
      urgent[i] = end_valid[i] && !end_msg[i].ended_bad && end_urgent[i];
      requests[NumCtx+i] = done_valid[i];
    end
    requests[TblReq] = tbl_req_valid && !clearing;
    urgent_any = (urgent != '0);
  end

  // Release one record at a time whose wait for a cut-through copy ran out
  always_comb begin
    expire_in_flight = (b_valid && (b_op.kind == OpCut) && !b_op.flag) ||
        (c_valid && (c_op.kind == OpCut) && !c_op.flag) ||
        (d_valid && (d_op.kind == OpCut) && !d_op.flag);
    expire_req = expire_any && !expire_in_flight;
  end

  // Hold the release of a kept record while a commit of its own context and
  // slot waits in the queue or is on its way through the pipeline
  always_comb begin
    commit_held = cut_waiting;
    if (b_valid && (b_op.kind == OpCut) && b_op.flag && (32'(b_op.ctx) < NumPorts)) begin
      commit_held[2*32'(b_op.ctx)+32'(b_op.slot)] = 1'b1;
    end
    if (c_valid && (c_op.kind == OpCut) && c_op.flag && (32'(c_op.ctx) < NumPorts)) begin
      commit_held[2*32'(c_op.ctx)+32'(c_op.slot)] = 1'b1;
    end
    if (d_valid && (d_op.kind == OpCut) && d_op.flag && (32'(d_op.ctx) < NumPorts)) begin
      commit_held[2*32'(d_op.ctx)+32'(d_op.slot)] = 1'b1;
    end
  end

  // Urgent ends go first, then expiry, and then the commits and the round
  // robin of messages, each going first in every other cycle. An expiry is
  // rare and never waits for commits of other frames.
  assign expire_take = expire_req && !req_valid && !sweep_forced && !urgent_any;
  assign cut_take = cut_valid && !req_valid && !sweep_forced && !urgent_any && !expire_take &&
      (commits_first || (requests == '0));
  assign cut_ready = cut_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_first <= 1'b0;
    end else begin
      commits_first <= !commits_first;
    end
  end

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

  // Take one end of a frame that ended bad in every cycle, round robin.
  // It only releases its record and hands the number to a parked copy, so
  // it needs no row and no verdict, and runts take no issue cycle.
  always_comb begin
    logic [NumCtx-1:0] side_later;
    logic [NumCtx-1:0] side_first;
    logic [NumCtx-1:0] side_pick;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      side_want[i] = end_valid[i] && end_msg[i].ended_bad;
      side_later[i] = (i >= 32'(side_ptr));
    end
    side_first = side_want & side_later;
    side_pick = (side_first != '0) ? side_first : side_want;
    side_grant = side_pick & (~side_pick + 1'b1);
    side_take = (side_want != '0);
    side_rec = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      side_rec = side_rec | (end_rec[i] & {RecW{side_grant[i]}});
    end
  end

  // Carry the side take to the execute stage, so that it meets the
  // operations issued with it in the order of their issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_ptr <= '0;
      side_valid_pipe <= '0;
    end else begin
      side_valid_pipe <= {side_valid_pipe[1:0], side_take};
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (side_grant[i]) side_ptr <= (i == NumCtx - 1) ? '0 : CtxIdxW'(i + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    side_rec_pipe[0] <= side_rec;
    side_rec_pipe[1] <= side_rec_pipe[0];
    side_rec_pipe[2] <= side_rec_pipe[1];
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      end_ready[i]  = grant[i] || side_grant[i];
      done_ready[i] = grant[NumCtx+i];
      end_take[i] = grant[i] || side_grant[i];
      end_slot[i] = end_msg[i].slot;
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

  // Name the record of the granted end, done or expiry, and its message
  always_comb begin
    logic [RecW-1:0] granted_rec;
    granted_rec = '0;
    end_good = 1'b0;
    end_bad = 1'b0;
    done_admitted = 1'b0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      granted_rec = granted_rec | (end_rec[i] & {RecW{grant[i]}}) |
          (done_rec[i] & {RecW{grant[NumCtx+i]}});
      end_good = end_good || (grant[i] && end_msg[i].good);
      end_bad = end_bad || (grant[i] && end_msg[i].ended_bad);
      done_admitted = done_admitted || (grant[NumCtx+i] && done_msg[i].admitted);
    end
    if (expire_take) begin
      issue_rec = expire_rec;
    end else if (cut_take) begin
      issue_rec = cut_rec;
    end else begin
      issue_rec = granted_rec;
    end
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
      a_op.rec = issue_rec;
      a_op.stream = issue_stream;
      a_op.seq = issue_seq;
    end else if (cut_take) begin
      a_op.kind = OpCut;
      a_op.ctx = cut_msg.ctx;
      a_op.rec = issue_rec;
      a_op.slot = cut_msg.slot;
      a_op.seq = cut_msg.seq;
      a_op.flag = 1'b1;
      a_op.stream = issue_stream;
      a_op.has_row = cut_hit;
    end else if (grant_index < ReqW'(NumCtx) && grant != '0) begin
      a_op.kind = OpEnd;
      a_op.ctx = CtxW'(grant_index);
      a_op.rec = issue_rec;
      a_op.flag = end_good;
      a_op.ended_bad = end_bad;
      a_op.stream = issue_stream;
      a_op.seq = issue_seq;
      a_op.has_row = 1'b1;
    end else if (grant_index < ReqW'(TblReq) && grant != '0) begin
      a_op.kind = OpDone;
      a_op.ctx = CtxW'(grant_index - ReqW'(NumCtx));
      a_op.rec = issue_rec;
      a_op.flag = done_admitted;
      a_op.stream = issue_stream;
      a_op.seq = issue_seq;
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

  gft_frer_records #(
      .CFG  (CFG),
      .dec_t(dec_t),
      .cut_t(cut_t)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .end_take     (end_take),
      .end_slot     (end_slot),
      .end_hold     (end_hold),
      .end_rec      (end_rec),
      .done_rec     (done_rec),
      .cut_msg      (cut_msg),
      .cut_take     (cut_take),
      .cut_hit      (cut_hit),
      .cut_rec      (cut_rec),
      .expire_any   (expire_any),
      .expire_rec   (expire_rec),
      .commit_held  (commit_held),
      .issue_rec    (issue_rec),
      .issue_stream (issue_stream),
      .issue_seq    (issue_seq),
      .c_op         (c_op),
      .d_valid      (d_valid),
      .d_op         (d_op),
      .d_alloc      (d_alloc),
      .d_alloc_role (d_alloc_role),
      .d_alloc_rogue(d_alloc_rogue),
      .d_pass       (d_pass),
      .d_leave_valid(d_leave_valid),
      .d_leave_first(d_leave_first),
      .d_leave_span (d_leave_span),
      .side_valid   (side_valid_pipe[2]),
      .side_rec     (side_rec_pipe[2]),
      .self_rec     (self_rec),
      .match_any    (match_any),
      .match_multi  (match_multi),
      .partner_lost (partner_lost),
      .cut_live     (d_cut_live),
      .dec_valid    (dec_valid),
      .dec          (dec)
  );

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
      .self_discarded(self_rec.role == FrerDiscarded),
      .self_rogue  (self_rec.rogue),
      .cut_commit  (d_cut_live),
      .row_out     (d_row_next),
      .rsp         (d_rsp),
      .alloc       (d_alloc),
      .alloc_role  (d_alloc_role),
      .alloc_rogue (d_alloc_rogue),
      .pass        (d_pass),
      .late_rogue  (d_late_rogue),
      .leave_valid (d_leave_valid),
      .leave_first (d_leave_first),
      .leave_span  (d_leave_span),
      .latent_error(d_latent_error),
      .tbl_rsp     (d_tbl_rsp)
  );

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

    done_context :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[i] |-> 32'(done_seen.ctx) == i);
  end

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
