// Cut-through permission per copy

module gft_ct_permit
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type dec_t = gft_decision_t,
    parameter type ct_sched_t = gft_ct_sched_t,
    parameter type ct_claim_t = gft_ct_claim_t,
    localparam int unsigned NumPorts = CFG.num_ports,
    localparam int unsigned DelayW = $clog2(CtMaxDelay + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [CtCycleW-1:0] cycle,
    input  logic [        31:0] now_ns,
    input  logic [MaxClasses-1:0] ct_classes,
    // Only the preemption and max SDU fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_port_cfg_t       port_cfg      [NumPorts+1],
    input  gft_gate_status_t    gate          [NumPorts],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CtCycleW-1:0] sof_cycle     [NumPorts][2],
    input  logic [  DelayW-1:0] line_delay    [NumPorts],
    input  ct_sched_t           ct_state      [NumPorts],
    input  logic [MaxClasses-1:0][NumPorts-1:0] held_copies [NumPorts],
    input  logic [NumPorts-1:0] ct_release,
    output logic [NumPorts-1:0] ct_hold,
    output logic [NumPorts-1:0] ct_claim_valid,
    output ct_claim_t           ct_claim      [NumPorts],
    output logic [NumPorts-1:0] ct_stored,
    input  logic                in_valid,
    input  dec_t                in,
    output logic                out_valid,
    output dec_t                out
);

  // Projected first byte, counted from the cycle the copy's first word leaves its wait. The
  // editor and the MAC need about 6 cycles to the Start word, and a port that frees up by
  // this cycle still lets the delimiter word leave inside the start window of S + 20.
  localparam int unsigned StartSlack = 7;
  // Cycles from the sample to the arming of the egress: the decision leaves one cycle after
  // the sample and arms the capture for the cycle after that
  localparam int signed MinLead = 2;
  // Gap after a claimed copy, the longest gap rounded up
  localparam logic [31:0] ClaimGapNs = 32'd128;
  localparam logic [31:0] MarginNs = 32'd25;
  // Words a released copy can still hold in the editor and MAC, with its gap
  localparam logic [31:0] ReleaseTailNs = 32'd384;
  localparam int unsigned RelW = 12;
  localparam int unsigned WireW = 15;
  localparam int unsigned LineW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  // Decisions that the writers do not show yet in held_copies
  localparam int unsigned Recent = 3;

  typedef struct packed {
    logic                          valid;
    dec_t                          dec;
    logic [NumPorts-1:0]           cand;
    logic [NumPorts-1:0]           ingress_ok;
    logic                          lead_ok;
    logic [NumPorts-1:0]           held;
    logic [NumPorts-1:0][RelW-1:0] rel_ns;
    logic [NumPorts-1:0][WireW-1:0] wire_ns;
    logic [NumPorts-1:0][LenW-1:0] wire_bytes;
  } stage2_t;

  // Stage 1: ingress conditions and the copies worth judging
  logic ingress_base;
  logic [NumPorts-1:0] ingress_ok;
  logic [NumPorts-1:0] cand;
  stage2_t s2;

  assign ingress_base = in_valid && !in.drop && (in.trap == TrapNone) &&
      (32'(in.ctx) < NumPorts) && (in.frer_role != FrerParked) && ct_classes[in.tc];

  always_comb begin
    for (int q = 0; q < NumPorts; q++) begin
      ingress_ok[q] = ingress_base && in.dest[q];
      cand[q] = ingress_ok[q] &&
          (!port_cfg[q].preempt_en || port_cfg[q].express_mask[in.tc]) &&
          (port_cfg[q].ct_max_sdu[in.tc] != '0);
    end
  end

  // Start and wire time of each candidate copy
  logic [LineW-1:0] line;
  logic signed [CtCycleW-1:0] lead;
  logic lead_ok;
  logic [NumPorts-1:0][RelW-1:0] rel_ns;
  logic [NumPorts-1:0][WireW-1:0] wire_ns;
  logic [NumPorts-1:0][LenW-1:0] wire_bytes;

  assign line = LineW'(in.ctx);

  // Count the lead from the next cycle, when the port state is sampled
  logic [NumPorts-1:0] held;

  always_comb begin
    logic [CtCycleW-1:0] line_sof;
    logic [DelayW-1:0] line_wait;
    line_sof = '0;
    line_wait = '0;
    held = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (line == LineW'(p)) begin
        line_sof = sof_cycle[p][in.slot];
        line_wait = line_delay[p];
        held = held_copies[p][in.tc];
      end
    end
    lead = '0;
    lead_ok = 1'b0;
    if (32'(in.ctx) < NumPorts) begin
      lead = $signed(line_sof + CtCycleW'(line_wait) - cycle - CtCycleW'(1));
      lead_ok = (lead >= CtCycleW'(MinLead)) && (lead <= CtCycleW'(CtMaxDelay));
    end
  end

  always_comb begin
    for (int q = 0; q < NumPorts; q++) begin
      logic pop;
      logic push;
      logic [LenW-1:0] max_sdu;
      logic [LenW-1:0] frame_bytes;
      logic [RelW-1:0] cycles;
      pop = in.in_tagged;
      push = !in.untag[q];
      max_sdu = port_cfg[q].ct_max_sdu[in.tc];
      if ((in.max_sdu != '0) && (in.max_sdu < max_sdu)) max_sdu = in.max_sdu;
      if (32'(max_sdu) > MaxFrameBytes) max_sdu = LenW'(MaxFrameBytes);
      cycles = RelW'(lead[6:0]) + RelW'(StartSlack) + RelW'(gft_ct_wait(pop, push, in.rtag_op));
      // Round 12.5 ns per cycle up to whole ns
      rel_ns[q] = RelW'(({cycles, 4'd0} + (RelW + 4)'({cycles, 3'd0}) + (RelW + 4)'(cycles) +
          (RelW + 4)'(1)) >> 1);
      // Count the limit, the word that passes it, the edits and FCS, padded to the minimum frame,
      // then the preamble
      frame_bytes = max_sdu + LenW'(8) + LenW'(gft_ct_growth(pop, push, in.rtag_op));
      if (frame_bytes < LenW'(MinFrameBytes)) frame_bytes = LenW'(MinFrameBytes);
      wire_bytes[q] = frame_bytes + LenW'(8);
      wire_ns[q] = {wire_bytes[q], 3'd0} + WireW'(MarginNs);
    end
  end

  // Stage 2: judge each copy against its port
  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    logic [ClassW-1:0]   tc;
    logic [NumPorts-1:0] stored;
  } recent_t;

  recent_t [Recent-1:0] recent;
  logic [NumPorts-1:0] behind;
  logic [NumPorts-1:0] permit;

  // Add the stored copies of the context's last decisions, which its writer does not show yet
  always_comb begin
    behind = s2.held;
    for (int r = 0; r < Recent; r++) begin
      if (recent[r].valid && (recent[r].ctx == s2.dec.ctx) && (recent[r].tc == s2.dec.tc)) begin
        behind = behind | recent[r].stored;
      end
    end
  end

  logic [NumPorts-1:0][31:0] start_ns;
  logic [NumPorts-1:0] claim_live;
  logic [NumPorts-1:0][31:0] claim_end;

  always_comb begin
    for (int q = 0; q < NumPorts; q++) begin
      logic [ClassW-1:0] tc;
      logic [MaxClasses-1:0] above;
      logic [31:0] free_rel;
      logic [31:0] claim_rel;
      logic [31:0] close_rel;
      logic free_ok;
      logic gate_ok;
      tc = s2.dec.tc;
      above = ~((MaxClasses'(2) << tc) - 1'b1);
      free_rel = ct_state[q].free_ns - now_ns;
      claim_rel = claim_end[q] + ClaimGapNs - now_ns;
      close_rel = gate[q].open_until[tc] - now_ns;
      free_ok = ($signed(free_rel) <= $signed({20'd0, s2.rel_ns[q]})) &&
          (!claim_live[q] || ($signed(claim_rel) <= $signed({20'd0, s2.rel_ns[q]})));
      gate_ok = gate[q].open[$clog2(MaxGates)'(tc)] &&
          ($signed(close_rel) >= $signed(32'(s2.rel_ns[q]) + 32'(s2.wire_ns[q])));
      start_ns[q] = now_ns + 32'(s2.rel_ns[q]);
      permit[q] = s2.cand[q] && s2.lead_ok && ct_state[q].class_empty[tc] && !behind[q] &&
          ((ct_state[q].elig & above) == '0) && free_ok && gate_ok;
    end
  end

  // Advance the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
      out_valid <= 1'b0;
      out <= '0;
      ct_claim_valid <= '0;
      ct_stored <= '0;
      claim_live <= '0;
      claim_end <= '0;
      recent <= '0;
      for (int q = 0; q < NumPorts; q++) begin
        ct_claim[q] <= '0;
      end
    end else begin
      s2.valid <= in_valid;
      s2.cand <= cand;
      s2.ingress_ok <= ingress_ok;
      s2.lead_ok <= lead_ok;
      s2.held <= held;
      s2.rel_ns <= rel_ns;
      s2.wire_ns <= wire_ns;
      s2.wire_bytes <= wire_bytes;
      if (in_valid) begin
        s2.dec <= in;
      end

      out_valid <= s2.valid;
      if (s2.valid) begin
        out <= s2.dec;
        out.ct_mask <= MaskW'(permit);
      end
      ct_claim_valid <= permit;
      ct_stored <= s2.ingress_ok & ~permit;

      recent[0].valid <= s2.valid && !s2.dec.drop;
      recent[0].ctx <= s2.dec.ctx;
      recent[0].tc <= s2.dec.tc;
      recent[0].stored <= s2.dec.dest[NumPorts-1:0] & ~permit;
      for (int r = 1; r < Recent; r++) begin
        recent[r] <= recent[r-1];
      end

      for (int q = 0; q < NumPorts; q++) begin
        if (permit[q]) begin
          ct_claim[q].tc <= s2.dec.tc;
          ct_claim[q].start_ns <= start_ns[q];
          ct_claim[q].end_ns <= start_ns[q] + 32'(s2.wire_ns[q]) - MarginNs;
          ct_claim[q].wire_bytes <= s2.wire_bytes[q];
          claim_live[q] <= 1'b1;
          claim_end[q] <= start_ns[q] + 32'(s2.wire_ns[q]) - MarginNs;
        end else if (ct_release[q] && claim_live[q]) begin
          // A copy at its limit can end before the tail of a released copy
          if ($signed(now_ns + ReleaseTailNs - claim_end[q]) < 0) begin
            claim_end[q] <= now_ns + ReleaseTailNs;
          end
        end else if ($signed(now_ns - claim_end[q]) > 0) begin
          // Forget a claim once it has ended, before its time can wrap
          claim_live[q] <= 1'b0;
        end
      end
    end
  end

  // Hold the scheduler from the first stage until the claim lands
  assign ct_hold = cand | (s2.valid ? s2.cand : '0) | ct_claim_valid;

`ifndef SYNTHESIS
  permit_only_candidates :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_claim_valid != '0 |-> out_valid && (MaskW'(ct_claim_valid) == out.ct_mask));

  permit_within_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out.ct_mask & ~out.dest) == '0);

  claim_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out.ct_mask == '0) || !out.drop);
`endif

endmodule
