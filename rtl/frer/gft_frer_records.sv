// FRER pending records

module gft_frer_records
  import gft_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type dec_t = gft_decision_t,
    parameter type cut_t = gft_ct_frer_t,
    parameter int unsigned RecPerCtx = gft_frer_rec_per_ctx(CFG),
    localparam int unsigned NumCtx = gft_num_ctx(CFG),
    localparam int unsigned RecW = FrerRecIdxW
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Issue stage: ends taken, and the records the messages name
    input  logic                                 end_take      [NumCtx],
    input  logic                                 end_slot      [NumCtx],
    input  logic                 [FrerCutWaitW-1:0] end_wait   [NumCtx],
    output logic                                 end_hold      [NumCtx],
    output logic                                 end_discarded [NumCtx],
    output logic                 [     RecW-1:0] end_rec       [NumCtx],
    output logic                 [     RecW-1:0] done_rec      [NumCtx],
    output logic                                 done_committed[NumCtx],
    output cut_t                                 end_frame     [NumCtx],
    output cut_t                                 done_frame    [NumCtx],
    input  logic                                 cut_valid,
    input  cut_t                                 cut_msg,
    output logic                                 cut_hit,
    output logic                 [     RecW-1:0] cut_rec,
    output logic                                 expire_any,
    output logic                 [     RecW-1:0] expire_rec,
    // Commits still to come: in the queue per context, and at the queue's
    // output or in the outcome lane
    input  logic                                 cut_queued_valid[CFG.num_ports][FrerCutQueued],
    input  cut_t                                 cut_queued      [CFG.num_ports][FrerCutQueued],
    input  logic                                 lane_cut_valid  [FrerLaneCuts],
    input  cut_t                                 lane_cut        [FrerLaneCuts],
    // Header lane, a stage ahead of execute and at execute
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_frer_op_t                         h_c_op,
    input  logic                                 h_d_valid,
    input  gft_frer_op_t                         h_d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 h_alloc,
    input  gft_frer_role_e                       h_alloc_role,
    input  logic                                 h_alloc_rogue,
    output logic                                 h_busy,
    output logic                                 h_match_any,
    output logic                                 h_match_multi,
    output logic                                 h_partner_lost,
    // Outcome lane, a stage ahead of execute and at execute
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_frer_op_t                         c_op,
    input  logic                                 d_valid,
    input  gft_frer_op_t                         d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 d_pass,
    input  logic                                 d_leave_valid,
    input  logic                 [     SeqW-1:0] d_leave_first,
    input  logic                 [     SeqW-1:0] d_leave_span,
    output gft_frer_rec_t                        self_rec,
    output logic                                 cut_live,
    // Messages taken beside the lanes, from issue to execute
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 side_b_valid,
    input  gft_frer_op_t                         side_b_op,
    input  logic                                 side_c_valid,
    input  gft_frer_op_t                         side_c_op,
    input  logic                                 side_d_valid,
    input  gft_frer_op_t                         side_d_op,
    /* verilator lint_on UNUSEDSIGNAL */
    // Decisions of the frames that cut through
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 dec_valid,
    input  dec_t                                 dec
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned CpuCtx = gft_cpu_ctx(CFG);
  localparam int unsigned RecKW = $clog2(RecPerCtx);
  localparam int unsigned NumRing = RecPerCtx * CpuCtx + FrerRecCpu;
  localparam int unsigned NumRec = NumRing + FrerAsidePerCtx * NumPorts;
  localparam int unsigned CutPlaces = RecPerCtx + FrerAsidePerCtx;
  localparam int unsigned RecIdxW = $clog2(NumRec);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  gft_frer_rec_t records[NumRec];
  logic [FrerCutWaitW-1:0] cut_timer[NumRec];
  logic [NumRec-1:0] end_load;
  logic [FrerCutWaitW-1:0] end_load_wait[NumRec];
  logic [NumRec-1:0] held;
  logic [NumRec-1:0] expiring;

  // Record of the next header, the next end and the last end of each context
  logic [RecKW-1:0] alloc_k[NumCtx];
  logic [RecKW-1:0] end_k[NumCtx];
  logic [RecKW-1:0] done_k[NumCtx];

  // Header lane
  logic [RecW-1:0] h_c_rec;
  logic [RecW-1:0] h_d_rec;
  logic [NumRec-1:0] h_c_key;
  logic [NumRec-1:0] h_d_key;
  logic [NumRec-1:0] h_match;
  logic h_join;
  logic h_leaving;

  // Outcome lane
  logic c_cut_found;
  logic [RecW-1:0] c_cut_rec;
  logic [RecW-1:0] c_rec;
  logic [RecW-1:0] d_rec;
  logic [NumRec-1:0] match;
  logic [NumRec-1:0] leaving;

  // Messages beside the lanes
  logic [NumRec-1:0] side_d_at;
  logic [NumRec-1:0] wait_left;
  logic [RecW-1:0] c_aside[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] c_aside_free;
  logic [RecW-1:0] d_aside_at[FrerAsidePerCtx];
  logic [FrerAsidePerCtx-1:0] d_aside_open;
  gft_frer_rec_t side_self;
  logic [FrerCutWaitW-1:0] side_timer;
  logic side_wait_left;
  logic side_keep;
  logic [RecW-1:0] side_aside;
  logic side_aside_free;
  logic side_set_aside;
  logic side_release;
  logic side_vacate;
  logic [NumRec-1:0] side_match;
  logic side_lose;
  logic [NumRec-1:0] moved_in;
  logic [NumRec-1:0] marked;
  gft_frer_rec_t before_write[NumRec];

  logic [NumRec-1:0] expired;
  logic [RecPerCtx-1:0] dec_cut;
  logic row_write;

  // The CPU context's ring is the last and the shortest
  function automatic int unsigned ring_size(int unsigned ctx);
    return (ctx == CpuCtx) ? FrerRecCpu : RecPerCtx;
  endfunction

  function automatic logic [RecW-1:0] rec_index(int unsigned ctx, logic [RecKW-1:0] k);
    return RecW'(RecPerCtx * ctx + 32'(k));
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
    return (k >= RecPerCtx) ? aside_index(ctx, k - RecPerCtx) :
        rec_index(ctx, RecKW'(k));
  endfunction

  function automatic logic [RecKW-1:0] next_k(int unsigned ctx, logic [RecKW-1:0] k);
    return (32'(k) == ring_size(ctx) - 1) ? '0 : k + 1'b1;
  endfunction

  // Keep a record only where its select is set, so that selects of one-hot
  // conditions are ORed together rather than chained by priority
  function automatic gft_frer_rec_t masked(gft_frer_rec_t rec, logic keep);
    return gft_frer_rec_t'(rec & {$bits(gft_frer_rec_t){keep}});
  endfunction

  function automatic gft_frer_rec_t read_rec(gft_frer_rec_t recs[NumRec], logic [RecW-1:0] at);
    gft_frer_rec_t found;
    found = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      found = found | masked(recs[i], RecW'(i) == at);
    end
    return found;
  endfunction

  function automatic gft_frer_rec_t pick_rec(gft_frer_rec_t recs[NumRec], logic [NumRec-1:0] at);
    gft_frer_rec_t found;
    found = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      found = found | masked(recs[i], at[i]);
    end
    return found;
  endfunction

  function automatic logic [FrerCutWaitW-1:0] pick_timer(logic [FrerCutWaitW-1:0] timers[NumRec],
                                                         logic [NumRec-1:0] at);
    logic [FrerCutWaitW-1:0] found;
    found = '0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      found = found | (timers[i] & {FrerCutWaitW{at[i]}});
    end
    return found;
  endfunction

  // A commit names its frame by slot, number and stream within its context
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic names_frame(cut_t msg, gft_frer_rec_t rec);
    return (msg.slot == rec.slot) && (msg.seq == rec.seq) && (msg.stream == rec.stream);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tell whether at least one, two or three bits are set, by a tree of
  // pairs. Each node carries the three answers rather than a sum, so a level
  // costs one gate and the tree stays shallow over every record.
  function automatic logic [2:0] count_to_three(logic [NumRec-1:0] bits);
    logic [2:0] at_least[NumRec];
    for (int unsigned i = 0; i < NumRec; i++) at_least[i] = {2'b00, bits[i]};
    for (int unsigned step = 1; step < NumRec; step = 2 * step) begin
      for (int unsigned j = 0; j + step < NumRec; j = j + 2 * step) begin
        logic [2:0] left;
        logic [2:0] right;
        left = at_least[j];
        right = at_least[j+step];
        at_least[j] = {left[2] || right[2] || (left[1] && right[0]) || (left[0] && right[1]),
                       left[1] || right[1] || (left[0] && right[0]),
                       left[0] || right[0]};
      end
    end
    return at_least[0];
  endfunction

  // Name the lowest bit set, 0 when none is, by a tree of pairs rather than
  // a chain of priority over every record
  function automatic logic [RecW-1:0] lowest_set(logic [NumRec-1:0] bits);
    logic [NumRec-1:0] any;
    logic [RecW-1:0] at[NumRec];
    for (int unsigned i = 0; i < NumRec; i++) begin
      any[i] = bits[i];
      at[i] = bits[i] ? RecW'(i) : '0;
    end
    for (int unsigned step = 1; step < NumRec; step = 2 * step) begin
      for (int unsigned j = 0; j + step < NumRec; j = j + 2 * step) begin
        at[j] = at[j] | (at[j+step] & {RecW{!any[j]}});
        any[j] = any[j] || any[j+step];
      end
    end
    return at[0];
  endfunction

  // Context of each record, fixed by its index
  function automatic int unsigned rec_ctx(int unsigned i);
    return (i < NumRing) ? i / RecPerCtx : (i - NumRing) / FrerAsidePerCtx;
  endfunction

  // Name each context's next end and last end
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      gft_frer_rec_t next_end;
      gft_frer_rec_t last_end;
      /* verilator lint_on UNUSEDSIGNAL */
      next_end = '0;
      last_end = '0;
      for (int unsigned k = 0; k < ring_size(i); k++) begin
        next_end = next_end | masked(records[RecIdxW'(rec_index(i, RecKW'(k)))],
                                     32'(end_k[i]) == k);
        last_end = last_end | masked(records[RecIdxW'(rec_index(i, RecKW'(k)))],
                                     32'(done_k[i]) == k);
      end
      end_hold[i] = next_end.valid && (next_end.role == FrerParked) && (next_end.state != RecLost);
      end_discarded[i] = next_end.role == FrerDiscarded;
      end_rec[i] = rec_index(i, end_k[i]);
      done_rec[i] = rec_index(i, done_k[i]);
      done_committed[i] = last_end.committed || last_end.stale;
      end_frame[i] = '0;
      end_frame[i].ctx = CtxW'(i);
      end_frame[i].slot = next_end.slot;
      end_frame[i].seq = next_end.seq;
      end_frame[i].stream = next_end.stream;
      done_frame[i] = '0;
      done_frame[i].ctx = CtxW'(i);
      done_frame[i].slot = last_end.slot;
      done_frame[i].seq = last_end.seq;
      done_frame[i].stream = last_end.stream;
    end
  end

  // Find the record a cut-through commit names, in the ring or aside
  logic [CutPlaces-1:0] cut_places;

  always_comb begin
    cut_places = '0;
    cut_rec = '0;
    for (int k = CutPlaces - 1; k >= 0; k--) begin
      gft_frer_rec_t place;
      place = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if ((32'(k) < ring_size(c)) || ((32'(k) >= RecPerCtx) && has_places(c))) begin
          place = place | masked(records[RecIdxW'(cut_index(c, 32'(k)))], 32'(cut_msg.ctx) == c);
        end
      end
      cut_places[k] = place.valid && place.cut && (place.role == FrerAccepted) &&
          names_frame(cut_msg, place) && !place.committed && !place.stale &&
          (place.state != RecLost);
      if (cut_places[k]) cut_rec = cut_index(32'(cut_msg.ctx), 32'(k));
    end
    cut_hit = (cut_places != '0);
  end

  // Hold the release of a record while a commit of its own frame is still
  // to come, and skip one whose release is already on its way
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      held[i] = 1'b0;
      if (rec_ctx(i) < NumPorts) begin
        for (int unsigned e = 0; e < FrerCutQueued; e++) begin
          held[i] = held[i] || (cut_queued_valid[rec_ctx(i)][e] &&
                                names_frame(cut_queued[rec_ctx(i)][e], records[i]));
        end
        for (int unsigned l = 0; l < FrerLaneCuts; l++) begin
          held[i] = held[i] || (lane_cut_valid[l] && (32'(lane_cut[l].ctx) == rec_ctx(i)) &&
                                names_frame(lane_cut[l], records[i]));
        end
      end
      expiring[i] =
          (side_b_valid && (side_b_op.kind == OpExpire) && (side_b_op.rec == RecW'(i))) ||
          (side_c_valid && (side_c_op.kind == OpExpire) && (side_c_op.rec == RecW'(i))) ||
          (side_d_valid && (side_d_op.kind == OpExpire) && side_d_at[i]);
    end
  end

  // Release one record a cycle whose wait for a cut-through copy ran out,
  // the lowest first
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      expired[i] = records[i].valid && (records[i].state == RecCut) && (cut_timer[i] == '0) &&
          !held[i] && !expiring[i];
    end
    expire_rec = lowest_set(expired);
    expire_any = (expired != '0);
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
          end_k[i]  <= next_k(i, end_k[i]);
          done_k[i] <= end_k[i];
        end
      end
    end
  end

  // Give a header its context's next record, as it stands after the header
  // now at execute
  always_comb begin
    logic [RecKW-1:0] alloc_at;
    alloc_at = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      alloc_at = alloc_at | (alloc_k[c] & {RecKW{32'(h_c_op.ctx) == c}});
    end
    if (h_d_valid && h_alloc && (h_d_op.ctx == h_c_op.ctx)) begin
      alloc_at = next_k(32'(h_c_op.ctx), alloc_at);
    end
    h_c_rec = rec_index(32'(h_c_op.ctx), alloc_at);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_d_rec <= '0;
    end else begin
      h_d_rec <= h_c_rec;
    end
  end

  // Look up the record of a commit again by its stream, since a message
  // beside the lanes can have moved it aside after the issue stage
  always_comb begin
    c_cut_found = 1'b0;
    c_cut_rec = c_op.rec;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      gft_frer_rec_t place;
      place = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if ((k < ring_size(c)) || ((k >= RecPerCtx) && has_places(c))) begin
          place = place | masked(records[RecIdxW'(cut_index(c, k))], 32'(c_op.ctx) == c);
        end
      end
      if (!c_cut_found && place.valid && place.cut && (place.role == FrerAccepted) &&
          !place.stale && (place.stream == c_op.stream) && (place.seq == c_op.seq) &&
          (place.slot == c_op.slot)) begin
        c_cut_found = 1'b1;
        c_cut_rec = cut_index(32'(c_op.ctx), k);
      end
    end
    c_rec = ((c_op.kind == OpCut) && c_op.flag) ? c_cut_rec : c_op.rec;
  end

  // Find the free places aside of the next message beside the lanes
  always_comb begin
    for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
      c_aside[j] = aside_index(32'(side_c_op.ctx), j);
      c_aside_free[j] = 1'b0;
      for (int unsigned c = 0; c < NumPorts; c++) begin
        c_aside_free[j] = c_aside_free[j] ||
            ((32'(side_c_op.ctx) == c) && !records[RecIdxW'(aside_index(c, j))].valid);
      end
    end
  end

  // Decode the record of the next message beside the lanes a stage ahead,
  // so that each record holds its own select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_d_at <= '0;
    end else begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        side_d_at[i] <= (side_c_op.rec == RecW'(i));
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
      if ((c_op.kind == OpCut) && c_op.flag && side_set_aside && (side_d_op.rec == c_cut_rec)) begin
        d_rec <= side_aside;
      end else begin
        d_rec <= c_rec;
      end
      for (int unsigned j = 0; j < FrerAsidePerCtx; j++) begin
        d_aside_at[j] <= c_aside[j];
        d_aside_open[j] <= c_aside_free[j] && !(side_set_aside && (side_aside == c_aside[j]));
      end
    end
  end

  // Apply a message beside the lanes. A frame that ended bad at ingress is
  // released at once, because every cut-through copy of it is stomped. A
  // stored frame that failed otherwise, or whose copies were all refused,
  // waits for its cut-through copies in a free place aside, so that its
  // place in the ring serves the next headers.
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      wait_left[i] = (cut_timer[i] != '0) || held[i];
    end
    side_self = pick_rec(records, side_d_at);
    side_timer = pick_timer(cut_timer, side_d_at);
    side_wait_left = (wait_left & side_d_at) != '0;
    side_keep = (((side_d_op.kind == OpEnd) && !side_d_op.ended_bad) ||
                 (side_d_op.kind == OpDone)) &&
        side_self.cut && (side_self.role == FrerAccepted) && !side_self.committed &&
        !side_self.stale &&
        (side_self.state == ((side_d_op.kind == OpEnd) ? RecWait : RecPassed)) &&
        side_wait_left;
    side_aside = d_aside_at[0];
    side_aside_free = 1'b0;
    for (int j = FrerAsidePerCtx - 1; j >= 0; j--) begin
      if (d_aside_open[j]) begin
        side_aside = d_aside_at[j];
        side_aside_free = 1'b1;
      end
    end
    side_set_aside = side_d_valid && side_keep && side_aside_free;
    side_release = side_d_valid && side_self.valid && !side_keep &&
        ((side_d_op.kind != OpExpire) || (side_self.state == RecCut));
    side_vacate = side_release || side_set_aside;
    for (int unsigned i = 0; i < NumRec; i++) begin
      side_match[i] = side_release && (side_self.role == FrerAccepted) && records[i].valid &&
          (records[i].role != FrerDiscarded) && !side_d_at[i] &&
          (records[i].stale == side_self.stale) && !records[i].orphan && !side_self.orphan &&
          (records[i].stream == side_self.stream) && (records[i].seq == side_self.seq);
    end
  end

  // A stale copy that passed and was admitted has left the switch, though
  // its done message commits nothing, so its partner loses the number
  assign side_lose = (side_d_op.kind == OpDone) && side_d_op.flag &&
      (side_self.state == RecPassed);

  // Compare the next header's stream and number with every record a stage
  // ahead, as the records will stand when it executes. Only a header and a
  // move aside write a record's stream and number, and this cycle's header
  // wins over the move, as in the update below.
  always_comb begin
    logic [NumRec-1:0] key_now;
    logic header_key;
    logic moved_key;
    header_key = (h_d_op.req.stream == h_c_op.req.stream) && (h_d_op.req.seq == h_c_op.req.seq);
    moved_key = 1'b0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      key_now[i] = (records[i].stream == h_c_op.req.stream) && (records[i].seq == h_c_op.req.seq);
      moved_key = moved_key || (key_now[i] && side_d_at[i]);
    end
    for (int unsigned i = 0; i < NumRec; i++) begin
      h_c_key[i] = key_now[i];
      if (side_set_aside && (RecW'(i) == side_aside)) h_c_key[i] = moved_key;
      if ((RecW'(i) == h_d_rec) && h_d_valid && h_alloc) h_c_key[i] = header_key;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_d_key <= '0;
    end else begin
      h_d_key <= h_c_key;
    end
  end

  // Judge a header against the records as they stand after the messages
  // beside the lanes of its cycle. A record moved aside still counts. The
  // record released beside the lanes is taken off the counts at the end,
  // so that its late release does not lead the whole search.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    gft_frer_rec_t own;
    logic [2:0] lost_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumRec-1:0] lost;
    logic [2:0] match_count;
    logic released;
    logic released_lost;
    logic side_on_header;
    own = read_rec(records, h_d_rec);
    side_on_header = 1'b0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      side_on_header = side_on_header || (side_d_at[i] && (RecW'(i) == h_d_rec));
    end
    h_busy = own.valid && !(side_vacate && side_on_header);
    released = 1'b0;
    released_lost = 1'b0;
    for (int unsigned i = 0; i < NumRec; i++) begin
      h_match[i] = records[i].valid && (records[i].role != FrerDiscarded) && !records[i].stale &&
          h_d_key[i];
      lost[i] = h_match[i] && (records[i].state == RecLost);
      released = released || (h_match[i] && side_d_at[i]);
      released_lost = released_lost || (lost[i] && side_d_at[i]);
    end
    match_count = count_to_three(h_match);
    lost_count = count_to_three(lost);
    if (side_release && released) begin
      h_match_any = match_count[1];
      h_match_multi = match_count[2];
    end else begin
      h_match_any = match_count[0];
      h_match_multi = match_count[1];
    end
    h_partner_lost = (side_release && released_lost) ? lost_count[1] : lost_count[0];
  end

  // Read the outcome lane's own record
  assign self_rec = read_rec(records, d_rec);

  assign row_write = d_valid && (d_op.kind == OpTable) && d_op.tbl_write && !d_op.tbl_counter &&
      !d_op.tbl_err;

  assign cut_live = (d_op.kind == OpCut) && d_op.flag && d_op.has_row && self_rec.valid &&
      (self_rec.stream == d_op.stream) && (self_rec.seq == d_op.seq) &&
      (self_rec.role == FrerAccepted) && (self_rec.state != RecLost) && !self_rec.committed &&
      !self_rec.stale;

  // Find the partners of the outcome lane's operation, including the
  // record that this cycle's header makes, which comes first. A record
  // released beside the lanes in this cycle is gone by then.
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      match[i] = records[i].valid && (records[i].role != FrerDiscarded) &&
          (records[i].stream == d_op.stream) && (records[i].seq == d_op.seq) &&
          (records[i].stale == self_rec.stale) && !records[i].orphan && !self_rec.orphan &&
          (RecW'(i) != d_rec) &&
          !(side_release && side_d_at[i]);
    end
    h_join = h_d_valid && h_alloc && (h_alloc_role != FrerDiscarded) && !self_rec.stale &&
        (h_d_op.req.stream == d_op.stream) && (h_d_op.req.seq == d_op.seq);
  end

  // Find the records a row write marks, as they stand after the message
  // beside the lanes and the header of its cycle
  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      logic header;
      header = (RecW'(i) == h_d_rec) && h_d_valid && h_alloc;
      moved_in[i] = side_set_aside && (RecW'(i) == side_aside);
      before_write[i] = moved_in[i] ? side_self : records[i];
      if (side_match[i]) before_write[i].role = FrerAccepted;
      if (header) begin
        before_write[i] = '0;
        marked[i] = row_write && (h_d_op.req.stream == d_op.stream);
      end else begin
        marked[i] = row_write && (records[i].valid || moved_in[i]) &&
            (before_write[i].stream == d_op.stream);
      end
    end
  end

  // Mark the records of frames that cut through
  always_comb begin
    for (int unsigned k = 0; k < RecPerCtx; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      gft_frer_rec_t ring;
      /* verilator lint_on UNUSEDSIGNAL */
      ring = '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (k < ring_size(c)) begin
          ring = ring | masked(records[RecIdxW'(rec_index(c, RecKW'(k)))], 32'(dec.ctx) == c);
        end
      end
      dec_cut[k] = dec_valid && (32'(dec.ctx) < NumCtx) && (dec.frer_role == FrerAccepted) &&
          (dec.ct_mask != '0) && ring.valid && (ring.role == FrerAccepted) &&
          (ring.state == RecWait) && (ring.slot == dec.slot) && (ring.seq == dec.seq) &&
          (ring.stream == dec.stream);
    end
  end

  // Find the pending numbers that a commit counts lost
  always_comb begin
    logic [SeqW-1:0] header_offset;
    for (int unsigned i = 0; i < NumRec; i++) begin
      logic [SeqW-1:0] offset;
      offset = records[i].seq - d_leave_first;
      leaving[i] = d_leave_valid && records[i].valid && (records[i].stream == d_op.stream) &&
          (offset < d_leave_span);
    end
    header_offset = h_d_op.req.seq - d_leave_first;
    h_leaving = d_leave_valid && h_d_valid && h_alloc && (h_d_op.req.stream == d_op.stream) &&
        (header_offset < d_leave_span);
  end

  // Update the records in the order of a cycle: the message beside the
  // lanes, the header, then the outcome lane. Later assignments win.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        records[i] <= '0;
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        alloc_k[c] <= '0;
      end
    end else begin
      if (h_d_valid && h_alloc) begin
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (32'(h_d_op.ctx) == c) alloc_k[c] <= next_k(c, alloc_k[c]);
        end
      end

      for (int unsigned i = 0; i < NumRec; i++) begin
        logic own;
        logic header;
        own = (RecW'(i) == d_rec);
        header = (RecW'(i) == h_d_rec) && h_d_valid && h_alloc;

        // Message beside the lanes
        if (side_d_valid && side_d_at[i]) begin
          if (side_vacate) records[i].valid <= 1'b0;
          if (side_keep && !side_aside_free) records[i].state <= RecCut;
        end
        if (side_set_aside && (RecW'(i) == side_aside)) begin
          records[i] <= side_self;
          records[i].state <= RecCut;
        end
        if (side_match[i]) begin
          records[i].role <= FrerAccepted;
          if (side_lose) records[i].state <= RecLost;
        end

        // Header
        if (header) begin
          records[i].valid <= 1'b1;
          records[i].stale <= 1'b0;
          records[i].orphan <= 1'b0;
          records[i].stream <= h_d_op.req.stream;
          records[i].seq <= h_d_op.req.seq;
          records[i].slot <= h_d_op.req.slot;
          records[i].role <= h_alloc_role;
          records[i].state <= RecWait;
          records[i].cut <= 1'b0;
          records[i].committed <= 1'b0;
          records[i].lost_counted <= 1'b0;
          records[i].rogue <= h_alloc_rogue;
        end

        // Outcome lane
        if (d_valid) begin
          case (d_op.kind)
            OpEnd: begin
              if (self_rec.role == FrerDiscarded) begin
                if (own) records[i].valid <= 1'b0;
              end else if (d_pass) begin
                if (own) records[i].state <= RecPassed;
              end else begin
                if (own) records[i].valid <= 1'b0;
                if ((match[i] || (header && h_join)) && (self_rec.role == FrerAccepted)) begin
                  records[i].role <= FrerAccepted;
                end
              end
            end
            // A done message in the lane says a copy was admitted, so the
            // partners lose the number also when the record went stale on
            // the way and commits nothing
            OpDone: begin
              if (own) records[i].valid <= 1'b0;
              if (match[i] || (header && h_join)) begin
                records[i].role  <= FrerAccepted;
                records[i].state <= RecLost;
              end
            end
            // A good cut-through copy commits at once and makes its partners
            // lost
            OpCut: begin
              if (cut_live) begin
                if (own) begin
                  records[i].committed <= 1'b1;
                  if (self_rec.state == RecCut) records[i].valid <= 1'b0;
                end
                if (match[i] || (header && h_join)) begin
                  records[i].role  <= FrerAccepted;
                  records[i].state <= RecLost;
                end
              end
            end
            default: ;
          endcase
        end

        if (leaving[i] || (header && h_leaving)) records[i].lost_counted <= 1'b1;

        // Mark the records of a rewritten row, the header of this cycle and a
        // record moved aside in it too. A record stale before is orphaned,
        // and a parked one then loses its number, since no outcome of its
        // accepted copy reaches it any more.
        if (marked[i]) begin
          records[i].stale <= 1'b1;
          if (before_write[i].stale) begin
            records[i].orphan <= 1'b1;
            if (before_write[i].role == FrerParked) records[i].state <= RecLost;
          end
        end
      end

      for (int unsigned c = 0; c < NumCtx; c++) begin
        for (int unsigned k = 0; k < ring_size(c); k++) begin
          if ((32'(dec.ctx) == c) && dec_cut[k]) begin
            records[RecIdxW'(rec_index(c, RecKW'(k)))].cut <= 1'b1;
          end
        end
      end
    end
  end

  // Start each express ring record's wait when its end is taken, from the
  // cycles the end message says have gone since the frame's last word
  always_comb begin
    end_load = '0;
    for (int unsigned i = 0; i < NumRec; i++) end_load_wait[i] = '0;
    for (int unsigned c = 0; c < NumPorts; c++) begin
      for (int unsigned k = 0; k < RecPerCtx; k++) begin
        end_load[RecIdxW'(rec_index(c, RecKW'(k)))] = end_take[c] && (32'(end_k[c]) == k);
        end_load_wait[RecIdxW'(rec_index(c, RecKW'(k)))] = end_wait[c];
      end
    end
  end

  // Count the wait down, and carry it with a record moved aside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        cut_timer[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumRec; i++) begin
        if (side_set_aside && (side_aside == RecW'(i))) begin
          cut_timer[i] <= (side_timer != '0) ? side_timer - 1'b1 : '0;
        end else if (end_load[i] && (records[i].state != RecCut)) begin
          cut_timer[i] <= end_load_wait[i];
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
  assert property (@(posedge clk) disable iff (!rst_n) h_d_valid |->
      h_d_rec == rec_index(32'(h_d_op.ctx), alloc_k[CtxIdxW'(h_d_op.ctx)]))
  else $error("gft_frer_records: header of context %0d given record %0d", h_d_op.ctx, h_d_rec);

  for (genvar j = 0; j < FrerAsidePerCtx; j++) begin : g_aside
    aside_open_is_free :
    assert property (@(posedge clk) disable iff (!rst_n) side_d_valid && d_aside_open[j] |->
        !records[RecIdxW'(d_aside_at[j])].valid &&
        (d_aside_at[j] == aside_index(32'(side_d_op.ctx), j)))
    else $error("gft_frer_records: place aside %0d of context %0d taken as free", j,
                side_d_op.ctx);
  end

  // The select decoded a stage ahead names the message's own record
  side_select :
  assert property (@(posedge clk) disable iff (!rst_n) side_d_valid |->
      (side_d_at == (NumRec'(1) << side_d_op.rec)))
  else $error("gft_frer_records: message beside the lanes on record %0d selects another",
              side_d_op.rec);

  // Streams and numbers compared a stage ahead agree with the records
  logic [NumRec-1:0] header_key_agrees;

  always_comb begin
    for (int unsigned i = 0; i < NumRec; i++) begin
      header_key_agrees[i] = !records[i].valid || (h_d_key[i] ==
          ((records[i].stream == h_d_op.req.stream) && (records[i].seq == h_d_op.req.seq)));
    end
  end

  header_keys :
  assert property (@(posedge clk) disable iff (!rst_n) h_d_valid |-> &header_key_agrees)
  else $error("gft_frer_records: header of stream %0d number %0d compared with stale records",
              h_d_op.req.stream, h_d_op.req.seq);

  // A commit names at most one frame
  cut_names_one :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid |-> $onehot0(cut_places))
  else $error("gft_frer_records: commit of context %0d slot %0d number %0d stream %0d %s",
              cut_msg.ctx, cut_msg.slot, cut_msg.seq, cut_msg.stream, "names two records");

  // The waits of one context run out at least 41.92 cycles apart, and one
  // release is taken a cycle, so a release waits at most
  // floor(N / (1 - N / 41.92)) cycles behind those of other contexts
  localparam int unsigned ExpireWaitBound = (NumPorts * 4192) / (4192 - 100 * NumPorts);

  for (genvar i = 0; i < NumRec; i++) begin : g_expiries
    int unsigned expire_wait;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expire_wait <= 0;
      end else begin
        expire_wait <= (expired[i] && (expire_rec != RecW'(i))) ? expire_wait + 1 : 0;
      end
    end

    expire_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(expire_wait) <= ExpireWaitBound)
    else $error("gft_frer_records: release of record %0d waits %0d cycles after its wait ran out",
                i, expire_wait);
  end

  // A record released at its end or done message because its wait for a
  // commit has already run out
  released_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      side_d_valid && (side_d_op.kind inside {OpEnd, OpDone}) && side_self.cut &&
      (side_self.role == FrerAccepted) && !side_self.committed && !side_wait_left);

  // Only frames that end good wait, their last words are at least 41.92
  // cycles apart, and every kept record is gone 220 cycles after its last
  // word, so a free place is always found
  aside_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) side_d_valid && side_keep |->
      side_aside_free)
  else $error("gft_frer_records: seventh record of context %0d waits for a cut-through copy",
              side_d_op.ctx);

  // The last free place aside of a context taken
  aside_last :
  cover property (@(posedge clk) disable iff (!rst_n) side_set_aside && $onehot(d_aside_open));

  // A header takes a record that a message beside the lanes frees in its cycle
  header_after_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      h_d_valid && h_alloc && side_vacate && (side_d_op.rec == h_d_rec));

  // A header parked against a copy that the outcome lane commits in its cycle
  header_meets_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      h_join && d_valid && ((d_op.kind == OpDone) || cut_live));

  // A number has at most one partner copy pending
  one_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpEnd || d_op.kind == OpDone) && (self_rec.role != FrerDiscarded)
      |-> ($countones(match) + 32'(h_join)) <= 1)
  else $error("gft_frer_records: record %0d has two partner records", d_rec);

  // The lanes and the messages beside them never name one record at once
  lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_d_valid && d_valid && (d_op.kind inside {OpEnd, OpDone, OpCut}) |->
      (side_d_op.rec != d_rec))
  else $error("gft_frer_records: record %0d named beside and in the outcome lane", d_rec);

  // Ends come in header order, so the next record is the frame's own
  for (genvar i = 0; i < NumCtx; i++) begin : g_ends
    end_names_its_record :
    assert property (@(posedge clk) disable iff (!rst_n) end_take[i] |->
        records[RecIdxW'(end_rec[i])].valid && (records[RecIdxW'(end_rec[i])].slot == end_slot[i]))
    else $error("gft_frer_records: end message of context %0d does not match its next record", i);
  end

  // Remember the frames released when their wait ran out. Frames of two
  // streams can share a context, slot and number, so all three are kept.
  logic [NumRec-1:0] expired_once;
  gft_frer_rec_t expired_frame[NumRec];
  logic late_cut;
  logic d_late_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_once <= '0;
    end else begin
      if (h_d_valid && h_alloc) begin
        expired_once[RecIdxW'(h_d_rec)] <= 1'b0;
      end
      if (side_release && (side_d_op.kind == OpExpire)) begin
        expired_once[RecIdxW'(side_d_op.rec)] <= 1'b1;
        expired_frame[RecIdxW'(side_d_op.rec)] <= side_self;
      end
    end
  end

  always_comb begin
    late_cut = 1'b0;
    d_late_cut = 1'b0;
    for (int unsigned k = 0; k < CutPlaces; k++) begin
      if ((k < RecPerCtx || has_places(32'(cut_msg.ctx))) &&
          expired_once[RecIdxW'(cut_index(32'(cut_msg.ctx), k))] &&
          names_frame(cut_msg, expired_frame[RecIdxW'(cut_index(32'(cut_msg.ctx), k))]))
        late_cut = 1'b1;
      if ((k < RecPerCtx || has_places(32'(d_op.ctx))) &&
          expired_once[RecIdxW'(cut_index(32'(d_op.ctx), k))] &&
          (expired_frame[RecIdxW'(cut_index(32'(d_op.ctx), k))].seq == d_op.seq) &&
          (expired_frame[RecIdxW'(cut_index(32'(d_op.ctx), k))].stream == d_op.stream) &&
          (expired_frame[RecIdxW'(cut_index(32'(d_op.ctx), k))].slot == d_op.slot))
        d_late_cut = 1'b1;
    end
  end

  cut_within_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid && !cut_hit |-> !late_cut)
  else $error("gft_frer_records: cut-through copy of number %0d came after its wait ran out",
              cut_msg.seq);

  // Check again at execute, for a commit issued while its record's expiry
  // was still on its way
  cut_within_wait_execute :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && (d_op.kind == OpCut) && d_op.flag && d_op.has_row && !cut_live |-> !d_late_cut)
  else $error("gft_frer_records: cut-through copy of number %0d met its record's expiry", d_op.seq);
`endif

endmodule
