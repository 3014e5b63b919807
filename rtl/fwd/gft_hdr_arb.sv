// Header arbiter

module gft_hdr_arb
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type hdr_t = gft_hdr_t,
    parameter type item_t = hdr_t,
    localparam int unsigned NumCtx = gft_num_ctx(CFG)
) (
    input  logic                clk,
    input  logic                rst_n,
    // Only the cut-through mask is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_sw_cfg_t         sw_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                grant_en,
    // Headers of the other contexts are taken only where this is set
    input  logic                normal_en,
    input  logic                hdr_valid[NumCtx],
    output logic                hdr_ready[NumCtx],
    input  hdr_t                hdr      [NumCtx],
    input  item_t               item     [NumCtx],
    output logic                out_valid,
    output item_t               out_item
);

  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  typedef logic [NumCtx-1:0] ctx_vec_t;

  // Urgent headers: every express-capable context while any class cuts through. The
  // stream lookup can still change the class after the grant, so the class cannot decide.
  ctx_vec_t req_all;
  ctx_vec_t req_urgent;
  logic ct_on;

  assign ct_on = (sw_cfg.ct_mask != '0);

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      req_all[ctx] = hdr_valid[ctx];
      req_urgent[ctx] = hdr_valid[ctx] && (ctx < CFG.num_ports) && ct_on;
    end
  end

  // Round robin within each level
  logic [CtxIdxW-1:0] next_urgent;
  logic [CtxIdxW-1:0] next_normal;
  ctx_vec_t level_req;
  logic level_urgent;
  ctx_vec_t above;
  ctx_vec_t pick_high;
  ctx_vec_t pick_any;
  ctx_vec_t grant;
  logic [CtxIdxW-1:0] grant_index;

  assign level_urgent = (req_urgent != '0);
  assign level_req = level_urgent ? req_urgent : req_all;
  assign above = ~((ctx_vec_t'(1) << (level_urgent ? next_urgent : next_normal)) - ctx_vec_t'(1));

  // Lowest request at or above the pointer, else the lowest of all
  assign pick_high = (level_req & above) & ~((level_req & above) - ctx_vec_t'(1));
  assign pick_any = level_req & ~(level_req - ctx_vec_t'(1));
  assign grant = (!grant_en || (!level_urgent && !normal_en)) ? '0 :
      ((level_req & above) != '0) ? pick_high : pick_any;

  always_comb begin
    grant_index = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (grant[ctx]) grant_index = CtxIdxW'(ctx);
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      hdr_ready[ctx] = grant[ctx];
    end
  end

  // Advance the pointer of the served level
  function automatic logic [CtxIdxW-1:0] after(logic [CtxIdxW-1:0] index);
    return (32'(index) == NumCtx - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_urgent <= '0;
      next_normal <= '0;
    end else if (grant != '0) begin
      if (level_urgent) begin
        next_urgent <= after(grant_index);
      end else begin
        next_normal <= after(grant_index);
      end
    end
  end

  // Pass on the item of the granted header, for the caller to register
  always_comb begin
    out_item = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (grant[ctx]) out_item = out_item | item[ctx];
    end
  end

  assign out_valid = (grant != '0);

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("gft_hdr_arb: more than one grant");

  others_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req_urgent) != '0 |-> normal_en)
  else $error("gft_hdr_arb: header of another context taken outside its cycle");

  // Compare each waiting header with itself one cycle later
  logic [NumCtx-1:0] waiting_q;
  hdr_t waiting_hdr_q[NumCtx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        waiting_q[ctx] <= hdr_valid[ctx] && !hdr_ready[ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      waiting_hdr_q[ctx] <= hdr[ctx];
    end
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_check
    hdr_t held;
    hdr_t earlier;
    assign held = hdr[ctx];
    assign earlier = waiting_hdr_q[ctx];

    grant_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_ready[ctx] |-> hdr_valid[ctx]);

    // A parser sheds a waiting header when its frame ends bad, but never changes one
    header_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q[ctx] && hdr_valid[ctx] |-> (held == earlier))
    else $error("gft_hdr_arb: header %0d changed while waiting", ctx);
  end
`endif

endmodule
