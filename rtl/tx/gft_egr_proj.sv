// Express line projection and start checks

module gft_egr_proj
  import gft_pkg::*;
#(
    // The configuration is taken for the common module form only
    /* verilator lint_off UNUSEDPARAM */
    parameter gft_cfg_t CFG = GftCfgBuild,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Port = 0,
    parameter logic [31:0] PickToWireNs = 32'd400,
    parameter logic [31:0] AheadToWireNs = 32'd400,
    parameter logic [31:0] GapNs = 32'd184,
    parameter logic [31:0] MarginNs = 32'd25,
    parameter logic [31:0] LongestSpanNs = 32'd16344,
    parameter int unsigned DropCycles = 26,
    parameter type gate_t = gft_gate_status_t,
    parameter type ct_claim_t = gft_ct_claim_t,
    localparam int unsigned PendW = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic        [     31:0] now_ns,
    input  logic        [     31:0] shift_ns,
    input  gate_t                   gate,
    input  logic                    tx_start,
    input  logic                    tx_withheld,
    input  logic                    tx_free_valid,
    input  logic        [     31:0] tx_free_ns,
    input  logic                    take,
    input  logic                    take_ahead,
    input  logic        [     31:0] take_first,
    input  logic        [     31:0] take_span,
    input  logic        [     31:0] take_wire,
    input  logic        [ClassW-1:0] take_tc,
    // The pick is a held resend picked again, the classes with an older
    // frame still to be resent, and those whose older frame is such a resend
    input  logic                    take_again,
    input  logic    [MaxClasses-1:0] order_hold,
    input  logic    [MaxClasses-1:0] again_hold,
    input  logic                    ct_claim_valid,
    input  ct_claim_t               ct_claim,
    input  logic                    ct_release,
    input  logic                    check_pre_busy,
    input  logic        [     31:0] check_pre_free,
    output logic        [     31:0] proj_free,
    output logic        [PendW-1:0] pend_count,
    output logic                    ct_due,
    output logic                    cur_armed,
    output logic                    abort_now,
    output logic                    withhold
);

  localparam int unsigned MaxPending = 3;
  localparam int unsigned GateIdxW = $clog2(MaxGates);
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
  localparam logic [31:0] DropNs = 32'((DropCycles * 25 + 1) / 2) + 32'd64;

  // Line state of the MAC, registered at the input
  logic free_valid_q;
  logic [31:0] free_ns_q;
  logic [31:0] line_end;

  // Picks that have not started, oldest first
  logic [31:0] pend_start[MaxPending];
  logic [31:0] pend_span[MaxPending];
  logic [31:0] pend_tail[MaxPending];
  logic [31:0] pend_total;
  logic [31:0] pend_wire[MaxPending];
  logic [ClassW-1:0] pend_tc[MaxPending];
  logic [MaxPending-1:0] pend_again;
  logic [31:0] cur_end;
  logic pend_pop;
  logic pend_overdue;
  logic [31:0] take_tail;

  // Stages of the projection
  logic [31:0] proj_pair[2];
  logic [31:0] proj_line;
  logic [31:0] proj_tails;
  logic [31:0] proj_line_next;

  // Frame on the wire
  logic [ClassW-1:0] cur_tc;
  logic [31:0] cur_fin;

  // Cut-through claim of the express context
  logic [31:0] ct_end;
  logic [31:0] ct_start;
  logic [PendW-1:0] ct_ahead;
  logic ct_copy_start;

  // Compare linear times by signed difference
  function automatic logic [31:0] later(logic [31:0] a, logic [31:0] b);
    return ($signed(a - b) > 0) ? a : b;
  endfunction

  function automatic logic precedes(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [31:0] earlier(logic [31:0] a, logic [31:0] b);
    return ($signed(a - b) < 0) ? a : b;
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

  // A gate that is shut, or that closes before a frame's last byte and
  // within the lead, ends that frame early
  function automatic logic closes_first(logic is_open, logic [31:0] close_ns, logic [31:0] fin,
                                        logic [31:0] lead_end);
    return !is_open || (precedes(close_ns, fin) && precedes(close_ns, lead_end));
  endfunction

  // Register the MAC's figures, which come straight from its encoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_ns_q <= '0;
    end else begin
      free_valid_q <= tx_free_valid;
      free_ns_q <= tx_free_ns + shift_ns;
    end
  end

  // End the line at the MAC's figure once it is free, else at the frame on
  // the wire. A free MAC quotes its Start slack from now, which can pass the
  // P of a pick in the last cycles before its Start, so take such a pick to
  // begin by its own P, as start_by_projection holds it to.
  assign line_end = !free_valid_q ? cur_end :
      (pend_count != '0) ? earlier(free_ns_q, pend_start[0]) : free_ns_q;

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
  assign take_tail = take_first + take_span + shift_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] tail[MaxPending];
    if (!rst_n) begin
      proj_pair[0] <= '0;
      proj_pair[1] <= '0;
      proj_line <= '0;
      proj_tails <= '0;
      proj_line_next <= '0;
      proj_free <= '0;
    end else if (clear) begin
      proj_pair[0] <= now_ns;
      proj_pair[1] <= now_ns;
      proj_line <= now_ns;
      proj_tails <= now_ns;
      proj_line_next <= now_ns;
      proj_free <= now_ns;
    end else begin
      for (int k = 0; k < MaxPending; k++) begin
        tail[k] = (PendW'(k) < pend_count) ? pend_tail[k] : ct_end;
      end
      // Move every projection with the time base at a step, so that the
      // step changes no wait
      proj_pair[0] <= take ? take_tail : later_moved(tail[0], tail[1], shift_ns);
      proj_pair[1] <= later_moved(tail[2], ct_end, shift_ns);
      proj_line <= line_end + pend_total + shift_ns;
      proj_tails <= take ? take_tail : later_moved(proj_pair[0], proj_pair[1], shift_ns);
      proj_line_next <= proj_line + shift_ns;
      proj_free <= take ? take_tail : later_moved(proj_tails, proj_line_next, shift_ns);
    end
  end

  // A picked frame that cannot have been waiting this long was dropped on
  // its way, so forget it rather than keep its span
  assign pend_overdue = pend_count != '0 && $signed(now_ns - pend_start[0] - LongestSpanNs) > 0;
  assign ct_copy_start = tx_start && ct_due && ct_ahead == '0;
  assign pend_pop = ((tx_start && !ct_copy_start) || tx_withheld || pend_overdue) &&
      pend_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [PendW-1:0] kept;
    logic [31:0] added;
    if (!rst_n) begin
      cur_end <= '0;
      pend_count <= '0;
      for (int k = 0; k < MaxPending; k++) begin
        pend_start[k] <= '0;
        pend_span[k] <= '0;
        pend_tail[k] <= '0;
        pend_wire[k] <= '0;
        pend_tc[k] <= '0;
      end
      pend_again <= '0;
      pend_total <= '0;
    end else if (clear) begin
      cur_end <= now_ns;
      pend_count <= '0;
      pend_total <= '0;
    end else begin
      if (ct_copy_start) begin
        cur_end <= ct_end + shift_ns;
      end else if (ct_release) begin
        cur_end <= earlier(cur_end, now_ns + PickToWireNs + GapNs) + shift_ns;
      end else if (tx_start) begin
        cur_end <= now_ns + shift_ns + ((pend_count != '0) ? pend_span[0] : LongestSpanNs);
      end else if (tx_withheld) begin
        cur_end <= now_ns + DropNs + shift_ns;
      end else begin
        cur_end <= cur_end + shift_ns;
      end

      kept = pend_count - PendW'(pend_pop);
      added = take ? take_span : '0;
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
          pend_again[k] <= pend_again[k+1];
        end
      end
      if (take) begin
        pend_start[kept] <= take_first + shift_ns;
        pend_span[kept] <= take_span;
        pend_tail[kept] <= take_tail;
        pend_wire[kept] <= take_wire;
        pend_tc[kept] <= take_tc;
        pend_again[kept] <= take_again;
      end
      pend_count <= kept + PendW'(take);
      pend_total <= pend_total - (pend_pop ? pend_span[0] : '0) + added;
    end
  end

  // Track the class and projected last byte of the express frame on the wire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_armed <= 1'b0;
      cur_tc <= '0;
      cur_fin <= '0;
    end else if (clear) begin
      cur_armed <= 1'b0;
    end else begin
      cur_fin <= cur_fin + shift_ns;
      if (tx_start && pend_count != '0 && !ct_copy_start) begin
        cur_armed <= 1'b1;
        cur_tc <= pend_tc[0];
        cur_fin <= now_ns + pend_wire[0] + shift_ns;
      end else if (tx_free_valid || abort_now || ct_copy_start || !precedes(
              now_ns, cur_fin + GapNs
          )) begin
        cur_armed <= 1'b0;
      end
    end
  end

  // End a frame whose gate closes before it can finish. The frame stays
  // armed for a cycle after the MAC reports a free line, so a gate that
  // shuts in that cycle is ignored, because the frame has already ended.
  assign abort_now = cur_armed && !tx_start && !tx_free_valid && closes_first(
      gate.open[GateIdxW'(cur_tc)], gate.open_until[cur_tc], cur_fin, now_ns + AbortLeadNs
  );

  // Hand the next express frame back unsent when, started now, it would no
  // longer end before its class's gate closes, or when an older frame of its
  // class was ended or handed back and is still to be resent, so that it
  // cannot leave ahead of that resend. Of a held resend picked again, only a
  // resend picked again before it and cut again is older. A cut-through copy
  // due first is judged by cut-through.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withhold <= 1'b0;
    end else begin
      withhold <= !clear && pend_count != '0 && !(ct_due && ct_ahead == '0) &&
          (closes_first(gate.open[GateIdxW'(pend_tc[0])], gate.open_until[pend_tc[0]],
                        now_ns + StartLeadNs + pend_wire[0] + MarginNs,
                        now_ns + StartLeadNs + pend_wire[0] + MarginNs) ||
           (pend_again[0] ? again_hold[pend_tc[0]] : order_hold[pend_tc[0]]));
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
    end else if (clear) begin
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
        ct_end <= earlier(ct_end, now_ns + PickToWireNs + GapNs) + shift_ns;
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

  // The claim's class and charge go to the shaper, hold to the ranking, and
  // the check inputs feed only the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{ct_claim, take_ahead, check_pre_busy, check_pre_free, gate.hold,
                           gate.next_valid, gate.next_open, gate.next_ns};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // A pick must reach the wire before it is forgotten
  pending_started :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_overdue);

  no_pick_beyond_chain :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take |-> pend_count != PendW'(MaxPending) || pend_pop);

  // Follow the projected first byte of each pending pick, behind the
  // preemptable mPacket on the line when there is one
  logic [31:0] check_first;
  logic [31:0] check_first_ahead;
  logic [31:0] check_proj  [MaxPending];
  logic [31:0] check_line;
  assign check_line = check_pre_busy ? later(proj_free, check_pre_free) : proj_free;

  always_ff @(posedge clk) begin
    check_first <= later(check_line, now_ns + PickToWireNs) + shift_ns;
    check_first_ahead <= later(check_line, now_ns + AheadToWireNs) + shift_ns;
    for (int k = 0; k < MaxPending; k++) check_proj[k] <= check_proj[k] + shift_ns;
    if (pend_pop) begin
      for (int k = 0; k < MaxPending - 1; k++) check_proj[k] <= check_proj[k+1] + shift_ns;
    end
    if (take) begin
      check_proj[pend_count-PendW'(pend_pop)] <=
          (take_ahead ? check_first_ahead : check_first) + shift_ns;
    end
  end

  // Walk the pending picks in order, as the registered tails stand in for
  logic [31:0] check_chain;
  always_comb begin
    check_chain = line_end;
    for (int k = 0; k < MaxPending; k++) begin
      if (PendW'(k) < pend_count) check_chain = later(check_chain, pend_start[k]) + pend_span[k];
    end
  end

  // Compare the walk with the projection three cycles on, outside steps,
  // clears and the cycles behind a pick, and a pick's tail with the walk in
  // the next cycle
  logic [31:0] check_walk[3];
  logic [2:0] check_quiet;
  always_ff @(posedge clk) begin
    check_walk[0] <= later(check_chain, ct_end);
    check_walk[1] <= check_walk[0];
    check_walk[2] <= check_walk[1];
    check_quiet <= {check_quiet[1:0], rst_n && !clear && shift_ns == '0 && !take};
  end

  chain_matches_walk :
  assert property (@(posedge clk) disable iff (!rst_n || clear || shift_ns != '0)
      check_quiet == '1 |-> proj_free == check_walk[2]);

  pick_tail_is_latest :
  assert property (@(posedge clk) disable iff (!rst_n || clear || shift_ns != '0)
      take && shift_ns == '0 |=> proj_free == later(check_chain, ct_end));

  // The MAC is free again within the drop time after a hand-back
  int unsigned drop_age;
  always_ff @(posedge clk) begin
    if (!rst_n || tx_free_valid) drop_age <= 0;
    else if (tx_withheld || drop_age != 0) drop_age <= drop_age + 1;
  end

  drop_within_lead :
  assert property (@(posedge clk) disable iff (!rst_n || clear) drop_age <= DropCycles)
  else $error("gft_egr_proj %0d: MAC still dropping %0d cycles after a hand-back", Port, drop_age);

  // The guard band holds only while the port starts no later than projected
  start_by_projection :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      tx_start && pend_count != '0 |-> $signed(
      now_ns - check_proj[0]
  ) <= 0)
  else
    $error(
        "gft_egr_proj %0d: start at %0d ns after the projected %0d ns",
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
