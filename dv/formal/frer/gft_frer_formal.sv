// FRER recovery proof harness

module gft_frer_formal
  import gft_pkg::*;
  import gft_formal_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter  gft_cfg_t    CFG          = FormalFrerCfg,
    parameter  int unsigned NumPaths     = 3,
    parameter  int unsigned ReleaseBound = 6,
    parameter  int unsigned KeptBound    = 3,
    parameter  bit          CutCommits   = 1'b0,
    localparam int unsigned NumCtx       = gft_num_ctx(CFG),
    localparam int unsigned NumPorts     = CFG.num_ports,
    localparam int unsigned PathW        = $clog2(NumPaths)
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic [         2:0] hist_pick,
    input logic                header_go,
    input logic [   PathW-1:0] header_path,
    input logic [         3:0] seq_pick,
    input logic                rtag_pick,
    input logic                stream_pick,
    input logic [NumPaths-1:0] end_go,
    input logic [NumPaths-1:0] good_pick,
    input logic [NumPaths-1:0] bad_pick,
    input logic [NumPaths-1:0] done_go,
    input logic [NumPaths-1:0] admit_pick,
    input logic                cut_pick,
    input logic [NumPaths-1:0] cut_good_pick,
    input logic                leave_go,
    input logic [   PathW-1:0] leave_path,
    input logic [NumPaths-1:0] late_pick
);

  localparam int unsigned WindowW = 4;
  localparam int unsigned Window = 1 << WindowW;
  localparam logic [SeqW-1:0] WindowBase = SeqW'(-(Window / 2));

  typedef enum logic [2:0] {
    SlotFree,
    SlotHeader,
    SlotHeld,
    SlotEnd,
    SlotVerdict,
    SlotPassed,
    SlotDone
  } slot_state_e;

  // Numbers come from sixteen around zero, so the window straddles the wrap
  function automatic logic [SeqW-1:0] window_seq(logic [WindowW-1:0] pick);
    return WindowBase + SeqW'(pick);
  endfunction

  function automatic logic [WindowW-1:0] window_index(logic [SeqW-1:0] seq);
    return seq[WindowW-1:0];
  endfunction

  // Unit under proof. Every port that the harness drives is wired here, so
  // a change of the unit's ports is made in this block alone. A failed end
  // that did not end bad gets a verdict from this unit (FailedEndVerdict).
  localparam bit FailedEndVerdict = 1'b1;

  logic req_valid;
  gft_frer_req_t req;
  gft_frer_rsp_t rsp;
  logic end_valid[NumCtx];
  logic end_ready[NumCtx];
  gft_frer_end_t end_msg[NumCtx];
  logic end_urgent[NumCtx];
  logic verdict_valid;
  gft_frer_verdict_t verdict;
  logic done_valid[NumCtx];
  logic done_ready[NumCtx];
  gft_frer_done_t done_msg[NumCtx];
  logic dec_valid;
  gft_decision_t dec;
  logic cut_valid;
  logic cut_ready;
  gft_ct_frer_t cut_msg;
  logic cut_waiting_valid[NumPorts][FrerCutQueued];
  gft_ct_frer_t cut_waiting[NumPorts][FrerCutQueued];
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;
  gft_now_t now;

  assign now = '0;

  // Keep the rings at 9 records, because a path holds at most three frames
  // and the build's 12 only lengthen the proofs
  localparam int unsigned RecPerCtx = 9;

  gft_frer #(
      .CFG      (CFG),
      .RecPerCtx(RecPerCtx)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .req_valid    (req_valid),
      .req          (req),
      .rsp          (rsp),
      .end_valid    (end_valid),
      .end_ready    (end_ready),
      .end_msg      (end_msg),
      .end_urgent   (end_urgent),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_msg     (done_msg),
      .dec_valid    (dec_valid),
      .dec          (dec),
      .cut_valid    (cut_valid),
      .cut_ready    (cut_ready),
      .cut_msg      (cut_msg),
      .cut_waiting_valid(cut_waiting_valid),
      .cut_waiting  (cut_waiting),
      .latent_error (),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  // Records of the unit, the rings (the CPU context's last and shortest) and then the places aside
  localparam int unsigned NumRing = RecPerCtx * (NumCtx - 1) + FrerRecCpu;
  localparam int unsigned NumRec = NumRing + FrerAsidePerCtx * NumPorts;

  gft_frer_rec_t unit_rec[NumRec];

  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) unit_rec[i] = u_dut.u_records.records[i];
  end

  // Context of a record, fixed by its index
  function automatic int unsigned rec_ctx(int unsigned i);
    return (i < NumRing) ? i / RecPerCtx : (i - NumRing) / FrerAsidePerCtx;
  endfunction

  // ---------------------------------------------------------------------
  // Configuration: stream 0 recovers with a history of 2 to 4, once

  logic configured;
  logic picked;
  logic [FrerHistLenW-1:0] hist_len;
  logic [FrerHistLenW-1:0] hist_len_q;
  gft_frer_cfg_t stream_cfg;

  assign hist_len = (hist_pick < 3'd2) ? FrerHistLenW'(CFG.frer_history) :
      (32'(hist_pick) > CFG.frer_history) ? FrerHistLenW'(CFG.frer_history) :
      FrerHistLenW'(hist_pick);

  always_comb begin
    stream_cfg = '0;
    stream_cfg.mode = FrerModeRecover;
    stream_cfg.hist_len = hist_len_q;
    tbl_req = '0;
    tbl_req.op = TblWrite;
    tbl_req.index = 16'd0;
    tbl_req.data = TblDataW'(stream_cfg);
  end

  assign tbl_req_valid = picked && !configured;

  // Pick the history length once, then hold the write until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured <= 1'b0;
      picked <= 1'b0;
      hist_len_q <= FrerHistLenW'(CFG.frer_history);
    end else begin
      if (!picked) hist_len_q <= hist_len;
      picked <= 1'b1;
      if (tbl_req_valid && tbl_req_ready) configured <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Member paths: each context carries frames in order with toggling slots.
  // A third frame may start once the two before it have ended, and the
  // oldest end is then marked urgent, so a waiting parked copy is given up.

  localparam int unsigned Entries = 3;
  localparam int unsigned EntryW = 2;

  slot_state_e [NumPaths-1:0][Entries-1:0] slot_state;
  logic [NumPaths-1:0][Entries-1:0][SeqW-1:0] slot_seq;
  logic [NumPaths-1:0][Entries-1:0] slot_recover;
  logic [NumPaths-1:0][Entries-1:0] slot_good;
  logic [NumPaths-1:0][Entries-1:0] slot_bad;
  logic [NumPaths-1:0][Entries-1:0] slot_cut;
  logic [NumPaths-1:0][Entries-1:0] slot_owed;
  logic [NumPaths-1:0][Entries-1:0] slot_cut_left;
  logic [NumPaths-1:0][Entries-1:0] slot_bit;
  logic [NumPaths-1:0][Entries-1:0] slot_given_up;
  gft_frer_role_e [NumPaths-1:0][Entries-1:0] slot_role;
  logic [NumPaths-1:0][Entries-1:0][Entries-1:0] slot_before;
  logic [NumPaths-1:0][Entries-1:0][8:0] slot_age;
  logic [NumPaths-1:0][Entries-1:0] slot_late;
  logic [NumPaths-1:0] next_slot;

  // Cut-through: the decision after the answer, one good copy a path on its
  // way out, and a commit queue of two a context with the commit on offer
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned LeaveBound = 88;

  logic dec_next;
  logic [NumPaths-1:0][EntryW-1:0] turn_held;
  logic [NumPaths-1:0] owe_cut;
  logic [NumPaths-1:0] owed_valid;
  logic [NumPaths-1:0][EntryW-1:0] owed_entry;
  logic [NumPaths-1:0] owed_bit;
  logic [NumPaths-1:0][SeqW-1:0] owed_seq;
  logic [NumPaths-1:0][6:0] owed_age;
  logic [PathW-1:0] leave_pick;
  logic [NumPaths-1:0] owed_own_commit;
  logic [NumPaths-1:0][QueueDepth-1:0] queue_valid;
  logic [NumPaths-1:0][QueueDepth-1:0] queue_bit;
  logic [NumPaths-1:0][QueueDepth-1:0][SeqW-1:0] queue_seq;
  logic offer_valid;
  logic [PathW-1:0] offer_next;
  logic [PathW-1:0] offer_pick;
  logic offer_any;
  logic [PathW-1:0] offer_ctx;
  logic offer_bit;
  logic [SeqW-1:0] offer_seq;
  logic leave_fire;
  logic [SeqW-1:0] leave_seq;
  logic offer_load;
  logic [NumPaths-1:0] done_fire;

  // Headers carry their path and entry to the answer four cycles later
  logic [FrerLatency-1:0] hdr_pipe_valid;
  logic [FrerLatency-1:0][PathW-1:0] hdr_pipe_path;
  logic [FrerLatency-1:0][EntryW-1:0] hdr_pipe_entry;

  logic header_fire;
  logic [EntryW-1:0] hdr_entry;
  logic [NumPaths-1:0][Entries-1:0] slot_turn;
  logic [NumPaths-1:0][Entries-1:0] ended_turn;
  logic [NumPaths-1:0][Entries-1:0] verdict_turn;
  logic [NumPaths-1:0][1:0] in_flight;
  logic [NumPaths-1:0] path_open;
  logic [NumPaths-1:0][EntryW-1:0] free_entry;
  logic [NumPaths-1:0][EntryW-1:0] turn_entry;

  // Find the oldest frame of each path, a free entry, and whether a frame may start
  always_comb begin
    for (int unsigned p = 0; p < NumPaths; p++) begin
      logic all_ended;
      in_flight[p] = '0;
      all_ended = 1'b1;
      free_entry[p] = '0;
      turn_entry[p] = '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (slot_state[p][e] == SlotFree) begin
          free_entry[p] = EntryW'(e);
        end else begin
          in_flight[p] += 2'd1;
          if ((slot_state[p][e] == SlotHeader) || (slot_state[p][e] == SlotHeld)) begin
            all_ended = 1'b0;
          end
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        slot_turn[p][e] = slot_state[p][e] != SlotFree;
        ended_turn[p][e] = 1'b1;
        verdict_turn[p][e] = 1'b1;
        for (int unsigned f = 0; f < Entries; f++) begin
          if ((f != e) && (slot_state[p][f] != SlotFree) && slot_before[p][f][e]) begin
            slot_turn[p][e] = 1'b0;
            if (slot_state[p][f] <= SlotHeld) ended_turn[p][e] = 1'b0;
            if ((slot_state[p][f] == SlotVerdict) && (slot_bit[p][f] == slot_bit[p][e])) begin
              verdict_turn[p][e] = 1'b0;
            end
          end
        end
        if (slot_turn[p][e]) turn_entry[p] = EntryW'(e);
      end
      path_open[p] = (in_flight[p] < 2'd2) || ((in_flight[p] == 2'd2) && all_ended);
    end
  end

  assign hdr_entry = free_entry[header_path];
  assign header_fire = header_go && (32'(header_path) < NumPaths) && path_open[header_path];

  always_comb begin
    req_valid = header_fire;
    req = '0;
    req.ctx = CtxW'(header_path);
    req.slot = next_slot[header_path];
    req.port = PortW'(header_path);
    req.stream_valid = 1'b1;
    req.stream = StreamW'(stream_pick);
    req.rtag = rtag_pick;
    req.seq = window_seq(seq_pick);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      end_valid[c] = 1'b0;
      end_urgent[c] = 1'b0;
      end_msg[c] = '0;
      done_valid[c] = 1'b0;
      done_msg[c] = '0;
      end_msg[c].ctx = CtxW'(c);
      done_msg[c].ctx = CtxW'(c);
    end
    for (int unsigned p = 0; p < NumPaths; p++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if ((slot_state[p][e] == SlotEnd) && slot_turn[p][e]) begin
          end_valid[p] = 1'b1;
          end_urgent[p] = slot_turn[p][e] && (in_flight[p] == 2'd3);
          end_msg[p].slot = slot_bit[p][e];
          end_msg[p].good = slot_good[p][e];
          end_msg[p].ended_bad = slot_bad[p][e];
          end_msg[p].elapsed = slot_age[p][e];
        end
        if ((slot_state[p][e] == SlotDone) && slot_turn[p][e]) begin
          done_valid[p] = 1'b1;
          done_msg[p].slot = slot_bit[p][e];
          done_msg[p].admitted = slot_good[p][e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state <= '{default: SlotFree};
      slot_seq <= '0;
      slot_recover <= '0;
      slot_good <= '0;
      slot_bad <= '0;
      slot_cut <= '0;
      slot_owed <= '0;
      slot_bit <= '0;
      slot_given_up <= '0;
      slot_role <= '{default: FrerNone};
      slot_before <= '0;
      next_slot <= '0;
      hdr_pipe_valid <= '0;
      hdr_pipe_path <= '0;
      hdr_pipe_entry <= '0;
    end else begin
      hdr_pipe_valid <= {hdr_pipe_valid[FrerLatency-2:0], header_fire};
      hdr_pipe_path  <= {hdr_pipe_path[FrerLatency-2:0], header_path};
      hdr_pipe_entry <= {hdr_pipe_entry[FrerLatency-2:0], hdr_entry};

      // Start a frame
      if (header_fire) begin
        slot_state[header_path][hdr_entry] <= SlotHeader;
        slot_seq[header_path][hdr_entry] <= req.seq;
        slot_recover[header_path][hdr_entry] <= configured && rtag_pick && !stream_pick;
        slot_bit[header_path][hdr_entry] <= next_slot[header_path];
        slot_given_up[header_path][hdr_entry] <= 1'b0;
        slot_cut[header_path][hdr_entry] <= 1'b0;
        slot_owed[header_path][hdr_entry] <= 1'b0;
        next_slot[header_path] <= !next_slot[header_path];
        for (int unsigned f = 0; f < Entries; f++) begin
          slot_before[header_path][f][hdr_entry] <= (slot_state[header_path][f] != SlotFree);
          slot_before[header_path][hdr_entry][f] <= 1'b0;
        end
      end

      // Keep the frame when the answer gives it a record, also a discarded
      // copy's, which is released by its end
      if (hdr_pipe_valid[FrerLatency-1]) begin
        if (rsp.role != FrerNone) begin
          slot_state[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]] <= SlotHeld;
          slot_role[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]]  <= rsp.role;
          slot_cut[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]]   <= dec_next;
        end else begin
          slot_state[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]] <= SlotFree;
        end
      end

      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          case (slot_state[p][e])
            SlotHeld: begin
              // A writer never calls a dropped frame good, and a frame that
              // ends bad stomps its cut-through copies
              if (end_go[p] && ended_turn[p][e]) begin
                slot_state[p][e] <= SlotEnd;
                slot_good[p][e] <= good_pick[p] && !bad_pick[p] &&
                    (slot_role[p][e] != FrerDiscarded);
                slot_bad[p][e] <= bad_pick[p];
                if (owe_cut[p] && (turn_held[p] == EntryW'(e))) slot_owed[p][e] <= 1'b1;
              end
            end
            SlotEnd: begin
              if (end_valid[p] && end_ready[p] && slot_turn[p][e]) begin
                if (slot_bad[p][e] || (!FailedEndVerdict && !slot_good[p][e] &&
                                       (slot_role[p][e] != FrerDiscarded))) begin
                  slot_state[p][e] <= SlotFree;
                end else begin
                  slot_state[p][e] <= SlotVerdict;
                end
                slot_given_up[p][e] <= end_urgent[p] && (slot_role[p][e] == FrerParked);
              end
            end
            SlotVerdict: begin
              if (verdict_valid && (32'(verdict.ctx) == p) && (verdict.slot == slot_bit[p][e])
                  && verdict_turn[p][e]) begin
                if (verdict.pass) begin
                  slot_state[p][e] <= SlotPassed;
                  slot_good[p][e]  <= admit_pick[p];
                end else begin
                  slot_state[p][e] <= SlotFree;
                end
              end
            end
            SlotPassed: begin
              if (done_go[p]) slot_state[p][e] <= SlotDone;
            end
            SlotDone: begin
              if (done_valid[p] && done_ready[p] && slot_turn[p][e]) begin
                slot_state[p][e] <= SlotFree;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Count the cycles since each frame ended at ingress for its end message.
  // The proof takes either 0, which times the wait from the end's own cycle,
  // or 511, whose wait has run out, and the simulation of this harness
  // counts as a writer does. Only a frame without a good cut-through copy on
  // its way can end that late, because its copy would long have left.

`ifdef FORMAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_late <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if ((slot_state[p][e] == SlotHeld) && end_go[p] && ended_turn[p][e]) begin
            slot_late[p][e] <= CutCommits && late_pick[p] &&
                !(owe_cut[p] && (turn_held[p] == EntryW'(e)));
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPaths; p++) begin
      for (int unsigned e = 0; e < Entries; e++) slot_age[p][e] = slot_late[p][e] ? '1 : '0;
    end
  end
`else
  assign slot_late = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_age <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if ((slot_state[p][e] == SlotHeld) && end_go[p] && ended_turn[p][e]) begin
            slot_age[p][e] <= 9'd1;
          end else if (slot_age[p][e] != '1) begin
            slot_age[p][e] <= slot_age[p][e] + 1'b1;
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Cut-through copies and their commits

  // Mark an accepted copy as cutting through in the cycle after its answer
  assign dec_next = CutCommits && hdr_pipe_valid[FrerLatency-1] && (rsp.role == FrerAccepted) &&
      cut_pick;

  // Find the frame of each path that ends at ingress, and whether a good
  // cut-through copy of it will leave
  always_comb begin
    for (int unsigned p = 0; p < NumPaths; p++) begin
      logic found;
      found = 1'b0;
      turn_held[p] = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        if ((slot_state[p][e] == SlotHeld) && ended_turn[p][e] && !found) begin
          turn_held[p] = EntryW'(e);
          found = 1'b1;
        end
      end
      owe_cut[p] = CutCommits && found && end_go[p] && slot_cut[p][turn_held[p]] &&
          !bad_pick[p] && cut_good_pick[p] && !owed_valid[p];
    end
  end

  // Send a copy at will, but never later than the commit queue expects its
  // report after the frame's last word
  always_comb begin
    logic forced;
    forced = 1'b0;
    leave_pick = leave_path;
    for (int p = NumPaths - 1; p >= 0; p--) begin
      if (owed_valid[p] && (32'(owed_age[p]) >= LeaveBound)) begin
        leave_pick = PathW'(p);
        forced = 1'b1;
      end
    end
    leave_fire = CutCommits && (leave_go || forced) && (32'(leave_pick) < NumPaths) &&
        owed_valid[leave_pick] && !queue_valid[leave_pick][QueueDepth-1];
  end

  assign leave_seq = owed_seq[leave_pick];

  // Offer the head of the next context round robin whenever the offer is
  // free or taken, as the commit queue does
  always_comb begin
    logic found_later;
    offer_pick = '0;
    offer_any = 1'b0;
    found_later = 1'b0;
    for (int p = NumPaths - 1; p >= 0; p--) begin
      if (queue_valid[p][0]) begin
        offer_any = 1'b1;
        if (32'(p) >= 32'(offer_next)) begin
          offer_pick = PathW'(p);
          found_later = 1'b1;
        end
      end
    end
    if (!found_later) begin
      for (int p = NumPaths - 1; p >= 0; p--) begin
        if (queue_valid[p][0]) offer_pick = PathW'(p);
      end
    end
  end

  assign offer_load = (!offer_valid || cut_ready) && offer_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec <= '0;
      owed_valid <= '0;
      owed_entry <= '0;
      owed_bit <= '0;
      owed_seq <= '0;
      owed_age <= '0;
      owed_own_commit <= '0;
      queue_valid <= '0;
      queue_bit <= '0;
      queue_seq <= '0;
      offer_valid <= 1'b0;
      offer_next <= '0;
      offer_ctx <= '0;
      offer_bit <= 1'b0;
      offer_seq <= '0;
    end else begin
      dec_valid <= dec_next;
      dec <= '0;
      dec.ctx <= CtxW'(hdr_pipe_path[FrerLatency-1]);
      dec.slot <= slot_bit[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]];
      dec.seq <= slot_seq[hdr_pipe_path[FrerLatency-1]][hdr_pipe_entry[FrerLatency-1]];
      dec.stream <= '0;
      dec.frer_role <= FrerAccepted;
      dec.ct_mask <= MaskW'(1);

      for (int unsigned p = 0; p < NumPaths; p++) begin
        logic [QueueDepth-1:0] valid;
        logic [QueueDepth-1:0] bits;
        logic [QueueDepth-1:0][SeqW-1:0] seqs;
        valid = queue_valid[p];
        bits = queue_bit[p];
        seqs = queue_seq[p];

        // Hold the copy of a frame that ends good at ingress
        if (owed_valid[p] && (owed_age[p] != '1)) owed_age[p] <= owed_age[p] + 1'b1;
        if (owe_cut[p]) begin
          owed_age[p] <= '0;
          owed_valid[p] <= 1'b1;
          owed_entry[p] <= turn_held[p];
          owed_bit[p] <= slot_bit[p][turn_held[p]];
          owed_seq[p] <= slot_seq[p][turn_held[p]];
          owed_own_commit[p] <= 1'b0;
        end

        // Note a commit of the owed number by the frame's own done message
        if (owed_valid[p] && done_fire[p] && done_msg[p].admitted &&
            (turn_entry[p] == owed_entry[p]) && slot_owed[p][owed_entry[p]]) begin
          owed_own_commit[p] <= 1'b1;
        end

        // Pop the head that goes on offer
        if (offer_load && (32'(offer_pick) == p)) begin
          valid = {1'b0, valid[QueueDepth-1:1]};
          bits = {1'b0, bits[QueueDepth-1:1]};
          seqs = {SeqW'(0), seqs[QueueDepth-1:1]};
        end

        // Send the copy, and queue its commit behind the waiting ones
        if (leave_fire && (32'(leave_pick) == p)) begin
          owed_valid[p] <= 1'b0;
          if (!valid[0]) begin
            valid[0] = 1'b1;
            bits[0] = owed_bit[p];
            seqs[0] = owed_seq[p];
          end else begin
            valid[1] = 1'b1;
            bits[1] = owed_bit[p];
            seqs[1] = owed_seq[p];
          end
        end
        queue_valid[p] <= valid;
        queue_bit[p] <= bits;
        queue_seq[p] <= seqs;
      end

      if (cut_valid && cut_ready) offer_valid <= 1'b0;
      if (offer_load) begin
        offer_valid <= 1'b1;
        offer_next <= (32'(offer_pick) == NumPaths - 1) ? '0 : offer_pick + 1'b1;
        offer_ctx <= offer_pick;
        offer_bit <= queue_bit[offer_pick][0];
        offer_seq <= queue_seq[offer_pick][0];
      end
    end
  end

  // Present the offer, and tell the unit which commits are still to come in
  // the queue, the report of this cycle included. Only stream 0 recovers,
  // so every commit names it.
  always_comb begin
    cut_valid = offer_valid;
    cut_msg = '0;
    cut_msg.ctx = CtxW'(offer_ctx);
    cut_msg.slot = offer_bit;
    cut_msg.seq = offer_seq;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned q = 0; q < FrerCutQueued; q++) begin
        cut_waiting_valid[p][q] = 1'b0;
        cut_waiting[p][q] = '0;
        cut_waiting[p][q].ctx = CtxW'(p);
      end
    end
    for (int unsigned p = 0; p < NumPaths; p++) begin
      if (p < NumPorts) begin
        for (int unsigned q = 0; q < QueueDepth; q++) begin
          cut_waiting_valid[p][q] = queue_valid[p][q];
          cut_waiting[p][q].slot = queue_bit[p][q];
          cut_waiting[p][q].seq = queue_seq[p][q];
        end
        cut_waiting_valid[p][QueueDepth] = leave_fire && (32'(leave_pick) == p);
        cut_waiting[p][QueueDepth].slot = owed_bit[p];
        cut_waiting[p][QueueDepth].seq = owed_seq[p];
      end
    end
  end

  // Mark a frame whose own cut-through copy has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cut_left <= '0;
    end else begin
      if (header_fire) slot_cut_left[header_path][hdr_entry] <= 1'b0;
      if (leave_fire && slot_owed[leave_pick][owed_entry[leave_pick]] &&
          (slot_state[leave_pick][owed_entry[leave_pick]] != SlotFree)) begin
        slot_cut_left[leave_pick][owed_entry[leave_pick]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Ghost of the committed state of stream 0, kept by the rules of the
  // specification

  logic [Window-1:0] committed;
  logic [Window-1:0] cut_delivered;
  logic [Window-1:0][1:0] passed_open;
  logic [SeqW-1:0] recovery;
  logic take_any;

  logic verdict_seen;
  logic [PathW-1:0] verdict_path;
  logic [SeqW-1:0] verdict_seq;
  logic verdict_good;
  logic verdict_recover;
  logic verdict_given_up;
  logic verdict_cut_left;
  gft_frer_role_e verdict_role;
  logic [NumPaths-1:0][SeqW-1:0] done_seq;
  logic commit_fire;
  logic [SeqW-1:0] commit_seq;

  always_comb begin
    verdict_seen = 1'b0;
    verdict_path = '0;
    verdict_seq = '0;
    verdict_good = 1'b0;
    verdict_recover = 1'b0;
    verdict_given_up = 1'b0;
    verdict_cut_left = 1'b0;
    verdict_role = FrerNone;
    for (int unsigned p = 0; p < NumPaths; p++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (verdict_valid && (32'(verdict.ctx) == p) && (verdict.slot == slot_bit[p][e])
            && (slot_state[p][e] == SlotVerdict) && verdict_turn[p][e]) begin
          verdict_seen = 1'b1;
          verdict_path = PathW'(p);
          verdict_seq = slot_seq[p][e];
          verdict_good = slot_good[p][e];
          verdict_recover = slot_recover[p][e];
          verdict_given_up = slot_given_up[p][e];
          verdict_cut_left = slot_cut_left[p][e];
          verdict_role = slot_role[p][e];
        end
      end
    end
    commit_fire = 1'b0;
    commit_seq  = '0;
    for (int unsigned p = 0; p < NumPaths; p++) begin
      done_fire[p] = done_valid[p] && done_ready[p];
      done_seq[p] = slot_seq[p][turn_entry[p]];
      if (done_fire[p] && done_msg[p].admitted) begin
        commit_fire = 1'b1;
        commit_seq  = done_seq[p];
      end
    end
  end

  // A number is behind the window when it lies hist_len or more back
  function automatic logic behind_window(logic [SeqW-1:0] seq);
    logic [SeqW-1:0] back;
    back = recovery - seq;
    return !take_any && !back[SeqW-1] && (back >= SeqW'(hist_len_q));
  endfunction

  // Move the ghost's window to a committed number ahead of it
  function automatic logic [SeqW-1:0] commit_recovery(logic [SeqW-1:0] seq, logic [SeqW-1:0] r,
                                                     logic any);
    logic [SeqW-1:0] delta;
    delta = seq - r;
    return (any || (!delta[SeqW-1] && (delta != '0))) ? seq : r;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= '0;
      cut_delivered <= '0;
      passed_open <= '0;
      recovery <= '0;
      take_any <= 1'b1;
    end else begin
      if (verdict_seen && verdict.pass) begin
        passed_open[window_index(verdict_seq)] <= passed_open[window_index(verdict_seq)] + 1'b1;
      end
      for (int unsigned p = 0; p < NumPaths; p++) begin
        if (done_fire[p]) begin
          passed_open[window_index(done_seq[p])] <= passed_open[window_index(done_seq[p])] - 1'b1;
        end
      end
      // A good cut-through copy commits its number as it leaves
      begin
        logic [SeqW-1:0] r;
        logic any;
        r = recovery;
        any = take_any;
        if (commit_fire) begin
          committed[window_index(commit_seq)] <= 1'b1;
          r   = commit_recovery(commit_seq, r, any);
          any = 1'b0;
        end
        if (leave_fire) begin
          cut_delivered[window_index(leave_seq)] <= 1'b1;
          r   = commit_recovery(leave_seq, r, any);
          any = 1'b0;
        end
        recovery <= r;
        take_any <= any;
      end
    end
  end

  // Views for the simulator's properties
  logic [Window-1:0] passed_open_any;
  logic [WindowW-1:0] verdict_index;
  logic verdict_behind;
  logic [NumPaths-1:0][1:0] slot_free;
  logic [NumPaths-1:0][1:0] record_valid;

  always_comb begin
    for (int unsigned i = 0; i < Window; i++) passed_open_any[i] = (passed_open[i] != '0);
    verdict_index  = window_index(verdict_seq);
    verdict_behind = behind_window(verdict_seq);
    for (int unsigned p = 0; p < NumPaths; p++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        slot_free[p][s] = 1'b1;
        for (int unsigned e = 0; e < Entries; e++) begin
          if ((slot_state[p][e] != SlotFree) && (slot_bit[p][e] == 1'(s))) slot_free[p][s] = 1'b0;
        end
        record_valid[p][s] = 1'b0;
        for (int unsigned k = 0; k < RecPerCtx; k++) begin
          if (unit_rec[RecPerCtx*p+k].valid && (unit_rec[RecPerCtx*p+k].slot == 1'(s)) &&
              (unit_rec[RecPerCtx*p+k].state != RecCut))
            record_valid[p][s] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Properties in the form the proof reads

  logic passed_once;
  logic good_not_lost;
  logic records_owned;
  logic records_released;
  logic cut_once;
  logic kept_for_cut;
  logic kept_released;
  logic [NumPaths-1:0][1:0][2:0] release_wait;
  logic [NumPaths-1:0][Window-1:0] kept_allowed;
  logic taken_valid;
  logic [PathW-1:0] taken_ctx;
  logic [SeqW-1:0] taken_seq;
  logic [2:0] taken_wait;

  // A copy passes only when its number has no delivered or passed copy. A
  // good cut-through copy of its own frame does not count.
  assign passed_once = !(verdict_seen && verdict.pass && verdict_recover)
      || (!committed[window_index(verdict_seq)] && (passed_open[window_index(verdict_seq)] == '0)
          && (!cut_delivered[window_index(verdict_seq)] || verdict_cut_left));

  // A good cut-through copy leaves only with a number that no other frame
  // delivered
  assign cut_once = !leave_fire || (!cut_delivered[window_index(leave_seq)] &&
      (!committed[window_index(leave_seq)] || owed_own_commit[leave_pick]));

  // A good copy is discarded only for a delivered or outdated number, or
  // when it was parked and given up by its context
  assign good_not_lost = !(verdict_seen && !verdict.pass && verdict_good && verdict_recover
      && !verdict_given_up)
      || committed[window_index(verdict_seq)] || cut_delivered[window_index(verdict_seq)]
      || behind_window(verdict_seq);

  // A record is kept only for a cut-through frame of its context whose
  // stored copies failed, and goes soon after the unit takes its commit
  always_comb begin
    kept_for_cut  = 1'b1;
    kept_released = 1'b1;
    for (int unsigned i = 0; i < NumRec; i++) begin
      if (unit_rec[i].valid && (unit_rec[i].state == RecCut)) begin
        if ((rec_ctx(i) >= NumPaths) ||
            !kept_allowed[rec_ctx(i)][window_index(unit_rec[i].seq)]) begin
          kept_for_cut = 1'b0;
        end
        if (taken_valid && (taken_wait >= 3'(KeptBound)) && (rec_ctx(i) == 32'(taken_ctx)) &&
            (unit_rec[i].seq == taken_seq)) begin
          kept_released = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_allowed <= '0;
      taken_valid <= 1'b0;
      taken_ctx <= '0;
      taken_seq <= '0;
      taken_wait <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if (slot_cut[p][e] && slot_turn[p][e] && !slot_bad[p][e] &&
              ((slot_state[p][e] == SlotEnd) && end_valid[p] && end_ready[p] && !slot_good[p][e] ||
               (slot_state[p][e] == SlotDone) && done_fire[p] && !done_msg[p].admitted)) begin
            kept_allowed[p][window_index(slot_seq[p][e])] <= 1'b1;
          end
        end
      end
      if (cut_valid && cut_ready) begin
        taken_valid <= 1'b1;
        taken_ctx <= offer_ctx;
        taken_seq <= offer_seq;
        taken_wait <= '0;
      end else if (taken_wait != '1) begin
        taken_wait <= taken_wait + 1'b1;
      end
    end
  end

  // Every record belongs to a copy in flight, and goes soon after its last message
  always_comb begin
    records_owned = 1'b1;
    records_released = 1'b1;
    // Records are taken in header order, so each one names its path's slot
    for (int unsigned c = 0; c < NumCtx; c++) begin
      for (int unsigned k = 0; k < ((c == NumCtx - 1) ? FrerRecCpu : RecPerCtx); k++) begin
        if (unit_rec[RecPerCtx*c+k].valid && (unit_rec[RecPerCtx*c+k].state != RecCut)) begin
          if (c >= NumPaths) begin
            records_owned = 1'b0;
          end else if (slot_free[c][unit_rec[RecPerCtx*c+k].slot] &&
                       release_wait[c][unit_rec[RecPerCtx*c+k].slot] >= 3'(ReleaseBound)) begin
            records_released = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_wait <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (slot_free[p][s] && record_valid[p][s]) begin
            if (release_wait[p][s] != '1) release_wait[p][s] <= release_wait[p][s] + 1'b1;
          end else begin
            release_wait[p][s] <= '0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  // Start every trace in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

`ifdef GFT_COVER
  // Reach a pass of a parked copy, and a second commit
  always_comb
    if (rst_n)
      cover_parked_pass :
      cover (verdict_seen && verdict.pass && verdict_recover && (verdict_role == FrerParked));
  always_comb if (rst_n) cover_second_commit : cover (commit_fire && !take_any);
  always_comb
    if (rst_n)
      cover_given_up :
      cover (verdict_seen && verdict_given_up && verdict_good && verdict_recover);
  always_comb
    if (rst_n)
      cover_back_to_back :
      cover (header_fire && hdr_pipe_valid[0] && (header_path == hdr_pipe_path[0]));
  if (CutCommits) begin : g_cut_covers
    logic aside_used;
    always_comb begin
      aside_used = 1'b0;
      for (int unsigned i = NumRing; i < NumRec; i++) begin
        if (unit_rec[i].valid) aside_used = 1'b1;
      end
    end
    always_comb if (rst_n) cover_kept_aside : cover (aside_used && cut_valid && cut_ready);

    // A failed end of a frame that cut through, taken after its wait ran out
    logic late_end;
    always_comb begin
      late_end = 1'b0;
      for (int unsigned p = 0; p < NumPaths; p++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if ((slot_state[p][e] == SlotEnd) && slot_turn[p][e] && end_valid[p] && end_ready[p] &&
              slot_cut[p][e] && slot_late[p][e] && !slot_good[p][e] && !slot_bad[p][e]) begin
            late_end = 1'b1;
          end
        end
      end
    end
    always_comb if (rst_n) cover_released_late : cover (late_end);
    always_comb
      if (rst_n)
        cover_parked_after_cut :
        cover (verdict_seen && !verdict.pass && verdict_good && verdict_recover
               && (verdict_role == FrerParked) && cut_delivered[window_index(verdict_seq)]);
  end
`else
  always_comb if (rst_n) frer_passed_once : assert (passed_once);
  always_comb if (rst_n) frer_good_not_lost : assert (good_not_lost);
  always_comb if (rst_n) frer_records_owned : assert (records_owned);
  always_comb if (rst_n) frer_records_released : assert (records_released);
  if (CutCommits) begin : g_cut_asserts
    always_comb if (rst_n) frer_cut_once : assert (cut_once);
    always_comb if (rst_n) frer_kept_for_cut : assert (kept_for_cut);
    always_comb if (rst_n) frer_kept_released : assert (kept_released);
  end
`endif
`endif

endmodule
