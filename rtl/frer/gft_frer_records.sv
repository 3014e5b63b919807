// FRER pending records

module gft_frer_records
  import gft_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type dec_t = gft_decision_t,
    parameter type cut_t = gft_ct_frer_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG),
    localparam int unsigned RecW = FrerRecIdxW
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Issue stage: ends taken, and the records the operations name
    input  logic                           end_take       [NumCtx],
    input  logic                           end_slot       [NumCtx],
    output logic                           end_hold       [NumCtx],
    output logic           [     RecW-1:0] end_rec        [NumCtx],
    output logic           [     RecW-1:0] done_rec       [NumCtx],
    input  cut_t                           cut_msg,
    input  logic                           cut_take,
    output logic                           cut_hit,
    output logic           [     RecW-1:0] cut_rec,
    output logic                           expire_any,
    output logic           [     RecW-1:0] expire_rec,
    input  logic           [2*CFG.num_ports-1:0] commit_held,
    input  logic           [     RecW-1:0] issue_rec,
    output logic           [  StreamW-1:0] issue_stream,
    output logic           [     SeqW-1:0] issue_seq,
    // Operation a stage ahead of execute and at execute, of which the
    // records read only the kind, context, record and key
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_frer_op_t                   c_op,
    input  logic                           d_valid,
    input  gft_frer_op_t                   d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           d_alloc,
    input  gft_frer_role_e                 d_alloc_role,
    input  logic                           d_alloc_rogue,
    input  logic                           d_pass,
    input  logic                           d_leave_valid,
    input  logic           [     SeqW-1:0] d_leave_first,
    input  logic           [     SeqW-1:0] d_leave_span,
    // End of a frame that ended bad, at the execute stage beside the operation
    input  logic                           side_valid,
    input  logic           [     RecW-1:0] side_rec,
    output gft_frer_rec_t                  self_rec,
    output logic                           match_any,
    output logic                           match_multi,
    output logic                           partner_lost,
    output logic                           cut_live,
    // Decisions of the frames that cut through
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           dec_valid,
    input  dec_t                           dec
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumRing = FrerRecPerCtx * NumCtx;
  localparam int unsigned NumRec = NumRing + FrerAsidePerCtx * NumPorts;
  localparam int unsigned CutPlaces = FrerRecPerCtx + FrerAsidePerCtx;
  localparam int unsigned RecIdxW = $clog2(NumRec);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  gft_frer_rec_t records[NumRec];
  logic [FrerCutHoldW-1:0] cut_timer[NumRec];

  // Record of the next header, the next end and the last end of each context
  logic [FrerRecKW-1:0] alloc_k[NumCtx];
  logic [FrerRecKW-1:0] end_k[NumCtx];
  logic [FrerRecKW-1:0] done_k[NumCtx];

  // Records of the next operation, found a stage ahead
  logic c_cut_found;
  logic [RecW-1:0] c_cut_rec;
  logic [RecW-1:0] c_rec;
  logic [RecW-1:0] c_alloc_next;
  logic [RecW-1:0] c_aside[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] c_aside_free;
  logic [RecW-1:0] d_aside_at[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] d_aside_open;

  // Execute stage
  logic [RecW-1:0] d_rec;
  logic d_cut_wait;
  logic [RecW-1:0] d_aside;
  logic d_aside_free;
  logic d_set_aside;
  logic d_release_cut;
  logic [NumRec-1:0] match;
  logic [NumRec-1:0] lost;
  logic [NumRec-1:0] leaving;
  logic [NumRec-1:0] expired;
  logic [FrerRecPerCtx-1:0] dec_cut;
  gft_frer_rec_t side_self;
  logic [NumRec-1:0] side_match;
  logic side_alloc_match;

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

  // Keep a record only where its select is set, so that selects of one-hot
  // conditions are ORed together rather than chained by priority
  function automatic gft_frer_rec_t masked(gft_frer_rec_t rec, logic keep);
    return gft_frer_rec_t'(rec & {$bits(gft_frer_rec_t){keep}});
  endfunction

  // Tell which ends are parked copies still waiting for their partner
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      gft_frer_rec_t next_end;
      /* verilator lint_on UNUSEDSIGNAL */
      next_end = '0;
      for (int unsigned k = 0; k < FrerRecPerCtx; k++) begin
        next_end = next_end | masked(records[RecIdxW'(rec_index(i, FrerRecKW'(k)))],
                                     32'(end_k[i]) == k);
      end
      end_hold[i] = next_end.valid && (next_end.role == FrerParked) && (next_end.state != RecLost);
      end_rec[i] = rec_index(i, end_k[i]);
      done_rec[i] = rec_index(i, done_k[i]);
    end
  end

  // Find the record a cut-through commit names, in the ring or aside
  always_comb begin
    cut_hit = 1'b0;
    cut_rec = '0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      gft_frer_rec_t place;
      place = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (k < FrerRecPerCtx || has_places(c)) begin
          place = place | masked(records[RecIdxW'(cut_index(c, k))], 32'(cut_msg.ctx) == c);
        end
      end
      if (place.valid && (place.role == FrerAccepted) && (place.seq == cut_msg.seq) &&
          (place.slot == cut_msg.slot)) begin
        cut_hit = 1'b1;
        cut_rec = cut_index(32'(cut_msg.ctx), k);
      end
    end
  end

  // Context of each record, fixed by its index
  function automatic int unsigned rec_ctx(int unsigned i);
    return (i < NumRing) ? i / FrerRecPerCtx : (i - NumRing) / FrerAsidePerCtx;
  endfunction

  // Release one record at a time whose wait for a cut-through copy ran out,
  // unless a commit of its own context and slot is still to come
  always_comb begin
    expire_rec = '0;
    for (int i = NumRec - 1; i >= 0; i--) begin
      logic held;
      held = (rec_ctx(i) < NumPorts) && commit_held[2*rec_ctx(i)+32'(records[i].slot)];
      expired[i] = records[i].valid && (records[i].state == RecCut) && (cut_timer[i] == '0) &&
          !held;
      if (expired[i]) expire_rec = RecW'(i);
    end
    expire_any = (expired != '0);
  end

  // Read the stream and number of the record an issued operation names
  always_comb begin
    gft_frer_rec_t named;
    named = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      named = named | masked(records[i], RecW'(i) == issue_rec);
    end
    issue_stream = named.stream;
    issue_seq = named.seq;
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
        if (end_take[i]) begin
          end_k[i]  <= next_k(end_k[i]);
          done_k[i] <= end_k[i];
        end
      end
    end
  end

  // Look up the record of a commit again, since an end or done message ahead
  // of it can have moved that record aside after the issue stage
  always_comb begin
    c_cut_found = 1'b0;
    c_cut_rec = c_op.rec;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      gft_frer_rec_t place;
      place = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (k < FrerRecPerCtx || has_places(c)) begin
          place = place | masked(records[RecIdxW'(cut_index(c, k))], 32'(c_op.ctx) == c);
        end
      end
      if (!c_cut_found && place.valid && (place.role == FrerAccepted) &&
          (place.seq == c_op.seq) && (place.slot == c_op.slot)) begin
        c_cut_found = 1'b1;
        c_cut_rec = cut_index(32'(c_op.ctx), k);
      end
    end
  end

  // Name the record and the free places aside of the next operation. A
  // header takes its context's next record as it stands after every earlier
  // update, which the operation leaving the execute stage can still move.
  always_comb begin
    logic [FrerRecKW-1:0] alloc_at;
    alloc_at = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      alloc_at = alloc_at | (alloc_k[c] & {FrerRecKW{32'(c_op.ctx) == c}});
    end
    if (c_op.kind == OpHeader) begin
      c_rec = rec_index(32'(c_op.ctx), alloc_at);
    end else if ((c_op.kind == OpCut) && c_op.flag) begin
      c_rec = c_cut_rec;
    end else begin
      c_rec = c_op.rec;
    end
    c_alloc_next = rec_index(32'(c_op.ctx), next_k(alloc_at));
    for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
      c_aside[j] = aside_index(32'(c_op.ctx), j);
      c_aside_free[j] = 1'b0;
      for (int unsigned c = 0; c < NumPorts; c++) begin
        c_aside_free[j] = c_aside_free[j] ||
            ((32'(c_op.ctx) == c) && !records[RecIdxW'(aside_index(c, j))].valid);
      end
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

  // Read the operation's own record
  always_comb begin
    self_rec = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      self_rec = self_rec | masked(records[i], RecW'(i) == d_rec);
    end
  end

  assign cut_live = (d_op.kind == OpCut) && d_op.flag && d_op.has_row && self_rec.valid &&
      (self_rec.stream == d_op.stream) && (self_rec.seq == d_op.seq) &&
      (self_rec.role == FrerAccepted) && (self_rec.state != RecLost) && !self_rec.committed;

  // A frame whose stored copies failed or were all refused waits for its
  // cut-through copies. A frame that ended bad at ingress is released at
  // once, because every cut-through copy of it is stomped and commits nothing.
  assign d_cut_wait = ((d_op.kind == OpEnd) || (d_op.kind == OpDone)) && !d_op.flag &&
      !((d_op.kind == OpEnd) && d_op.ended_bad) &&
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
      (self_rec.state == RecCut) && (cut_live || !d_op.flag);

  // The stream and number of a record are read at issue, because they stay
  // fixed while it is pending, and keep the record lookup off this stage. A
  // copy discarded at its header is no partner of any other.
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      match[i] = records[i].valid && (records[i].role != FrerDiscarded) &&
          (records[i].stream == d_op.stream) &&
          (records[i].seq == d_op.seq) && ((d_op.kind == OpHeader) || (RecW'(i) != d_rec));
      lost[i] = (records[i].state == RecLost);
    end
    match_any = (match != '0);
    match_multi = ((match & (match - 1'b1)) != '0);
    partner_lost = ((match & lost) != '0);
  end

  // Find the record of a bad end taken beside the pipeline and its partners,
  // including a record that this cycle's header makes for the same number.
  // The header comes first, so it still sees the record being released.
  always_comb begin
    side_self = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      side_self = side_self | masked(records[i], RecW'(i) == side_rec);
    end
    for (int unsigned i = 0; i < NumRec; i++) begin
      side_match[i] = side_valid && side_self.valid && (side_self.role == FrerAccepted) &&
          records[i].valid && (records[i].role != FrerDiscarded) && (RecW'(i) != side_rec) &&
          (records[i].stream == side_self.stream) && (records[i].seq == side_self.seq);
    end
    side_alloc_match = side_valid && side_self.valid && (side_self.role == FrerAccepted) &&
        d_valid && (d_op.kind == OpHeader) && d_alloc && (d_alloc_role != FrerDiscarded) &&
        (d_op.req.stream == side_self.stream) && (d_op.req.seq == side_self.seq);
  end

  // Mark the records of frames that cut through
  always_comb begin
    for (int unsigned k = 0; k < FrerRecPerCtx; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      gft_frer_rec_t ring;
      /* verilator lint_on UNUSEDSIGNAL */
      ring = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        ring = ring | masked(records[RecIdxW'(rec_index(c, FrerRecKW'(k)))], 32'(dec.ctx) == c);
      end
      dec_cut[k] = dec_valid && (32'(dec.ctx) < NumCtx) && (dec.frer_role == FrerAccepted) &&
          (dec.ct_mask != '0) && ring.valid && (ring.state == RecWait) &&
          (ring.slot == dec.slot) && (ring.seq == dec.seq);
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

  // Update each record from the execute stage's outcome. The record of the
  // operation, its place aside and its partners are told apart by index and
  // match, and later updates of one record win.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        records[i] <= '0;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        alloc_k[c] <= '0;
      end
    end else begin
      if (d_valid && (d_op.kind == OpHeader) && d_alloc) begin
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (32'(d_op.ctx) == c) alloc_k[c] <= next_k(alloc_k[c]);
        end
      end

      for (int unsigned i = 0; i < NumRec; i++) begin
        logic own;
        logic aside;
        own = (RecW'(i) == d_rec);
        aside = (RecW'(i) == d_aside);
        if (d_valid) begin
          case (d_op.kind)
            OpHeader: begin
              if (d_alloc && own) begin
                records[i].valid <= 1'b1;
                records[i].stream <= d_op.req.stream;
                records[i].seq <= d_op.req.seq;
                records[i].slot <= d_op.req.slot;
                records[i].role <= d_alloc_role;
                records[i].state <= RecWait;
                records[i].cut <= 1'b0;
                records[i].committed <= 1'b0;
                records[i].lost_counted <= 1'b0;
                records[i].rogue <= d_alloc_rogue;
              end
            end
            OpEnd: begin
              if (d_pass) begin
                if (own) records[i].state <= RecPassed;
              end else if (d_set_aside) begin
                if (aside) begin
                  records[i] <= self_rec;
                  records[i].state <= RecCut;
                end
                if (own) records[i].valid <= 1'b0;
              end else if (d_cut_wait) begin
                if (own) records[i].state <= RecCut;
              end else begin
                if (own) records[i].valid <= 1'b0;
                if (match[i] && (self_rec.role == FrerAccepted)) records[i].role <= FrerAccepted;
              end
            end
            OpDone: begin
              if (d_set_aside) begin
                if (aside) begin
                  records[i] <= self_rec;
                  records[i].state <= RecCut;
                end
                if (own) records[i].valid <= 1'b0;
              end else if (d_cut_wait) begin
                if (own) records[i].state <= RecCut;
              end else begin
                if (own) records[i].valid <= 1'b0;
                if (match[i]) begin
                  records[i].role <= FrerAccepted;
                  if (d_op.flag) records[i].state <= RecLost;
                end
              end
            end
            // A good cut-through copy commits at once and makes its partners
            // lost. A record whose wait ran out is released like a failed end.
            OpCut: begin
              if (cut_live) begin
                if (own) begin
                  records[i].committed <= 1'b1;
                  if (self_rec.state == RecCut) records[i].valid <= 1'b0;
                end
                if (match[i]) begin
                  records[i].role  <= FrerAccepted;
                  records[i].state <= RecLost;
                end
              end else if (!d_op.flag && self_rec.valid && (self_rec.state == RecCut)) begin
                if (own) records[i].valid <= 1'b0;
                if (match[i]) records[i].role <= FrerAccepted;
              end
            end
            default: ;
          endcase
        end

        if (leaving[i]) records[i].lost_counted <= 1'b1;

        // A bad end releases its record and makes its partners accepted
        if (side_valid && (RecW'(i) == side_rec)) records[i].valid <= 1'b0;
        if (side_match[i] || (side_alloc_match && (RecW'(i) == d_rec))) begin
          records[i].role <= FrerAccepted;
        end
      end

      for (int unsigned c = 0; c < NumCtx; c++) begin
        for (int unsigned k = 0; k < FrerRecPerCtx; k++) begin
          if ((32'(dec.ctx) == c) && dec_cut[k]) records[RecIdxW'(rec_index(c, FrerRecKW'(k)))].cut <= 1'b1;
        end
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

`ifndef SYNTHESIS
  // Every record has an index in the operation
  if (NumRec > (1 << RecW)) begin : g_record_index
    $error("gft_frer_records: %0d records do not fit a %0d-bit record index", NumRec, RecW);
  end

  // Records chosen a stage ahead agree with the records as they stand
  header_record :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid && (d_op.kind == OpHeader) |->
      d_rec == rec_index(32'(d_op.ctx), alloc_k[CtxIdxW'(d_op.ctx)]))
  else $error("gft_frer_records: header of context %0d given record %0d", d_op.ctx, d_rec);

  for (genvar j = 0; j < FrerAsidePerCtx; j++) begin : g_aside
    aside_open_is_free :
    assert property (@(posedge clk) disable iff (!rst_n) d_valid && d_aside_open[j] |->
        !records[RecIdxW'(d_aside_at[j])].valid && (d_aside_at[j] == aside_index(32'(d_op.ctx), j)))
    else $error("gft_frer_records: place aside %0d of context %0d taken as free", j, d_op.ctx);
  end

  // Only frames that end good wait, and they end at least 53.76 cycles
  // apart, so a free place is always found
  aside_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid && d_cut_wait |-> d_aside_free)
  else $error("gft_frer_records: seventh record of context %0d waits for a cut-through copy",
              d_op.ctx);

  // The last free place aside of a context taken
  aside_last :
  cover property (@(posedge clk) disable iff (!rst_n) d_set_aside && $onehot(d_aside_open));

  // A number has at most one partner copy pending
  one_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpEnd || d_op.kind == OpDone) && (self_rec.role != FrerDiscarded)
      |-> !match_multi)
  else $error("gft_frer_records: record %0d has two partner records", d_rec);

  // Ends come in header order, so the next record is the frame's own
  for (genvar i = 0; i < NumCtx; i++) begin : g_ends
    end_names_its_record :
    assert property (@(posedge clk) disable iff (!rst_n) end_take[i] |->
        records[RecIdxW'(end_rec[i])].valid && (records[RecIdxW'(end_rec[i])].slot == end_slot[i]))
    else $error("gft_frer_records: end message of context %0d does not match its next record", i);
  end

  // Remember the numbers released when their wait ran out
  logic [NumRec-1:0] expired_once;
  logic [SeqW-1:0] expired_seq[NumRec];
  logic late_cut;
  logic d_late_cut;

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
    d_late_cut = 1'b0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      if ((k < FrerRecPerCtx || has_places(32'(cut_msg.ctx))) &&
          expired_once[RecIdxW'(cut_index(32'(cut_msg.ctx), k))] &&
          (expired_seq[RecIdxW'(cut_index(32'(cut_msg.ctx), k))] == cut_msg.seq))
        late_cut = 1'b1;
      if ((k < FrerRecPerCtx || has_places(32'(d_op.ctx))) &&
          expired_once[RecIdxW'(cut_index(32'(d_op.ctx), k))] &&
          (expired_seq[RecIdxW'(cut_index(32'(d_op.ctx), k))] == d_op.seq))
        d_late_cut = 1'b1;
    end
  end

  cut_within_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take && !cut_hit |-> !late_cut)
  else $error("gft_frer_records: cut-through copy of number %0d came after its wait ran out",
              cut_msg.seq);

  // Check again at execute, for a commit issued while its record's expiry
  // was still in the pipeline
  cut_within_wait_execute :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpCut) && d_op.flag && d_op.has_row && !cut_live |-> !d_late_cut)
  else $error("gft_frer_records: cut-through copy of number %0d met its record's expiry", d_op.seq);
`endif

endmodule
