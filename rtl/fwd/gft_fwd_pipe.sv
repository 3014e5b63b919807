// Classification and forwarding pipeline

module gft_fwd_pipe
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type hdr_t = gft_hdr_t,
    parameter type dec_t = gft_decision_t,
    parameter type psfp_req_t = gft_psfp_req_t,
    parameter type psfp_rsp_t = gft_psfp_rsp_t,
    parameter type frer_req_t = gft_frer_req_t,
    parameter type frer_rsp_t = gft_frer_rsp_t,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    parameter type ct_sched_t = gft_ct_sched_t,
    parameter type ct_claim_t = gft_ct_claim_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG),
    localparam int unsigned NumPorts = CFG.num_ports,
    localparam int unsigned DelayW = $clog2(CtMaxDelay + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  gft_now_t      now,
    input  gft_sw_cfg_t   sw_cfg,
    // Only the classification fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_port_cfg_t port_cfg            [CFG.num_ports+1],
    /* verilator lint_on UNUSEDSIGNAL */
    input  gft_gate_status_t gate             [       NumPorts],
    input  logic [CtCycleW-1:0] cycle,
    input  logic [CtCycleW-1:0] ct_sof_cycle  [       NumPorts] [2],
    input  logic [DelayW-1:0] ct_line_delay   [       NumPorts],
    input  ct_sched_t     ct_state            [       NumPorts],
    input  logic [MaxClasses-1:0][NumPorts-1:0] ct_held [NumPorts],
    input  logic [NumPorts-1:0] ct_release,
    output logic [NumPorts-1:0] ct_hold,
    output logic [NumPorts-1:0] ct_claim_valid,
    output ct_claim_t     ct_claim            [       NumPorts],
    output logic [NumPorts-1:0] ct_stored,
    input  logic          hdr_valid           [         NumCtx],
    output logic          hdr_ready           [         NumCtx],
    input  hdr_t          hdr                 [         NumCtx],
    output logic          dec_valid,
    output dec_t          dec,
    output logic          psfp_req_valid,
    output psfp_req_t     psfp_req,
    input  psfp_rsp_t     psfp_rsp,
    output logic          frer_req_valid,
    output frer_req_t     frer_req,
    input  frer_rsp_t     frer_rsp,
    input  logic          fdb_tbl_req_valid,
    output logic          fdb_tbl_req_ready,
    input  tbl_req_t      fdb_tbl_req,
    output logic          fdb_tbl_rsp_valid,
    output tbl_rsp_t      fdb_tbl_rsp,
    input  logic          vlan_tbl_req_valid,
    output logic          vlan_tbl_req_ready,
    input  tbl_req_t      vlan_tbl_req,
    output logic          vlan_tbl_rsp_valid,
    output tbl_rsp_t      vlan_tbl_rsp,
    input  logic          stream_tbl_req_valid,
    output logic          stream_tbl_req_ready,
    input  tbl_req_t      stream_tbl_req,
    output logic          stream_tbl_rsp_valid,
    output tbl_rsp_t      stream_tbl_rsp,
    output logic          learn_drop
);

  localparam logic [CtxW-1:0] CpuCtx = CtxW'(gft_cpu_ctx(CFG));
  localparam int unsigned CpuPort = gft_cpu_port(CFG);
  localparam logic [MaskW-1:0] PortsMask = MaskW'((64'd1 << (CFG.num_ports + 1)) - 1);
  localparam logic [MaskW-1:0] CpuBit = MaskW'(1) << CpuPort;
  localparam logic [ClassW-1:0] TopClass = ClassW'(CFG.num_classes - 1);

  // Cycle of each step after the grant
  localparam int unsigned LookupStage = 1;
  localparam int unsigned ResultStage = 4;
  localparam int unsigned PsfpStage = 5;
  localparam int unsigned PsfpRspStage = PsfpStage + PsfpLatency;
  localparam int unsigned FrerStage = PsfpRspStage + 1;
  localparam int unsigned FrerRspStage = FrerStage + FrerLatency;
  localparam int unsigned LastStage = FrerRspStage;
  localparam int unsigned CtPermitLatency = 2;

  typedef struct packed {
    logic               valid;
    logic [CtxW-1:0]    ctx;
    logic               slot;
    logic [PortW-1:0]   port;
    logic               directed;
    logic               short_frame;
    logic               ingress_filter;
    logic               learn;
    logic               drop;
    gft_drop_e          reason;
    logic [MaskW-1:0]   dest;
    logic [ClassW-1:0]  tc;
    logic               in_tagged;
    logic [VidW-1:0]    vid;
    logic [2:0]         pcp;
    logic [MaskW-1:0]   untag;
    logic               stream_valid;
    logic [StreamW-1:0] stream;
    logic [LenW-1:0]    max_sdu;
    logic               yellow;
    logic               metered;
    gft_trap_e          trap;
    logic               ts_req;
    logic               rtag;
    logic [SeqW-1:0]    seq;
  } work_t;

  function automatic logic [ClassW-1:0] clamp_class(logic [ClassW-1:0] class_id);
    return (32'(class_id) >= CFG.num_classes) ? TopClass : class_id;
  endfunction

  // Issue phase: express-capable contexts are granted in any cycle while cut-through is on,
  // the others in phase 1 only
  logic phase_q;
  logic init_done;
  logic fdb_init_done;
  logic vlan_init_done;
  logic stream_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign init_done = fdb_init_done && vlan_init_done && stream_init_done;

  // Classify VID, PCP and class and find traps in every context's header,
  // ahead of the arbiter, so that a granted header goes straight to the lookups
  typedef struct packed {
    work_t       work;
    logic [47:0] dmac;
    logic [47:0] smac;
  } item_t;

  // Only the classification fields of the port are read, and the DEI bit
  // takes no part in forwarding
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic item_t classify(hdr_t in_hdr, gft_port_cfg_t in_cfg, logic learn_en);
    item_t item;
    logic in_directed;
    logic [2:0] in_pcp;
    in_directed = (in_hdr.ctx == CpuCtx) && in_hdr.cpu.directed;
    in_pcp = in_hdr.vlan_tagged ? in_hdr.pcp : in_cfg.default_pcp;

    item = '0;
    item.dmac = in_hdr.dmac;
    item.smac = in_hdr.smac;
    item.work.valid = 1'b1;
    item.work.ctx = in_hdr.ctx;
    item.work.slot = in_hdr.slot;
    item.work.port = in_hdr.port;
    item.work.directed = in_directed;
    item.work.short_frame = in_hdr.short_frame;
    item.work.ingress_filter = in_cfg.ingress_filter;
    item.work.in_tagged = in_hdr.vlan_tagged;
    item.work.vid = (in_hdr.vlan_tagged && (in_hdr.vid != '0)) ? in_hdr.vid : in_cfg.pvid;
    item.work.pcp = in_pcp;
    item.work.tc = clamp_class(in_cfg.pcp_map[in_pcp]);
    item.work.rtag = in_hdr.rtag;
    item.work.seq = in_hdr.seq;
    item.work.reason = DropNone;
    item.work.trap = TrapNone;
    // Every injected frame may ask for transmit timestamps, directed or not
    item.work.ts_req = (in_hdr.ctx == CpuCtx) && in_hdr.cpu.ts_req;

    if (in_hdr.short_frame) begin
      item.work.drop   = 1'b1;
      item.work.reason = DropShort;
    end else if (in_directed) begin
      item.work.dest  = in_hdr.cpu.dest & PortsMask & ~CpuBit;
      item.work.tc    = clamp_class(in_hdr.cpu.tc);
      // Leave a directed frame as it came: an untagged one gets no tag, and a
      // tagged one is rewritten with its own PCP and VID, the DEI being kept
      item.work.untag = in_hdr.vlan_tagged ? '0 : PortsMask;
      item.work.vid   = in_hdr.vid;
      item.work.pcp   = in_hdr.pcp;
    end else begin
      // Trap received frames only, gPTP ahead of the other link-local addresses
      if (in_hdr.ctx != CpuCtx) begin
        if (in_hdr.ethertype == EtypePtp) begin
          item.work.trap = TrapPtp;
        end else if (in_hdr.dmac[47:4] == MacLinkLocal[47:4]) begin
          item.work.trap = TrapLinkLocal;
        end
      end
      item.work.learn = learn_en && !in_hdr.smac[40] && (item.work.trap == TrapNone);
    end
    return item;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  item_t ctx_item[NumCtx];

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_classify
    assign ctx_item[ctx] = classify(hdr[ctx], port_cfg[gft_ctx_port(CFG, ctx)], sw_cfg.learn_en);
  end

  // Grant; the tables serve commands, learning and aging in the cycles without a lookup
  logic granted_valid;
  item_t granted;

  gft_hdr_arb #(
      .CFG   (CFG),
      .hdr_t (hdr_t),
      .item_t(item_t)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .sw_cfg   (sw_cfg),
      .grant_en (init_done),
      .normal_en(phase_q),
      .hdr_valid(hdr_valid),
      .hdr_ready(hdr_ready),
      .hdr      (hdr),
      .item     (ctx_item),
      .out_valid(granted_valid),
      .out_item (granted)
  );

  work_t classified;

  always_comb begin
    classified = granted.work;
    classified.valid = granted_valid;
  end

  // Pipeline registers
  work_t stage_q[LookupStage:LastStage];
  logic [47:0] dmac_q;
  logic [47:0] smac_q[LookupStage:PsfpStage];

  always_ff @(posedge clk) begin
    dmac_q <= granted.dmac;
    smac_q[LookupStage] <= granted.smac;
    for (int stage = LookupStage + 1; stage <= PsfpStage; stage++) begin
      smac_q[stage] <= smac_q[stage-1];
    end
  end

  // Stage 1: table lookups
  logic fdb_hit;
  logic [MaskW-1:0] fdb_mask;
  logic [MaskW-1:0] vlan_member;
  logic [MaskW-1:0] vlan_untag;
  logic stream_hit;
  logic [StreamW-1:0] stream_id;
  logic stream_class_valid;
  logic [ClassW-1:0] stream_class;
  logic learn_valid;
  logic lookup_valid;

  assign lookup_valid = stage_q[LookupStage].valid;

  gft_fdb #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_fdb (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .sw_cfg       (sw_cfg),
      .lookup_slot  (lookup_valid),
      .lookup_valid (lookup_valid),
      .lookup_mac   (dmac_q),
      .lookup_vid   (stage_q[LookupStage].vid),
      .lookup_hit   (fdb_hit),
      .lookup_mask  (fdb_mask),
      .learn_valid  (learn_valid),
      .learn_mac    (smac_q[PsfpStage]),
      .learn_vid    (stage_q[PsfpStage].vid),
      .learn_port   (stage_q[PsfpStage].port),
      .learn_drop   (learn_drop),
      .tbl_req_valid(fdb_tbl_req_valid),
      .tbl_req_ready(fdb_tbl_req_ready),
      .tbl_req      (fdb_tbl_req),
      .tbl_rsp_valid(fdb_tbl_rsp_valid),
      .tbl_rsp      (fdb_tbl_rsp),
      .init_done    (fdb_init_done)
  );

  gft_vlan_table #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_vlan (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_slot  (lookup_valid),
      .lookup_valid (lookup_valid),
      .lookup_vid   (stage_q[LookupStage].vid),
      .lookup_member(vlan_member),
      .lookup_untag (vlan_untag),
      .tbl_req_valid(vlan_tbl_req_valid),
      .tbl_req_ready(vlan_tbl_req_ready),
      .tbl_req      (vlan_tbl_req),
      .tbl_rsp_valid(vlan_tbl_rsp_valid),
      .tbl_rsp      (vlan_tbl_rsp),
      .init_done    (vlan_init_done)
  );

  gft_classifier #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_classifier (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_slot      (lookup_valid),
      .lookup_valid     (lookup_valid),
      .lookup_dmac      (dmac_q),
      .lookup_vid       (stage_q[LookupStage].vid),
      .lookup_pcp       (stage_q[LookupStage].pcp),
      .lookup_port      (stage_q[LookupStage].port),
      .match_valid      (stream_hit),
      .match_stream     (stream_id),
      .match_class_valid(stream_class_valid),
      .match_class      (stream_class),
      .tbl_req_valid    (stream_tbl_req_valid),
      .tbl_req_ready    (stream_tbl_req_ready),
      .tbl_req          (stream_tbl_req),
      .tbl_rsp_valid    (stream_tbl_rsp_valid),
      .tbl_rsp          (stream_tbl_rsp),
      .init_done        (stream_init_done)
  );

  // Ports that may send: enabled and not in soft reset
  logic [MaskW-1:0] active_ports;

  always_comb begin
    active_ports = '0;
    for (int port = 0; port <= CFG.num_ports; port++) begin
      active_ports[port] = port_cfg[port].enable && !port_cfg[port].soft_reset;
    end
  end

  // Stage 4: membership, stream, destination
  work_t resolved;

  always_comb begin
    work_t item;
    logic [MaskW-1:0] member;
    logic [MaskW-1:0] ingress_bit;
    logic [MaskW-1:0] forward;
    logic identify;
    item = stage_q[ResultStage];
    member = vlan_member & PortsMask;
    ingress_bit = MaskW'(1) << item.port;
    identify = !item.short_frame && !item.directed && (item.trap == TrapNone);

    if (!item.short_frame && !item.directed) begin
      item.untag = vlan_untag & PortsMask;
    end
    if (identify) begin
      item.stream_valid = stream_hit;
      item.stream = stream_hit ? stream_id : '0;
      if (stream_class_valid) begin
        item.tc = clamp_class(stream_class);
      end
    end

    forward = fdb_hit ? fdb_mask : member;
    forward = forward & member & active_ports & PortsMask & ~ingress_bit;

    if (!item.short_frame && !item.directed) begin
      if ((item.vid == '1) || (item.ingress_filter && ((member & ingress_bit) == '0))) begin
        item.drop   = 1'b1;
        item.reason = DropVlan;
        item.learn  = 1'b0;
      end else if (item.trap != TrapNone) begin
        item.dest = CpuBit;
      end else begin
        item.dest = forward;
        if (forward == '0) begin
          item.drop   = 1'b1;
          item.reason = DropNoDest;
        end
      end
    end
    resolved = item;
  end

  // Stage 5: stream filter and learning requests
  assign psfp_req_valid = stage_q[PsfpStage].valid;
  assign learn_valid = stage_q[PsfpStage].valid && stage_q[PsfpStage].learn;

  always_comb begin
    psfp_req = '0;
    psfp_req.stream_valid = stage_q[PsfpStage].stream_valid;
    psfp_req.stream = stage_q[PsfpStage].stream;
    psfp_req.tc = stage_q[PsfpStage].tc;
  end

  // Stage 9: stream filter answer
  work_t filtered;

  always_comb begin
    filtered = stage_q[PsfpRspStage];
    filtered.max_sdu = psfp_rsp.max_sdu;
    filtered.yellow = psfp_rsp.yellow;
    filtered.metered = psfp_rsp.metered;
    if (!filtered.drop && psfp_rsp.drop) begin
      filtered.drop   = 1'b1;
      filtered.reason = psfp_rsp.reason;
    end
  end

  // Stage 10: FRER request
  assign frer_req_valid = stage_q[FrerStage].valid;

  always_comb begin
    frer_req = '0;
    frer_req.ctx = stage_q[FrerStage].ctx;
    frer_req.slot = stage_q[FrerStage].slot;
    frer_req.port = stage_q[FrerStage].port;
    frer_req.discard = stage_q[FrerStage].drop;
    frer_req.stream_valid = stage_q[FrerStage].stream_valid;
    frer_req.stream = stage_q[FrerStage].stream;
    frer_req.rtag = stage_q[FrerStage].rtag;
    frer_req.seq = stage_q[FrerStage].seq;
  end

  // Stage 14: FRER answer and the decision
  dec_t decided;

  always_comb begin
    logic [MaskW-1:0] split_ingress;
    // The request fields of the last stage are no longer needed
    /* verilator lint_off UNUSEDSIGNAL */
    work_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    item = stage_q[FrerRspStage];
    split_ingress = MaskW'(1) << item.port;
    if (frer_rsp.split) begin
      item.dest = frer_rsp.split_mask & PortsMask & active_ports & ~split_ingress;
    end
    if (!item.drop && frer_rsp.drop) begin
      item.drop   = 1'b1;
      item.reason = frer_rsp.reason;
    end
    if (item.drop) begin
      item.dest = '0;
    end

    decided = '0;
    decided.ctx = item.ctx;
    decided.slot = item.slot;
    decided.drop = item.drop;
    decided.reason = item.reason;
    decided.dest = item.dest;
    decided.tc = item.tc;
    decided.in_tagged = item.in_tagged;
    decided.vid = item.vid;
    decided.pcp = item.pcp;
    decided.untag = item.untag;
    decided.rtag_op = frer_rsp.rtag_op;
    decided.seq = frer_rsp.seq;
    decided.frer_role = frer_rsp.role;
    decided.stream = item.stream;
    decided.yellow = item.yellow;
    decided.metered = item.metered;
    decided.max_sdu = item.max_sdu;
    decided.trap = item.trap;
    decided.ts_req = item.ts_req;
    decided.ct_mask = '0;
  end

  // Advance the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = LookupStage; stage <= LastStage; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[LookupStage] <= classified;
      for (int stage = LookupStage + 1; stage <= LastStage; stage++) begin
        if (stage == ResultStage + 1) begin
          stage_q[stage] <= resolved;
        end else if (stage == PsfpRspStage + 1) begin
          stage_q[stage] <= filtered;
        end else begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end
  end

  // Cut-through permission of each copy, straight from the FRER answer
  gft_ct_permit #(
      .CFG       (CFG),
      .dec_t     (dec_t),
      .ct_sched_t(ct_sched_t),
      .ct_claim_t(ct_claim_t)
  ) u_ct_permit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cycle         (cycle),
      .now_ns        (now.lin[31:0]),
      .ct_classes    (sw_cfg.ct_mask),
      .port_cfg      (port_cfg),
      .gate          (gate),
      .sof_cycle     (ct_sof_cycle),
      .line_delay    (ct_line_delay),
      .ct_state      (ct_state),
      .held_copies   (ct_held),
      .ct_release    (ct_release),
      .ct_hold       (ct_hold),
      .ct_claim_valid(ct_claim_valid),
      .ct_claim      (ct_claim),
      .ct_stored     (ct_stored),
      .in_valid      (stage_q[LastStage].valid),
      .in            (decided),
      .out_valid     (dec_valid),
      .out           (dec)
  );

`ifndef SYNTHESIS
  others_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_valid && ((32'(granted.work.ctx) >= NumPorts) || (sw_cfg.ct_mask == '0)) |->
      phase_q)
  else $error("gft_fwd_pipe: header of another context granted outside phase 1");

  frer_after_psfp :
  assert property (@(posedge clk) disable iff (!rst_n)
      psfp_req_valid |-> ##(FrerStage - PsfpStage) frer_req_valid);

  decision_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      frer_req_valid |-> ##(FrerLatency + CtPermitLatency) dec_valid);
`endif

endmodule
