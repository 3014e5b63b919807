// Header pipeline unit test

module tb_fwd_pipe;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned CpuCtx = gft_cpu_ctx(CFG);
  localparam int unsigned CpuPort = gft_cpu_port(CFG);
  localparam int unsigned Buckets = CFG.fdb_entries / CFG.fdb_ways;
  localparam logic [MaskW-1:0] PortsMask = MaskW'((64'd1 << (Ports + 1)) - 1);
  localparam logic [MaskW-1:0] CpuBit = MaskW'(1) << CpuPort;
  localparam int unsigned NumVids = 4;
  localparam int unsigned HostsPerPort = 3;
  localparam int unsigned MaxLatency = 10 + PsfpLatency + FrerLatency;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (300000) @(posedge clk);
    $fatal(1, "tb_fwd_pipe: watchdog expired");
  end

  // Count an unknown result as a failure
  task automatic check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $error("tb_fwd_pipe: %s", what);
    end
  endtask

  // Device under test
  gft_now_t now;
  gft_sw_cfg_t sw_cfg;
  gft_port_cfg_t port_cfg[Ports+1];
  logic hdr_valid[NumCtx];
  logic hdr_ready[NumCtx];
  gft_hdr_t hdr[NumCtx];
  logic dec_valid;
  gft_decision_t dec;
  logic psfp_req_valid;
  gft_psfp_req_t psfp_req;
  gft_psfp_rsp_t psfp_rsp;
  logic frer_req_valid;
  gft_frer_req_t frer_req;
  gft_frer_rsp_t frer_rsp;
  logic tbl_req_valid[3];
  logic tbl_req_ready[3];
  gft_tbl_req_t tbl_req[3];
  logic tbl_rsp_valid[3];
  gft_tbl_rsp_t tbl_rsp[3];
  logic learn_drop;

  // Cut-through inputs of an idle switch with every delay line empty; the
  // permission itself is tested in the ct_permit unit
  localparam int unsigned DelayW = $clog2(CtMaxDelay + 1);
  gft_gate_status_t gate[Ports];
  logic [CtCycleW-1:0] ct_sof_cycle[Ports][2];
  logic [DelayW-1:0] ct_line_delay[Ports];
  gft_ct_sched_t ct_state[Ports];
  logic [Ports-1:0] ct_hold;
  logic [Ports-1:0] ct_claim_valid;
  gft_ct_claim_t ct_claim[Ports];
  logic [Ports-1:0] ct_stored;

  always_comb begin
    for (int q = 0; q < Ports; q++) begin
      gate[q] = '0;
      ct_sof_cycle[q][0] = '0;
      ct_sof_cycle[q][1] = '0;
      ct_line_delay[q] = DelayW'(CtMinDelay);
      ct_state[q] = '0;
    end
  end

  localparam int unsigned TblFdb = 0;
  localparam int unsigned TblVlan = 1;
  localparam int unsigned TblStream = 2;

  gft_fwd_pipe #(
      .CFG(CFG)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .sw_cfg              (sw_cfg),
      .port_cfg            (port_cfg),
      .gate                (gate),
      .cycle               (CtCycleW'(cycle)),
      .ct_sof_cycle        (ct_sof_cycle),
      .ct_line_delay       (ct_line_delay),
      .ct_state            (ct_state),
      .ct_held             ('{default: '0}),
      .ct_release          ('0),
      .ct_hold             (ct_hold),
      .ct_claim_valid      (ct_claim_valid),
      .ct_claim            (ct_claim),
      .ct_stored           (ct_stored),
      .hdr_valid           (hdr_valid),
      .hdr_ready           (hdr_ready),
      .hdr                 (hdr),
      .dec_valid           (dec_valid),
      .dec                 (dec),
      .psfp_req_valid      (psfp_req_valid),
      .psfp_req            (psfp_req),
      .psfp_rsp            (psfp_rsp),
      .frer_req_valid      (frer_req_valid),
      .frer_req            (frer_req),
      .frer_rsp            (frer_rsp),
      .fdb_tbl_req_valid   (tbl_req_valid[TblFdb]),
      .fdb_tbl_req_ready   (tbl_req_ready[TblFdb]),
      .fdb_tbl_req         (tbl_req[TblFdb]),
      .fdb_tbl_rsp_valid   (tbl_rsp_valid[TblFdb]),
      .fdb_tbl_rsp         (tbl_rsp[TblFdb]),
      .vlan_tbl_req_valid  (tbl_req_valid[TblVlan]),
      .vlan_tbl_req_ready  (tbl_req_ready[TblVlan]),
      .vlan_tbl_req        (tbl_req[TblVlan]),
      .vlan_tbl_rsp_valid  (tbl_rsp_valid[TblVlan]),
      .vlan_tbl_rsp        (tbl_rsp[TblVlan]),
      .stream_tbl_req_valid(tbl_req_valid[TblStream]),
      .stream_tbl_req_ready(tbl_req_ready[TblStream]),
      .stream_tbl_req      (tbl_req[TblStream]),
      .stream_tbl_rsp_valid(tbl_rsp_valid[TblStream]),
      .stream_tbl_rsp      (tbl_rsp[TblStream]),
      .learn_drop          (learn_drop)
  );

  // Reference bucket hash, for reading learned entries back
  function automatic int unsigned bucket_of(logic [47:0] mac, logic [11:0] vid);
    logic [63:0] key;
    logic [31:0] crc;
    key = {mac, 4'h0, vid};
    crc = 32'hffff_ffff;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      crc = crc ^ 32'(key[63-8*byte_index-:8]);
      for (int step = 0; step < 8; step++) crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
    end
    return (~crc) % Buckets;
  endfunction

  // Reference state
  logic [11:0] vids[NumVids] = '{12'd1, 12'd10, 12'd20, 12'd30};
  logic [MaskW-1:0] vlan_member[logic [11:0]];
  logic [MaskW-1:0] vlan_untag[logic [11:0]];
  logic [MaskW-1:0] fdb_model[logic [59:0]];

  typedef struct {
    bit [7:0] stream;
    bit class_valid;
    bit [2:0] class_id;
  } stream_t;

  stream_t stream_model[logic [59:0]];

  typedef struct {
    bit [47:0] mac;
    bit [47:0] mac_mask;
    bit [7:0] stream;
    bit class_valid;
    bit [2:0] class_id;
  } rule_t;

  rule_t rules[$];
  logic [47:0] hosts[Ports+1][HostsPerPort];
  logic [47:0] statics[$];
  logic [47:0] stream_macs[$];

  function automatic logic [2:0] clamp_class(logic [2:0] class_id);
    return (class_id >= CFG.num_classes) ? 3'(CFG.num_classes - 1) : class_id;
  endfunction

  function automatic logic [MaskW-1:0] active_ports();
    logic [MaskW-1:0] mask;
    mask = '0;
    for (int port = 0; port <= Ports; port++) begin
      mask[port] = port_cfg[port].enable && !port_cfg[port].soft_reset;
    end
    return mask;
  endfunction

  // Stream filter and FRER stand-ins: fixed answers per stream
  function automatic gft_psfp_rsp_t psfp_answer(gft_psfp_req_t request);
    gft_psfp_rsp_t answer;
    answer = '0;
    answer.reason = DropNone;
    if (!request.stream_valid) return answer;
    answer.max_sdu = LenW'(100 + 7 * request.stream);
    answer.yellow  = request.stream[1];
    if (request.stream % 5 == 3) begin
      answer.drop   = 1'b1;
      answer.reason = DropStreamGate;
    end
    return answer;
  endfunction

  function automatic gft_frer_rsp_t frer_answer(gft_frer_req_t request);
    gft_frer_rsp_t answer;
    answer = '0;
    answer.reason = DropNone;
    answer.role = FrerNone;
    answer.rtag_op = RtagKeep;
    if (!request.stream_valid) return answer;
    answer.seq = request.seq + 16'd3;
    case (request.stream % 4)
      0: begin
        answer.split = 1'b1;
        answer.split_mask = MaskW'(32'h5a5a5 >> request.stream[2:0]);
        answer.rtag_op = RtagInsert;
      end
      1: begin
        answer.role = FrerAccepted;
        answer.rtag_op = RtagStrip;
      end
      2: begin
        answer.role   = FrerNone;
        answer.drop   = request.seq[0];
        answer.reason = DropFrerDuplicate;
      end
      default: answer.role = FrerParked;
    endcase
    return answer;
  endfunction

  // Expected decision and requests for one header, from the rules
  typedef struct {
    gft_decision_t dec;
    gft_psfp_req_t psfp;
    gft_frer_req_t frer;
    bit learn;
    int unsigned rule;
  } expect_t;

  int unsigned rule_hits[16];

  function automatic expect_t expect_for(gft_hdr_t header);
    expect_t result;
    gft_decision_t d;
    gft_port_cfg_t pc;
    logic [11:0] vid;
    logic [2:0] pcp;
    bit directed;
    bit identify;
    bit stream_valid;
    logic [7:0] stream;
    logic [MaskW-1:0] member;
    logic [MaskW-1:0] ingress;
    gft_psfp_rsp_t psfp;
    gft_frer_rsp_t frer;

    pc = port_cfg[header.port];
    directed = (header.ctx == CpuCtx) && header.cpu.directed;
    pcp = header.vlan_tagged ? header.pcp : pc.default_pcp;
    vid = (header.vlan_tagged && header.vid != 0) ? header.vid : pc.pvid;
    ingress = MaskW'(1) << header.port;
    member = vlan_member.exists(vid) ? vlan_member[vid] & PortsMask : '0;
    stream_valid = 0;
    stream = '0;
    result.learn = 0;
    result.rule = 0;

    d = '0;
    d.ctx = header.ctx;
    d.slot = header.slot;
    d.in_tagged = header.vlan_tagged;
    d.vid = vid;
    d.pcp = pcp;
    d.tc = clamp_class(pc.pcp_map[pcp]);
    d.reason = DropNone;
    d.trap = TrapNone;
    d.rtag_op = RtagKeep;
    d.frer_role = FrerNone;
    // Any injected frame may ask for transmit timestamps
    d.ts_req = (header.ctx == CtxW'(CpuCtx)) && header.cpu.ts_req;

    if (header.short_frame) begin
      d.drop = 1;
      d.reason = DropShort;
      result.rule = 1;
    end else if (directed) begin
      d.dest = header.cpu.dest & PortsMask & ~CpuBit;
      d.tc = clamp_class(header.cpu.tc);
      // No VLAN edits: untagged stays untagged, a tag is written back as received
      d.untag = header.vlan_tagged ? '0 : PortsMask;
      d.vid = header.vid;
      d.pcp = header.pcp;
      result.rule = 2;
    end else begin
      bit vlan_drop;
      d.untag = vlan_untag.exists(vid) ? vlan_untag[vid] & PortsMask : '0;
      if (header.ctx != CpuCtx) begin
        if (header.ethertype == EtypePtp) d.trap = TrapPtp;
        else if (header.dmac[47:4] == MacLinkLocal[47:4]) d.trap = TrapLinkLocal;
      end
      vlan_drop = (vid == 12'hfff) || (pc.ingress_filter && !member[header.port]);
      identify  = (d.trap == TrapNone);
      if (identify && stream_model.exists({vid, header.dmac})) begin
        stream_t entry;
        entry = stream_model[{vid, header.dmac}];
        stream_valid = 1;
        stream = entry.stream;
        if (entry.class_valid) d.tc = clamp_class(entry.class_id);
        result.rule = 6;
      end else if (identify) begin
        foreach (rules[index]) begin
          if (((rules[index].mac ^ header.dmac) & rules[index].mac_mask) == 0) begin
            stream_valid = 1;
            stream = rules[index].stream;
            if (rules[index].class_valid) d.tc = clamp_class(rules[index].class_id);
            result.rule = 7;
            break;
          end
        end
      end
      if (vlan_drop) begin
        d.drop = 1;
        d.reason = DropVlan;
        result.rule = 3;
      end else if (d.trap != TrapNone) begin
        d.dest = CpuBit;
        result.rule = (d.trap == TrapPtp) ? 4 : 5;
      end else begin
        logic [MaskW-1:0] forward;
        bit hit;
        hit = fdb_model.exists({vid, header.dmac});
        // A miss floods to the members, the CPU port included
        forward = hit ? fdb_model[{vid, header.dmac}] : member;
        forward = forward & member & active_ports() & PortsMask & ~ingress;
        d.dest = forward;
        if (forward == 0) begin
          d.drop = 1;
          d.reason = DropNoDest;
          result.rule = 8;
        end else if (result.rule == 0) begin
          result.rule = hit ? 9 : 10;
        end
      end
      result.learn = sw_cfg.learn_en && !vlan_drop && (d.trap == TrapNone) && !header.smac[40];
    end
    d.stream = stream;

    result.psfp = '0;
    result.psfp.stream_valid = stream_valid;
    result.psfp.stream = stream;
    result.psfp.tc = d.tc;
    psfp = psfp_answer(result.psfp);
    d.max_sdu = psfp.max_sdu;
    d.yellow = psfp.yellow;
    if (!d.drop && psfp.drop) begin
      d.drop = 1;
      d.reason = psfp.reason;
      result.rule = 11;
    end

    result.frer = '0;
    result.frer.ctx = header.ctx;
    result.frer.slot = header.slot;
    result.frer.port = header.port;
    result.frer.discard = d.drop;
    result.frer.stream_valid = stream_valid;
    result.frer.stream = stream;
    result.frer.rtag = header.rtag;
    result.frer.seq = header.seq;
    frer = frer_answer(result.frer);
    d.frer_role = frer.role;
    d.rtag_op = frer.rtag_op;
    d.seq = frer.seq;
    if (frer.split) begin
      d.dest = frer.split_mask & PortsMask & active_ports() & ~ingress;
      if (!d.drop) result.rule = 12;
    end
    if (!d.drop && frer.drop) begin
      d.drop = 1;
      d.reason = frer.reason;
      result.rule = 13;
    end
    if (d.drop) d.dest = '0;
    d.ct_mask  = '0;
    result.dec = d;
    return result;
  endfunction

  // Header sources, one queue per context
  gft_hdr_t source[NumCtx][$];
  bit slot_of[NumCtx];
  int unsigned granted_count = 0;
  longint unsigned last_grant = 0;
  longint unsigned last_other = 0;
  int unsigned other_count = 0;
  bit backlog_check = 0;
  int unsigned backlog_grants = 0;
  int unsigned back_to_back = 0;
  // Set once the tables have cleared, so that a waiting cut-through header must be taken
  bit serve_check = 0;
  // Grant cycles and contexts, kept while a case watches them
  bit watch = 0;
  longint unsigned watch_cycle[$];
  int watch_ctx[$];
  longint unsigned watch_psfp[$];
  longint unsigned watch_frer[$];
  logic [7:0] watch_stream[$];

  typedef struct {
    expect_t want;
    longint unsigned time_stamp;
  } inflight_t;

  inflight_t expect_dec[$];
  expect_t expect_psfp[$];
  expect_t expect_frer[$];
  int unsigned decisions = 0;
  int unsigned latency_seen = 0;

  // Arbitration bookkeeping
  int unsigned passed_over[NumCtx];
  int unsigned worst_wait = 0;
  int unsigned urgent_grants = 0;
  int unsigned urgent_skips = 0;

  // Every express-capable context hurries while any class cuts through, because a stream can
  // give its frame a cut-through class after the grant
  function automatic bit is_urgent(gft_hdr_t header);
    return (header.ctx < Ports) && (sw_cfg.ct_mask != '0);
  endfunction

  always @(posedge clk) begin
    int granted;
    bit urgent_waiting;
    granted = -1;
    urgent_waiting = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (hdr_valid[ctx] && is_urgent(hdr[ctx])) urgent_waiting = 1;
      if (hdr_ready[ctx]) begin
        check(hdr_valid[ctx], $sformatf("ready without a header on context %0d", ctx));
        check(granted < 0, "two headers taken in one cycle");
        granted = ctx;
      end
    end
    if (granted >= 0) begin
      gft_hdr_t header;
      expect_t  want;
      header = hdr[granted];
      check(!$isunknown(header), $sformatf("header of context %0d has unknown bits", granted));

      // A cut-through header may follow any header in the next cycle, the others keep two
      // cycles between them
      if (!is_urgent(header)) begin
        check(!rst_n || other_count == 0 || cycle >= last_other + 2,
              "headers of other classes taken closer than two cycles");
        last_other = cycle;
        other_count++;
      end
      if (granted_count > 0 && cycle == last_grant + 1) back_to_back++;
      if (backlog_check && granted_count > 0) begin
        backlog_grants++;
        check(cycle <= last_grant + 2, $sformatf(
              "a grant slot was lost under backlog (%0d after %0d)", cycle, last_grant));
      end
      if (watch) begin
        watch_cycle.push_back(cycle);
        watch_ctx.push_back(granted);
      end
      last_grant = cycle;
      granted_count++;

      // Cut-through classes go first, round robin within each level
      if (is_urgent(header)) urgent_grants++;
      if (urgent_waiting && !is_urgent(header)) urgent_skips++;
      check(!(urgent_waiting && !is_urgent(header)), $sformatf(
            "context %0d served while a cut-through header waited", granted));
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (ctx == granted) begin
          passed_over[ctx] = 0;
        end else if (hdr_valid[ctx] && is_urgent(hdr[ctx]) == is_urgent(header)) begin
          passed_over[ctx]++;
          if (passed_over[ctx] > worst_wait) worst_wait = passed_over[ctx];
        end
      end

      want = expect_for(header);
      rule_hits[want.rule]++;
      if (want.learn) fdb_model_learn(header, want.dec.vid);
      expect_dec.push_back('{want: want, time_stamp: cycle});
      expect_psfp.push_back(want);
      expect_frer.push_back(want);
    end
  end

  // A cut-through header never waits a cycle with nothing taken
  always @(posedge clk) begin
    if (serve_check && rst_n) begin
      bit urgent_waiting;
      bit any_taken;
      urgent_waiting = 0;
      any_taken = 0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (hdr_valid[ctx] && is_urgent(hdr[ctx])) urgent_waiting = 1;
        if (hdr_ready[ctx]) any_taken = 1;
      end
      check(!urgent_waiting || any_taken, $sformatf(
            "cycle %0d: a cut-through header waited with nothing taken", cycle));
    end
  end

  // Request cycles and streams, kept while a case watches them
  always @(posedge clk) begin
    if (watch && psfp_req_valid) begin
      watch_psfp.push_back(cycle);
      watch_stream.push_back(8'(psfp_req.stream));
    end
    if (watch && frer_req_valid) watch_frer.push_back(cycle);
  end

  // Learned entries join the model when the header is taken
  function automatic void fdb_model_learn(gft_hdr_t header, logic [11:0] vid);
    logic [59:0] key;
    key = {vid, header.smac};
    if (!statics_has(key)) fdb_model[key] = MaskW'(1) << header.port;
  endfunction

  logic [59:0] static_keys[$];

  function automatic bit statics_has(logic [59:0] key);
    foreach (static_keys[index]) if (static_keys[index] == key) return 1;
    return 0;
  endfunction

  // Present the next header of each context after the last one was taken
  bit taken[NumCtx];
  bit pace = 0;
  int unsigned pace_gap = 10;
  int unsigned pace_count = 0;

  always @(posedge clk) begin
    for (int ctx = 0; ctx < NumCtx; ctx++) taken[ctx] <= hdr_valid[ctx] && hdr_ready[ctx];
  end

  always @(negedge clk) begin
    bit any_valid;
    bit valid_next[NumCtx];
    any_valid = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      valid_next[ctx] = hdr_valid[ctx] && !taken[ctx] && rst_n;
      any_valid |= valid_next[ctx];
    end
    pace_count++;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (!valid_next[ctx] && source[ctx].size() > 0 && rst_n) begin
        if (!pace || (!any_valid && pace_count >= pace_gap)) begin
          hdr[ctx] <= source[ctx].pop_front();
          valid_next[ctx] = 1'b1;
          pace_count = 0;
          any_valid = 1;
        end
      end
      hdr_valid[ctx] <= valid_next[ctx];
    end
  end

  // Stream filter and FRER answers at their fixed latencies, noise otherwise
  gft_psfp_rsp_t psfp_line[PsfpLatency];
  gft_frer_rsp_t frer_line[FrerLatency];

  always @(posedge clk) begin
    gft_psfp_rsp_t psfp_next;
    gft_frer_rsp_t frer_next;
    psfp_next = gft_psfp_rsp_t'({$urandom, $urandom});
    frer_next = gft_frer_rsp_t'({$urandom, $urandom, $urandom});
    if (psfp_req_valid) begin
      expect_t want;
      check(expect_psfp.size() > 0, "stream filter request without a header");
      want = expect_psfp.pop_front();
      check(!$isunknown(psfp_req), "stream filter request with unknown bits");
      check(psfp_req == want.psfp, $sformatf(
            "stream filter request %p expected %p", psfp_req, want.psfp));
      psfp_next = psfp_answer(psfp_req);
    end
    if (frer_req_valid) begin
      expect_t want;
      check(expect_frer.size() > 0, "FRER request without a header");
      want = expect_frer.pop_front();
      check(!$isunknown(frer_req), "FRER request with unknown bits");
      check(frer_req == want.frer, $sformatf("FRER request %p expected %p", frer_req, want.frer));
      frer_next = frer_answer(frer_req);
    end
    psfp_line[0] <= psfp_next;
    for (int stage = 1; stage < PsfpLatency; stage++) psfp_line[stage] <= psfp_line[stage-1];
    frer_line[0] <= frer_next;
    for (int stage = 1; stage < FrerLatency; stage++) frer_line[stage] <= frer_line[stage-1];
  end

  assign psfp_rsp = psfp_line[PsfpLatency-1];
  assign frer_rsp = frer_line[FrerLatency-1];

  // Decisions in order, one per header
  always @(posedge clk) begin
    if (dec_valid) begin
      inflight_t item;
      decisions++;
      check(!$isunknown(dec), "decision with unknown bits");
      if (expect_dec.size() == 0) begin
        check(0, "decision without a header");
      end else begin
        item = expect_dec.pop_front();
        if (latency_seen == 0) latency_seen = int'(cycle - item.time_stamp);
        check(
            int'(cycle - item.time_stamp) == latency_seen && latency_seen <= MaxLatency, $sformatf(
            "decision after %0d cycles, first one after %0d", cycle - item.time_stamp, latency_seen
            ));
        check(dec == item.want.dec, $sformatf(
              "context %0d slot %0d rule %0d: decision %p expected %p",
              item.want.dec.ctx,
              item.want.dec.slot,
              item.want.rule,
              dec,
              item.want.dec
              ));
      end
    end
  end

  int unsigned learn_drops = 0;
  int unsigned lost_decisions = 0;

  always @(negedge clk) if (learn_drop) learn_drops++;

  // Table commands
  task automatic command(input int unsigned table_id, input gft_tbl_op_e op,
                         input logic [15:0] index, input logic [TblDataW-1:0] data,
                         output gft_tbl_rsp_t rsp);
    @(negedge clk);
    tbl_req_valid[table_id] = 1'b1;
    tbl_req[table_id] = '{op: op, index: index, data: data};
    while (!tbl_req_ready[table_id]) @(negedge clk);
    @(negedge clk);
    tbl_req_valid[table_id] = 1'b0;
    while (!tbl_rsp_valid[table_id]) @(negedge clk);
    rsp = tbl_rsp[table_id];
  endtask

  task automatic write_vlan(logic [11:0] vid, logic [MaskW-1:0] member, logic [MaskW-1:0] untag);
    gft_tbl_rsp_t rsp;
    logic [TblDataW-1:0] data;
    data = '0;
    data[16:0] = member;
    data[33:17] = untag;
    command(TblVlan, TblWrite, 16'(vid), data, rsp);
    check(!rsp.err, "VLAN row write");
    vlan_member[vid] = member & PortsMask;
    vlan_untag[vid]  = untag & PortsMask;
    command(TblVlan, TblRead, 16'(vid), '0, rsp);
    check(!rsp.err && rsp.data[16:0] == vlan_member[vid] && rsp.data[33:17] == vlan_untag[vid],
          "VLAN row read back");
  endtask

  task automatic add_static(logic [47:0] mac, logic [11:0] vid, logic [MaskW-1:0] mask);
    gft_tbl_rsp_t rsp;
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = mac;
    data[59:48] = vid;
    data[76:60] = mask;
    data[77] = 1'b1;
    command(TblFdb, TblAdd, '0, data, rsp);
    check(!rsp.err, "static FDB add");
    fdb_model[{vid, mac}] = mask;
    static_keys.push_back({vid, mac});
  endtask

  task automatic add_stream(logic [47:0] mac, logic [11:0] vid, int unsigned stream,
                            bit class_valid, logic [2:0] class_id);
    gft_tbl_rsp_t rsp;
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = mac;
    data[59:48] = vid;
    data[67:60] = 8'(stream);
    data[70:68] = class_id;
    data[71] = class_valid;
    command(TblStream, TblAdd, '0, data, rsp);
    check(!rsp.err, "stream add");
    stream_model[{
      vid, mac
    }] =
    '{stream: 8'(stream), class_valid: class_valid, class_id: class_id};
  endtask

  task automatic add_rule(int unsigned index, logic [47:0] mac, logic [47:0] mac_mask,
                          int unsigned stream, bit class_valid, logic [2:0] class_id);
    gft_tbl_rsp_t rsp;
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = mac;
    data[115:68] = mac_mask;
    data[139:132] = 8'(stream);
    data[142:140] = class_id;
    data[143] = class_valid;
    data[144] = 1'b1;
    command(TblStream, TblWrite, 16'h8000 + 16'(index), data, rsp);
    check(!rsp.err, "rule write");
    rules.push_back('{mac: mac, mac_mask: mac_mask, stream: 8'(stream),
                    class_valid: class_valid, class_id: class_id});
  endtask

  // Header builder
  function automatic gft_hdr_t make_header(int unsigned ctx);
    gft_hdr_t header;
    int unsigned port;
    int unsigned pick;
    port = gft_ctx_port(CFG, ctx);
    header = '0;
    header.ctx = CtxW'(ctx);
    header.port = PortW'(port);
    header.smac = hosts[port][$urandom_range(HostsPerPort-1)];
    header.ethertype = 16'h0800;
    header.vlan_tagged = ($urandom_range(9) < 7);
    header.pcp = 3'($urandom);
    header.dei = 1'($urandom);
    pick = $urandom_range(9);
    header.vid = (pick == 0) ? 12'd0 : (pick == 1) ? 12'hfff : vids[$urandom_range(NumVids-1)];
    header.rtag = 1'($urandom);
    header.seq = 16'($urandom);
    pick = $urandom_range(99);
    if (pick < 45) begin
      int unsigned other;
      other = $urandom_range(Ports);
      header.dmac = hosts[other][$urandom_range(HostsPerPort-1)];
    end else if (pick < 55) begin
      header.dmac = {$urandom, $urandom} & 48'hfeff_ffff_ffff;
    end else if (pick < 60) begin
      header.dmac = '1;
    end else if (pick < 66) begin
      header.dmac = MacLinkLocal | 48'($urandom_range(20));
    end else if (pick < 70) begin
      header.ethertype = EtypePtp;
      header.dmac = 48'h0180_c200_000e;
    end else if (pick < 92 && (statics.size() == 0 || stream_macs.size() == 0)) begin
      // Send a broadcast until the static and stream addresses are written
      header.dmac = '1;
    end else if (pick < 78) begin
      header.dmac = statics[$urandom_range(statics.size()-1)];
    end else if (pick < 92) begin
      header.dmac = stream_macs[$urandom_range(stream_macs.size()-1)];
    end else begin
      header.dmac = 48'h0100_5e00_0000 | 48'($urandom_range(255));
    end
    if ($urandom_range(29) == 0) header.smac = 48'h0100_5e11_2233;
    header.short_frame = ($urandom_range(39) == 0);
    if (ctx == CpuCtx && $urandom_range(2) == 0) begin
      header.cpu.directed = 1'b1;
      header.cpu.dest = MaskW'($urandom);
      header.cpu.tc = 3'($urandom);
      header.cpu.ts_req = 1'($urandom);
    end
    header.slot  = slot_of[ctx];
    slot_of[ctx] = !slot_of[ctx];
    return header;
  endfunction

  // A header of a cut-through class from an express-capable context, PCP 7 being mapped to
  // class 1 on every port
  function automatic gft_hdr_t urgent_header(int unsigned ctx, logic [47:0] dmac);
    gft_hdr_t header;
    header = make_header(ctx);
    header.short_frame = 1'b0;
    header.ethertype = 16'h0800;
    header.vlan_tagged = 1'b1;
    header.pcp = 3'd7;
    header.vid = vids[0];
    header.dmac = dmac;
    header.cpu = '0;
    return header;
  endfunction

  function automatic int unsigned existing_contexts();
    int unsigned count;
    count = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) count += gft_ctx_exists(CFG, ctx);
    return count;
  endfunction

  function automatic bit ctx_exists(int unsigned ctx);
    return gft_ctx_exists(CFG, ctx);
  endfunction

  task automatic wait_idle();
    int unsigned pending;
    do begin
      @(negedge clk);
      pending = expect_dec.size();
      for (int ctx = 0; ctx < NumCtx; ctx++) pending += source[ctx].size() + 32'(hdr_valid[ctx]);
    end while (pending != 0);
    repeat (40) @(negedge clk);
  endtask

  initial begin
    gft_tbl_rsp_t rsp;

    now = '0;
    sw_cfg = '0;
    sw_cfg.learn_en = 1'b1;
    sw_cfg.ct_mask = 8'b1010_0110;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      hdr_valid[ctx] = 1'b0;
      hdr[ctx] = '0;
      slot_of[ctx] = 0;
      passed_over[ctx] = 0;
    end
    for (int table_id = 0; table_id < 3; table_id++) begin
      tbl_req_valid[table_id] = 1'b0;
      tbl_req[table_id] = '0;
    end
    foreach (rule_hits[index]) rule_hits[index] = 0;

    // Port settings: one port disabled, one in soft reset, mixed filters
    for (int port = 0; port <= Ports; port++) begin
      port_cfg[port] = '0;
      port_cfg[port].enable = (port != 1);
      port_cfg[port].soft_reset = (port == 2 && Ports > 3);
      port_cfg[port].ingress_filter = (port % 2 == 0);
      port_cfg[port].pvid = vids[port%NumVids];
      port_cfg[port].default_pcp = 3'($urandom);
      for (int pcp = 0; pcp < 8; pcp++) port_cfg[port].pcp_map[pcp] = 3'($urandom);
      port_cfg[port].pcp_map[7] = 3'd1;
      for (int host = 0; host < HostsPerPort; host++) begin
        hosts[port][host] = 48'h0200_0000_0000 | 48'(port << 8) | 48'(host);
      end
    end

    // Headers wait while the tables clear
    source[0].push_back(make_header(0));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);
    check(granted_count == 0, "no header taken while the tables clear");
    while (!(tbl_req_ready[TblFdb] && tbl_req_ready[TblVlan] && tbl_req_ready[TblStream]))
    @(negedge clk);
    $display("tb_fwd_pipe: tables cleared after %0d cycles", cycle);
    serve_check = 1;
    wait_idle();

    // Tables
    $display("tb_fwd_pipe: configuring tables");
    foreach (vids[index]) begin
      logic [MaskW-1:0] member;
      member = MaskW'($urandom) | MaskW'(1);
      if (index == 0) member = PortsMask;
      write_vlan(vids[index], member, MaskW'($urandom));
    end
    write_vlan(12'hfff, PortsMask, '0);
    for (int index = 0; index < 6; index++) begin
      logic [47:0] mac;
      logic [MaskW-1:0] mask;
      mac  = (index < 3) ? (48'h0300_0000_0000 | 48'(index)) : (48'h0200_00aa_0000 | 48'(index));
      mask = (index == 4) ? CpuBit | MaskW'(1) : MaskW'($urandom) & PortsMask;
      statics.push_back(mac);
      foreach (vids[vid_index]) add_static(mac, vids[vid_index], mask);
    end
    for (int index = 0; index < 8; index++) begin
      logic [47:0] mac;
      mac = (index < 4) ? hosts[index%(Ports+1)][0] : (48'h0200_00bb_0000 | 48'(index));
      stream_macs.push_back(mac);
      foreach (vids[vid_index]) begin
        if ((index + vid_index) % 2 == 0) begin
          add_stream(mac, vids[vid_index], 16 * index + vid_index, index % 3 == 0, 3'(index));
        end
      end
    end
    add_rule(0, 48'h0100_5e00_0000, 48'hffff_ffff_fff0, 200, 1, 3'd6);
    add_rule(1, 48'h0100_5e00_0000, 48'hffff_ff00_0000, 201, 0, 3'd0);
    add_rule(2, 48'h0100_5e00_0000, 48'hffff_ffff_ff00, 202, 1, 3'd1);

    // Learn every host in every VLAN, one header at a time
    $display("tb_fwd_pipe: learning the hosts");
    pace = 1;
    pace_gap = 12;
    for (int port = 0; port <= Ports; port++) begin
      for (int host = 0; host < HostsPerPort; host++) begin
        foreach (vids[index]) begin
          gft_hdr_t header;
          int unsigned ctx;
          ctx = (port == Ports) ? CpuCtx : port;
          header = make_header(ctx);
          header.smac = hosts[port][host];
          header.dmac = '1;
          header.vlan_tagged = 1'b1;
          header.vid = vids[index];
          header.short_frame = 1'b0;
          header.ethertype = 16'h0800;
          header.cpu.directed = 1'b0;
          source[ctx].push_back(header);
        end
      end
    end
    wait_idle();
    check(learn_drops == 0, $sformatf("%0d learn drops while learning paced", learn_drops));

    // Frames that must not be learned, then frames to those addresses
    $display("tb_fwd_pipe: frames that are not learned");
    begin
      gft_hdr_t header;
      header = make_header(CpuCtx);
      header.cpu.directed = 1'b1;
      header.short_frame = 1'b0;
      header.smac = 48'h0200_00cc_0001;
      source[CpuCtx].push_back(header);
      header = make_header(3 % Ports);
      header.short_frame = 1'b0;
      header.vlan_tagged = 1'b1;
      header.vid = 12'hfff;
      header.smac = 48'h0200_00cc_0002;
      source[3%Ports].push_back(header);
      header = make_header(0);
      header.short_frame = 1'b0;
      header.ethertype = EtypePtp;
      header.smac = 48'h0200_00cc_0003;
      source[0].push_back(header);
      wait_idle();
      for (int index = 1; index <= 3; index++) begin
        header = make_header(0);
        header.short_frame = 1'b0;
        header.ethertype = 16'h0800;
        header.vlan_tagged = 1'b1;
        header.vid = vids[0];
        header.dmac = 48'h0200_00cc_0000 | 48'(index);
        source[0].push_back(header);
      end
      wait_idle();
    end

    // Directed frames are not edited, and a broadcast floods to the CPU port
    $display("tb_fwd_pipe: directed frames and a flood to the CPU port");
    begin
      gft_hdr_t header;
      expect_t  want;
      for (int index = 0; index < 4; index++) begin
        header = make_header(CpuCtx);
        header.short_frame = 1'b0;
        header.cpu.directed = 1'b1;
        header.cpu.dest = PortsMask;
        header.vlan_tagged = index[0];
        header.vid = index[1] ? vids[1] : 12'd0;
        want = expect_for(header);
        check(
            want.dec.untag == (index[0] ? '0 : PortsMask) && (!index[0] ||
              (want.dec.vid == header.vid && want.dec.pcp == header.pcp)),
            $sformatf("directed frame %0d expected without VLAN edits", index));
        source[CpuCtx].push_back(header);
      end
      header = make_header(0);
      header.short_frame = 1'b0;
      header.ethertype = 16'h0800;
      header.vlan_tagged = 1'b1;
      header.vid = vids[0];
      header.dmac = '1;
      want = expect_for(header);
      check(want.dec.dest[CpuPort], "broadcast expected at the CPU port");
      source[0].push_back(header);
      wait_idle();
    end

    // Every express-capable context sends a cut-through header in the same cycle, and each
    // waits with its header held until it is taken
    $display("tb_fwd_pipe: cut-through headers of every port in one cycle");
    pace = 0;
    for (int round = 0; round < 3; round++) begin
      watch_cycle.delete();
      watch_ctx.delete();
      watch = 1;
      for (int ctx = 0; ctx < Ports; ctx++) begin
        source[ctx].push_back(urgent_header(ctx, statics[(ctx + round) % statics.size()]));
      end
      wait_idle();
      watch = 0;
      check(watch_cycle.size() == Ports, $sformatf("%0d of %0d headers taken", watch_cycle.size(),
                                                   Ports));
      for (int index = 1; index < watch_cycle.size(); index++) begin
        check(watch_cycle[index] == watch_cycle[index-1] + 1, $sformatf(
              "header %0d of the burst taken %0d cycles after the one before", index,
              watch_cycle[index] - watch_cycle[index-1]));
      end
      if (watch_cycle.size() == Ports) begin
        $display("tb_fwd_pipe: round %0d, %0d headers taken in cycles %0d to %0d", round, Ports,
                 watch_cycle[0], watch_cycle[Ports-1]);
      end
    end

    // Two headers of one stream from two ports in one cycle go on in consecutive cycles
    $display("tb_fwd_pipe: two headers of one stream back to back");
    begin
      gft_hdr_t first;
      gft_hdr_t second;
      check(stream_model.exists({vids[0], hosts[0][0]}), "the pair's address is a stream");
      first = urgent_header(0, hosts[0][0]);
      second = urgent_header(Ports - 1, hosts[0][0]);
      first.rtag = 1'b1;
      second.rtag = 1'b1;
      second.seq = first.seq + 16'd1;
      watch_cycle.delete();
      watch_ctx.delete();
      watch_psfp.delete();
      watch_frer.delete();
      watch_stream.delete();
      watch = 1;
      source[0].push_back(first);
      source[Ports-1].push_back(second);
      wait_idle();
      watch = 0;
      check(watch_cycle.size() == 2 && watch_cycle[1] == watch_cycle[0] + 1,
            "both headers taken in consecutive cycles");
      check(watch_psfp.size() == 2 && watch_psfp[1] == watch_psfp[0] + 1 &&
            watch_stream[0] == watch_stream[1],
            "stream filter requests of one stream in consecutive cycles");
      check(watch_frer.size() == 2 && watch_frer[1] == watch_frer[0] + 1,
            "FRER requests of one stream in consecutive cycles");
    end

    // Table commands of all three tables while every port sends a cut-through header once
    // per 64-byte frame time
    $display("tb_fwd_pipe: table commands between bursts of cut-through headers");
    begin
      bit bursts_on;
      int unsigned bursts;
      logic [47:0] new_macs[$];
      bursts_on = 1;
      bursts = 0;
      fork
        begin
          while (bursts_on) begin
            for (int ctx = 0; ctx < Ports; ctx++) begin
              source[ctx].push_back(urgent_header(ctx, statics[$urandom_range(statics.size()-1)]));
            end
            bursts++;
            repeat (54) @(negedge clk);
          end
        end
        begin
          for (int index = 0; index < 8; index++) begin
            logic [47:0] mac;
            write_vlan(12'd40 + 12'(index), PortsMask, MaskW'(index));
            mac = 48'h0200_00ee_0000 | 48'(index);
            add_static(mac, vids[0], MaskW'(1) << (index % Ports));
            new_macs.push_back(mac);
            mac = 48'h0200_00ef_0000 | 48'(index);
            add_stream(mac, vids[0], 220 + index, 1'b0, 3'd0);
            new_macs.push_back(mac);
          end
          bursts_on = 0;
        end
      join
      wait_idle();
      check(bursts > 2, $sformatf("commands ran across %0d bursts", bursts));
      $display("tb_fwd_pipe: 32 commands done across %0d bursts", bursts);
      // Headers to the new entries see them
      foreach (new_macs[index]) source[index % Ports].push_back(urgent_header(index % Ports,
                                                                                new_macs[index]));
      for (int index = 0; index < 8; index++) begin
        gft_hdr_t header;
        header = urgent_header(index % Ports, statics[0]);
        header.vid = 12'd40 + 12'(index);
        source[index%Ports].push_back(header);
      end
      wait_idle();
    end

    // Full load from every context with mixed frames
    $display("tb_fwd_pipe: random traffic at full load");
    pace = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (ctx_exists(ctx)) begin
        for (int count = 0; count < 150; count++) source[ctx].push_back(make_header(ctx));
      end
    end
    repeat (20) @(negedge clk);
    backlog_check = 1;
    begin
      int unsigned busiest;
      do begin
        @(negedge clk);
        busiest = 0;
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          if (source[ctx].size() > busiest) busiest = source[ctx].size();
        end
      end while (busiest > 2);
    end
    backlog_check = 0;
    wait_idle();
    check(backlog_grants > 120 * existing_contexts(), $sformatf(
          "only %0d grants under backlog", backlog_grants));
    $display("tb_fwd_pipe: %0d headers under backlog, worst wait %0d grants of the same level",
             backlog_grants, worst_wait);
    check(worst_wait < NumCtx, $sformatf("a header was passed over %0d times", worst_wait));
    check(urgent_grants > 0, "cut-through classes were served");
    check(back_to_back > 0, "headers were taken in consecutive cycles");

    // Learning at full header rate overflows the learn queue
    $display("tb_fwd_pipe: learn queue overflow");
    begin
      int unsigned learn_count;
      int unsigned present;
      logic [47:0] macs[$];
      int unsigned drops_before;
      drops_before = learn_drops;
      learn_count  = 0;
      for (int count = 0; count < 64; count++) begin
        begin
          gft_hdr_t header;
          int unsigned ctx;
          ctx = count % Ports;
          header = make_header(ctx);
          header.short_frame = 1'b0;
          header.ethertype = 16'h0800;
          header.vlan_tagged = 1'b1;
          header.vid = vids[0];
          header.dmac = '1;
          header.smac = 48'h0200_00dd_0000 | 48'(count);
          source[ctx].push_back(header);
          macs.push_back(header.smac);
          learn_count++;
        end
      end
      wait_idle();
      present = 0;
      foreach (macs[index]) begin
        int unsigned bucket;
        bucket = bucket_of(macs[index], vids[0]);
        for (int way = 0; way < CFG.fdb_ways; way++) begin
          command(TblFdb, TblRead, 16'(bucket * CFG.fdb_ways + way), '0, rsp);
          if (rsp.data[78] && rsp.data[47:0] == macs[index] && rsp.data[59:48] == vids[0])
            present++;
        end
      end
      $display("tb_fwd_pipe: %0d learns, %0d present, %0d dropped", learn_count, present,
               learn_drops - drops_before);
      check(present + learn_drops - drops_before == learn_count,
            "every learn request is either stored or counted as dropped");
      check(learn_drops > drops_before, "the learn queue overflowed");
    end

    // Reset in mid-traffic, with a command and a header waiting from the first cycle after it
    $display("tb_fwd_pipe: reset under traffic");
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (ctx_exists(ctx)) begin
        for (int count = 0; count < 40; count++) source[ctx].push_back(make_header(ctx));
      end
    end
    repeat (300) @(negedge clk);
    serve_check = 0;
    rst_n = 1'b0;
    lost_decisions = expect_dec.size();
    expect_dec.delete();
    expect_psfp.delete();
    expect_frer.delete();
    for (int ctx = 0; ctx < NumCtx; ctx++) source[ctx].delete();
    vlan_member.delete();
    vlan_untag.delete();
    fdb_model.delete();
    stream_model.delete();
    rules.delete();
    static_keys.delete();
    repeat (3) @(negedge clk);
    check(!dec_valid && !psfp_req_valid && !frer_req_valid, "nothing leaves during reset");
    rst_n = 1'b1;
    begin
      gft_hdr_t header;
      int unsigned taken_before;
      header = make_header(0);
      header.short_frame = 1'b0;
      header.ethertype = 16'h0800;
      header.vlan_tagged = 1'b1;
      header.vid = vids[1];
      header.dmac = hosts[1][0];
      source[0].push_back(header);
      taken_before = granted_count;
      tbl_req_valid[TblFdb] = 1'b1;
      tbl_req[TblFdb] = '{op: TblRead, index: 16'd5, data: '0};
      repeat (100) @(negedge clk);
      check(granted_count == taken_before, "no header taken before the tables clear");
      check(!tbl_req_ready[TblFdb], "no command taken before the table clears");
      while (!tbl_req_ready[TblFdb]) @(negedge clk);
      @(negedge clk);
      tbl_req_valid[TblFdb] = 1'b0;
      while (!tbl_rsp_valid[TblFdb]) @(negedge clk);
      check(!tbl_rsp[TblFdb].err && tbl_rsp[TblFdb].data == '0, "a cleared FDB way reads as zero");
      wait_idle();
      check(granted_count == taken_before + 1, "the waiting header was taken after the reset");
    end

    // Every rule was exercised
    for (int rule = 1; rule <= 13; rule++) begin
      check(rule_hits[rule] > 0, $sformatf("rule %0d never decided a header", rule));
    end
    $display("tb_fwd_pipe: rule hits %p", rule_hits);
    check(decisions + lost_decisions == granted_count, $sformatf(
          "%0d decisions and %0d lost in the reset for %0d headers",
          decisions,
          lost_decisions,
          granted_count
          ));
    check(expect_psfp.size() == 0 && expect_frer.size() == 0, "every request was made");
    $display("tb_fwd_pipe: %0d decisions, latency %0d cycles", decisions, latency_seen);
    $display("tb_fwd_pipe: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_fwd_pipe: failed");
    $finish;
  end

endmodule
