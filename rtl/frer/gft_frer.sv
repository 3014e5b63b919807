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
    // Records in flight a port context; only proofs with few frames set it lower
    parameter int unsigned RecPerCtx = gft_frer_rec_per_ctx(CFG),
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
    // Commits still to come in the queue, per context
    input  logic     cut_waiting_valid[NumPorts][FrerCutQueued],
    input  cut_t     cut_waiting      [NumPorts][FrerCutQueued],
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
  localparam int unsigned HeadW = gft_frer_head_bits(CFG.frer_history);
  localparam int unsigned SplitW = $bits(gft_frer_split_t);
  localparam int unsigned NumMembers = NumCtx + 1;
  localparam int unsigned MemberW = $clog2(NumMembers + 1);
  localparam int unsigned TblMember = NumCtx;
  localparam int unsigned SweepWait = 7;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  // Records as the issue stage sees them
  logic end_take[NumCtx];
  logic end_slot[NumCtx];
  logic [FrerCutWaitW-1:0] end_cut_wait[NumCtx];
  logic end_hold[NumCtx];
  logic end_discarded[NumCtx];
  logic [RecW-1:0] end_rec[NumCtx];
  logic [RecW-1:0] done_rec[NumCtx];
  logic done_committed[NumCtx];
  cut_t end_frame[NumCtx];
  cut_t done_frame[NumCtx];
  logic [NumCtx-1:0] end_cut_near;
  logic [NumCtx-1:0] done_cut_near;
  logic [RecW-1:0] issue_rec;
  logic [StreamW-1:0] grant_stream;
  logic [SeqW-1:0] grant_seq;

  // Messages sorted by the lane that takes them
  logic to_lane[NumCtx];
  logic lane_end[NumCtx];
  logic lane_done[NumCtx];
  logic side_end[NumCtx];
  logic side_done[NumCtx];
  logic [2*NumPorts-1:0] commit_near;

  // Cut-through commits and records whose wait for one ran out
  logic cut_hit;
  logic [RecW-1:0] cut_rec;
  logic cut_live_issue;
  logic done_near;
  logic cut_take;
  logic expire_any;
  logic [RecW-1:0] expire_rec;
  logic lane_cut_valid[FrerLaneCuts];
  cut_t lane_cut[FrerLaneCuts];
  logic commits_first;

  // Messages taken beside the lanes, one a cycle
  logic [NumCtx-1:0] side_want;
  logic [NumCtx-1:0] side_grant;
  logic [CtxIdxW-1:0] side_ptr;
  logic side_expire;
  logic side_take;
  gft_frer_op_t side_op;
  logic side_b_valid;
  gft_frer_op_t side_b_op;
  logic side_c_valid;
  gft_frer_op_t side_c_op;
  logic side_d_valid;
  gft_frer_op_t side_d_op;
  logic [NumCtx-1:0] verdict_owed;
  logic owed_slot[NumCtx];
  logic [NumCtx-1:0] owed_pick;
  logic [CtxIdxW-1:0] owed_ptr;
  logic owed_send;

  // Outcome lane issue
  logic [NumMembers-1:0] requests;
  logic [NumMembers-1:0] later;
  logic [NumMembers-1:0] grant;
  logic [MemberW-1:0] grant_index;
  logic [MemberW-1:0] rr_ptr;
  logic messages_take;
  logic sweep_visit;
  logic [RowIdxW-1:0] sweep_ptr;
  logic clearing;
  logic a_table;
  gft_frer_op_t a_op;
  gft_frer_op_t table_op;

  // Outcome lane registers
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

  // Header lane registers
  gft_frer_op_t h_a_op;
  logic h_b_valid;
  gft_frer_op_t h_b_op;
  logic h_c_valid;
  gft_frer_op_t h_c_op;
  logic h_d_valid;
  gft_frer_op_t h_d_op;
  logic [HeadW-1:0] h_d_read;
  logic h_from_e;
  logic h_from_w1;
  logic h_from_w2;
  logic [HeadW-1:0] h_head;
  logic [RowW-1:0] h_row;
  rsp_t h_rsp;
  rsp_t e_rsp;

  // SPLIT numbers, written by the header lane only
  logic split_re;
  gft_frer_split_t split_rdata;
  gft_frer_split_t h_d_split_read;
  gft_frer_split_t h_split;
  gft_frer_split_t h_split_next;
  logic h_split_reset;
  logic [NumStreams-1:0] split_restart;
  logic row_write;
  logic s_from_e;
  logic s_from_w1;
  logic s_from_w2;
  logic [StreamW-1:0] s_next_stream;
  logic s_write;
  logic [StreamW-1:0] s_stream;
  gft_frer_split_t s_data;
  logic s_w1_valid;
  logic [StreamW-1:0] s_w1_stream;
  gft_frer_split_t s_w1_data;
  gft_frer_split_t s_w2_data;

  // Only the coarse tick of the time broadcast is used
  /* verilator lint_off UNUSEDSIGNAL */
  now_t now_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TickW-1:0] tick;
  logic [LatentTimeW-1:0] latent_time;
  logic d_latent_error;

  // Sweep slots kept free of messages and commits
  logic [2:0] sweep_wait;
  logic sweep_forced;

  // Row RAM and its header copy
  logic ram_re;
  logic [RowW-1:0] ram_rdata;
  logic head_re;
  logic [HeadW-1:0] head_rdata;

  // Execute stages
  logic [RowW-1:0] d_row;
  logic d_from_e;
  logic d_from_w1;
  logic d_from_w2;
  logic [RowW-1:0] d_row_next;
  // The update reads the record's state, role and counts, the verdict its slot
  /* verilator lint_off UNUSEDSIGNAL */
  gft_frer_rec_t self_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic d_cut_live;
  logic d_pass;
  logic d_late_rogue;
  logic d_leave_valid;
  logic [SeqW-1:0] d_leave_first;
  logic [SeqW-1:0] d_leave_span;
  tbl_rsp_t d_tbl_rsp;
  logic h_busy;
  logic h_match_any;
  logic h_match_multi;
  logic h_partner_lost;
  logic h_alloc;
  gft_frer_role_e h_alloc_role;
  logic h_alloc_rogue;

  // Outputs of each lane's update that the other lane serves
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t d_rsp_unused;
  logic d_alloc_unused;
  gft_frer_role_e d_alloc_role_unused;
  logic d_alloc_rogue_unused;
  logic [RowW-1:0] h_row_unused;
  logic h_pass_unused;
  logic h_late_rogue_unused;
  logic h_leave_valid_unused;
  logic [SeqW-1:0] h_leave_first_unused;
  logic [SeqW-1:0] h_leave_span_unused;
  logic h_latent_unused;
  tbl_rsp_t h_tbl_rsp_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign now_unused = now;
  assign tick = now.tick;

  function automatic logic commit_at(logic [2*NumPorts-1:0] commits, int unsigned ctx, logic slot);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < 2 * NumPorts; i++) begin
      hit = hit | (commits[i] && (i == 2 * ctx + 32'(slot)));
    end
    return hit;
  endfunction

  // Note the commits of each context and slot on their way through the
  // outcome lane
  always_comb begin
    commit_near = '0;
    if (b_valid && (b_op.kind == OpCut) && b_op.flag && (32'(b_op.ctx) < NumPorts)) begin
      commit_near[2*32'(b_op.ctx)+32'(b_op.slot)] = 1'b1;
    end
    if (c_valid && (c_op.kind == OpCut) && c_op.flag && (32'(c_op.ctx) < NumPorts)) begin
      commit_near[2*32'(c_op.ctx)+32'(c_op.slot)] = 1'b1;
    end
    if (d_valid && (d_op.kind == OpCut) && d_op.flag && (32'(d_op.ctx) < NumPorts)) begin
      commit_near[2*32'(d_op.ctx)+32'(d_op.slot)] = 1'b1;
    end
  end

  // Name the frames of the commits at the queue's output and in the lane
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cut_t lane_frame(gft_frer_op_t op);
    cut_t frame;
    frame = '0;
    frame.ctx = op.ctx;
    frame.slot = op.slot;
    frame.seq = op.seq;
    frame.stream = op.stream;
    return frame;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lane_cut_valid[0] = cut_valid;
    lane_cut[0] = cut_msg;
    lane_cut_valid[1] = b_valid && (b_op.kind == OpCut) && b_op.flag;
    lane_cut[1] = lane_frame(b_op);
    lane_cut_valid[2] = c_valid && (c_op.kind == OpCut) && c_op.flag;
    lane_cut[2] = lane_frame(c_op);
    lane_cut_valid[3] = d_valid && (d_op.kind == OpCut) && d_op.flag;
    lane_cut[3] = lane_frame(d_op);
  end

  // Sort the messages. Good ends, ends of copies discarded at their header
  // that did not end bad, and done messages that commit go to the outcome
  // lane. A parked copy's end waits while its accepted copy is pending,
  // unless its context gives it up. The rest are taken beside the lanes,
  // after any commit of their own record on its way.
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      to_lane[i] = end_msg[i].good || (end_discarded[i] && !end_msg[i].ended_bad);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      lane_end[i] = end_valid[i] && to_lane[i] && (end_urgent[i] || !end_hold[i]);
      lane_done[i] = done_valid[i] && done_msg[i].admitted && !done_committed[i] &&
          !commit_at(commit_near, i, done_msg[i].slot);
      requests[i] = lane_end[i] || lane_done[i];
    end
    requests[TblMember] = tbl_req_valid && !clearing;
  end

  // Find the commits of each message's own frame in the outcome lane,
  // issued in this cycle or on their way
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      end_cut_near[i] = cut_take && (cut_msg == end_frame[i]);
      done_cut_near[i] = cut_take && (cut_msg == done_frame[i]);
      for (int unsigned l = 1; l < FrerLaneCuts; l++) begin
        end_cut_near[i] = end_cut_near[i] || (lane_cut_valid[l] && (lane_cut[l] == end_frame[i]));
        done_cut_near[i] = done_cut_near[i] ||
            (lane_cut_valid[l] && (lane_cut[l] == done_frame[i]));
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      side_end[i] = end_valid[i] && !to_lane[i] && !end_cut_near[i];
      side_done[i] = done_valid[i] && !(done_msg[i].admitted && !done_committed[i]) &&
          !done_cut_near[i];
    end
  end

  // Drop a commit with nothing left to commit without a lane cycle, also
  // when a done message of its record commits in the outcome lane
  always_comb begin
    done_near = (b_valid && (b_op.kind == OpDone) && (b_op.rec == cut_rec)) ||
        (c_valid && (c_op.kind == OpDone) && (c_op.rec == cut_rec)) ||
        (d_valid && (d_op.kind == OpDone) && (d_op.rec == cut_rec));
  end

  assign cut_live_issue = cut_hit && !done_near &&
      !commit_at(commit_near, 32'(cut_msg.ctx), cut_msg.slot);

  // Give the sweep a cycle after SweepWait cycles without one, so that
  // every row is visited within a bounded time under full load
  assign sweep_forced = (sweep_wait == 3'(SweepWait));

  // Let the messages and the commits go first in alternate cycles
  always_comb begin
    logic commit_want;
    commit_want = cut_valid && cut_live_issue;
    if (sweep_forced) begin
      cut_take = 1'b0;
      messages_take = 1'b0;
    end else if (commits_first) begin
      cut_take = commit_want;
      messages_take = !commit_want && (requests != '0);
    end else begin
      messages_take = (requests != '0);
      cut_take = commit_want && !messages_take;
    end
    sweep_visit = !cut_take && !messages_take;
  end

  assign cut_ready = cut_take || (cut_valid && !cut_live_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_first <= 1'b0;
    end else begin
      commits_first <= !commits_first;
    end
  end

  // Round-robin grant of the messages from the pointer
  always_comb begin
    logic [NumMembers-1:0] first;
    logic [NumMembers-1:0] pick;
    for (int unsigned i = 0; i < NumMembers; i++) begin
      later[i] = (i >= 32'(rr_ptr));
    end
    first = requests & later;
    pick = (first != '0) ? first : requests;
    grant = messages_take ? (pick & (~pick + 1'b1)) : '0;
    grant_index = '0;
    for (int unsigned i = 0; i < NumMembers; i++) begin
      if (grant[i]) grant_index = MemberW'(i);
    end
  end

  // Select the granted context's end
  logic grant_end;
  logic grant_good;

  always_comb begin
    grant_end  = 1'b0;
    grant_good = 1'b0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (grant[i]) begin
        grant_end  = lane_end[i];
        grant_good = end_msg[i].good;
      end
    end
  end

  // Take one message beside the lanes a cycle, a record whose wait ran out
  // first and then the contexts round robin
  assign side_expire = expire_any;

  always_comb begin
    logic [NumCtx-1:0] side_later;
    logic [NumCtx-1:0] side_first;
    logic [NumCtx-1:0] side_pick;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      side_want[i] = side_end[i] || side_done[i];
      side_later[i] = (i >= 32'(side_ptr));
    end
    side_first = side_want & side_later;
    side_pick = (side_first != '0) ? side_first : side_want;
    side_grant = side_expire ? '0 : (side_pick & (~side_pick + 1'b1));
    side_take = side_expire || (side_want != '0);

    side_op = '0;
    if (side_expire) begin
      side_op.kind = OpExpire;
      side_op.rec = expire_rec;
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (side_grant[i]) begin
          side_op.kind = side_end[i] ? OpEnd : OpDone;
          side_op.ctx = CtxW'(i);
          side_op.rec = side_end[i] ? end_rec[i] : done_rec[i];
          side_op.ended_bad = end_msg[i].ended_bad;
          side_op.flag = !side_end[i] && done_msg[i].admitted;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      end_ready[i] = (grant[i] && lane_end[i]) || (side_grant[i] && side_end[i]);
      done_ready[i] = (grant[i] && !lane_end[i]) || (side_grant[i] && !side_end[i]);
      end_take[i] = end_ready[i];
      end_slot[i] = end_msg[i].slot;
      // Give a frame over its stream's max SDU no wait, because every
      // cut-through copy of it is stomped
      end_cut_wait[i] = (end_msg[i].over_sdu || (32'(end_msg[i].elapsed) >= FrerCutWait)) ? '0 :
          FrerCutWaitW'(FrerCutWait - 32'(end_msg[i].elapsed));
    end
  end

  // Carry the messages beside the lanes to the execute stage, where they
  // meet the operations issued with them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_ptr <= '0;
      side_b_valid <= 1'b0;
      side_c_valid <= 1'b0;
      side_d_valid <= 1'b0;
    end else begin
      side_b_valid <= side_take;
      side_c_valid <= side_b_valid;
      side_d_valid <= side_c_valid;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (side_grant[i]) side_ptr <= (i == NumCtx - 1) ? '0 : CtxIdxW'(i + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    side_b_op <= side_op;
    side_c_op <= side_b_op;
    side_d_op <= side_c_op;
  end

  // Answer an end taken beside the lanes that did not end bad with a
  // verdict that does not pass, in a cycle without a verdict of the lane,
  // the contexts round robin
  always_comb begin
    logic [NumCtx-1:0] owed_later;
    logic [NumCtx-1:0] owed_first;
    logic [NumCtx-1:0] owed_any;
    for (int unsigned i = 0; i < NumCtx; i++) owed_later[i] = (i >= 32'(owed_ptr));
    owed_first = verdict_owed & owed_later;
    owed_any = (owed_first != '0) ? owed_first : verdict_owed;
    owed_pick = owed_any & (~owed_any + 1'b1);
    owed_send = (verdict_owed != '0) && !(d_valid && (d_op.kind == OpEnd));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_owed <= '0;
      owed_ptr <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (side_grant[i] && side_end[i] && !end_msg[i].ended_bad) begin
          verdict_owed[i] <= 1'b1;
        end else if (owed_pick[i] && owed_send) begin
          verdict_owed[i] <= 1'b0;
        end
        if (owed_pick[i] && owed_send) owed_ptr <= (i == NumCtx - 1) ? '0 : CtxIdxW'(i + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (side_grant[i]) owed_slot[i] <= end_msg[i].slot;
    end
  end

  // Show ready while idle once the rows are clear, so that software sees
  // the table come out of its reset sweep
  assign tbl_req_ready = tbl_req_valid ? grant[TblMember] : !clearing;
  assign a_table = grant[TblMember];

  // Count the latent test time in ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latent_time <= '0;
    end else if (now.tick_pulse) begin
      latent_time <= latent_time + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wait <= '0;
    end else if (sweep_visit) begin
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

  // Name the record of the granted message or commit. The stream and number
  // of a granted message are taken from its context's ring, which is far
  // shallower than a read of the record among every record.
  always_comb begin
    issue_rec = cut_rec;
    grant_stream = '0;
    grant_seq = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (grant[i]) begin
        issue_rec = lane_end[i] ? end_rec[i] : done_rec[i];
        grant_stream = lane_end[i] ? end_frame[i].stream : done_frame[i].stream;
        grant_seq = lane_end[i] ? end_frame[i].seq : done_frame[i].seq;
      end
    end
  end

  // Form the outcome lane's operation of this cycle
  always_comb begin
    a_op = '0;
    if (cut_take) begin
      a_op.kind = OpCut;
      a_op.ctx = cut_msg.ctx;
      a_op.rec = issue_rec;
      a_op.slot = cut_msg.slot;
      a_op.seq = cut_msg.seq;
      a_op.flag = 1'b1;
      a_op.stream = cut_msg.stream;
      a_op.has_row = 1'b1;
    end else if (a_table) begin
      a_op = table_op;
    end else if (grant != '0) begin
      a_op.kind = grant_end ? OpEnd : OpDone;
      a_op.ctx = CtxW'(grant_index);
      a_op.rec = issue_rec;
      a_op.flag = grant_end ? grant_good : 1'b1;
      a_op.stream = grant_stream;
      a_op.seq = grant_seq;
      a_op.has_row = 1'b1;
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
        rr_ptr <= (32'(grant_index) == NumMembers - 1) ? '0 : grant_index + 1'b1;
      end
      if (sweep_visit) begin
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

  // Header lane: take the header of this cycle
  always_comb begin
    h_a_op = '0;
    h_a_op.kind = OpHeader;
    h_a_op.req = gft_frer_req_t'(req);
    h_a_op.ctx = (32'(req.ctx) < NumCtx) ? req.ctx : '0;
    h_a_op.stream = req.stream;
    h_a_op.seq = req.seq;
    h_a_op.has_row = req.stream_valid && !req.discard && !clearing &&
        (32'(req.stream) < NumStreams);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_b_valid <= 1'b0;
      h_c_valid <= 1'b0;
      h_d_valid <= 1'b0;
    end else begin
      h_b_valid <= req_valid;
      h_c_valid <= h_b_valid;
      h_d_valid <= h_c_valid;
    end
  end

  always_ff @(posedge clk) begin
    h_b_op <= h_a_op;
    h_c_op <= h_b_op;
    h_d_op <= h_c_op;
    h_d_read <= head_rdata;
    h_d_split_read <= split_rdata;
  end

  // Read the header copy of the row, which every row write also updates
  assign head_re = h_b_valid && h_b_op.has_row && !(e_write && (e_stream == h_b_op.stream));

  gft_ram_2p #(
      .Depth(NumStreams),
      .Width(HeadW)
  ) u_head_rows (
      .clk  (clk),
      .we   (e_write),
      .waddr(RowIdxW'(e_stream)),
      .wdata(e_row[RowW-1-:HeadW]),
      .re   (head_re),
      .raddr(RowIdxW'(h_b_op.stream)),
      .rdata(head_rdata)
  );

  // Match the header's row against the outcome lane's writes, so that it
  // sees every operation executed before its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_from_e  <= 1'b0;
      h_from_w1 <= 1'b0;
      h_from_w2 <= 1'b0;
      s_from_e  <= 1'b0;
      s_from_w1 <= 1'b0;
      s_from_w2 <= 1'b0;
    end else begin
      h_from_e  <= d_valid && d_op.has_row && (d_op.stream == h_c_op.stream);
      h_from_w1 <= e_write && (e_stream == h_c_op.stream);
      h_from_w2 <= w1_valid && (w1_stream == h_c_op.stream);
      s_from_e  <= ((h_d_valid && h_d_op.has_row) || (d_valid && (d_op.kind == OpSweep) &&
                    d_op.flag)) && (s_next_stream == h_c_op.stream);
      s_from_w1 <= s_write && (s_stream == h_c_op.stream);
      s_from_w2 <= s_w1_valid && (s_w1_stream == h_c_op.stream);
    end
  end

  always_comb begin
    if (h_from_e) begin
      h_head = e_row[RowW-1-:HeadW];
    end else if (h_from_w1) begin
      h_head = w1_row[RowW-1-:HeadW];
    end else if (h_from_w2) begin
      h_head = w2_row[RowW-1-:HeadW];
    end else begin
      h_head = h_d_read;
    end
    h_row = {h_head, (RowW - HeadW)'(0)};
  end

  // Draw SPLIT numbers. A stream whose row was written since its last
  // number starts again at 0.
  assign split_re = h_b_valid && h_b_op.has_row && !(s_write && (s_stream == h_b_op.stream));

  gft_ram_2p #(
      .Depth(NumStreams),
      .Width(SplitW)
  ) u_split (
      .clk  (clk),
      .we   (s_write),
      .waddr(RowIdxW'(s_stream)),
      .wdata(s_data),
      .re   (split_re),
      .raddr(RowIdxW'(h_b_op.stream)),
      .rdata(split_rdata)
  );

  always_comb begin
    if (s_from_e) begin
      h_split = s_data;
    end else if (s_from_w1) begin
      h_split = s_w1_data;
    end else if (s_from_w2) begin
      h_split = s_w2_data;
    end else begin
      h_split = h_d_split_read;
    end
  end

  assign h_split_reset = split_restart[RowIdxW'(h_d_op.stream)];

  always_comb begin
    h_split_next = h_split;
    if (h_rsp.rtag_op == RtagInsert) begin
      h_split_next.seq = (h_split_reset ? '0 : h_split.seq) + 1'b1;
    end
  end

  // Mark a written row's stream to restart its numbers. A write sets the
  // mark rather than flipping it, so that two writes with no header between
  // them still restart. The write comes after this cycle's header.
  assign row_write = d_valid && (d_op.kind == OpTable) && d_op.tbl_write && !d_op.tbl_counter &&
      !d_op.tbl_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_restart <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (row_write && (32'(d_op.stream) == s)) begin
          split_restart[s] <= 1'b1;
        end else if (h_d_valid && h_d_op.has_row && (h_rsp.rtag_op == RtagInsert) &&
                     (32'(h_d_op.stream) == s)) begin
          split_restart[s] <= 1'b0;
        end
      end
    end
  end

  // Write the SPLIT number back, or clear it with its row after reset
  assign s_next_stream = (h_d_valid && h_d_op.has_row) ? h_d_op.stream : d_op.stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_write <= 1'b0;
      s_w1_valid <= 1'b0;
    end else begin
      s_write <= (h_d_valid && h_d_op.has_row) || (d_valid && (d_op.kind == OpSweep) && d_op.flag);
      s_w1_valid <= s_write;
    end
  end

  always_ff @(posedge clk) begin
    s_stream <= s_next_stream;
    s_data <= (h_d_valid && h_d_op.has_row) ? h_split_next : '0;
    s_w1_stream <= s_stream;
    s_w1_data <= s_data;
    s_w2_data <= s_w1_data;
  end

  gft_frer_records #(
      .CFG      (CFG),
      .dec_t    (dec_t),
      .cut_t    (cut_t),
      .RecPerCtx(RecPerCtx)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .end_take      (end_take),
      .end_slot      (end_slot),
      .end_wait      (end_cut_wait),
      .end_hold      (end_hold),
      .end_discarded (end_discarded),
      .end_rec       (end_rec),
      .done_rec      (done_rec),
      .done_committed(done_committed),
      .end_frame     (end_frame),
      .done_frame    (done_frame),
      .cut_valid     (cut_valid),
      .cut_msg       (cut_msg),
      .cut_hit       (cut_hit),
      .cut_rec       (cut_rec),
      .expire_any    (expire_any),
      .expire_rec    (expire_rec),
      .cut_queued_valid(cut_waiting_valid),
      .cut_queued    (cut_waiting),
      .lane_cut_valid(lane_cut_valid),
      .lane_cut      (lane_cut),
      .h_c_op        (h_c_op),
      .h_d_valid     (h_d_valid),
      .h_d_op        (h_d_op),
      .h_alloc       (h_alloc),
      .h_alloc_role  (h_alloc_role),
      .h_alloc_rogue (h_alloc_rogue),
      .h_busy        (h_busy),
      .h_match_any   (h_match_any),
      .h_match_multi (h_match_multi),
      .h_partner_lost(h_partner_lost),
      .c_op          (c_op),
      .d_valid       (d_valid),
      .d_op          (d_op),
      .d_pass        (d_pass),
      .d_leave_valid (d_leave_valid),
      .d_leave_first (d_leave_first),
      .d_leave_span  (d_leave_span),
      .self_rec      (self_rec),
      .cut_live      (d_cut_live),
      .side_b_valid  (side_b_valid),
      .side_b_op     (side_b_op),
      .side_c_valid  (side_c_valid),
      .side_c_op     (side_c_op),
      .side_d_valid  (side_d_valid),
      .side_d_op     (side_d_op),
      .dec_valid     (dec_valid),
      .dec           (dec)
  );

  // Header lane's judgement
  gft_frer_update #(
      .CFG      (CFG),
      .rsp_t    (rsp_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_header (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (h_d_valid),
      .op               (h_d_op),
      .row_in           (h_row),
      .tick             (tick),
      .latent_time      (latent_time),
      .match_any        (h_match_any),
      .match_multi      (h_match_multi),
      .partner_lost     (h_partner_lost),
      .self_valid       (h_busy),
      .self_state       (RecWait),
      .self_committed   (1'b0),
      .self_stale       (1'b0),
      .self_parked      (1'b0),
      .self_lost_counted(1'b0),
      .self_discarded   (1'b0),
      .self_rogue       (1'b0),
      .cut_commit       (1'b0),
      .split_seq        (h_split_reset ? '0 : h_split.seq),
      .row_out          (h_row_unused),
      .rsp              (h_rsp),
      .alloc            (h_alloc),
      .alloc_role       (h_alloc_role),
      .alloc_rogue      (h_alloc_rogue),
      .pass             (h_pass_unused),
      .late_rogue       (h_late_rogue_unused),
      .leave_valid      (h_leave_valid_unused),
      .leave_first      (h_leave_first_unused),
      .leave_span       (h_leave_span_unused),
      .latent_error     (h_latent_unused),
      .tbl_rsp          (h_tbl_rsp_unused)
  );

  // Outcome lane's update of the row
  gft_frer_update #(
      .CFG      (CFG),
      .rsp_t    (rsp_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_update (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (d_valid),
      .op               (d_op),
      .row_in           (d_row),
      .tick             (tick),
      .latent_time      (latent_time),
      .match_any        (1'b0),
      .match_multi      (1'b0),
      .partner_lost     (1'b0),
      .self_valid       (self_rec.valid),
      .self_state       (self_rec.state),
      .self_committed   (self_rec.committed),
      .self_stale       (self_rec.stale),
      .self_parked      (self_rec.role == FrerParked),
      .self_lost_counted(self_rec.lost_counted),
      .self_discarded   (self_rec.role == FrerDiscarded),
      .self_rogue       (self_rec.rogue),
      .cut_commit       (d_cut_live),
      .split_seq        ('0),
      .row_out          (d_row_next),
      .rsp              (d_rsp_unused),
      .alloc            (d_alloc_unused),
      .alloc_role       (d_alloc_role_unused),
      .alloc_rogue      (d_alloc_rogue_unused),
      .pass             (d_pass),
      .late_rogue       (d_late_rogue),
      .leave_valid      (d_leave_valid),
      .leave_first      (d_leave_first),
      .leave_span       (d_leave_span),
      .latent_error     (d_latent_error),
      .tbl_rsp          (d_tbl_rsp)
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
      e_verdict_valid <= (d_valid && (d_op.kind == OpEnd)) || (verdict_owed != '0);
      e_table <= d_valid && (d_op.kind == OpTable);
      w1_valid <= e_write;
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e_stream <= d_op.stream;
    e_row <= d_row_next;
    if (h_d_valid) begin
      e_rsp <= h_rsp;
    end
    if (d_valid && (d_op.kind == OpEnd)) begin
      e_verdict.ctx <= d_op.ctx;
      e_verdict.slot <= self_rec.slot;
      e_verdict.pass <= d_pass;
      e_verdict.rogue <= d_late_rogue;
    end else begin
      e_verdict.ctx <= '0;
      e_verdict.slot <= 1'b0;
      e_verdict.pass <= 1'b0;
      e_verdict.rogue <= 1'b0;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (owed_pick[i]) begin
          e_verdict.ctx  <= CtxW'(i);
          e_verdict.slot <= owed_slot[i];
        end
      end
    end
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
  // Bounds of the waits for the outcome lane
  localparam int unsigned MessageWaitBound = 16 * ((NumMembers + 5) / 6);
  localparam int unsigned CommitWaitBound = 16 * ((NumPorts + 5) / 6);
  // Beside the lanes: 4 cycles of a commit of the message's own frame, two
  // rounds of the other contexts and the releases of the records, which
  // take at most N(W / 41.92 + 1) of any W cycles
  localparam int unsigned SideWaitBound =
      ((5 + 2 * (NumCtx - 1) + NumPorts) * 4192) / (4192 - 100 * NumPorts);
  // Every 8 cycles one has no verdict of the lane, and each owed context
  // takes one such cycle in turn
  localparam int unsigned OwedVerdictBound = 8 * NumCtx;

  // Headers of one stream in consecutive cycles, served by the bypass
  header_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      h_d_valid && h_c_valid && h_d_op.has_row && h_c_op.has_row &&
      (h_c_op.stream == h_d_op.stream));

  // A header meets an outcome lane operation of its own stream
  header_beside_outcome :
  cover property (@(posedge clk) disable iff (!rst_n)
      h_d_valid && d_valid && h_d_op.has_row && d_op.has_row && (h_d_op.stream == d_op.stream));

  header_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req.stream_valid |-> 32'(req.ctx) < NumCtx);

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  one_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({cut_take, messages_take, sweep_visit}) && (cut_take || messages_take || sweep_visit));

  split_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(h_d_valid && h_d_op.has_row && d_valid && (d_op.kind == OpSweep) && d_op.flag));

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
    int unsigned end_wait;
    int unsigned done_wait;
    assign end_seen  = end_msg[i];
    assign done_seen = done_msg[i];

    // Keep last cycle's messages; the simulator's $stable misreads these
    always_ff @(posedge clk) begin
      end_last  <= end_seen;
      done_last <= done_seen;
    end

    // Count the cycles a message asks for the outcome lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_wait  <= 0;
        done_wait <= 0;
      end else begin
        end_wait  <= (lane_end[i] && !end_ready[i]) ? end_wait + 1 : 0;
        done_wait <= (lane_done[i] && !done_ready[i]) ? done_wait + 1 : 0;
      end
    end

    end_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_end[i] && (end_wait >= MessageWaitBound) |-> end_ready[i])
    else $error("gft_frer: end message of context %0d waits more than %0d cycles", i,
                MessageWaitBound);

    done_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_done[i] && (done_wait >= MessageWaitBound) |-> done_ready[i])
    else $error("gft_frer: done message of context %0d waits more than %0d cycles", i,
                MessageWaitBound);

    // The elapsed count goes on while the message waits
    end_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (end_valid[i] && !end_ready[i]) |=> end_valid[i] &&
        (end_seen.ctx == end_last.ctx) && (end_seen.slot == end_last.slot) &&
        (end_seen.good == end_last.good) && (end_seen.ended_bad == end_last.ended_bad) &&
        (end_seen.over_sdu == end_last.over_sdu))
    else $error("gft_frer: end message of context %0d dropped or changed", i);

    end_elapsed_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (end_valid[i] && !end_ready[i]) |=> (end_seen.elapsed == end_last.elapsed + 1'b1) ||
        ((end_seen.elapsed == '1) && (end_last.elapsed == '1)))
    else $error("gft_frer: elapsed count of context %0d went from %0d to %0d while waiting", i,
                end_last.elapsed, end_seen.elapsed);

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

    // The lane's own verdict goes first, and the owed ones share the cycles
    // without one round robin
    verdict_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_owed[i] |-> ##[0:OwedVerdictBound] !verdict_owed[i])
    else $error("gft_frer: context %0d waits more than %0d cycles for its verdict", i,
                OwedVerdictBound);

    // A message beside the lanes waits behind releases, the other contexts
    // and a commit of its own frame
    int unsigned side_wait;
    logic side_asks;

    assign side_asks = (end_valid[i] && !to_lane[i]) ||
        (done_valid[i] && !(done_msg[i].admitted && !done_committed[i]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_wait <= 0;
      end else begin
        side_wait <= (side_asks && !side_grant[i]) ? side_wait + 1 : 0;
      end
    end

    side_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) side_wait <= SideWaitBound)
    else $error("gft_frer: message of context %0d waits more than %0d cycles beside the lanes",
                i, SideWaitBound);
  end

  // A commit of an express context waits in the queue for at most the
  // bound of the commit class, counted again after each commit it gives
  for (genvar c = 0; c < NumPorts; c++) begin : g_commits
    int unsigned commit_wait;
    logic taken;

    logic queued;

    assign taken = cut_ready && (32'(cut_msg.ctx) == c);

    always_comb begin
      queued = cut_valid && (32'(cut_msg.ctx) == c);
      for (int unsigned e = 0; e < FrerCutQueued; e++) queued = queued || cut_waiting_valid[c][e];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_wait <= 0;
      end else begin
        commit_wait <= (queued && !taken) ? commit_wait + 1 : 0;
      end
    end

    commit_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queued && (commit_wait >= CommitWaitBound) |-> taken)
    else $error("gft_frer: commit of context %0d waits more than %0d cycles", c,
                CommitWaitBound);
  end

  // Every row is visited again in time for the latent test bound of 4,096
  // cycles, less the three stages from issue to execute
  localparam int unsigned SweepRoundBound = 4093;
  logic [12:0] sweep_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_round <= '0;
    end else if (sweep_visit && (32'(sweep_ptr) == NumStreams - 1)) begin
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

  header_bypass_matches_writes :
  assert property (@(posedge clk) disable iff (!rst_n) h_d_valid |->
      (h_from_e == (e_write && (e_stream == h_d_op.stream))) &&
      (h_from_w1 == (w1_valid && (w1_stream == h_d_op.stream))) &&
      (h_from_w2 == (w2_valid && (w2_stream == h_d_op.stream))))
  else $error("gft_frer: early bypass select of the header lane disagrees with the writes");
`endif

endmodule
