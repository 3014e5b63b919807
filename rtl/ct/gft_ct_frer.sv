// Cut-through FRER commits

module gft_ct_frer
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type dec_t = gft_decision_t,
    parameter type ct_frer_t = gft_ct_frer_t,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input  logic                clk,
    input  logic                rst_n,
    // Only the context and slot of a decision are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                dec_valid,
    input  dec_t                dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NumPorts-1:0] good_valid,
    input  ct_frer_t            good       [NumPorts],
    output logic                ct_frer_valid,
    input  logic                ct_frer_ready,
    output ct_frer_t            ct_frer
);

  localparam int unsigned Frames = 2 * NumPorts;
  localparam int unsigned FrameW = $clog2(Frames);

  // One bit per context and slot: a commit is waiting, or was already sent
  logic [Frames-1:0] pending;
  logic [Frames-1:0] sent;
  logic [Frames-1:0] report;
  logic [Frames-1:0] renew;
  logic [FrameW-1:0] pick;
  logic pick_valid;

  always_comb begin
    report = '0;
    for (int q = 0; q < NumPorts; q++) begin
      if (good_valid[q] && (32'(good[q].ctx) < NumPorts)) begin
        report[{good[q].ctx[FrameW-2:0], good[q].slot}] = 1'b1;
      end
    end
    renew = '0;
    if (dec_valid && (32'(dec.ctx) < NumPorts)) begin
      renew[{dec.ctx[FrameW-2:0], dec.slot}] = 1'b1;
    end
  end

  // Send the lowest waiting frame
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int i = Frames - 1; i >= 0; i--) begin
      if (pending[i]) begin
        pick = FrameW'(i);
        pick_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      sent <= '0;
      ct_frer_valid <= 1'b0;
      ct_frer <= '0;
    end else begin
      logic [Frames-1:0] next_pending;
      logic [Frames-1:0] next_sent;
      next_pending = pending;
      next_sent = sent;
      if (!ct_frer_valid || ct_frer_ready) begin
        ct_frer_valid <= pick_valid;
        if (pick_valid) begin
          ct_frer.ctx <= CtxW'(pick >> 1);
          ct_frer.slot <= pick[0];
          next_pending[pick] = 1'b0;
        end
      end
      next_pending = next_pending | (report & ~sent);
      next_sent = (next_sent | report) & ~renew;
      pending <= next_pending & ~renew;
      sent <= next_sent;
    end
  end

`ifndef SYNTHESIS
  held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_frer_valid && !ct_frer_ready |=> ct_frer_valid && $stable(ct_frer));

  decision_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (renew & pending) == '0)
  else $error("gft_ct_frer: a new decision for a frame whose commit is still waiting");
`endif

endmodule
