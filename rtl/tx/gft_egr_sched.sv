// Egress scheduler with length-aware guard band

module gft_egr_sched
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Port = 0,
    // One wheel turn for the first beat, then the fixed path through the
    // reader, editor and MAC up to the Start word
    parameter int unsigned PickToWireCycles = gft_wheel_slots(CFG) + 14,
    // The same path for a head whose row and first beat were read ahead.
    // A first beat under 32 bytes leaves the editor waiting for the second
    // one on the wheel, so such builds keep the full delay.
    parameter int unsigned AheadToWireCycles = (gft_beat_bits(CFG) >= 256) ? 14 : PickToWireCycles,
    parameter int unsigned PickLeadCycles = 24,
    parameter int unsigned HeadCycles = 3,
    parameter type qhead_t = gft_qhead_t,
    parameter type gate_t = gft_gate_status_t,
    parameter type pick_t = gft_pick_t,
    parameter type ct_sched_t = gft_ct_sched_t,
    parameter type ct_claim_t = gft_ct_claim_t,
    parameter type resend_t = gft_resend_t,
    localparam int unsigned NumClasses = CFG.num_classes
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  qhead_t                     qhead          [NumClasses],
    input  gate_t                      gate,
    input  gft_now_t                   now,
    input  gft_step_t                  step,
    input  gft_port_cfg_t              port_cfg,
    input  logic                       tx_start,
    input  logic                       tx_withheld,
    input  logic                       tx_free_valid,
    input  logic          [      31:0] tx_free_ns,
    input  logic                       pre_active,
    input  logic          [      31:0] pre_frag_end_ns,
    input  logic          [      31:0] pre_fin_ns,
    input  logic                       resend_valid,
    output logic                       resend_ready,
    input  resend_t                    resend,
    output logic                       deq_valid,
    output logic          [ClassW-1:0] deq_tc,
    output logic                       pick_valid,
    input  logic                       pick_ready,
    output pick_t                      pick,
    output logic                       ahead_valid,
    output logic          [ CellW-1:0] ahead_frame,
    input  logic                       ahead_ready,
    output logic                       pre_pick_valid,
    input  logic                       pre_pick_ready,
    output pick_t                      pre_pick,
    output logic          [       1:0] abort,
    output logic                       withhold,
    output logic          [      31:0] pre_until_ns,
    output logic                       step_ready,
    output ct_sched_t                  ct_state,
    input  logic                       ct_hold,
    input  logic                       ct_claim_valid,
    input  ct_claim_t                  ct_claim,
    input  logic                       ct_release
);

  localparam bit IsCpu = (Port == CFG.num_ports);
  localparam bit MergeCapable = !IsCpu && CFG.merge_mask[Port%MaxPorts];

  // Wire bytes of a frame besides its stored length
  localparam int unsigned PreambleBytes = 8;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned MaxEditBytes = 10;
  localparam int unsigned MaxGapBytes = 15;
  localparam int unsigned ShaperExtraBytes = PreambleBytes + 12;
  localparam int unsigned MinEditedBytes = MinFrameBytes - FcsBytes;
  localparam int unsigned ChargeW = 12;

  // One extra cycle covers the eligibility register ahead of the pick
  localparam logic [31:0] PickToWireNs = 32'(((PickToWireCycles + 1) * 25 + 1) / 2);
  localparam logic [31:0] AheadToWireNs = 32'(((AheadToWireCycles + 1) * 25 + 1) / 2);
  localparam logic [31:0] WindowNs = 32'(((PickToWireCycles + PickLeadCycles) * 25 + 1) / 2);
  localparam logic [31:0] MarginNs = 32'd25;
  localparam logic [31:0] SlotSlackNs = 32'd64;
  localparam logic [31:0] GapNs = 32'(MaxGapBytes * 8) + SlotSlackNs;
  // A resumed preemptable frame pays a continuation's Start, preamble,
  // count byte, check value and gap
  localparam logic [31:0] ResumeNs = 32'((PreambleBytes + 1 + FcsBytes + MaxGapBytes) * 8) + SlotSlackNs;
  // End an express frame this far ahead of its close, which covers the
  // abort register, the MAC's word slot and the word on its way out
  localparam logic [31:0] AbortLeadNs = 32'd200;
  // The MAC takes the hand-back one cycle after it is registered here, and
  // the Start leaves one cycle later
  localparam logic [31:0] StartLeadNs = 32'd25;
  // The reader ends a handed-back frame within a few words, and the MAC
  // drops the words already past the reader at one a cycle. The line is
  // taken as busy for this long after the hand-back, the MAC's free time
  // slack included.
  localparam int unsigned DropCycles = 26;
  localparam logic [31:0] DropNs = 32'((DropCycles * 25 + 1) / 2) + 32'd64;
  localparam int unsigned HoldW = $clog2(HeadCycles + 2);
  localparam int unsigned MaxPending = 3;
  localparam int unsigned PendW = 2;
  localparam int unsigned MaxPrePending = 2;
  localparam logic [31:0] LongestSpanNs =
      32'((MaxFrameBytes + MaxEditBytes + PreambleBytes + MaxGapBytes) * 8) + SlotSlackNs;
  localparam int unsigned IndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned GateIdxW = $clog2(MaxGates);

  logic soft_reset;
  logic [31:0] now_ns;
  logic [31:0] shift_ns;
  logic [HoldW-1:0] hold;

  // Line state, registered at the input
  logic free_valid_q;
  logic [31:0] free_ns_q;
  logic pre_active_q;
  logic [31:0] pre_gap_q;
  logic [31:0] pre_fin_q;

  // Express chain of picks that have not started
  logic [31:0] proj_free;
  logic [31:0] proj_pair[2];
  logic [31:0] proj_line;
  logic [31:0] proj_tails;
  logic [31:0] proj_line_next;
  logic [PendW-1:0] pend_count;
  logic [31:0] pend_start[MaxPending];
  logic [31:0] pend_span[MaxPending];
  logic [31:0] pend_tail[MaxPending];
  logic [31:0] pend_total;
  logic [31:0] pend_wire[MaxPending];
  logic [ClassW-1:0] pend_tc[MaxPending];
  logic [31:0] cur_end;
  logic pend_pop;
  logic pend_overdue;
  logic [31:0] pick_first;
  logic [31:0] pick_tail;

  // Preemptable context
  logic pre_on;
  logic [NumClasses-1:0] express_classes;
  logic [31:0] pre_end;
  logic [31:0] pre_first_q;
  logic [ClassW-1:0] pre_tc[MaxPrePending];
  logic [1:0] pre_count;
  logic pre_done;
  logic pre_slot;
  logic pre_aborted;

  // Ranked classes
  logic [NumClasses-1:0] elig_x_q;
  logic [NumClasses-1:0] elig_p_q;
  logic [31:0] span_q[NumClasses];
  logic [31:0] wire_q[NumClasses];
  logic [ChargeW-1:0] charge_q[NumClasses];
  gft_qentry_t head_q[NumClasses];
  logic [NumClasses-1:0] from_held_q;
  logic [NumClasses-1:0] held_slot_q;
  logic window_x_q;
  logic window_p_q;
  logic [31:0] ahead_first_q;
  logic [NumClasses-1:0] ahead_q;
  logic [ClassW-1:0] ahead_tc;
  logic [IndexW-1:0] winner_x;
  logic [IndexW-1:0] winner_p;
  logic take_x;
  logic take_p;

  // Shaper
  logic [NumClasses-1:0] credit_ok;
  logic [NumClasses-1:0] waiting;
  logic [NumClasses-1:0] charge_valid;
  logic [ChargeW-1:0] charge_bytes[NumClasses];
  logic [NumClasses-1:0] gate_open;
  logic [HoldW:0] recent[NumClasses];
  gft_cbs_slope_t slope;

  // Frame on the wire of the express context
  logic cur_armed;
  logic [ClassW-1:0] cur_tc;
  logic [31:0] cur_fin;
  logic abort_x;
  logic abort_p;

  // Express context claimed by a cut-through copy
  logic [31:0] ct_end;
  logic [31:0] ct_start;
  logic ct_due;
  logic [PendW-1:0] ct_ahead;
  logic ct_copy_start;
  logic [31:0] first_x_q;

  // Resends held ahead of their class queues, slot 0 from the express
  // context and slot 1 from the preemptable one
  logic [1:0] held_valid;
  gft_pick_t held_pick[2];
  logic [LenW:0] held_edit[2];
  logic [NumClasses-1:0] held_classes;
  logic resend_take;
  logic resend_take_q;
  logic [1:0] held_clear;
  logic release_x;
  logic release_p;

  assign soft_reset = port_cfg.soft_reset && !IsCpu;
  assign now_ns = now.lin[31:0];
  assign shift_ns = step.apply ? step.delta_ns[31:0] : '0;
  assign pre_on = MergeCapable && port_cfg.preempt_en;

  // Compare linear times by signed difference
  function automatic logic [31:0] later(logic [31:0] a, logic [31:0] b);
    return ($signed(a - b) > 0) ? a : b;
  endfunction

  function automatic logic precedes(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  // The later of two times moved by the step, with the two adds beside the
  // compare rather than behind the select
  function automatic logic [31:0] later_moved(logic [31:0] a, logic [31:0] b, logic [31:0] shift);
    logic [31:0] a_moved;
    logic [31:0] b_moved;
    a_moved = a + shift;
    b_moved = b + shift;
    return ($signed(a - b) > 0) ? a_moved : b_moved;
  endfunction

  // The latest of three times moved by the step, from three compares side
  // by side
  function automatic logic [31:0] latest_moved(logic [31:0] a, logic [31:0] b, logic [31:0] c,
                                               logic [31:0] shift);
    logic a_b;
    logic a_c;
    logic b_c;
    a_b = $signed(a - b) > 0;
    a_c = $signed(a - c) > 0;
    b_c = $signed(b - c) > 0;
    if (a_b && a_c) return a + shift;
    else if (!a_b && b_c) return b + shift;
    else return c + shift;
  endfunction

  // A frame of wire time plus margin span fits in front of a close when it
  // starts at from, in one three-input sum
  function automatic logic ends_by(logic [31:0] close_ns, logic [31:0] from, logic [31:0] span);
    return $signed(close_ns - from - span) >= 0;
  endfunction

  // A gate that is shut, or that closes before a frame's last byte and
  // within the abort lead, ends that frame early
  function automatic logic closes_first(logic is_open, logic [31:0] close_ns, logic [31:0] fin,
                                        logic [31:0] lead_end);
    return !is_open || (precedes(close_ns, fin) && precedes(close_ns, lead_end));
  endfunction

  always_comb begin
    express_classes = '1;
    if (pre_on) begin
      express_classes = port_cfg.express_mask[NumClasses-1:0];
    end
  end

  // Register the MAC's figures, which come straight from its encoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_ns_q <= '0;
      pre_active_q <= 1'b0;
      pre_gap_q <= '0;
      pre_fin_q <= '0;
    end else begin
      free_valid_q <= tx_free_valid;
      free_ns_q <= tx_free_ns + shift_ns;
      pre_active_q <= pre_active && MergeCapable;
      pre_gap_q <= pre_frag_end_ns + GapNs + shift_ns;
      pre_fin_q <= pre_fin_ns + shift_ns;
    end
  end

  // Rank the classes of both contexts one cycle ahead of the pick. A frame
  // fits when it ends by its close from each of the times whose latest is
  // its first byte, so every check is one sum and the latest itself is only
  // registered for the pick.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] pre_line;
    logic [31:0] reach;
    logic [31:0] reach_ahead;
    logic use_ahead;
    logic [LenW:0] edited;
    logic [31:0] wire_ns;
    logic [31:0] fit_ns;
    logic fits_line_x;
    logic fits_reach;
    logic fits_reach_ahead;
    logic fits_proj;
    logic fits_pre_end;
    logic fits_x;
    logic fits_p;
    logic ready;
    logic use_held;
    logic held_slot;
    if (!rst_n) begin
      elig_x_q <= '0;
      elig_p_q <= '0;
      window_x_q <= 1'b0;
      window_p_q <= 1'b0;
      first_x_q <= '0;
      ahead_first_q <= '0;
      ahead_q <= '0;
      pre_first_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        span_q[c]   <= '0;
        wire_q[c]   <= '0;
        charge_q[c] <= '0;
        head_q[c]   <= '0;
      end
      from_held_q <= '0;
      held_slot_q <= '0;
    end else begin
      // The preemptable line ends with the preemptable fragment, or with the
      // express line when none is on the wire
      pre_line = pre_active_q ? pre_gap_q : proj_free;
      reach = now_ns + PickToWireNs;
      reach_ahead = now_ns + AheadToWireNs;
      first_x_q <= latest_moved(reach, proj_free, pre_line, shift_ns);
      ahead_first_q <= latest_moved(reach_ahead, proj_free, pre_line, shift_ns);
      pre_first_q <= latest_moved(reach, proj_free, pre_end, shift_ns);
      window_x_q <= IsCpu || ends_by(now_ns, proj_free, -WindowNs);
      window_p_q <= pre_on && ends_by(now_ns, proj_free, -WindowNs) && ends_by(now_ns, pre_end, -WindowNs);
      for (int c = 0; c < NumClasses; c++) begin
        // A held resend goes ahead of the head of its class
        held_slot = !(held_valid[0] && held_pick[0].tc == ClassW'(c));
        use_held = held_valid[held_slot] && held_pick[held_slot].tc == ClassW'(c);
        edited = use_held ? held_edit[held_slot] : (LenW + 1)'(qhead[c].entry.edit_len);
        if (edited < (LenW + 1)'(MinEditedBytes)) begin
          edited = (LenW + 1)'(MinEditedBytes);
        end
        wire_ns = (32'(edited) + 32'(PreambleBytes + FcsBytes)) << 3;
        fit_ns = wire_ns + MarginNs;
        // The head read ahead has the shorter path to the wire
        use_ahead = ahead_valid && ahead_ready && ahead_tc == ClassW'(c) && !use_held &&
            qhead[c].entry.frame == ahead_frame;
        fits_reach = ends_by(gate.open_until[c], now_ns, fit_ns + PickToWireNs);
        fits_reach_ahead = ends_by(gate.open_until[c], now_ns, fit_ns + AheadToWireNs);
        fits_proj = ends_by(gate.open_until[c], proj_free, fit_ns);
        fits_line_x = !pre_active_q || ends_by(gate.open_until[c], pre_gap_q, fit_ns);
        fits_pre_end = ends_by(gate.open_until[c], pre_end, fit_ns);
        fits_x = IsCpu || ((use_ahead ? fits_reach_ahead : fits_reach) && fits_proj && fits_line_x);
        fits_p = fits_reach && fits_proj && fits_pre_end;
        ahead_q[c] <= use_ahead;
        ready   = (qhead[c].valid || use_held) && (IsCpu || gate.open[c]) && credit_ok[c] &&
            !soft_reset;
        elig_x_q[c] <= ready && express_classes[c] && fits_x;
        elig_p_q[c] <= ready && !express_classes[c] && fits_p && !gate.hold;
        span_q[c]   <= wire_ns + GapNs;
        wire_q[c]   <= wire_ns;
        charge_q[c] <= ChargeW'(edited) + ChargeW'(FcsBytes + ShaperExtraBytes);
        head_q[c]   <= qhead[c].entry;
        if (use_held) begin
          head_q[c].frame <= held_pick[held_slot].frame;
          head_q[c].len   <= held_pick[held_slot].len;
        end
        from_held_q[c] <= use_held;
        held_slot_q[c] <= held_slot;
      end
    end
  end

  // Name the head for the reader to read ahead, the highest express class
  // that can go now or else the highest with a frame. A port that preempts
  // reads ahead only while its preemptable context is idle, because the
  // extra read could take the preemptable reader's slot.
  always_ff @(posedge clk or negedge rst_n) begin
    logic any_now;
    logic any_head;
    logic [ClassW-1:0] tc_now;
    logic [ClassW-1:0] tc_head;
    if (!rst_n) begin
      ahead_valid <= 1'b0;
      ahead_frame <= '0;
      ahead_tc <= '0;
    end else begin
      any_now = 1'b0;
      any_head = 1'b0;
      tc_now = '0;
      tc_head = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (qhead[c].valid && !held_classes[c] && express_classes[c]) begin
          any_head = 1'b1;
          tc_head  = ClassW'(c);
          if (gate.open[c] && credit_ok[c]) begin
            any_now = 1'b1;
            tc_now  = ClassW'(c);
          end
        end
      end
      ahead_valid <= !IsCpu && !soft_reset && any_head &&
          (!pre_on || (pre_count == '0 && !pre_active_q && !take_p));
      ahead_tc <= any_now ? tc_now : tc_head;
      ahead_frame <= qhead[IndexW'(any_now ? tc_now : tc_head)].entry.frame;
    end
  end

  // Strict priority in each context, the highest class wins
  always_comb begin
    winner_x = '0;
    winner_p = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (elig_x_q[c]) begin
        winner_x = IndexW'(c);
      end
      if (elig_p_q[c]) begin
        winner_p = IndexW'(c);
      end
    end
  end

  // Offer a pick only while the reader is ready, so it is taken at once.
  // The queue manager dequeues one frame a cycle, so the express context
  // goes first.
  assign take_x = |elig_x_q && hold == '0 && window_x_q && !soft_reset && pick_ready &&
      !resend_take_q && !ct_hold &&
      (IsCpu || (pend_count != PendW'(MaxPending) && !step.pending));
  assign take_p = |elig_p_q && hold == '0 && window_p_q && !soft_reset && pre_pick_ready &&
      !resend_take_q &&
      !take_x && pre_count != 2'(MaxPrePending) && !step.pending;

  // Let a pending step apply only once the line is idle, because a step can
  // close the gate of a frame on the wire with no time to end it
  assign step_ready = IsCpu || soft_reset ||
      !(cur_armed || pend_count != '0 || pre_active_q || pre_count != '0);

  // Give each held resend back to its reader in soft reset, which releases
  // its cells, because the reader no longer offers it again
  assign release_x = soft_reset && held_valid[0] && pick_ready;
  assign release_p = soft_reset && held_valid[1] && pre_pick_ready && !release_x;

  assign pick_valid = take_x || release_x;
  assign pick.frame = release_x ? held_pick[0].frame : head_q[winner_x].frame;
  assign pick.len = release_x ? held_pick[0].len : head_q[winner_x].len;
  assign pick.tc = release_x ? held_pick[0].tc : ClassW'(winner_x);
  assign pre_pick_valid = take_p || release_p;
  assign pre_pick.frame = release_p ? held_pick[1].frame : head_q[winner_p].frame;
  assign pre_pick.len = release_p ? held_pick[1].len : head_q[winner_p].len;
  assign pre_pick.tc = release_p ? held_pick[1].tc : ClassW'(winner_p);
  assign deq_valid = (take_x && !from_held_q[winner_x]) || (take_p && !from_held_q[winner_p]);
  assign deq_tc = take_x ? ClassW'(winner_x) : ClassW'(winner_p);

  // Chain the picked frames that have not started onto the end of the
  // current one. The MAC's figure is exact once its last word is in, and
  // until then the end is projected from the Start.
  //
  // Take the latest of the line's end plus every pending span and of each
  // pick's start plus its own and later spans, kept in registers. This
  // equals walking the picks in order and keeps the walk out of the cycle.
  // The latest is taken over three cycles, one compare a cycle. A pick's own
  // tail is the latest of all, so it is written into the first and second
  // stages and into the projection at once, and the stages behind it carry
  // it on. Between picks the projection lags the line by three cycles,
  // which only leaves it later than the line.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] tail[MaxPending];
    if (!rst_n) begin
      proj_pair[0] <= '0;
      proj_pair[1] <= '0;
      proj_line <= '0;
      proj_tails <= '0;
      proj_line_next <= '0;
    end else if (soft_reset || IsCpu) begin
      proj_pair[0] <= now_ns;
      proj_pair[1] <= now_ns;
      proj_line <= now_ns;
      proj_tails <= now_ns;
      proj_line_next <= now_ns;
    end else begin
      for (int k = 0; k < MaxPending; k++) begin
        tail[k] = (PendW'(k) < pend_count) ? pend_tail[k] : ct_end;
      end
      proj_pair[0] <= take_x ? pick_tail : later_moved(tail[0], tail[1], shift_ns);
      proj_pair[1] <= later_moved(tail[2], ct_end, shift_ns);
      proj_line <= (free_valid_q ? free_ns_q : cur_end) + pend_total + shift_ns;
      proj_tails <= take_x ? pick_tail : later_moved(proj_pair[0], proj_pair[1], shift_ns);
      proj_line_next <= proj_line + shift_ns;
    end
  end

  // A picked frame that cannot have been waiting this long was dropped on
  // its way, so forget it rather than keep its span
  assign pend_overdue = pend_count != '0 && $signed(now_ns - pend_start[0] - LongestSpanNs) > 0;
  assign ct_copy_start = tx_start && ct_due && ct_ahead == '0;
  assign pend_pop = ((tx_start && !ct_copy_start) || tx_withheld || pend_overdue) &&
      pend_count != '0;

  // Pending express picks, oldest first
  assign pick_first = ahead_q[winner_x] ? ahead_first_q : first_x_q;
  assign pick_tail = pick_first + span_q[winner_x] + shift_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [PendW-1:0] kept;
    logic [31:0] added;
    if (!rst_n) begin
      proj_free <= '0;
      cur_end <= '0;
      pend_count <= '0;
      hold <= '0;
      for (int k = 0; k < MaxPending; k++) begin
        pend_start[k] <= '0;
        pend_span[k] <= '0;
        pend_tail[k] <= '0;
        pend_wire[k] <= '0;
        pend_tc[k] <= '0;
      end
      pend_total <= '0;
    end else if (soft_reset || IsCpu) begin
      proj_free <= now_ns;
      cur_end <= now_ns;
      pend_count <= '0;
      pend_total <= '0;
      hold <= (take_x || take_p) ? HoldW'(HeadCycles + 1) : ((hold != '0) ? hold - 1'b1 : '0);
    end else begin
      // Move every projection with the time base at a step, so that the
      // step changes no wait
      proj_free <= take_x ? pick_tail : later_moved(proj_tails, proj_line_next, shift_ns);

      // A claim also waits out the cycles that take its end into the
      // projections and the ranking
      if (take_x || take_p || ct_claim_valid) begin
        hold <= HoldW'(HeadCycles + 1);
      end else if (hold != '0) begin
        hold <= hold - 1'b1;
      end

      if (ct_copy_start) begin
        cur_end <= ct_end + shift_ns;
      end else if (ct_release) begin
        cur_end <= now_ns + PickToWireNs + GapNs + shift_ns;
      end else if (tx_start) begin
        cur_end <= now_ns + shift_ns + ((pend_count != '0) ? pend_span[0] : LongestSpanNs);
      end else if (tx_withheld) begin
        cur_end <= now_ns + DropNs + shift_ns;
      end else begin
        cur_end <= cur_end + shift_ns;
      end

      kept = pend_count - PendW'(pend_pop);
      added = take_x ? span_q[winner_x] : '0;
      for (int k = 0; k < MaxPending; k++) begin
        pend_start[k] <= pend_start[k] + shift_ns;
        pend_tail[k]  <= pend_tail[k] + added + shift_ns;
      end
      if (pend_pop) begin
        for (int k = 0; k < MaxPending - 1; k++) begin
          pend_start[k] <= pend_start[k+1] + shift_ns;
          pend_span[k] <= pend_span[k+1];
          pend_tail[k] <= pend_tail[k+1] + added + shift_ns;
          pend_wire[k] <= pend_wire[k+1];
          pend_tc[k] <= pend_tc[k+1];
        end
      end
      if (take_x) begin
        pend_start[kept] <= pick_first + shift_ns;
        pend_span[kept] <= span_q[winner_x];
        pend_tail[kept] <= pick_tail;
        pend_wire[kept] <= wire_q[winner_x];
        pend_tc[kept] <= ClassW'(winner_x);
      end
      pend_count <= kept + PendW'(take_x);
      pend_total <= pend_total - (pend_pop ? pend_span[0] : '0) + added;
    end
  end

  // Project the end of the preemptable frames. Every express frame picked
  // while one is still to finish pushes it back by its span and a resume.
  assign pre_done = pre_active_q && !(pre_active && MergeCapable);
  assign pre_slot = (pre_done && pre_count != '0) ? pre_count[1] : pre_count[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_end <= '0;
      pre_count <= '0;
      pre_aborted <= 1'b0;
      for (int k = 0; k < MaxPrePending; k++) begin
        pre_tc[k] <= '0;
      end
    end else if (soft_reset || !MergeCapable) begin
      pre_end <= now_ns;
      pre_count <= '0;
      pre_aborted <= 1'b0;
    end else begin
      pre_end <= pre_end + shift_ns;
      if (take_p) begin
        pre_end <= pre_first_q + span_q[winner_p] + shift_ns;
      end else if (take_x && pre_count != '0 && precedes(now_ns, pre_end)) begin
        pre_end <= pre_end + span_q[winner_x] + ResumeNs + shift_ns;
      end

      if (pre_done && pre_count != '0) begin
        pre_tc[0] <= pre_tc[1];
      end
      if (take_p) begin
        pre_tc[pre_slot] <= ClassW'(winner_p);
      end
      pre_count <= pre_count - 2'(pre_done && pre_count != '0) + 2'(take_p);

      if (pre_done) begin
        pre_aborted <= 1'b0;
      end else if (abort_p) begin
        pre_aborted <= 1'b1;
      end
    end
  end

  // Track the class and projected last byte of the express frame on the wire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_armed <= 1'b0;
      cur_tc <= '0;
      cur_fin <= '0;
    end else if (soft_reset || IsCpu) begin
      cur_armed <= 1'b0;
    end else begin
      cur_fin <= cur_fin + shift_ns;
      if (tx_start && pend_count != '0 && !ct_copy_start) begin
        cur_armed <= 1'b1;
        cur_tc <= pend_tc[0];
        cur_fin <= now_ns + pend_wire[0] + shift_ns;
      end else if (tx_free_valid || abort_x || ct_copy_start || !precedes(
              now_ns, cur_fin + GapNs
          )) begin
        cur_armed <= 1'b0;
      end
    end
  end

  // End a frame whose gate closes before it can finish
  assign abort_x = cur_armed && !tx_start && closes_first(
      gate.open[GateIdxW'(cur_tc)], gate.open_until[cur_tc], cur_fin, now_ns + AbortLeadNs
  );
  // End the preemptable mPacket on the wire early when its close comes
  // before its last byte, as for an express frame, and a suspended frame at
  // the close
  assign abort_p = pre_active && pre_active_q && pre_count != '0 && !pre_aborted && closes_first(
      gate.open[GateIdxW'(pre_tc[0])], gate.open_until[pre_tc[0]], pre_fin_q, now_ns + AbortLeadNs
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort <= '0;
    end else begin
      abort <= {abort_p && !soft_reset, abort_x && !soft_reset};
    end
  end

  // Hand the next express frame back unsent when, started now, it would no
  // longer end before its class's gate closes. A cut-through copy due first
  // is judged by cut-through.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withhold <= 1'b0;
    end else begin
      withhold <= !IsCpu && !soft_reset && pend_count != '0 && !(ct_due && ct_ahead == '0) &&
          closes_first(gate.open[GateIdxW'(pend_tc[0])], gate.open_until[pend_tc[0]],
                       now_ns + StartLeadNs + pend_wire[0] + MarginNs,
                       now_ns + StartLeadNs + pend_wire[0] + MarginNs);
    end
  end

  // Close of the gate of the preemptable frame in progress, for its resume
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_until_ns <= '0;
    end else begin
      pre_until_ns <= gate.open_until[pre_tc[0]];
    end
  end

  // Keep the claimed span of a cut-through copy out of the projections and
  // tell its Start from those of the stored frames picked before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_end   <= '0;
      ct_start <= '0;
      ct_due   <= 1'b0;
      ct_ahead <= '0;
    end else if (soft_reset || IsCpu) begin
      ct_end   <= now_ns;
      ct_due   <= 1'b0;
      ct_ahead <= '0;
    end else begin
      ct_end   <= ct_end + shift_ns;
      ct_start <= ct_start + shift_ns;
      if (ct_claim_valid) begin
        ct_end   <= later(ct_end, ct_claim.end_ns + GapNs) + shift_ns;
        ct_start <= ct_claim.start_ns + shift_ns;
        ct_due   <= 1'b1;
        ct_ahead <= pend_count - PendW'(pend_pop);
      end else if (ct_release) begin
        ct_end <= now_ns + PickToWireNs + GapNs + shift_ns;
      end
      if (!ct_claim_valid && ct_due) begin
        // A copy that has not started well after its start time never will
        if (ct_copy_start || precedes(ct_start + LongestSpanNs, now_ns)) begin
          ct_due <= 1'b0;
        end else if (pend_pop && ct_ahead != '0) begin
          ct_ahead <= ct_ahead - 1'b1;
        end
      end
    end
  end

  // Offer the express context's state to cut-through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_state <= '0;
    end else begin
      ct_state <= '0;
      if (!IsCpu) begin
        ct_state.free_ns <= pre_active_q ? later(proj_free, pre_gap_q) : proj_free;
        for (int c = 0; c < NumClasses; c++) begin
          ct_state.class_empty[c] <= !qhead[c].valid && !held_classes[c] && recent[c] == '0;
          ct_state.elig[c] <= gate.open[c] && credit_ok[c] && !soft_reset;
        end
      end
    end
  end

  // Hold one resend per context until it is picked again
  assign resend_ready = !held_valid[resend.pre];
  assign resend_take  = resend_valid && resend_ready;

  always_comb begin
    held_clear = {release_p, release_x};
    if (take_x && from_held_q[winner_x]) begin
      held_clear[held_slot_q[winner_x]] = 1'b1;
    end
    if (take_p && from_held_q[winner_p]) begin
      held_clear[held_slot_q[winner_p]] = 1'b1;
    end
    held_classes = '0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < 2; k++) begin
        if (held_valid[k] && held_pick[k].tc == ClassW'(c)) begin
          held_classes[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
      resend_take_q <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        held_pick[k] <= '0;
        held_edit[k] <= '0;
      end
    end else begin
      // Skip one pick after a resend arrives, so that the ranking sees it
      // ahead of the head of its class
      resend_take_q <= resend_take;
      held_valid <= held_valid & ~held_clear;
      if (resend_take) begin
        held_valid[resend.pre] <= 1'b1;
        held_pick[resend.pre]  <= resend.pick;
        // The resend comes back without its edited length, so allow for
        // the largest edits
        held_edit[resend.pre]  <= (LenW + 1)'(resend.pick.len) + (LenW + 1)'(MaxEditBytes);
      end
    end
  end

  // Shape each class in the context that sends it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        recent[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (charge_valid[c]) begin
          recent[c] <= (HoldW + 1)'(HeadCycles + 2);
        end else if (recent[c] != '0) begin
          recent[c] <= recent[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      waiting[c] = qhead[c].valid || held_classes[c] || recent[c] != '0;
      charge_valid[c] = (take_x && winner_x == IndexW'(c)) || (take_p && winner_p == IndexW'(c)) ||
          (ct_claim_valid && ct_claim.tc == ClassW'(c));
      // A copy's bytes after the delimiter, its Start and preamble and the average gap
      charge_bytes[c] = (ct_claim_valid && ct_claim.tc == ClassW'(c)) ?
          ChargeW'(ct_claim.wire_bytes) + ChargeW'(12) : charge_q[c];
      gate_open[c] = gate.open[c];
    end
    slope = IsCpu ? '0 : port_cfg.cbs_slope;
  end

  gft_egr_shaper #(
      .CFG(CFG)
  ) u_shaper (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (soft_reset),
      .slope       (slope),
      .hi_credit   (port_cfg.cbs_hi_credit),
      .gate_open   (gate_open),
      .waiting     (waiting),
      .charge_valid(charge_valid),
      .charge_bytes(charge_bytes),
      .credit_ok   (credit_ok)
  );

  // The CPU instance has neither gates nor a MAC
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{now.ptp, now.lin[63:32], now.tick, now.tick_pulse,
                           gate.open[MaxGates-1:NumClasses], port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  pick_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_ready);

  pre_pick_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pre_pick_valid |-> pre_pick_ready);

  dequeue_with_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid == ((pick_valid && !from_held_q[winner_x]) ||
                    (pre_pick_valid && !from_held_q[winner_p])));

  // A resend is never taken into a slot that is in use or being emptied
  resend_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_take |-> !held_valid[resend.pre] && !held_clear[resend.pre]);

  // Cut-through holds the express context while it decides and claims
  no_pick_under_ct_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hold |-> !pick_valid);

  one_pick_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && pre_pick_valid));

  // No preemptable pick unless the port sends preemptable frames
  pre_pick_needs_context :
  assert property (@(posedge clk) disable iff (!rst_n) take_p |-> pre_on && !IsCpu);

  // Give the queue manager time to present the next head
  head_settles :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid [* HeadCycles + 1]);

  quiet_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_reset |-> !take_x && !take_p && !deq_valid);

  // A pick must reach the wire before it is forgotten
  pending_started :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_overdue);

  // Follow the projected first byte of each pending pick
  logic [31:0] check_first;
  logic [31:0] check_first_ahead;
  logic [31:0] check_proj  [MaxPending];
  always_ff @(posedge clk) begin
    check_first <= later(proj_free, now_ns + PickToWireNs) + shift_ns;
    check_first_ahead <= later(proj_free, now_ns + AheadToWireNs) + shift_ns;
    for (int k = 0; k < MaxPending; k++) check_proj[k] <= check_proj[k] + shift_ns;
    if (pend_pop) begin
      for (int k = 0; k < MaxPending - 1; k++) check_proj[k] <= check_proj[k+1] + shift_ns;
    end
    if (take_x) begin
      check_proj[pend_count-PendW'(pend_pop)] <=
          (ahead_q[winner_x] ? check_first_ahead : check_first) + shift_ns;
    end
  end

  // Walk the pending picks in order, as the registered tails stand in for
  logic [31:0] check_chain;
  always_comb begin
    check_chain = free_valid_q ? free_ns_q : cur_end;
    for (int k = 0; k < MaxPending; k++) begin
      if (PendW'(k) < pend_count) check_chain = later(check_chain, pend_start[k]) + pend_span[k];
    end
  end

  // Compare the walk with the projection three cycles on, outside steps,
  // soft resets and the cycles behind a pick, and a pick's tail with the
  // walk in the next cycle
  logic [31:0] check_walk[3];
  logic [2:0] check_quiet;
  always_ff @(posedge clk) begin
    check_walk[0] <= later(check_chain, ct_end);
    check_walk[1] <= check_walk[0];
    check_walk[2] <= check_walk[1];
    check_quiet <= {check_quiet[1:0], rst_n && !soft_reset && !IsCpu && !step.apply && !take_x};
  end

  chain_matches_walk :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || IsCpu || step.apply)
      check_quiet == '1 |-> proj_free == check_walk[2]);

  pick_tail_is_latest :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || IsCpu || step.apply)
      take_x && !step.apply |=> proj_free == later(check_chain, ct_end));

  // The MAC is free again within the drop time after a hand-back
  int unsigned drop_age;
  always_ff @(posedge clk) begin
    if (!rst_n || tx_free_valid) drop_age <= 0;
    else if (tx_withheld || drop_age != 0) drop_age <= drop_age + 1;
  end

  drop_within_lead :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || IsCpu)
      drop_age <= DropCycles)
  else $error("gft_egr_sched %0d: MAC still dropping %0d cycles after a hand-back", Port, drop_age);

  // The guard band holds only while the port starts no later than projected
  start_by_projection :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || IsCpu || pre_on)
      tx_start && pend_count != '0 |-> $signed(
      now_ns - check_proj[0]
  ) <= 0)
  else
    $error(
        "gft_egr_sched %0d: start at %0d ns after the projected %0d ns",
        Port,
        $sampled(
            now_ns
        ),
        $sampled(
            check_proj[0]
        )
    );
`endif

endmodule
