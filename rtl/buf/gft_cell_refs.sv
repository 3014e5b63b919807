// Frame reference counts

module gft_cell_refs
  import gft_pkg::*;
#(
    parameter  gft_cfg_t    CFG       = GftCfgBuild,
    parameter  type         ref_add_t = gft_ref_add_t,
    localparam int unsigned NumCtx    = gft_num_ctx(CFG),
    localparam int unsigned NumEgr    = CFG.num_ports + 1
) (
    input logic clk,
    input logic rst_n,

    // First cell of a frame, which starts with one reference
    input logic             set_valid,
    input logic [CellW-1:0] set_frame,

    // Copies added and references dropped
    input  logic                             ref_add_valid,
    input  ref_add_t                         ref_add,
    input  logic     [NumCtx-1:0]            ref_dec_ing_valid,
    input  logic     [NumCtx-1:0][CellW-1:0] ref_dec_ing_frame,
    output logic     [NumCtx-1:0]            ref_dec_ing_ready,
    input  logic     [NumEgr-1:0]            ref_dec_egr_valid,
    input  logic     [NumEgr-1:0][CellW-1:0] ref_dec_egr_frame,
    output logic     [NumEgr-1:0]            ref_dec_egr_ready,
    input  logic                             ref_dec_que_valid,
    input  logic     [ CellW-1:0]            ref_dec_que_frame,
    output logic                             ref_dec_que_ready,

    // Frames whose count reaches zero, one per free queue
    input  logic [1:0]            zero_ready,
    output logic [1:0]            zero_valid,
    output logic [1:0][CellW-1:0] zero_frame
);

  localparam int unsigned Cells = gft_num_cells(CFG);
  localparam int unsigned RefW = $clog2(NumEgr + 2);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned DecBW = $clog2(NumEgr + 1);

  logic [RefW-1:0] count[Cells];

  // Ingress drops, which feed free queue 0
  logic [NumCtx-1:0] deca_grant;
  logic [CtxIdxW-1:0] deca_idx;
  logic deca_any;
  logic deca_fire;
  logic [CellW-1:0] deca_frame;

  gft_buf_arb #(
      .Width(NumCtx)
  ) u_dec_ing_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ref_dec_ing_valid),
      .advance  (zero_ready[0]),
      .grant    (deca_grant),
      .grant_idx(deca_idx),
      .any      (deca_any)
  );

  assign deca_fire = deca_any && zero_ready[0];

  always_comb begin
    deca_frame = '0;
    for (int unsigned c = 0; c < NumCtx; c++) if (32'(deca_idx) == c) deca_frame = ref_dec_ing_frame[c];
  end

  assign ref_dec_ing_ready = zero_ready[0] ? deca_grant : '0;

  // Reader and queue drops, which feed free queue 1
  logic [NumEgr:0] decb_req;
  logic [NumEgr:0] decb_grant;
  logic [DecBW-1:0] decb_idx;
  logic decb_any;
  logic decb_fire;
  logic [CellW-1:0] decb_frame;

  assign decb_req = {ref_dec_que_valid, ref_dec_egr_valid};

  gft_buf_arb #(
      .Width(NumEgr + 1)
  ) u_dec_egr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (decb_req),
      .advance  (zero_ready[1]),
      .grant    (decb_grant),
      .grant_idx(decb_idx),
      .any      (decb_any)
  );

  assign decb_fire = decb_any && zero_ready[1];

  always_comb begin
    decb_frame = ref_dec_que_frame;
    for (int unsigned e = 0; e < NumEgr; e++) if (32'(decb_idx) == e) decb_frame = ref_dec_egr_frame[e];
  end

  assign ref_dec_egr_ready = zero_ready[1] ? decb_grant[NumEgr-1:0] : '0;
  assign ref_dec_que_ready = zero_ready[1] && decb_grant[NumEgr];

  // Merge the add and both decrements, which may name the same frame
  logic [RefW-1:0] add_new;
  logic [RefW-1:0] deca_new;
  logic [RefW-1:0] decb_new;

  function automatic logic [RefW-1:0] merged(logic [RefW-1:0] value, logic [CellW-1:0] frame,
                                             logic add_valid, ref_add_t add, logic a_fire,
                                             logic [CellW-1:0] a_frame, logic b_fire,
                                             logic [CellW-1:0] b_frame);
    logic [RefW-1:0] result;
    result = value;
    if (add_valid && (add.frame == frame)) result = result + RefW'(add.count);
    if (a_fire && (a_frame == frame)) result = result - 1'b1;
    if (b_fire && (b_frame == frame)) result = result - 1'b1;
    return result;
  endfunction

  assign add_new = merged(count[ref_add.frame], ref_add.frame, ref_add_valid, ref_add, deca_fire,
                          deca_frame, decb_fire, decb_frame);
  assign deca_new = merged(count[deca_frame], deca_frame, ref_add_valid, ref_add, deca_fire,
                           deca_frame, decb_fire, decb_frame);
  assign decb_new = merged(count[decb_frame], decb_frame, ref_add_valid, ref_add, deca_fire,
                           deca_frame, decb_fire, decb_frame);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Cells; i++) count[i] <= '0;
    end else begin
      if (ref_add_valid) count[ref_add.frame] <= add_new;
      if (deca_fire) count[deca_frame] <= deca_new;
      if (decb_fire) count[decb_frame] <= decb_new;
      if (set_valid) count[set_frame] <= RefW'(1);
    end
  end

  // Queue frames whose count reaches zero, once if both drops name the frame
  assign zero_valid[0] = deca_fire && (deca_new == '0);
  assign zero_frame[0] = deca_frame;
  assign zero_valid[1] = decb_fire && (decb_new == '0) && !(zero_valid[0] && (deca_frame == decb_frame));
  assign zero_frame[1] = decb_frame;

`ifndef SYNTHESIS
  no_dec_of_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(deca_fire && (count[deca_frame] == '0)) && !(decb_fire && (count[decb_frame] == '0)))
  else $error("gft_cell_refs: reference decrement of a free frame");

  no_add_to_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_add_valid |-> (count[ref_add.frame] != '0))
  else $error("gft_cell_refs: reference add to a free frame %0d", ref_add.frame);

  set_of_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> (count[set_frame] == '0));

  set_alone :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |->
      !(ref_add_valid && (ref_add.frame == set_frame)) && !(deca_fire && (deca_frame == set_frame))
      && !(decb_fire && (decb_frame == set_frame)));

  // Reference counts stay within the copies a frame can have
  ref_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_add_valid || (32'(add_new) <= NumEgr + 1)) && (!deca_fire || (32'(deca_new) <= NumEgr + 1))
      && (!decb_fire || (32'(decb_new) <= NumEgr + 1)))
  else $error("gft_cell_refs: reference count above %0d", NumEgr + 1);
`endif

endmodule
