// Cut-through FRER commits

module gft_ct_frer
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type ct_frer_t = gft_ct_frer_t,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [NumPorts-1:0] good_valid,
    input  ct_frer_t            good       [NumPorts],
    output logic                ct_frer_valid,
    input  logic                ct_frer_ready,
    output ct_frer_t            ct_frer
);

  localparam int unsigned Frames = 2 * NumPorts;
  localparam int unsigned FrameW = $clog2(Frames);

  // One waiting commit per context and slot
  logic [Frames-1:0] pending;
  logic [SeqW-1:0] pending_seq[Frames];
  logic [Frames-1:0] report;
  logic [SeqW-1:0] report_seq[Frames];
  logic [FrameW-1:0] pick;
  logic pick_valid;
  logic take;
  logic [FrameW-1:0] next_first;

  // Gather this cycle's good copies; copies of one frame carry one number
  always_comb begin
    report = '0;
    for (int i = 0; i < Frames; i++) begin
      report_seq[i] = '0;
    end
    for (int q = 0; q < NumPorts; q++) begin
      if (good_valid[q] && (32'(good[q].ctx) < NumPorts)) begin
        report[{good[q].ctx[FrameW-2:0], good[q].slot}] = 1'b1;
        report_seq[{good[q].ctx[FrameW-2:0], good[q].slot}] = good[q].seq;
      end
    end
  end

  // Send the first waiting frame from the round-robin pointer, so that a
  // commit waits for no more than one commit of every other frame
  always_comb begin
    logic [Frames-1:0] later;
    logic found_later;
    pick = '0;
    pick_valid = 1'b0;
    found_later = 1'b0;
    for (int i = Frames - 1; i >= 0; i--) begin
      later[i] = (i >= 32'(next_first));
      if (pending[i] && later[i]) begin
        pick = FrameW'(i);
        found_later = 1'b1;
      end
    end
    if (!found_later) begin
      for (int i = Frames - 1; i >= 0; i--) begin
        if (pending[i]) pick = FrameW'(i);
      end
    end
    pick_valid = (pending != '0);
  end

  // Read the picked number as an OR of one-hot selects
  logic [SeqW-1:0] picked_seq;

  always_comb begin
    picked_seq = '0;
    for (int i = 0; i < Frames; i++) begin
      picked_seq = picked_seq | (pending_seq[i] & {SeqW{32'(pick) == i}});
    end
  end

  assign take = !ct_frer_valid || ct_frer_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      ct_frer_valid <= 1'b0;
      ct_frer <= '0;
      next_first <= '0;
    end else begin
      logic [Frames-1:0] next_pending;
      next_pending = pending;
      if (take) begin
        ct_frer_valid <= pick_valid;
        if (pick_valid) begin
          ct_frer.ctx <= CtxW'(pick >> 1);
          ct_frer.slot <= pick[0];
          ct_frer.seq <= picked_seq;
          next_pending[pick] = 1'b0;
          next_first <= (32'(pick) == Frames - 1) ? '0 : pick + 1'b1;
        end
      end
      pending <= next_pending | report;
    end
  end

  // Merge a report with a waiting commit of the same number
  always_ff @(posedge clk) begin
    for (int i = 0; i < Frames; i++) begin
      if (report[i]) pending_seq[i] <= report_seq[i];
    end
  end

`ifndef SYNTHESIS
  held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_frer_valid && !ct_frer_ready |=> ct_frer_valid && $stable(ct_frer));

  for (genvar i = 0; i < Frames; i++) begin : g_frames
    one_number_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        report[i] && pending[i] && !(take && pick_valid && (32'(pick) == i)) |->
        report_seq[i] == pending_seq[i])
    else $error("gft_ct_frer: frame %0d reports a new number while a commit waits", i);
  end
`endif

endmodule
