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
    // A preemptable head read ahead passes the preemptable editor and the
    // fragmenter on its way, which take two cycles more
    parameter int unsigned PreAheadToWireCycles =
        (gft_beat_bits(CFG) >= 256) ? 16 : PickToWireCycles,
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
    input  logic                       pre_start,
    input  logic          [      31:0] pre_frag_end_ns,
    input  logic          [      31:0] pre_fin_ns,
    input  logic                       pre_begin,
    output logic                       exp_due,
    input  logic                       resend_valid,
    output logic                       resend_ready,
    input  resend_t                    resend,
    output logic          [NumClasses-1:0] resend_room,
    input  logic          [NumClasses-1:0] resend_wait,
    input  logic          [NumClasses-1:0] resend_again,
    output logic                       deq_valid,
    output logic          [ClassW-1:0] deq_tc,
    output logic                       pick_valid,
    input  logic                       pick_ready,
    output pick_t                      pick,
    output logic                       ahead_valid,
    output logic          [ CellW-1:0] ahead_frame,
    input  logic                       ahead_ready,
    output logic                       pre_ahead_valid,
    output logic          [ CellW-1:0] pre_ahead_frame,
    input  logic                       pre_ahead_ready,
    output logic                       pre_pick_valid,
    input  logic                       pre_pick_ready,
    output pick_t                      pre_pick,
    output logic          [       1:0] abort,
    output logic                       withhold,
    output logic          [      31:0] pre_until_ns,
    output logic          [NumClasses-1:0] pre_withhold,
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
  localparam logic [31:0] PreAheadToWireNs = 32'(((PreAheadToWireCycles + 1) * 25 + 1) / 2);
  localparam logic [31:0] WindowNs = 32'(((PickToWireCycles + PickLeadCycles) * 25 + 1) / 2);
  localparam logic [31:0] MarginNs = 32'd25;
  localparam logic [31:0] SlotSlackNs = 32'd64;
  localparam logic [31:0] GapNs = 32'(MaxGapBytes * 8) + SlotSlackNs;
  // A resumed preemptable frame pays a continuation's Start, preamble,
  // count byte, check value and gap
  localparam logic [31:0] ResumeNs = 32'((PreambleBytes + 1 + FcsBytes + MaxGapBytes) * 8) + SlotSlackNs;
  // Age of the fragment end at the ranking. Once every word of an mPacket is
  // an allowed boundary its end moves on with the time, so the end is moved
  // by the two registers it passes here.
  localparam logic [31:0] FragAgeNs = 32'd25;
  // End a preemptable mPacket this far ahead of its close, as the express
  // frame
  localparam logic [31:0] AbortLeadNs = 32'd200;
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

  // Preemptable line state, registered at the input
  logic pre_active_q;
  logic [31:0] pre_gap_q;
  logic [31:0] pre_fin_q;

  // Express chain of picks that have not started
  logic [31:0] proj_free;
  logic [PendW-1:0] pend_count;
  logic cur_armed;
  logic [31:0] pick_first;

  // Preemptable context
  logic pre_on;
  logic [NumClasses-1:0] express_classes;
  logic [31:0] pre_end;
  logic [31:0] pre_first_q;
  logic [ClassW-1:0] pre_tc[MaxPrePending];
  logic [MaxPrePending-1:0] pre_again;
  logic pre_next;
  logic [1:0] pre_count;
  logic pre_done;
  logic pre_slot;
  logic pre_aborted;
  logic pre_back;
  logic [NumClasses-1:0] pre_classes;
  logic [2:0] begin_seen;
  logic [PendW-1:0] off_picks;
  logic express_wait;
  logic ct_due;
  logic [31:0] pre_last_span;
  logic [31:0] pre_behind_express;
  logic pre_picked;
  logic [31:0] now_last;
  logic hold_last;
  logic hold_before;
  logic pre_moved;

  // Ranked classes
  logic [NumClasses-1:0] elig_x_q;
  logic [NumClasses-1:0] elig_p_q;
  logic [31:0] span_q[NumClasses];
  logic [31:0] wire_q[NumClasses];
  logic [ChargeW-1:0] charge_q[NumClasses];
  gft_qentry_t head_q[NumClasses];
  logic [NumClasses-1:0] from_held_q;
  logic window_x_q;
  logic window_p_q;
  logic [31:0] ahead_first_q;
  logic [NumClasses-1:0] ahead_q;
  logic [NumClasses-1:0] go_ahead_x_q;
  logic [NumClasses-1:0] go_ahead_p_q;
  logic [ClassW-1:0] ahead_tc;
  logic [31:0] pre_ahead_first_q;
  logic [NumClasses-1:0] pre_ahead_q;
  logic [ClassW-1:0] pre_ahead_tc;
  logic [NumClasses-1:0] opening;
  logic [NumClasses-1:0] opening_q;
  logic [NumClasses-1:0] opening_named;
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

  // Early ends
  logic abort_x;
  logic abort_p;
  logic [31:0] first_x_q;

  // Resends held ahead of their class queues, one a class, with the context
  // that sent each for its release in soft reset
  logic [NumClasses-1:0] held_valid;
  logic [NumClasses-1:0] held_pre;
  logic [CellW-1:0] held_frame[NumClasses];
  logic [LenW-1:0] held_len[NumClasses];
  logic [LenW:0] held_edit[NumClasses];
  logic resend_take;
  logic resend_take_q;
  logic [NumClasses-1:0] held_clear;
  logic release_x;
  logic release_p;
  logic release_sel_x;
  logic release_sel_p;
  logic [IndexW-1:0] release_tc_x;
  logic [IndexW-1:0] release_tc_p;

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

  // Register the merge sublayer's figures, which come straight from its state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_active_q <= 1'b0;
      pre_gap_q <= '0;
      pre_fin_q <= '0;
    end else begin
      pre_active_q <= pre_active && MergeCapable;
      pre_gap_q <= pre_frag_end_ns + GapNs + FragAgeNs + shift_ns;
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
    logic [31:0] reach_pre_ahead;
    logic use_ahead;
    logic use_pre_ahead;
    logic fits_reach_pre_ahead;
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
    logic fits_ahead_x;
    logic fits_ahead_p;
    logic ready;
    logic use_held;
    logic [CellW-1:0] frame;
    if (!rst_n) begin
      elig_x_q <= '0;
      elig_p_q <= '0;
      window_x_q <= 1'b0;
      window_p_q <= 1'b0;
      first_x_q <= '0;
      ahead_first_q <= '0;
      ahead_q <= '0;
      pre_ahead_first_q <= '0;
      pre_ahead_q <= '0;
      go_ahead_x_q <= '0;
      go_ahead_p_q <= '0;
      pre_first_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        span_q[c]   <= '0;
        wire_q[c]   <= '0;
        charge_q[c] <= '0;
        head_q[c]   <= '0;
      end
      from_held_q <= '0;
    end else begin
      // The preemptable line ends with the preemptable fragment, or with the
      // express line when none is on the wire
      pre_line = pre_active_q ? pre_gap_q : proj_free;
      reach = now_ns + PickToWireNs;
      reach_ahead = now_ns + AheadToWireNs;
      reach_pre_ahead = now_ns + PreAheadToWireNs;
      first_x_q <= latest_moved(reach, proj_free, pre_line, shift_ns);
      ahead_first_q <= latest_moved(reach_ahead, proj_free, pre_line, shift_ns);
      pre_first_q <= latest_moved(reach, proj_free, pre_end, shift_ns);
      pre_ahead_first_q <= latest_moved(reach_pre_ahead, proj_free, pre_end, shift_ns);
      window_x_q <= IsCpu || ends_by(now_ns, proj_free, -WindowNs);
      window_p_q <= pre_on && ends_by(now_ns, proj_free, -WindowNs) && ends_by(now_ns, pre_end, -WindowNs);
      for (int c = 0; c < NumClasses; c++) begin
        // A held resend goes ahead of the head of its class
        use_held = held_valid[c];
        frame = use_held ? held_frame[c] : qhead[c].entry.frame;
        edited = use_held ? held_edit[c] : (LenW + 1)'(qhead[c].entry.edit_len);
        if (edited < (LenW + 1)'(MinEditedBytes)) begin
          edited = (LenW + 1)'(MinEditedBytes);
        end
        wire_ns = (32'(edited) + 32'(PreambleBytes + FcsBytes)) << 3;
        fit_ns = wire_ns + MarginNs;
        // The head read ahead has the shorter path to the wire
        use_ahead = ahead_valid && ahead_ready && ahead_tc == ClassW'(c) && frame == ahead_frame;
        use_pre_ahead = pre_ahead_valid && pre_ahead_ready && pre_ahead_tc == ClassW'(c) &&
            frame == pre_ahead_frame;
        fits_reach = ends_by(gate.open_until[c], now_ns, fit_ns + PickToWireNs);
        fits_reach_ahead = ends_by(gate.open_until[c], now_ns, fit_ns + AheadToWireNs);
        fits_reach_pre_ahead = ends_by(gate.open_until[c], now_ns, fit_ns + PreAheadToWireNs);
        fits_proj = ends_by(gate.open_until[c], proj_free, fit_ns);
        fits_line_x = !pre_active_q || ends_by(gate.open_until[c], pre_gap_q, fit_ns);
        fits_pre_end = ends_by(gate.open_until[c], pre_end, fit_ns);
        fits_x = IsCpu || ((use_ahead ? fits_reach_ahead : fits_reach) && fits_proj && fits_line_x);
        fits_p = (use_pre_ahead ? fits_reach_pre_ahead : fits_reach) && fits_proj && fits_pre_end;
        fits_ahead_x = IsCpu || (fits_reach_ahead && fits_proj && fits_line_x);
        fits_ahead_p = fits_reach_pre_ahead && fits_proj && fits_pre_end;
        ahead_q[c] <= use_ahead;
        pre_ahead_q[c] <= use_pre_ahead;
        // The head waits behind a resend of its class still in a reader
        ready   = (use_held || (qhead[c].valid && !resend_wait[c])) && (IsCpu || gate.open[c]) &&
            credit_ok[c] && !soft_reset;
        elig_x_q[c] <= ready && express_classes[c] && !pre_classes[c] && fits_x;
        elig_p_q[c] <= ready && !express_classes[c] && fits_p && !gate.hold;
        // Classes that can go at once when their head is read ahead
        go_ahead_x_q[c] <= ready && express_classes[c] && fits_ahead_x;
        go_ahead_p_q[c] <= ready && !express_classes[c] && fits_ahead_p && !gate.hold;
        span_q[c]   <= wire_ns + GapNs;
        wire_q[c]   <= wire_ns;
        charge_q[c] <= ChargeW'(edited) + ChargeW'(FcsBytes + ShaperExtraBytes);
        head_q[c]   <= qhead[c].entry;
        if (use_held) begin
          head_q[c].frame <= held_frame[c];
          head_q[c].len   <= held_len[c];
        end
        from_held_q[c] <= use_held;
      end
    end
  end

  // Find the classes whose gates open at the next change of the list, when
  // that change is less than the longest span ahead. A change further off
  // leaves time for frames of other classes to arrive first.
  always_comb begin
    opening = '0;
    if (!IsCpu && gate.next_valid && $signed(gate.next_ns - now_ns) < $signed(LongestSpanNs)) begin
      opening = gate.next_open[NumClasses-1:0] & ~gate.open[NumClasses-1:0];
    end
  end

  // Keep a class that has just opened named for one more cycle, until the
  // ranking shows it able to go, so that its read-ahead is not dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opening_q <= '0;
    end else begin
      opening_q <= opening;
    end
  end

  assign opening_named = opening | opening_q;

  // Name the head for the reader to read ahead, the highest express class
  // that can go now, else the highest whose gate opens at the next change,
  // else the highest with a frame, with a held resend standing for the head
  // of its class. A class counts as able to go only when its head fits,
  // because a head that waits for its next window would take the
  // read-ahead from a class about to open. A port that preempts reads ahead
  // only while its preemptable context is idle, because the extra read
  // could take the preemptable reader's slot.
  always_ff @(posedge clk or negedge rst_n) begin
    logic any_now;
    logic any_next;
    logic any_head;
    logic [ClassW-1:0] tc_now;
    logic [ClassW-1:0] tc_next;
    logic [ClassW-1:0] tc_head;
    logic [ClassW-1:0] tc_name;
    logic [CellW-1:0] frame_of[NumClasses];
    if (!rst_n) begin
      ahead_valid <= 1'b0;
      ahead_frame <= '0;
      ahead_tc <= '0;
    end else begin
      any_now = 1'b0;
      any_next = 1'b0;
      any_head = 1'b0;
      tc_now = '0;
      tc_next = '0;
      tc_head = '0;
      for (int c = 0; c < NumClasses; c++) begin
        frame_of[c] = held_valid[c] ? held_frame[c] : qhead[c].entry.frame;
        if ((held_valid[c] || (qhead[c].valid && !resend_wait[c])) && express_classes[c]) begin
          any_head = 1'b1;
          tc_head  = ClassW'(c);
          if (go_ahead_x_q[c]) begin
            any_now = 1'b1;
            tc_now  = ClassW'(c);
          end
          if (opening_named[c]) begin
            any_next = 1'b1;
            tc_next  = ClassW'(c);
          end
        end
      end
      tc_name = any_now ? tc_now : any_next ? tc_next : tc_head;
      ahead_valid <= !IsCpu && !soft_reset && any_head &&
          (!pre_on || (pre_count == '0 && !pre_active_q && !take_p));
      ahead_tc <= tc_name;
      ahead_frame <= frame_of[IndexW'(tc_name)];
    end
  end

  // Name the preemptable head for the preemptable reader the same way, while
  // the preemptable context is idle, with a held preemptable resend standing
  // for the head of its class. Its reads never delay the express reader,
  // whose requests go first in the port's read share.
  always_ff @(posedge clk or negedge rst_n) begin
    logic any_now;
    logic any_next;
    logic any_head;
    logic [ClassW-1:0] tc_now;
    logic [ClassW-1:0] tc_next;
    logic [ClassW-1:0] tc_head;
    logic [ClassW-1:0] tc_name;
    logic [CellW-1:0] frame_of[NumClasses];
    if (!rst_n) begin
      pre_ahead_valid <= 1'b0;
      pre_ahead_frame <= '0;
      pre_ahead_tc <= '0;
    end else begin
      any_now = 1'b0;
      any_next = 1'b0;
      any_head = 1'b0;
      tc_now = '0;
      tc_next = '0;
      tc_head = '0;
      for (int c = 0; c < NumClasses; c++) begin
        frame_of[c] = held_valid[c] ? held_frame[c] : qhead[c].entry.frame;
        if ((held_valid[c] || (qhead[c].valid && !resend_wait[c])) && !express_classes[c]) begin
          any_head = 1'b1;
          tc_head  = ClassW'(c);
          if (go_ahead_p_q[c]) begin
            any_now = 1'b1;
            tc_now  = ClassW'(c);
          end
          if (opening_named[c]) begin
            any_next = 1'b1;
            tc_next  = ClassW'(c);
          end
        end
      end
      tc_name = any_now ? tc_now : any_next ? tc_next : tc_head;
      pre_ahead_valid <= !IsCpu && !soft_reset && pre_on && any_head && pre_count == '0 &&
          !pre_active_q && !take_p && !resend_take && !(|held_clear);
      pre_ahead_tc <= tc_name;
      pre_ahead_frame <= frame_of[IndexW'(tc_name)];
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
  // goes first. A preemptable pick also skips the cycle after a frame
  // leaves with another behind it, whose ranking predates the moved end,
  // and the first cycle of a hold, which the ranking has not seen yet. The
  // CPU port also stops picking in soft reset, because the queue manager
  // drops its heads then and the ranking is a cycle older than they are.
  assign take_x = |elig_x_q && hold == '0 && window_x_q && !port_cfg.soft_reset && pick_ready &&
      !resend_take_q && !ct_hold && !express_wait &&
      (IsCpu || (pend_count != PendW'(MaxPending) && !step.pending));
  assign take_p = |elig_p_q && hold == '0 && window_p_q && !soft_reset && pre_pick_ready &&
      !resend_take_q && !pre_moved && !gate.hold &&
      !take_x && pre_count != 2'(MaxPrePending) && !step.pending;

  // Let a pending step apply only once the line is idle, because a step can
  // close the gate of a frame on the wire with no time to end it
  assign step_ready = IsCpu || soft_reset ||
      !(cur_armed || pend_count != '0 || pre_active_q || pre_count != '0);

  // Give the held resends back to their readers in soft reset, one a cycle,
  // which releases their cells, because a reader no longer offers them again
  always_comb begin
    release_sel_x = 1'b0;
    release_sel_p = 1'b0;
    release_tc_x = '0;
    release_tc_p = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (held_valid[c] && !held_pre[c]) begin
        release_sel_x = soft_reset;
        release_tc_x  = IndexW'(c);
      end
      if (held_valid[c] && held_pre[c]) begin
        release_sel_p = soft_reset;
        release_tc_p  = IndexW'(c);
      end
    end
  end

  assign release_x = release_sel_x && pick_ready;
  assign release_p = release_sel_p && pre_pick_ready && !release_x;

  // Choose the pick's content without its reader's ready, which the reader
  // takes from the pick's class
  assign pick_valid = take_x || release_x;
  assign pick.frame = release_sel_x ? held_frame[release_tc_x] : head_q[winner_x].frame;
  assign pick.len = release_sel_x ? held_len[release_tc_x] : head_q[winner_x].len;
  assign pick.tc = release_sel_x ? ClassW'(release_tc_x) : ClassW'(winner_x);
  assign pre_pick_valid = take_p || release_p;
  assign pre_pick.frame = release_sel_p ? held_frame[release_tc_p] : head_q[winner_p].frame;
  assign pre_pick.len = release_sel_p ? held_len[release_tc_p] : head_q[winner_p].len;
  assign pre_pick.tc = release_sel_p ? ClassW'(release_tc_p) : ClassW'(winner_p);
  assign deq_valid = (take_x && !from_held_q[winner_x]) || (take_p && !from_held_q[winner_p]);
  assign deq_tc = take_x ? ClassW'(winner_x) : ClassW'(winner_p);

  // Pending express picks and the projection of the express line
  assign pick_first = ahead_q[winner_x] ? ahead_first_q : first_x_q;

  gft_egr_proj #(
      .CFG          (CFG),
      .Port         (Port),
      .PickToWireNs (PickToWireNs),
      .AheadToWireNs(AheadToWireNs),
      .GapNs        (GapNs),
      .MarginNs     (MarginNs),
      .LongestSpanNs(LongestSpanNs),
      .gate_t       (gate_t),
      .ct_claim_t   (ct_claim_t)
  ) u_proj (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (soft_reset || IsCpu),
      .now_ns        (now_ns),
      .shift_ns      (shift_ns),
      .gate          (gate),
      .tx_start      (tx_start),
      .tx_withheld   (tx_withheld),
      .tx_free_valid (tx_free_valid),
      .tx_free_ns    (tx_free_ns),
      .take          (take_x),
      .take_ahead    (ahead_q[winner_x]),
      .take_first    (pick_first),
      .take_span     (span_q[winner_x]),
      .take_wire     (wire_q[winner_x]),
      .take_tc       (ClassW'(winner_x)),
      .take_again    (from_held_q[winner_x]),
      .order_hold    (MaxClasses'(held_valid | resend_wait)),
      .again_hold    (MaxClasses'(resend_again)),
      .ct_claim_valid(ct_claim_valid),
      .ct_claim      (ct_claim),
      .ct_release    (ct_release),
      .check_pre_busy(pre_active_q),
      .check_pre_free(pre_gap_q),
      .proj_free     (proj_free),
      .pend_count    (pend_count),
      .ct_due        (ct_due),
      .cur_armed     (cur_armed),
      .abort_now     (abort_x),
      .withhold      (withhold)
  );

  // Space the picks, and let a claim wait out the cycles that take its end
  // into the projections and the ranking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (take_x || take_p || (ct_claim_valid && !soft_reset && !IsCpu)) begin
      hold <= HoldW'(HeadCycles + 1);
    end else if (hold != '0) begin
      hold <= hold - 1'b1;
    end
  end

  // Project the end of the preemptable frames. Every express frame picked
  // while one is still to finish pushes it back by its span and a resume.
  // A hold stops the frame on the wire, and a frame not yet started is due
  // the delay from pick to wire after the release, behind the express line.
  // The frame picked behind one that leaves is due that delay after it
  // leaves, also behind the express line.
  assign pre_done = pre_active_q && !(pre_active && MergeCapable);
  assign pre_slot = (pre_done && pre_count != '0) ? pre_count[1] : pre_count[0];

  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] base;
    if (!rst_n) begin
      pre_end <= '0;
      pre_count <= '0;
      pre_aborted <= 1'b0;
      pre_back <= 1'b0;
      pre_last_span <= '0;
      pre_behind_express <= '0;
      pre_picked <= 1'b0;
      now_last <= '0;
      hold_last <= 1'b0;
      hold_before <= 1'b0;
      pre_moved <= 1'b0;
      pre_again <= '0;
      for (int k = 0; k < MaxPrePending; k++) begin
        pre_tc[k] <= '0;
      end
    end else if (soft_reset || !MergeCapable) begin
      pre_end <= now_ns;
      pre_count <= '0;
      pre_aborted <= 1'b0;
      pre_back <= 1'b0;
      now_last <= now_ns + shift_ns;
      hold_last <= 1'b0;
      hold_before <= 1'b0;
      pre_moved <= 1'b0;
      pre_picked <= 1'b0;
    end else begin
      now_last <= now_ns + shift_ns;
      hold_last <= gate.hold;
      hold_before <= hold_last;
      pre_moved <= pre_done && pre_count == 2'd2;
      pre_picked <= take_p;
      pre_behind_express <= proj_free + pre_last_span + shift_ns;

      // Move the end with a hold and with the frame that leaves. The hold is
      // taken a cycle late, from its register, to keep the gate status off
      // this path. The express frames picked during a hold count at its
      // release, when the frame on the wire resumes behind those still to
      // go.
      base = pre_end;
      if ((hold_last || hold_before) && pre_count != '0) begin
        if (!pre_active_q) begin
          base = later(pre_end, later(now_ns + PickToWireNs, proj_free) + pre_last_span);
        end else if (hold_last && hold_before) begin
          base = pre_end + (now_ns - now_last);
        end else if (hold_last) begin
          // Charge the hold from its first cycle, with a resume. The run to
          // the boundary is not taken off, because the fragment end looks a
          // pick's delay past the boundary that the hold stops the frame at.
          base = pre_end + (now_ns - now_last) + ResumeNs;
        end else if (precedes(now_ns, proj_free)) begin
          base = pre_end + (proj_free - now_ns);
        end
      end
      // Keep a frame that has not begun behind every express frame picked
      // so far, because each starts by its own P, which can be later than
      // the frame's P moved by the express spans. The sum is a cycle old,
      // so it is skipped in the cycle after a pick, when it still holds the
      // span of the frame before.
      if (pre_count != '0 && !pre_active_q && !pre_picked) begin
        base = later(base, pre_behind_express);
      end

      // Restart the frame behind the one that leaves from its own bound, so
      // that an allowance charged to the frame before it is not carried on
      if (pre_done && pre_count == 2'd2) begin
        base = later(now_ns + PickToWireNs, proj_free) + pre_last_span;
      end

      pre_end <= base + shift_ns;
      if (take_p) begin
        pre_end <= (pre_ahead_q[winner_p] ? pre_ahead_first_q : pre_first_q) + span_q[winner_p] +
            shift_ns;
        pre_last_span <= span_q[winner_p];
      end else if (resend_take && resend.pre && pre_count == '0 && !pre_active_q) begin
        // Free the line when a preemptable resend comes back. pre_active
        // drops while the merge sublayer still drains the rest of the ended
        // frame, and the resend comes back only after that drain.
        pre_end <= now_ns + shift_ns;
      end else if (pre_done && pre_count == 2'd1 && (pre_back || (resend_take && resend.pre))) begin
        // A resend that came back while its frame still drained frees the
        // line when the drain ends
        pre_end <= now_ns + shift_ns;
      end else if (pre_done && pre_count == 2'd1) begin
        // Take the end of the last frame from the words it has left, once
        // it has left the merge sublayer
        pre_end <= pre_gap_q + shift_ns;
      end else if (pre_start && pre_count == 2'd1 && pend_count == '0 && !cur_armed && !take_x &&
                   !hold_last && precedes(now_ns + pre_last_span, base)) begin
        // Take the end of the only frame from its Start while no express
        // frame is picked or on the wire, so that the slack of the
        // projections before it does not add up over a train of frames
        pre_end <= now_ns + pre_last_span + shift_ns;
      end else if (take_x && !hold_last && pre_count != '0 && precedes(now_ns, pre_end)) begin
        // Only a frame already on the wire pays a resume
        pre_end <= base + span_q[winner_x] + (pre_active_q ? ResumeNs : '0) + shift_ns;
      end

      if (pre_done && pre_count != '0) begin
        pre_tc[0] <= pre_tc[1];
        pre_again[0] <= pre_again[1];
      end
      if (take_p) begin
        pre_tc[pre_slot] <= ClassW'(winner_p);
        pre_again[pre_slot] <= from_held_q[winner_p];
      end
      pre_count <= pre_count - 2'(pre_done && pre_count != '0) + 2'(take_p);

      if (pre_done) begin
        pre_aborted <= 1'b0;
      end else if (abort_p) begin
        pre_aborted <= 1'b1;
      end

      if (pre_done) begin
        pre_back <= 1'b0;
      end else if (resend_take && resend.pre && (pre_count != '0 || pre_active_q)) begin
        pre_back <= 1'b1;
      end
    end
  end

  // Keep a class out of the express context while the preemptable context
  // still holds a frame of it, so that a change of EXPRESS_MASK keeps the
  // order of the class
  always_comb begin
    pre_classes = '0;
    for (int k = 0; k < MaxPrePending; k++) begin
      if (2'(k) < pre_count) begin
        pre_classes[IndexW'(pre_tc[k])] = 1'b1;
      end
    end
  end

  // Hold preemptable starts and resumes behind express picks and claims.
  // A claim reaches ct_due a cycle after it lands, so the landing cycle
  // holds them too.
  assign exp_due = pend_count != '0 || ct_due || ct_claim_valid;

  // Pick no express frame while a preemptable mPacket starts or resumes,
  // nor in the three cycles its fragment end takes to reach the ranking.
  // With PREEMPT_EN clear, pick or claim at most a chain of express frames
  // more while the preemptable frames picked before the write are
  // unfinished, because steady express traffic would keep a suspended one
  // from resuming. The count stops at the chain, because a claim can land
  // in the cycle the chain fills.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begin_seen <= '0;
      off_picks  <= '0;
    end else begin
      begin_seen <= {begin_seen[1:0], pre_begin && MergeCapable};
      if (port_cfg.preempt_en || (pre_count == '0 && !pre_active_q)) begin
        off_picks <= '0;
      end else if ((take_x || (ct_claim_valid && !soft_reset)) &&
                   off_picks != PendW'(MaxPending)) begin
        off_picks <= off_picks + 1'b1;
      end
    end
  end

  assign express_wait = MergeCapable && ((pre_begin || begin_seen != '0) ||
      (!port_cfg.preempt_en && (pre_count != '0 || pre_active_q) &&
       off_picks == PendW'(MaxPending)));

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

  // Name the classes whose next preemptable frame is refused at its first
  // word into the merge sublayer, those with an older frame still to be
  // resent, as the express context hands one back at its Start. Until the
  // frame in progress has left, the next to enter is the one picked behind
  // it. Of a held resend picked again, only a resend picked again before it
  // and cut again is older.
  assign pre_next = pre_active_q;
  assign pre_withhold = (!MergeCapable || pre_count <= 2'(pre_next)) ? '0 :
      pre_again[pre_next] ? resend_again : (held_valid | resend_wait);

  // Close of the gate of the preemptable frame in progress, for its resume
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_until_ns <= '0;
    end else begin
      pre_until_ns <= gate.open_until[pre_tc[0]];
    end
  end

  // Offer the express context's state to cut-through. A class blocks a
  // copy of a lower class only while it has a frame waiting, and its own
  // copy while the preemptable context holds a frame of it. While no
  // express frame may be picked the port is shown busy, so that no claim
  // lands before a preemptable start reaches this state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_state <= '0;
    end else begin
      ct_state <= '0;
      if (!IsCpu) begin
        ct_state.free_ns <= express_wait ? now_ns + LongestSpanNs :
            pre_active_q ? later(proj_free, pre_gap_q) : proj_free;
        for (int c = 0; c < NumClasses; c++) begin
          ct_state.class_empty[c] <= !qhead[c].valid && !held_valid[c] && !resend_wait[c] &&
              recent[c] == '0 && !pre_classes[c];
          ct_state.elig[c] <= waiting[c] && gate.open[c] && credit_ok[c] && !soft_reset &&
              !express_wait && !pre_classes[c];
        end
      end
    end
  end

  // Hold one resend per class until it is picked again. A reader offers
  // only the resends of classes whose slot is free.
  assign resend_ready = !held_valid[IndexW'(resend.pick.tc)];
  assign resend_room  = ~held_valid;
  assign resend_take  = resend_valid && resend_ready;

  always_comb begin
    held_clear = '0;
    if (release_x) begin
      held_clear[release_tc_x] = 1'b1;
    end
    if (release_p) begin
      held_clear[release_tc_p] = 1'b1;
    end
    if (take_x && from_held_q[winner_x]) begin
      held_clear[winner_x] = 1'b1;
    end
    if (take_p && from_held_q[winner_p]) begin
      held_clear[winner_p] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
      held_pre <= '0;
      resend_take_q <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        held_frame[c] <= '0;
        held_len[c]   <= '0;
        held_edit[c]  <= '0;
      end
    end else begin
      // Skip one pick after a resend arrives, so that the ranking sees it
      // ahead of the head of its class
      resend_take_q <= resend_take;
      held_valid <= held_valid & ~held_clear;
      if (resend_take) begin
        held_valid[IndexW'(resend.pick.tc)] <= 1'b1;
        held_pre[IndexW'(resend.pick.tc)]   <= resend.pre;
        held_frame[IndexW'(resend.pick.tc)] <= resend.pick.frame;
        held_len[IndexW'(resend.pick.tc)]   <= resend.pick.len;
        // The resend comes back without its edited length, so allow for
        // the largest edits
        held_edit[IndexW'(resend.pick.tc)]  <= (LenW + 1)'(resend.pick.len) +
            (LenW + 1)'(MaxEditBytes);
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
      waiting[c] = qhead[c].valid || held_valid[c] || resend_wait[c] || recent[c] != '0;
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
                           gate.open[MaxGates-1:NumClasses], gate.next_open[MaxGates-1:NumClasses],
                           port_cfg, step.split, step.split_sec, step.split_ns};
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
      resend_take |-> !held_valid[IndexW'(resend.pick.tc)] && !held_clear[IndexW'(resend.pick.tc)]);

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

  // Follow the projected first byte of each preemptable pick until its
  // frame is done, and whether its first mPacket has started. The Start is
  // due by the later of that projection and the allowances of a hold and of
  // the preemptable frame before it leaving, each the delay from pick to
  // wire behind the express line. An express frame picked before the Start
  // may go first, so it moves the projection and the allowances by its span,
  // and the allowance waits for the express line's projected end.
  logic [31:0] check_pre_first[MaxPrePending];
  logic [31:0] check_pre_allow[MaxPrePending];
  logic [MaxPrePending-1:0] check_pre_started;
  always_ff @(posedge clk) begin
    logic [31:0] moved[MaxPrePending];
    logic [31:0] allowed[MaxPrePending];
    logic [31:0] due;
    due = later(now_ns + PickToWireNs, proj_free) + shift_ns;
    for (int k = 0; k < MaxPrePending; k++) begin
      moved[k]   = check_pre_first[k] + shift_ns;
      allowed[k] = check_pre_allow[k] + shift_ns;
      if (take_x && !check_pre_started[k]) begin
        moved[k]   = moved[k] + span_q[winner_x];
        allowed[k] = allowed[k] + span_q[winner_x];
      end
      if (!check_pre_started[k]) begin
        allowed[k] = later(allowed[k], proj_free + shift_ns);
      end
      if (gate.hold && !check_pre_started[k]) begin
        allowed[k] = later(allowed[k], due);
      end
      check_pre_first[k] <= moved[k];
      check_pre_allow[k] <= allowed[k];
    end
    if (pre_start) begin
      check_pre_started[0] <= 1'b1;
    end
    if (pre_done && pre_count != '0) begin
      check_pre_first[0]   <= moved[1];
      check_pre_allow[0]   <= later(allowed[1], due);
      check_pre_started[0] <= check_pre_started[1];
    end
    if (take_p) begin
      check_pre_first[pre_slot] <= (pre_ahead_q[winner_p] ? pre_ahead_first_q : pre_first_q) +
          shift_ns;
      check_pre_allow[pre_slot] <= (pre_ahead_q[winner_p] ? pre_ahead_first_q : pre_first_q) +
          shift_ns;
      check_pre_started[pre_slot] <= 1'b0;
    end
  end

  // The guard band holds only while a preemptable frame starts no later
  // than projected, as an express frame does
  pre_start_by_projection :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || !MergeCapable)
      pre_start |-> pre_count != '0 && !check_pre_started[0] &&
      $signed(
      now_ns - later(check_pre_first[0], check_pre_allow[0])
  ) <= 0)
  else
    $error(
        "gft_egr_sched %0d: preemptable start at %0d ns after the projected %0d ns",
        Port,
        $sampled(
            now_ns
        ),
        $sampled(
            later(check_pre_first[0], check_pre_allow[0])
        )
    );

`endif

endmodule
