// Cut-through permission unit test

module tb_ct_permit;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned Classes = CFG.num_classes;
  localparam int unsigned DelayW = $clog2(CtMaxDelay + 1);
  localparam int unsigned Decisions = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_ct_permit: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_ct_permit: FAIL %s at %0t", what, $time);
    end
  endtask

  logic [CtCycleW-1:0] cycle;
  logic [31:0] now_ns;
  logic [MaxClasses-1:0] ct_classes;
  gft_port_cfg_t port_cfg[Ports+1];
  gft_gate_status_t gate[Ports];
  logic [CtCycleW-1:0] sof_cycle[Ports][2];
  logic [DelayW-1:0] line_delay[Ports];
  gft_ct_sched_t ct_state[Ports];
  logic [MaxClasses-1:0][Ports-1:0] held_copies[Ports];
  logic [Ports-1:0] ct_release;
  logic [Ports-1:0] ct_hold;
  logic [Ports-1:0] ct_claim_valid;
  gft_ct_claim_t ct_claim[Ports];
  logic [Ports-1:0] ct_stored;
  logic in_valid;
  gft_decision_t in;
  logic out_valid;
  gft_decision_t out;

  gft_ct_permit #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cycle         (cycle),
      .now_ns        (now_ns),
      .ct_classes    (ct_classes),
      .port_cfg      (port_cfg),
      .gate          (gate),
      .sof_cycle     (sof_cycle),
      .line_delay    (line_delay),
      .ct_state      (ct_state),
      .held_copies   (held_copies),
      .ct_release    (ct_release),
      .ct_hold       (ct_hold),
      .ct_claim_valid(ct_claim_valid),
      .ct_claim      (ct_claim),
      .ct_stored     (ct_stored),
      .in_valid      (in_valid),
      .in            (in),
      .out_valid     (out_valid),
      .out           (out)
  );

  // Cycle count and a clock of 12.5 ns made of 12 and 13 ns steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle  <= '0;
      now_ns <= 32'hffff_f000;
    end else begin
      cycle  <= cycle + 1'b1;
      now_ns <= now_ns + (cycle[0] ? 32'd13 : 32'd12);
    end
  end

  // Reference rules of the specification, in whole ns rounded up
  typedef struct {
    logic [Ports-1:0] permit;
    gft_ct_claim_t    claim[Ports];
    logic [Ports-1:0] stored;
  } verdict_t;

  logic [Ports-1:0] claimed;
  logic [31:0] claim_end[Ports];
  int unsigned reasons[string];

  // Stored copies of the decisions of the last three cycles, which no writer shows yet
  localparam int Recent = 3;

  typedef struct {
    logic [CtCycleW-1:0] judged;
    logic [CtxW-1:0]     ctx;
    logic [ClassW-1:0]   tc;
    logic [Ports-1:0]    stored;
  } recent_t;

  recent_t recent[$];

  function automatic logic [Ports-1:0] behind_of(input gft_decision_t d,
                                                 input logic [CtCycleW-1:0] judge_cycle);
    logic [Ports-1:0] behind;
    behind = (32'(d.ctx) < Ports) ? held_copies[d.ctx][d.tc] : '0;
    foreach (recent[r]) begin
      if (32'(CtCycleW'(judge_cycle - recent[r].judged)) <= Recent && recent[r].ctx == d.ctx &&
          recent[r].tc == d.tc)
        behind |= recent[r].stored;
    end
    return behind;
  endfunction

  // Keep the stored copies of a judged decision for the next ones
  task automatic remember(input gft_decision_t d, input logic [CtCycleW-1:0] judge_cycle,
                          input logic [Ports-1:0] permit);
    recent_t entry;
    if (d.drop) return;
    entry.judged = judge_cycle;
    entry.ctx = d.ctx;
    entry.tc = d.tc;
    entry.stored = d.dest[Ports-1:0] & ~permit;
    recent.push_back(entry);
    if (recent.size() > 4) void'(recent.pop_front());
  endtask

  // Limits at which the longest copy, with any edit, is padded by 8 bytes or more
  localparam int ShortLimits[5] = '{1, 12, 24, 30, 36};

  // Start allowance after the copy's wait, in cycles
  localparam int StartSlack = 7;

  // Wire time of the removed bytes in whole cycles: 4 bytes 32 ns, 6 bytes 48 ns, 10 bytes 80 ns
  function automatic int removed_wait(input bit tag_removed, input bit rtag_removed);
    int bytes;
    bytes = (tag_removed ? 4 : 0) + (rtag_removed ? 6 : 0);
    return (bytes * 8 * 10 + 124) / 125;
  endfunction

  // Bytes on the wire of the longest copy: preamble, the limit, the word that passes it, the
  // edits and FCS, a short copy padded to 64 bytes
  function automatic int wire_bytes_of(input int limit, input int growth);
    int frame_bytes;
    frame_bytes = limit + 4 + growth + 4;
    if (frame_bytes < 64) frame_bytes = 64;
    return 8 + frame_bytes;
  endfunction

  function automatic verdict_t judge(input gft_decision_t d, input logic [CtCycleW-1:0] judge_cycle,
                                     input logic [31:0] judge_ns);
    verdict_t v;
    logic [Ports-1:0] behind;
    behind = behind_of(d, judge_cycle);
    for (int q = 0; q < Ports; q++) begin
      logic ingress;
      logic cand;
      int lead;
      int wait_cycles;
      int limit;
      int growth;
      int rel;
      int wire_len;
      logic pop;
      logic push;
      logic higher;
      v.claim[q] = '0;
      ingress = !d.drop && d.trap == TrapNone && 32'(d.ctx) < Ports && d.frer_role != FrerParked &&
          ct_classes[d.tc] && d.dest[q];
      cand = ingress && (!port_cfg[q].preempt_en || port_cfg[q].express_mask[d.tc]) &&
          port_cfg[q].ct_max_sdu[d.tc] != 0;
      lead = 32'(d.ctx) < Ports ?
          int'($signed(CtCycleW'(sof_cycle[d.ctx][d.slot] + line_delay[d.ctx] - judge_cycle))) : 0;
      pop = d.in_tagged;
      push = !d.untag[q];
      wait_cycles = removed_wait(pop && !push, d.rtag_op == RtagStrip);
      growth = ((push && !pop) ? 4 : 0) + ((d.rtag_op == RtagInsert) ? 6 : 0);
      limit = port_cfg[q].ct_max_sdu[d.tc];
      if (d.max_sdu != 0 && d.max_sdu < limit) limit = d.max_sdu;
      if (limit > MaxFrameBytes) limit = MaxFrameBytes;
      rel = ((lead + StartSlack + wait_cycles) * 25 + 1) / 2;
      wire_len = wire_bytes_of(limit, growth) * 8;
      higher = 1'b0;
      for (int c = 0; c < MaxClasses; c++) if (c > d.tc && ct_state[q].elig[c]) higher = 1'b1;
      v.permit[q] = 1'b0;
      if (!cand) begin
        if (ingress) reasons["port setting"]++;
      end else if (lead < 2 || lead > 64) reasons["late decision"]++;
      else if (!ct_state[q].class_empty[d.tc]) reasons["class queued"]++;
      else if (behind[q]) reasons["earlier frame of the context not enqueued"]++;
      else if (higher) reasons["higher class eligible"]++;
      else if ($signed(ct_state[q].free_ns - judge_ns) > rel) reasons["port busy"]++;
      else if (claimed[q] && $signed(claim_end[q] + 128 - judge_ns) > rel) reasons["earlier copy"]++;
      else if (!gate[q].open[d.tc]) reasons["gate closed"]++;
      else if ($signed(gate[q].open_until[d.tc] - judge_ns) < rel + wire_len + 25) reasons["gate closes"]++;
      else begin
        reasons["permitted"]++;
        v.permit[q] = 1'b1;
        v.claim[q].tc = d.tc;
        v.claim[q].start_ns = judge_ns + rel;
        v.claim[q].end_ns = judge_ns + rel + wire_len;
        v.claim[q].wire_bytes = LenW'(wire_bytes_of(limit, growth));
      end
      v.stored[q] = ingress && !v.permit[q];
    end
    return v;
  endfunction

  // Random inputs, near the edges of each condition
  function automatic logic [31:0] near(input logic [31:0] base, input int spread);
    return base + 32'($urandom_range(2 * spread) - spread);
  endfunction

  task automatic randomize_ports(input logic [31:0] base_ns);
    ct_classes = MaxClasses'($urandom);
    for (int q = 0; q < Ports; q++) begin
      port_cfg[q].preempt_en = ($urandom_range(5) == 0);
      port_cfg[q].express_mask = MaxClasses'($urandom);
      for (int c = 0; c < MaxClasses; c++) begin
        unique case ($urandom_range(9))
          0: port_cfg[q].ct_max_sdu[c] = '0;
          1: port_cfg[q].ct_max_sdu[c] = LenW'($urandom);
          2: port_cfg[q].ct_max_sdu[c] = LenW'($urandom_range(1518, 60));
          default: port_cfg[q].ct_max_sdu[c] = LenW'($urandom_range(300, 60));
        endcase
        gate[q].open[c] = ($urandom_range(7) != 0);
        gate[q].open_until[c] = near(base_ns + 32'd14000, 12000);
      end
      ct_state[q].free_ns = near(base_ns + 32'd800, 1000);
      ct_state[q].class_empty = ~MaxClasses'($urandom_range(255) & $urandom_range(255) & $urandom_range(255));
      ct_state[q].elig = MaxClasses'($urandom_range(255) & $urandom_range(255) & $urandom_range(255));
      sof_cycle[q][0] = CtCycleW'($urandom);
      sof_cycle[q][1] = CtCycleW'($urandom);
      line_delay[q] = DelayW'($urandom_range(CtMaxDelay, CtMinDelay));
      for (int c = 0; c < MaxClasses; c++) begin
        held_copies[q][c] = ($urandom_range(3) == 0) ? Ports'($urandom & $urandom & $urandom) : '0;
      end
    end
  endtask

  task automatic randomize_decision();
    in = '0;
    in.ctx = CtxW'($urandom_range(Ports + 2));
    in.slot = 1'($urandom);
    in.drop = ($urandom_range(15) == 0);
    in.dest = in.drop ? '0 : MaskW'($urandom) & MaskW'((64'd1 << (Ports + 1)) - 1);
    in.tc = ClassW'($urandom_range(Classes - 1));
    in.in_tagged = 1'($urandom);
    in.untag = MaskW'($urandom);
    in.rtag_op = gft_rtag_op_e'($urandom_range(2));
    in.frer_role = gft_frer_role_e'($urandom_range(2));
    in.max_sdu = ($urandom_range(3) == 0) ? LenW'($urandom_range(1600, 60)) : '0;
    in.trap = ($urandom_range(15) == 0) ? TrapPtp : TrapNone;
    // Put the start of the frame a little before or well inside the line
    if (32'(in.ctx) < Ports) begin
      sof_cycle[in.ctx][in.slot] = cycle + CtCycleW'(1) - CtCycleW'(line_delay[in.ctx]) +
          CtCycleW'($urandom_range(CtMaxDelay + 8));
      // Now and then start a copy right at the end of an earlier claim
      for (int q = 0; q < Ports; q++) begin
        if (claimed[q] && in.dest[q] && $urandom_range(1) == 0) begin
          int gap;
          int lead;
          int wait_cycles;
          wait_cycles = removed_wait(in.in_tagged && in.untag[q], in.rtag_op == RtagStrip);
          gap = int'($signed(claim_end[q] + 32'd128 - now_ns - 32'd12));
          lead = (gap * 2) / 25 - StartSlack - wait_cycles + $urandom_range(2) - 1;
          if (lead >= 2 && lead <= 60) begin
            sof_cycle[in.ctx][in.slot] = cycle + CtCycleW'(1 + lead) - CtCycleW'(line_delay[in.ctx]);
            ct_state[q].free_ns = now_ns;
            ct_state[q].class_empty = '1;
            ct_state[q].elig = '0;
            break;
          end
        end
      end
    end
  endtask

  // Hold each set of inputs for the two cycles of the decision, then compare
  verdict_t want;
  int unsigned permits = 0;
  int unsigned releases = 0;

  initial begin
    in_valid = 1'b0;
    in = '0;
    ct_classes = '0;
    for (int q = 0; q <= Ports; q++) port_cfg[q] = '0;
    for (int q = 0; q < Ports; q++) begin
      gate[q] = '0;
      ct_state[q] = '0;
      sof_cycle[q][0] = '0;
      sof_cycle[q][1] = '0;
      line_delay[q] = DelayW'(CtMinDelay);
      held_copies[q] = '0;
    end
    claimed = '0;
    ct_release = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    $display("tb_ct_permit: %0d random decisions over %0d ports", Decisions, Ports);
    for (int n = 0; n < Decisions; n++) begin
      #1;
      randomize_ports(now_ns);
      randomize_decision();
      in_valid = 1'b1;
      #1;
      check((ct_hold & ~ct_claim_valid) == (want_hold() & ~ct_claim_valid) &&
            (ct_hold & want_hold()) == want_hold(),
            "hold raised with the decision");
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      want = judge(in, cycle, now_ns);
      remember(in, cycle, want.permit);
      @(posedge clk);
      #1;
      check(out_valid, "decision passed on");
      check(out.dest == in.dest && out.ctx == in.ctx && out.tc == in.tc, "decision fields kept");
      check(out.ct_mask == MaskW'(want.permit), $sformatf("permit %b, expected %b", out.ct_mask, want.permit));
      check(ct_claim_valid == want.permit, "claims follow the permits");
      check(ct_stored == want.stored, "stored copies reported");
      check((ct_hold & want.permit) == want.permit, "hold until the claim lands");
      for (int q = 0; q < Ports; q++) begin
        if (want.permit[q]) begin
          check(ct_claim[q] == want.claim[q], $sformatf("claim of port %0d", q));
          claimed[q] = 1'b1;
          claim_end[q] = want.claim[q].end_ns;
          permits++;
        end
      end
      // Release some of the new claims early, as a copy that has left the mux
      ct_release = '0;
      for (int q = 0; q < Ports; q++) begin
        if (want.permit[q] && $urandom_range(1) == 0) begin
          ct_release[q] = 1'b1;
          if ($signed(now_ns + 32'd384 - claim_end[q]) < 0) claim_end[q] = now_ns + 32'd384;
          releases++;
        end
      end
      @(posedge clk);
      #1;
      ct_release = '0;
      repeat ($urandom_range(1, 0)) @(posedge clk);
      // Let the claims run out now and then
      if (n % 20 == 19) repeat (250) @(posedge clk);
    end

    // Two decisions in consecutive cycles for one idle port: the later one sees the claim
    // of the earlier one, which the port state does not show yet
    $display("tb_ct_permit: decisions in consecutive cycles for one port");
    repeat (2000) @(posedge clk);
    claimed = '0;
    for (int n = 0; n < 40; n++) begin
      gft_decision_t first;
      gft_decision_t second;
      int unsigned q;
      q = $urandom_range(Ports - 1);
      #1;
      ct_classes = '1;
      for (int p = 0; p < Ports; p++) begin
        port_cfg[p].preempt_en = 1'b0;
        for (int c = 0; c < MaxClasses; c++) begin
          port_cfg[p].ct_max_sdu[c] = LenW'(100);
          gate[p].open[c] = 1'b1;
          gate[p].open_until[c] = now_ns + 32'd100000;
        end
        ct_state[p].free_ns = now_ns;
        ct_state[p].class_empty = '1;
        ct_state[p].elig = '0;
        line_delay[p] = DelayW'(40);
        held_copies[p] = '0;
      end
      first = '0;
      first.ctx = CtxW'(n % Ports);
      first.slot = 1'($urandom);
      first.dest = MaskW'(1) << q;
      first.tc = ClassW'($urandom_range(Classes - 1));
      first.frer_role = FrerNone;
      first.trap = TrapNone;
      second = first;
      second.ctx = CtxW'((n + 1) % Ports);
      second.slot = 1'($urandom);
      sof_cycle[first.ctx][first.slot] = cycle - CtCycleW'(20);
      sof_cycle[second.ctx][second.slot] = cycle - CtCycleW'(19);
      in = first;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in = second;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      check(out_valid && out.ct_mask[q] && ct_claim_valid[q], $sformatf(
            "round %0d: the earlier copy to port %0d cuts through", n, q));
      @(posedge clk);
      #1;
      check(out_valid && !out.ct_mask[q] && ct_stored[q], $sformatf(
            "round %0d: the later copy to port %0d is stored", n, q));
      repeat (250) @(posedge clk);
    end

    // A frame stored to a busy class holds back the next frame of its context and class,
    // first through the permission's own record, then through the writer's held copies
    $display("tb_ct_permit: a stored frame and the next frame of its context and class");
    for (int n = 0; n < 60; n++) begin
      gft_decision_t first;
      gft_decision_t second;
      gft_decision_t other;
      int unsigned q;
      int unsigned gap;
      q = $urandom_range(Ports - 1);
      gap = n % 5;
      #1;
      set_idle_ports();
      first = '0;
      first.ctx = CtxW'($urandom_range(Ports - 1));
      first.slot = 1'($urandom);
      first.dest = MaskW'(1) << q;
      first.tc = ClassW'($urandom_range(Classes - 1));
      first.frer_role = FrerNone;
      first.trap = TrapNone;
      second = first;
      second.slot = !first.slot;
      other = second;
      other.ctx = CtxW'((32'(first.ctx) + 1) % Ports);
      sof_cycle[first.ctx][first.slot] = cycle - CtCycleW'(20);
      sof_cycle[second.ctx][second.slot] = cycle - CtCycleW'(19);

      // Store the first copy behind a queued frame of its class
      ct_state[q].class_empty[first.tc] = 1'b0;
      in = first;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in = second;
      in_valid = (gap == 0);
      @(posedge clk);
      #1;
      check(out_valid && out.ctx == first.ctx && !out.ct_mask[q] && ct_stored[q], $sformatf(
            "round %0d: the first copy to port %0d is stored", n, q));

      // Offer the next frame with the queue empty, the writer showing the first copy from the
      // fourth cycle on
      ct_state[q].class_empty = '1;
      if (gap >= Recent) held_copies[first.ctx][first.tc][q] = 1'b1;
      if (gap > 0) begin
        in_valid = 1'b0;
        repeat (gap - 1) @(posedge clk);
        #1;
        sof_cycle[second.ctx][second.slot] = cycle - CtCycleW'(19);
        in_valid = 1'b1;
        @(posedge clk);
        #1;
      end
      in_valid = 1'b0;
      @(posedge clk);
      #1;
      check(out_valid && out.ctx == second.ctx && !out.ct_mask[q] && ct_stored[q], $sformatf(
            "round %0d: the next frame %0d cycles behind stays behind its stored copy to port %0d",
            n, gap + 1, q));

      // A frame of another context is not held back
      sof_cycle[other.ctx][other.slot] = cycle - CtCycleW'(19);
      in = other;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      @(posedge clk);
      #1;
      check(out_valid && out.ctx == other.ctx && out.ct_mask[q] && ct_claim_valid[q], $sformatf(
            "round %0d: a frame of another context cuts through to port %0d", n, q));
      repeat (250) @(posedge clk);

      // Once the stored copy is enqueued the context cuts through again, and a copy of another
      // class is never held back
      #1;
      set_idle_ports();
      if (Classes > 1) begin
        held_copies[first.ctx][first.tc][q] = 1'b1;
        second.tc = ClassW'((32'(first.tc) + 1) % Classes);
      end
      sof_cycle[second.ctx][second.slot] = cycle - CtCycleW'(19);
      in = second;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      @(posedge clk);
      #1;
      check(out_valid && out.ct_mask[q] && ct_claim_valid[q], $sformatf(
            "round %0d: the context cuts through to port %0d once nothing is held", n, q));
      repeat (250) @(posedge clk);
    end

    // A copy cut short by a small limit is padded to 64 bytes, and a second copy to its port from
    // another context is judged to start after the unpadded end but before the padded one
    $display("tb_ct_permit: a short copy and the next copy to its port");
    for (int n = 0; n < 40; n++) begin
      gft_decision_t first;
      gft_decision_t second;
      verdict_t v;
      int unsigned q;
      int growth;
      int lead;
      int target;
      int wait_cycles;
      logic [31:0] short_end;
      logic [31:0] padded_end;
      logic [31:0] start_ns;
      q = $urandom_range(Ports - 1);
      #1;
      set_idle_ports();
      first = '0;
      first.ctx = CtxW'(n % Ports);
      first.slot = 1'($urandom);
      first.dest = MaskW'(1) << q;
      first.tc = ClassW'($urandom_range(Classes - 1));
      first.in_tagged = 1'($urandom);
      first.untag = MaskW'($urandom);
      first.rtag_op = gft_rtag_op_e'($urandom_range(2));
      first.frer_role = FrerNone;
      first.trap = TrapNone;
      port_cfg[q].ct_max_sdu[first.tc] = LenW'(ShortLimits[n % 5]);
      second = first;
      second.ctx = CtxW'((n + 1) % Ports);
      second.slot = 1'($urandom);
      sof_cycle[first.ctx][first.slot] = cycle + CtCycleW'(1 + 2) - CtCycleW'(line_delay[first.ctx]);
      in = first;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      v = judge(first, cycle, now_ns);
      @(posedge clk);
      #1;
      check(out_valid && out.ct_mask[q] && ct_claim_valid[q] && v.permit[q] && ct_claim[q] == v.claim[q],
            $sformatf("round %0d: the copy to port %0d at a limit of %0d cuts through with a claim of %0d bytes, %0d expected",
                      n, q, ShortLimits[n % 5], ct_claim[q].wire_bytes, v.claim[q].wire_bytes));

      claimed[q] = 1'b1;
      claim_end[q] = v.claim[q].end_ns;

      // Aim the second copy's start halfway between the unpadded and the padded end, gap included
      growth = ((!first.untag[q] && !first.in_tagged) ? 4 : 0) + ((first.rtag_op == RtagInsert) ? 6 : 0);
      wait_cycles = removed_wait(first.in_tagged && first.untag[q], first.rtag_op == RtagStrip);
      short_end = v.claim[q].start_ns + 32'((ShortLimits[n % 5] + 16 + growth) * 8);
      target = int'(short_end - now_ns) + 128 + int'(v.claim[q].end_ns - short_end) / 2 - 12;
      lead = (target * 2) / 25 - StartSlack - wait_cycles;
      sof_cycle[second.ctx][second.slot] = cycle + CtCycleW'(1 + lead) - CtCycleW'(line_delay[second.ctx]);
      padded_end = v.claim[q].end_ns;
      in = second;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      v = judge(second, cycle, now_ns);
      start_ns = now_ns + 32'(((lead + StartSlack + wait_cycles) * 25 + 1) / 2);
      check(lead >= 2 && lead <= 64 && $signed(start_ns - short_end - 32'd128) >= 0 &&
            $signed(start_ns - padded_end - 32'd128) < 0, $sformatf(
            "round %0d: the second copy starts %0d ns after the unpadded end and %0d ns after the padded one, lead %0d",
            n, $signed(start_ns - short_end), $signed(start_ns - padded_end), lead));
      @(posedge clk);
      #1;
      check(out_valid && !out.ct_mask[q] && ct_stored[q] && !v.permit[q], $sformatf(
            "round %0d: the copy to port %0d behind a padded copy at a limit of %0d is stored", n, q, ShortLimits[n % 5]));
      claimed[q] = 1'b0;
      repeat (250) @(posedge clk);
    end

    // A copy at a limit of 296 bytes whose last word leaves for the editor 200 ns before its
    // claimed end. A second copy to its port starts after the claimed end and its gap but before
    // the release tail and its gap, and cuts through, because the earlier copy holds the port
    // until the sooner of the two.
    $display("tb_ct_permit: a copy at its limit released late and the next copy to its port");
    for (int n = 0; n < 20; n++) begin
      gft_decision_t first;
      gft_decision_t second;
      verdict_t v;
      int unsigned q;
      int lead;
      int target;
      logic [31:0] release_ns;
      logic [31:0] start_ns;
      q = $urandom_range(Ports - 1);
      #1;
      set_idle_ports();
      first = '0;
      first.ctx = CtxW'(n % Ports);
      first.slot = 1'($urandom);
      first.dest = MaskW'(1) << q;
      first.tc = ClassW'($urandom_range(Classes - 1));
      first.untag = MaskW'(1) << q;
      first.frer_role = FrerNone;
      first.trap = TrapNone;
      port_cfg[q].ct_max_sdu[first.tc] = LenW'(296);
      second = first;
      second.ctx = CtxW'((n + 1) % Ports);
      second.slot = 1'($urandom);
      sof_cycle[first.ctx][first.slot] = cycle + CtCycleW'(1 + 2) - CtCycleW'(line_delay[first.ctx]);
      in = first;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      v = judge(first, cycle, now_ns);
      @(posedge clk);
      #1;
      check(out_valid && out.ct_mask[q] && ct_claim_valid[q] && v.permit[q] && ct_claim[q] == v.claim[q] &&
            ct_claim[q].wire_bytes == LenW'(312), $sformatf(
            "round %0d: the copy to port %0d at its limit cuts through with a claim of %0d bytes", n, q,
            ct_claim[q].wire_bytes));
      claimed[q] = 1'b1;
      claim_end[q] = v.claim[q].end_ns;

      // Release the copy 200 ns before its claimed end
      while ($signed(claim_end[q] - now_ns) > 200) @(posedge clk);
      #1;
      release_ns = now_ns;
      ct_release[q] = 1'b1;
      if ($signed(now_ns + 32'd384 - claim_end[q]) < 0) claim_end[q] = now_ns + 32'd384;
      @(posedge clk);
      #1;
      ct_release = '0;

      // Aim the second copy's start halfway between the claimed end and the release tail, gaps included
      target = int'(v.claim[q].end_ns - now_ns) + 128 + int'(release_ns + 32'd384 - v.claim[q].end_ns) / 2;
      lead = (target * 2) / 25 - StartSlack;
      sof_cycle[second.ctx][second.slot] = cycle + CtCycleW'(1 + lead) - CtCycleW'(line_delay[second.ctx]);
      in = second;
      in_valid = 1'b1;
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      v = judge(second, cycle, now_ns);
      start_ns = now_ns + 32'(((lead + StartSlack) * 25 + 1) / 2);
      check(lead >= 2 && lead <= 64 && $signed(start_ns - claim_end[q] - 32'd128) >= 0 &&
            $signed(start_ns - release_ns - 32'd384 - 32'd128) < 0, $sformatf(
            "round %0d: the second copy starts %0d ns after the claimed end and %0d ns after the release, lead %0d",
            n, $signed(start_ns - claim_end[q]), $signed(start_ns - release_ns), lead));
      @(posedge clk);
      #1;
      check(out_valid && out.ct_mask[q] && ct_claim_valid[q] && v.permit[q] && ct_claim[q] == v.claim[q], $sformatf(
            "round %0d: the copy to port %0d behind a copy at its limit released late cuts through", n, q));
      claimed[q] = 1'b0;
      repeat (400) @(posedge clk);
    end

    foreach (reasons[r]) $display("tb_ct_permit: %0d copies %s", reasons[r], r);
    check(permits > Decisions * Ports / 200, $sformatf("only %0d copies permitted", permits));
    check(releases > permits / 4, $sformatf("only %0d claims released early", releases));
    $display("tb_ct_permit: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ct_permit: failed");
    $finish;
  end

  // Every port idle, open and empty, nothing held
  task automatic set_idle_ports();
    ct_classes = '1;
    for (int p = 0; p < Ports; p++) begin
      port_cfg[p].preempt_en = 1'b0;
      for (int c = 0; c < MaxClasses; c++) begin
        port_cfg[p].ct_max_sdu[c] = LenW'(100);
        gate[p].open[c] = 1'b1;
        gate[p].open_until[c] = now_ns + 32'd100000;
      end
      ct_state[p].free_ns = now_ns;
      ct_state[p].class_empty = '1;
      ct_state[p].elig = '0;
      line_delay[p] = DelayW'(40);
      held_copies[p] = '0;
    end
  endtask

  function automatic logic [Ports-1:0] want_hold();
    logic [Ports-1:0] hold;
    for (int q = 0; q < Ports; q++) begin
      hold[q] = in_valid && !in.drop && in.trap == TrapNone && 32'(in.ctx) < Ports &&
          in.frer_role != FrerParked && ct_classes[in.tc] && in.dest[q] &&
          (!port_cfg[q].preempt_en || port_cfg[q].express_mask[in.tc]) &&
          port_cfg[q].ct_max_sdu[in.tc] != 0;
    end
    return hold;
  endfunction

endmodule
