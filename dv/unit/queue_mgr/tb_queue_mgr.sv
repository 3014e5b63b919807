// Queue manager unit test

module tb_queue_mgr;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned NumEgr = NumPorts + 1;
  localparam int unsigned NumClasses = CFG.num_classes;
  localparam int unsigned Depth = CFG.queue_depth;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (300000) @(posedge clk);
    $fatal(1, "tb_queue_mgr: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_queue_mgr: %s", what);
    end
  endtask

  // DUT
  gft_now_t now;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t [NumEgr-1:0] port_cfg;
  logic [NumCtx-1:0] enq_valid;
  logic [NumCtx-1:0] enq_ready;
  gft_enq_req_t [NumCtx-1:0] enq_req;
  logic enq_rsp_valid;
  gft_enq_rsp_t enq_rsp;
  logic ref_add_valid;
  gft_ref_add_t ref_add;
  gft_qhead_t [NumEgr-1:0][NumClasses-1:0] qhead;
  logic [NumEgr-1:0] deq_valid;
  logic [NumEgr-1:0][ClassW-1:0] deq_tc;
  logic ref_dec_valid;
  logic [CellW-1:0] ref_dec_frame;
  logic ref_dec_ready;
  logic [NumEgr-1:0] drop_ev_valid;
  gft_drop_ev_t [NumEgr-1:0] drop_ev;
  logic [NumEgr-1:0] port_busy;

  gft_queue_mgr #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .sw_cfg       (sw_cfg),
      .port_cfg     (port_cfg),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_req      (enq_req),
      .enq_rsp_valid(enq_rsp_valid),
      .enq_rsp      (enq_rsp),
      .ref_add_valid(ref_add_valid),
      .ref_add      (ref_add),
      .qhead        (qhead),
      .deq_valid    (deq_valid),
      .deq_tc       (deq_tc),
      .ref_dec_valid(ref_dec_valid),
      .ref_dec_frame(ref_dec_frame),
      .ref_dec_ready(ref_dec_ready),
      .drop_ev_valid(drop_ev_valid),
      .drop_ev      (drop_ev),
      .port_busy    (port_busy)
  );

  // Tick advances like a flop
  int unsigned tick_step = 0;

  always @(posedge clk) begin
    now.tick <= now.tick + TickW'(tick_step);
  end

  // ---------------------------------------------------------------------
  // Model: queue contents from the admission rules

  typedef struct {
    int unsigned frame;
    int unsigned len;
    int unsigned tick;
    int unsigned edit_len;
  } entry_t;

  entry_t model_q[NumEgr][NumClasses][$];

  typedef struct {
    int unsigned ctx;
    logic [MaskW-1:0] admitted;
    gft_drop_e reason;
    int unsigned frame;
    int unsigned count;
    logic [NumEgr-1:0] refused;
    gft_drop_e refused_reason[NumEgr];
  } expect_t;

  expect_t expected[$];
  int unsigned refusals[gft_drop_e];
  int unsigned head_drops[gft_drop_e];
  int unsigned reset_head_drops[NumEgr];
  int unsigned reset_refusals[NumEgr];
  int unsigned admitted_copies = 0;
  int unsigned pending_drops[$];

  // Admission from the rules: soft reset, then the frame limit; the class
  // charges are the cell manager's
  function automatic expect_t admit(gft_enq_req_t req);
    expect_t result;
    int unsigned limit;
    logic first_done;
    limit = (sw_cfg.queue_limit == 0 || sw_cfg.queue_limit > Depth) ? Depth : sw_cfg.queue_limit;
    result.ctx = req.ctx;
    result.admitted = '0;
    result.reason = DropNone;
    result.frame = req.frame;
    result.count = 0;
    result.refused = '0;
    first_done = 1'b0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      logic ok;
      gft_drop_e why;
      result.refused_reason[d] = DropNone;
      if (!req.dest[d]) continue;
      ok  = 1'b0;
      why = DropNone;
      if (port_cfg[d].soft_reset) begin
        why = DropSoftReset;
      end else if (model_q[d][req.tc].size() >= limit) begin
        why = DropQueueFull;
      end else begin
        ok = 1'b1;
      end
      if (ok) begin
        entry_t e;
        e.frame = req.frame;
        e.len   = req.len;
        e.tick  = req.tick;
        e.edit_len = edited_len(req, d);
        model_q[d][req.tc].push_back(e);
        result.admitted[d] = 1'b1;
        result.count++;
      end else begin
        result.refused[d] = 1'b1;
        result.refused_reason[d] = why;
        if (!first_done) result.reason = why;
        first_done = 1'b1;
      end
    end
    return result;
  endfunction

  // Length of the copy to port d after the frame editor's edits
  function automatic int unsigned edited_len(gft_enq_req_t req, int unsigned d);
    int len;
    len = req.len;
    if (req.trap == TrapNone && req.len >= 22) begin
      if (req.vlan_tagged) len -= 4;
      if (!req.untag[d]) len += 4;
      if (req.rtag_op == RtagInsert) len += 6;
      if (req.rtag_op == RtagStrip) len -= 6;
    end
    return (len < 60) ? 60 : len;
  endfunction

  function automatic entry_t model_pop(int unsigned d, int unsigned c);
    return model_q[d][c].pop_front();
  endfunction

  function automatic int unsigned age_of(int unsigned tick);
    return (int'(now.tick) - int'(tick)) & 16'hffff;
  endfunction

  // ---------------------------------------------------------------------
  // Monitor, sampling every rising edge before the design updates

  logic s1_valid_m = 1'b0;
  gft_enq_req_t s1_req_m;
  logic rsp_due = 1'b0;
  expect_t rsp_expect;
  logic judged_due = 1'b0;
  expect_t judged_expect;

  always @(posedge clk) begin
    if (rst_n) begin
      // Drops at the head: the front leaves with its reason
      for (int unsigned d = 0; d < NumEgr; d++) begin
        if (drop_ev_valid[d] && !(rsp_due && rsp_expect.refused[d])) begin
          logic found;
          logic in_reset;
          found = 1'b0;
          in_reset = port_cfg[d].soft_reset;
          check(ref_dec_valid, "head drop offers its frame");
          for (int unsigned c = 0; c < NumClasses; c++) begin
            if (!found && model_q[d][c].size() != 0
                && model_q[d][c][0].frame == ref_dec_frame) begin
              entry_t e;
              found = 1'b1;
              check(in_reset || (sw_cfg.max_residence != 0 && age_of(model_q[d][c][0].tick
                    ) > sw_cfg.max_residence), $sformatf(
                    "head drop of frame %0d at port %0d before its time", ref_dec_frame, d));
              e = model_pop(d, c);
              pending_drops.push_back(e.frame);
            end
          end
          check(found, $sformatf(
                "head drop at port %0d of frame %0d not at a model front", d, ref_dec_frame));
          head_drops[drop_ev[d].reason]++;
          if (drop_ev[d].reason == DropSoftReset) reset_head_drops[d]++;
          check(drop_ev[d].port == PortW'(d), $sformatf(
                "head drop at port %0d counted at port %0d", d, drop_ev[d].port));
          check(drop_ev[d].reason == (in_reset ? DropSoftReset : DropResidence), $sformatf(
                "head drop reason %s at port %0d", drop_ev[d].reason.name(), d));
        end
      end

      // A port with copies in the model reports them
      for (int unsigned d = 0; d < NumEgr; d++) begin
        logic held;
        held = 1'b0;
        for (int unsigned c = 0; c < NumClasses; c++) held |= (model_q[d][c].size() != 0);
        check(!held || port_busy[d], $sformatf("port %0d holds copies but is not busy", d));
      end

      // Heads on show must be the model's fronts and never expired
      for (int unsigned d = 0; d < NumEgr; d++) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          if (qhead[d][c].valid) begin
            checks++;
            if (model_q[d][c].size() == 0) begin
              errors++;
              $error("tb_queue_mgr: head of port %0d class %0d shown for an empty queue", d, c);
            end else if (qhead[d][c].entry.frame != model_q[d][c][0].frame
                         || qhead[d][c].entry.len != model_q[d][c][0].len
                         || qhead[d][c].entry.edit_len != model_q[d][c][0].edit_len) begin
              errors++;
              $error("tb_queue_mgr: head of port %0d class %0d is frame %0d length %0d edited %0d, model %0d %0d %0d",
                     d, c, qhead[d][c].entry.frame, qhead[d][c].entry.len,
                     qhead[d][c].entry.edit_len, model_q[d][c][0].frame, model_q[d][c][0].len,
                     model_q[d][c][0].edit_len);
            end
            if (sw_cfg.max_residence != 0) begin
              check(age_of(qhead[d][c].entry.tick) <= sw_cfg.max_residence, $sformatf(
                    "expired head shown at port %0d class %0d", d, c));
            end
            check(!port_cfg[d].soft_reset, $sformatf("head shown on port %0d in soft reset", d));
          end
        end
      end

      // Response and drop events of the frame judged two edges ago
      if (rsp_due) begin
        check(enq_rsp_valid, "response two cycles after admission");
        if (enq_rsp_valid) begin
          check(enq_rsp.ctx == rsp_expect.ctx, "response context");
          check(enq_rsp.admitted == rsp_expect.admitted, $sformatf(
                "frame %0d admitted %h, model %h",
                rsp_expect.frame,
                enq_rsp.admitted,
                rsp_expect.admitted
                ));
          check(enq_rsp.reason == rsp_expect.reason, $sformatf(
                "frame %0d reason %s, model %s",
                rsp_expect.frame,
                enq_rsp.reason.name(),
                rsp_expect.reason.name()
                ));
        end
        check(ref_add_valid == (rsp_expect.count != 0), "reference add with admitted copies");
        if (ref_add_valid) begin
          check(ref_add.frame == rsp_expect.frame && ref_add.count == rsp_expect.count, $sformatf(
                "reference add %0d x %0d, model %0d x %0d",
                ref_add.frame,
                ref_add.count,
                rsp_expect.frame,
                rsp_expect.count
                ));
        end
        for (int unsigned d = 0; d < NumEgr; d++) begin
          if (rsp_expect.refused[d]) begin
            check(
                drop_ev_valid[d] && drop_ev[d].reason == rsp_expect.refused_reason[d]
                  && drop_ev[d].port == PortW'(d), $sformatf("refusal event at port %0d", d));
            refusals[rsp_expect.refused_reason[d]]++;
            if (rsp_expect.refused_reason[d] == DropSoftReset) reset_refusals[d]++;
          end
        end
      end else begin
        check(!enq_rsp_valid && !ref_add_valid, "no response without a request");
      end

      // Each head drop releases its frame once
      if (ref_dec_valid && ref_dec_ready) begin
        check(pending_drops.size() != 0, "reference release without a drop");
        if (pending_drops.size() != 0) begin
          int unsigned frame;
          frame = pending_drops.pop_front();
          check(ref_dec_frame == CellW'(frame), $sformatf(
                "released frame %0d, model %0d", ref_dec_frame, frame));
        end
      end

      // A dequeue and the request taken one edge ago both see the counts
      // from before this edge
      for (int unsigned d = 0; d < NumEgr; d++) begin
        if (deq_valid[d]) check(qhead[d][deq_tc[d]].valid, "dequeue of a shown head");
      end
      // Judge the frame taken one edge ago against the counts of this
      // edge, and check its response at the next one
      rsp_due = judged_due;
      rsp_expect = judged_expect;
      judged_due = s1_valid_m;
      if (s1_valid_m) begin
        judged_expect = admit(s1_req_m);
        admitted_copies += judged_expect.count;
      end
      for (int unsigned d = 0; d < NumEgr; d++) begin
        if (deq_valid[d] && (model_q[d][deq_tc[d]].size() != 0)) begin
          void'(model_q[d][deq_tc[d]].pop_front());
        end
      end

      s1_valid_m = 1'b0;
      for (int unsigned x = 0; x < NumCtx; x++) begin
        if (enq_valid[x] && enq_ready[x]) begin
          check(!s1_valid_m, "one enqueue per cycle");
          s1_valid_m = 1'b1;
          s1_req_m   = enq_req[x];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Drivers

  int unsigned next_frame = 1;
  int unsigned enq_rate = 50;
  int unsigned deq_rate = 50;
  int unsigned yellow_rate = 0;
  int unsigned max_len = 300;
  int unsigned multicast_rate = 30;
  logic [NumEgr-1:0] dest_ports = '1;
  logic traffic_on = 1'b0;
  int unsigned class_span = NumClasses;

  function automatic gft_enq_req_t random_req(int unsigned ctx);
    gft_enq_req_t req;
    logic [NumEgr-1:0] mask;
    req = '0;
    req.ctx = CtxW'(ctx);
    req.frame = CellW'(next_frame);
    next_frame = (next_frame % 1000) + 1;
    req.len = LenW'(60 + $urandom_range(max_len - 60));
    // Draw the edits, with a few lengths short of the edit positions
    if ($urandom_range(99) < 5) req.len = LenW'(1 + $urandom_range(40));
    req.vlan_tagged = $urandom_range(1);
    req.untag = MaskW'({$urandom, $urandom});
    req.rtag_op = gft_rtag_op_e'($urandom_range(2));
    req.trap = ($urandom_range(99) < 10) ? gft_trap_e'(1 + $urandom_range(2)) : TrapNone;
    req.tc = ClassW'($urandom_range(class_span - 1));
    req.yellow = ($urandom_range(99) < yellow_rate);
    req.tick = now.tick;
    req.src_port = PortW'(gft_ctx_port(CFG, ctx));
    do begin
      if ($urandom_range(99) < multicast_rate) begin
        mask = NumEgr'({$urandom, $urandom});
      end else begin
        mask = '0;
        mask[$urandom_range(NumEgr-1)] = 1'b1;
      end
      mask &= dest_ports;
    end while (mask == '0);
    req.dest = MaskW'(mask);
    return req;
  endfunction

  logic [NumCtx-1:0] enq_ready_seen;

  always @(posedge clk) begin
    enq_ready_seen <= enq_valid & enq_ready;
  end

  // Requests from random contexts, each held until taken
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned x = 0; x < NumCtx; x++) begin
        if (enq_valid[x] && enq_ready_seen[x]) enq_valid[x] <= 1'b0;
      end
      if (traffic_on && ($urandom_range(99) < enq_rate)) begin
        int unsigned x;
        x = $urandom_range(NumCtx - 1);
        if (!enq_valid[x] || enq_ready_seen[x]) begin
          enq_valid[x] <= 1'b1;
          enq_req[x]   <= random_req(x);
        end
      end
    end
  end

  // Scheduler stand-in: pop a shown head now and then
  logic deq_on = 1'b1;
  logic [NumEgr-1:0] deq_ports = '1;

  always @(negedge clk) begin
    for (int unsigned d = 0; d < NumEgr; d++) begin
      deq_valid[d] = 1'b0;
      deq_tc[d] = '0;
      if (rst_n && deq_on && deq_ports[d] && ($urandom_range(99) < deq_rate)) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (qhead[d][c].valid) begin
            deq_valid[d] = 1'b1;
            deq_tc[d] = ClassW'(c);
          end
        end
      end
    end
    ref_dec_ready = ($urandom_range(9) < 7);
  end

  task automatic idle(input int unsigned cycles);
    traffic_on = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain_all();
    traffic_on = 1'b0;
    deq_on = 1'b1;
    deq_ports = '1;
    deq_rate = 100;
    repeat (NumEgr * NumClasses * Depth / 2 + 200) @(negedge clk);
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        check(model_q[d][c].size() == 0, $sformatf("queue %0d.%0d drained", d, c));
      end
    end
    repeat (4) @(negedge clk);
    check(port_busy == '0, $sformatf("no port busy after the drain, %b", port_busy));
  endtask

  function automatic int unsigned model_total();
    int unsigned total;
    total = 0;
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) total += model_q[d][c].size();
    end
    return total;
  endfunction

  // Wait for the design to empty every queue on its own
  task automatic wait_empty(input int unsigned max_cycles);
    traffic_on = 1'b0;
    for (int unsigned n = 0; n < max_cycles && model_total() != 0; n++) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask

  task automatic run(input int unsigned cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Sequence

  initial begin
    now = '0;
    sw_cfg = '0;
    port_cfg = '0;
    enq_valid = '0;
    enq_req = '0;
    deq_valid = '0;
    deq_tc = '0;
    ref_dec_ready = 1'b1;
    enq_ready_seen = '0;
    reset_head_drops = '{default: 0};
    reset_refusals = '{default: 0};
    for (gft_drop_e r = r.first();; r = r.next()) begin
      refusals[r]   = 0;
      head_drops[r] = 0;
      if (r == r.last()) break;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Unicast and multicast with room everywhere
    $display("tb_queue_mgr: multicast enqueue and dequeue order");
    enq_rate = 60;
    deq_rate = 40;
    run(4000);
    drain_all();

    // Frame limit of each queue
    $display("tb_queue_mgr: queue frame limit");
    sw_cfg.queue_limit = 8'd5;
    deq_rate = 4;
    run(3000);
    check(refusals[DropQueueFull] != 0, "queue-full refusals seen");
    drain_all();

    // Whole ring with the limit off
    $display("tb_queue_mgr: full ring");
    sw_cfg.queue_limit = 8'd0;
    deq_on = 1'b0;
    multicast_rate = 0;
    dest_ports = '0;
    dest_ports[0] = 1'b1;
    class_span = 1;
    max_len = 100;
    run(Depth * 4);
    check(model_q[0][0].size() == Depth, $sformatf("ring holds %0d", model_q[0][0].size()));
    drain_all();

    // Long frames, yellow copies and busy multicast
    $display("tb_queue_mgr: long frames and multicast");
    dest_ports = '1;
    class_span = NumClasses;
    multicast_rate = 40;
    max_len = 1500;
    yellow_rate = 30;
    deq_on = 1'b1;
    deq_rate = 8;
    run(5000);
    drain_all();

    // Residence: heads older than the limit leave and are never shown
    $display("tb_queue_mgr: residence drops");
    sw_cfg.max_residence = 16'd60;
    yellow_rate = 0;
    max_len = 300;
    tick_step = 1;
    deq_rate = 3;
    deq_ports = '0;
    deq_ports[0] = 1'b1;
    enq_rate = 30;
    run(3000);
    wait_empty(30000);
    check(head_drops[DropResidence] != 0, "residence drops seen");
    for (int unsigned d = 0; d < NumEgr; d++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        check(model_q[d][c].size() == 0, $sformatf("queue %0d.%0d aged out", d, c));
      end
    end
    sw_cfg.max_residence = '0;
    tick_step = 0;
    drain_all();

    // Soft reset of port 1 drains its queues and refuses new copies
    $display("tb_queue_mgr: soft reset drain");
    deq_on = 1'b0;
    run(600);
    port_cfg[1].soft_reset = 1'b1;
    run(600);
    deq_on = 1'b1;
    deq_ports = '1;
    deq_ports[1] = 1'b0;
    deq_rate = 100;
    wait_empty(30000);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      check(model_q[1][c].size() == 0, $sformatf("port 1 class %0d drained", c));
    end
    check(head_drops[DropSoftReset] != 0, "soft reset drops seen");
    check(refusals[DropSoftReset] != 0, "soft reset refusals seen");
    port_cfg[1].soft_reset = 1'b0;
    drain_all();
    idle(20);
    check(pending_drops.size() == 0, "every head drop released");

    // Soft reset of the CPU port drops each queued copy once and refuses new ones
    $display("tb_queue_mgr: soft reset drain of the CPU port");
    begin
      int unsigned queued;
      int unsigned drops_before;
      int unsigned refusals_before;
      deq_on = 1'b0;
      run(600);
      queued = 0;
      for (int unsigned c = 0; c < NumClasses; c++) queued += model_q[NumPorts][c].size();
      drops_before = reset_head_drops[NumPorts];
      refusals_before = reset_refusals[NumPorts];
      port_cfg[NumPorts].soft_reset = 1'b1;
      run(600);
      deq_on = 1'b1;
      deq_ports = '1;
      deq_ports[NumPorts] = 1'b0;
      deq_rate = 100;
      wait_empty(30000);
      for (int unsigned c = 0; c < NumClasses; c++) begin
        check(model_q[NumPorts][c].size() == 0, $sformatf("CPU port class %0d drained", c));
      end
      $display("tb_queue_mgr: CPU port held %0d copies at its soft reset, %0d dropped, %0d refused",
               queued, reset_head_drops[NumPorts] - drops_before,
               reset_refusals[NumPorts] - refusals_before);
      check(queued != 0, "copies queued for the CPU port at its soft reset");
      check(reset_head_drops[NumPorts] - drops_before == queued, $sformatf(
            "%0d of %0d queued copies dropped as DropSoftReset at the CPU port",
            reset_head_drops[NumPorts] - drops_before, queued));
      check(reset_refusals[NumPorts] != refusals_before, "soft reset refusals at the CPU port");
      port_cfg[NumPorts].soft_reset = 1'b0;
      drain_all();
      idle(20);
      check(pending_drops.size() == 0, "every head drop of the CPU port released");
    end

    $display(
        "tb_queue_mgr: %0d copies admitted, %0d queue full, %0d residence, %0d soft reset",
        admitted_copies, refusals[DropQueueFull],
        head_drops[DropResidence], refusals[DropSoftReset] + head_drops[DropSoftReset]);
    $display("tb_queue_mgr: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_queue_mgr: failed");
    $finish;
  end

endmodule
