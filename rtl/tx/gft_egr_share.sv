// Egress reader sharing for two contexts

module gft_egr_share
  import gft_pkg::*;
#(
    // The configuration is taken for the common module form only
    /* verilator lint_off UNUSEDPARAM */
    parameter  gft_cfg_t    CFG      = GftCfgBuild,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned Bpc      = gft_beats_per_cell(CFG),
    localparam int unsigned BeatW    = (Bpc > 1) ? $clog2(Bpc) : 1,
    localparam int unsigned Slots    = gft_wheel_slots(CFG),
    localparam int unsigned SlotW    = $clog2(Slots),
    // Requests that can wait for their answers, over both contexts
    parameter  int unsigned Inflight = 8
) (
    input logic clk,
    input logic rst_n,

    // A preemptable mPacket is being taken by the fragmenter
    input logic pre_sending,

    // Context side, index 0 express and 1 preemptable
    input  logic [1:0]            ctx_ft_rd_valid,
    input  logic [1:0][CellW-1:0] ctx_ft_rd_frame,
    output logic [1:0]            ctx_ft_rd_ready,
    output logic [1:0]            ctx_ft_rd_rsp_valid,
    input  logic [1:0]            ctx_nx_rd_valid,
    input  logic [1:0][CellW-1:0] ctx_nx_rd_cell,
    output logic [1:0]            ctx_nx_rd_ready,
    output logic [1:0]            ctx_nx_rd_rsp_valid,
    input  logic [1:0]            ctx_rd_valid,
    input  logic [1:0][CellW-1:0] ctx_rd_cell,
    input  logic [1:0][BeatW-1:0] ctx_rd_beat,
    input  logic [1:0]            ctx_rd_lead,
    output logic [1:0]            ctx_rd_ack,
    output logic [1:0]            ctx_rd_data_valid,
    input  logic [1:0]            ctx_ref_dec_valid,
    input  logic [1:0][CellW-1:0] ctx_ref_dec_frame,
    output logic [1:0]            ctx_ref_dec_ready,

    // Port side, as one egress context
    output logic             ft_rd_valid,
    output logic [CellW-1:0] ft_rd_frame,
    input  logic             ft_rd_ready,
    input  logic             ft_rd_rsp_valid,
    output logic             nx_rd_valid,
    output logic [CellW-1:0] nx_rd_cell,
    input  logic             nx_rd_ready,
    input  logic             nx_rd_rsp_valid,
    output logic             rd_valid,
    output logic [CellW-1:0] rd_cell,
    output logic [BeatW-1:0] rd_beat,
    input  logic             rd_ack,
    input  logic             rd_data_valid,
    output logic             ref_dec_valid,
    output logic [CellW-1:0] ref_dec_frame,
    input  logic             ref_dec_ready
);

  // Pick a context, express first, and keep a chain or release request that
  // waits for its grant until it is taken. A waiting preemptable row request
  // gives way to an express one, so that a preemptable read-ahead never
  // holds up an express pick. While a preemptable mPacket is being sent its
  // chain and beat requests go first instead, because an express frame read
  // in the meantime cannot start before that mPacket ends, and the mPacket
  // would otherwise run dry on the wire. The lead beats of an express frame,
  // which set its delay from pick to wire, still go first.
  logic ft_sel;
  logic nx_lock_valid;
  logic nx_lock;
  logic nx_sel;
  logic dec_lock_valid;
  logic dec_lock;
  logic dec_sel;
  logic rd_sel;

  assign ft_sel = !ctx_ft_rd_valid[0];
  assign nx_sel  = nx_lock_valid ? nx_lock :
      (pre_sending ? ctx_nx_rd_valid[1] : !ctx_nx_rd_valid[0]);
  assign dec_sel = dec_lock_valid ? dec_lock : !ctx_ref_dec_valid[0];

  // Offer the beat of the bank that reads in this cycle, express first
  // unless a preemptable mPacket is being sent. The slot count mirrors the
  // packet memory's access wheel, which runs freely from reset, because a
  // request for the other bank would waste the slot.
  logic [SlotW-1:0] slot;
  logic read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
    end
  end

  assign read_bank = !slot[SlotW-1];

  always_comb begin
    logic [1:0] bank_hit;
    for (int c = 0; c < 2; c++) begin
      bank_hit[c] = ctx_rd_valid[c] && ctx_rd_beat[c][0] == read_bank;
    end
    if (pre_sending && bank_hit[1] && !(bank_hit[0] && ctx_rd_lead[0])) begin
      rd_sel = 1'b1;
    end else if (bank_hit[0]) begin
      rd_sel = 1'b0;
    end else if (bank_hit[1]) begin
      rd_sel = 1'b1;
    end else begin
      rd_sel = !ctx_rd_valid[0];
    end
  end

  // Only the lead beats of an express frame change the order
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lead;
  assign unused_lead = ctx_rd_lead[1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame table rows
  assign ft_rd_valid = ctx_ft_rd_valid[ft_sel];
  assign ft_rd_frame = ctx_ft_rd_frame[ft_sel];
  always_comb begin
    ctx_ft_rd_ready = '0;
    ctx_ft_rd_ready[ft_sel] = ft_rd_ready;
  end

  // Chain reads
  assign nx_rd_valid = ctx_nx_rd_valid[nx_sel];
  assign nx_rd_cell  = ctx_nx_rd_cell[nx_sel];
  always_comb begin
    ctx_nx_rd_ready = '0;
    ctx_nx_rd_ready[nx_sel] = nx_rd_ready;
  end

  // Beats
  assign rd_valid = ctx_rd_valid[rd_sel];
  assign rd_cell  = ctx_rd_cell[rd_sel];
  assign rd_beat  = ctx_rd_beat[rd_sel];
  always_comb begin
    ctx_rd_ack = '0;
    ctx_rd_ack[rd_sel] = rd_ack;
  end

  // Reference releases
  assign ref_dec_valid = ctx_ref_dec_valid[dec_sel];
  assign ref_dec_frame = ctx_ref_dec_frame[dec_sel];
  always_comb begin
    ctx_ref_dec_ready = '0;
    ctx_ref_dec_ready[dec_sel] = ref_dec_ready;
  end

  // Hold each waiting request on its context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nx_lock_valid <= 1'b0;
      nx_lock <= 1'b0;
      dec_lock_valid <= 1'b0;
      dec_lock <= 1'b0;
    end else begin
      nx_lock_valid <= nx_rd_valid && !nx_rd_ready;
      nx_lock <= nx_sel;
      dec_lock_valid <= ref_dec_valid && !ref_dec_ready;
      dec_lock <= dec_sel;
    end
  end

  // Answers come back in request order, so a queue of context bits routes
  // each one
  logic ft_owner;
  logic nx_owner;
  logic rd_owner;
  logic ft_room;
  logic nx_room;
  logic rd_room;
  logic ft_waiting;
  logic nx_waiting;
  logic rd_waiting;

  gft_fifo #(
      .T    (logic),
      .Depth(2)
  ) u_ft_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ft_rd_valid && ft_rd_ready),
      .in_ready (ft_room),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_data  (ft_sel),
      .out_valid(ft_waiting),
      .out_ready(ft_rd_rsp_valid),
      .out_data (ft_owner),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gft_fifo #(
      .T    (logic),
      .Depth(2)
  ) u_nx_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (nx_rd_valid && nx_rd_ready),
      .in_ready (nx_room),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_data  (nx_sel),
      .out_valid(nx_waiting),
      .out_ready(nx_rd_rsp_valid),
      .out_data (nx_owner),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gft_fifo #(
      .T    (logic),
      .Depth(Inflight)
  ) u_rd_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (rd_valid && rd_ack),
      .in_ready (rd_room),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_data  (rd_sel),
      .out_valid(rd_waiting),
      .out_ready(rd_data_valid),
      .out_data (rd_owner),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    ctx_ft_rd_rsp_valid = '0;
    ctx_nx_rd_rsp_valid = '0;
    ctx_rd_data_valid = '0;
    ctx_ft_rd_rsp_valid[ft_owner] = ft_rd_rsp_valid;
    ctx_nx_rd_rsp_valid[nx_owner] = nx_rd_rsp_valid;
    ctx_rd_data_valid[rd_owner] = rd_data_valid;
  end

`ifndef SYNTHESIS
  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ft_rd_rsp_valid |-> ft_waiting) and (nx_rd_rsp_valid |-> nx_waiting) and
      (rd_data_valid |-> rd_waiting));

  // Each context has its own limit on waiting requests, so the queues never fill
  order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ft_rd_valid && ft_rd_ready |-> ft_room) and (nx_rd_valid && nx_rd_ready |-> nx_room) and
      (rd_valid && rd_ack |-> rd_room));

`endif

endmodule
