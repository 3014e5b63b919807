// Egress scheduler with length-aware guard band

module gft_egr_sched
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Port = 0,
    // One wheel turn for the first beat, then the fixed path through the
    // reader, editor and MAC up to the Start word
    parameter int unsigned PickToWireCycles = gft_wheel_slots(CFG) + 14,
    parameter int unsigned PickLeadCycles = 24,
    parameter int unsigned HeadCycles = 3,
    parameter type qhead_t = gft_qhead_t,
    parameter type gate_t = gft_gate_status_t,
    parameter type pick_t = gft_pick_t,
    localparam int unsigned NumClasses = CFG.num_classes
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  qhead_t                     qhead        [NumClasses],
    input  gate_t                      gate,
    input  gft_now_t                   now,
    input  gft_step_t                  step,
    input  gft_port_cfg_t              port_cfg,
    input  logic                       tx_start,
    input  logic                       tx_free_valid,
    input  logic          [      31:0] tx_free_ns,
    output logic                       deq_valid,
    output logic          [ClassW-1:0] deq_tc,
    output logic                       pick_valid,
    input  logic                       pick_ready,
    output pick_t                      pick
);

  localparam bit IsCpu = (Port == CFG.num_ports);

  // Wire bytes of a frame besides its stored length
  localparam int unsigned PreambleBytes = 8;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned EditBytes = 10;
  localparam int unsigned MaxGapBytes = 15;
  localparam int unsigned MinEditedBytes = MinFrameBytes - FcsBytes;

  // One extra cycle covers the eligibility register ahead of the pick
  localparam logic [31:0] PickToWireNs = 32'(((PickToWireCycles + 1) * 25 + 1) / 2);
  localparam logic [31:0] WindowNs = 32'(((PickToWireCycles + PickLeadCycles) * 25 + 1) / 2);
  localparam logic [31:0] MarginNs = 32'd25;
  localparam logic [31:0] SlotSlackNs = 32'd64;
  localparam int unsigned HoldW = $clog2(HeadCycles + 2);
  localparam int unsigned MaxPending = 3;
  localparam int unsigned PendW = 2;
  localparam logic [31:0] LongestSpanNs =
      32'((MaxFrameBytes + EditBytes + PreambleBytes + MaxGapBytes) * 8) + SlotSlackNs;
  localparam int unsigned IndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;

  logic soft_reset;
  logic [31:0] now_ns;
  logic [31:0] proj_free;
  logic [31:0] proj_next;
  logic [HoldW-1:0] hold;
  logic [31:0] shift_ns;
  logic [NumClasses-1:0] elig_q;
  logic [31:0] reach_q;
  logic [31:0] span_q[NumClasses];
  logic [PendW-1:0] pend_count;
  logic [31:0] pend_start[MaxPending];
  logic [31:0] pend_span[MaxPending];
  logic [31:0] cur_end;
  logic pend_pop;
  logic pend_overdue;
  gft_qentry_t head_q[NumClasses];
  logic window_q;
  logic any_elig;
  logic [IndexW-1:0] winner;
  logic take;

  assign soft_reset = port_cfg.soft_reset && !IsCpu;
  assign now_ns = now.lin[31:0];
  assign shift_ns = step.apply ? step.delta_ns[31:0] : '0;

  // Rank the classes one cycle ahead of the pick
  always_ff @(posedge clk or negedge rst_n) begin
    logic [31:0] first;
    logic [31:0] reach;
    logic [LenW:0] edited;
    logic [31:0] wire_ns;
    logic [31:0] frame_end;
    logic fits;
    if (!rst_n) begin
      elig_q   <= '0;
      window_q <= 1'b0;
      reach_q  <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        span_q[c] <= '0;
        head_q[c] <= '0;
      end
    end else begin
      reach = now_ns + PickToWireNs;
      first = later(proj_free, reach);
      reach_q  <= reach + shift_ns;
      window_q <= IsCpu || $signed(now_ns + WindowNs - proj_free) >= 0;
      for (int c = 0; c < NumClasses; c++) begin
        edited = (LenW + 1)'(qhead[c].entry.len) + (LenW + 1)'(EditBytes);
        if (edited < (LenW + 1)'(MinEditedBytes)) begin
          edited = (LenW + 1)'(MinEditedBytes);
        end
        wire_ns = (32'(edited) + 32'(PreambleBytes + FcsBytes)) << 3;
        frame_end = first + wire_ns + MarginNs;
        fits = IsCpu || $signed(gate.open_until[c] - frame_end) >= 0;
        elig_q[c] <= qhead[c].valid && (IsCpu || gate.open[c]) && fits && !soft_reset;
        span_q[c] <= wire_ns + 32'(MaxGapBytes * 8) + SlotSlackNs;
        head_q[c] <= qhead[c].entry;
      end
    end
  end

  // Strict priority, the highest class wins
  always_comb begin
    winner = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (elig_q[c]) begin
        winner = IndexW'(c);
      end
    end
  end

  assign any_elig = |elig_q;

  // Offer a pick only while the reader is ready, so it is taken at once
  assign take = any_elig && hold == '0 && window_q && !soft_reset && pick_ready &&
      (IsCpu || pend_count != PendW'(MaxPending));
  assign pick_valid = take;
  assign pick.frame = head_q[winner].frame;
  assign pick.len = head_q[winner].len;
  assign pick.tc = ClassW'(winner);
  assign deq_valid = take;
  assign deq_tc = ClassW'(winner);

  // Compare linear times by signed difference
  function automatic logic [31:0] later(logic [31:0] a, logic [31:0] b);
    return ($signed(a - b) > 0) ? a : b;
  endfunction

  // Chain the picked frames that have not started onto the end of the
  // current one. The MAC's figure is exact once its last word is in, and
  // until then the end is projected from the Start.
  always_comb begin
    logic [31:0] chain;
    chain = tx_free_valid ? tx_free_ns : cur_end;
    for (int k = 0; k < MaxPending; k++) begin
      if (PendW'(k) < pend_count) begin
        chain = later(chain, pend_start[k]) + pend_span[k];
      end
    end
    proj_next = chain;
  end

  // A picked frame that cannot have been waiting this long was dropped on
  // its way, so forget it rather than keep its span
  assign pend_overdue = pend_count != '0 && $signed(now_ns - pend_start[0] - LongestSpanNs) > 0;
  assign pend_pop = (tx_start || pend_overdue) && pend_count != '0;

  // Pending picks, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    logic [PendW-1:0] kept;
    if (!rst_n) begin
      proj_free <= '0;
      cur_end <= '0;
      pend_count <= '0;
      hold <= '0;
      for (int k = 0; k < MaxPending; k++) begin
        pend_start[k] <= '0;
        pend_span[k]  <= '0;
      end
    end else if (soft_reset || IsCpu) begin
      proj_free <= now_ns;
      cur_end <= now_ns;
      pend_count <= '0;
      hold <= take ? HoldW'(HeadCycles + 1) : ((hold != '0) ? hold - 1'b1 : '0);
    end else begin
      // Move every projection with the time base at a step, so that the
      // step changes no wait
      proj_free <= proj_next + shift_ns;

      if (take) begin
        hold <= HoldW'(HeadCycles + 1);
      end else if (hold != '0) begin
        hold <= hold - 1'b1;
      end

      if (tx_start) begin
        cur_end <= now_ns + shift_ns + ((pend_count != '0) ? pend_span[0] : LongestSpanNs);
      end else begin
        cur_end <= cur_end + shift_ns;
      end

      kept = pend_count - PendW'(pend_pop);
      for (int k = 0; k < MaxPending; k++) begin
        pend_start[k] <= pend_start[k] + shift_ns;
      end
      if (pend_pop) begin
        for (int k = 0; k < MaxPending - 1; k++) begin
          pend_start[k] <= pend_start[k+1] + shift_ns;
          pend_span[k]  <= pend_span[k+1];
        end
      end
      if (take) begin
        pend_start[kept] <= reach_q + shift_ns;
        pend_span[kept]  <= span_q[winner];
      end
      pend_count <= kept + PendW'(take);
    end
  end

  // The CPU instance has neither gates nor a MAC
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{now.ptp, now.lin[63:32], now.tick, now.tick_pulse, step.pending, gate.hold,
                           gate.open[MaxGates-1:NumClasses], port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  pick_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_ready);

  dequeue_with_pick :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid == (pick_valid && pick_ready));

  // Give the queue manager time to present the next head
  head_settles :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take [* HeadCycles + 1]);

  quiet_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |-> !pick_valid && !deq_valid);

  // A pick must reach the wire before it is forgotten
  pending_started :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_overdue);

  // Follow the projected first byte of each pending pick
  logic [31:0] check_first;
  logic [31:0] check_proj  [MaxPending];
  always_ff @(posedge clk) begin
    check_first <= later(proj_free, now_ns + PickToWireNs) + shift_ns;
    for (int k = 0; k < MaxPending; k++) check_proj[k] <= check_proj[k] + shift_ns;
    if (pend_pop) begin
      for (int k = 0; k < MaxPending - 1; k++) check_proj[k] <= check_proj[k+1] + shift_ns;
    end
    if (take) check_proj[pend_count-PendW'(pend_pop)] <= check_first + shift_ns;
  end

  // The guard band holds only while the port starts no later than projected
  start_by_projection :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || IsCpu)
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
