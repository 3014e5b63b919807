// Round-robin arbiter

module gft_buf_arb #(
    parameter  int unsigned Width = 4,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] req,
    input  logic             advance,
    output logic [Width-1:0] grant,
    output logic [ IdxW-1:0] grant_idx,
    output logic             any
);

  logic [IdxW-1:0] next_first;
  logic [Width-1:0] high_req;
  logic high_any;
  logic [IdxW-1:0] high_idx;
  logic low_any;
  logic [IdxW-1:0] low_idx;

  // Split requests at the rotating priority point
  always_comb begin
    high_any = 1'b0;
    high_idx = '0;
    low_any  = 1'b0;
    low_idx  = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      high_req[i] = req[i] && (i >= 32'(next_first));
    end
    for (int i = Width - 1; i >= 0; i--) begin
      if (high_req[i]) begin
        high_any = 1'b1;
        high_idx = IdxW'(i);
      end
      if (req[i]) begin
        low_any = 1'b1;
        low_idx = IdxW'(i);
      end
    end
  end

  assign any = low_any;
  assign grant_idx = high_any ? high_idx : low_idx;

  always_comb begin
    grant = '0;
    if (low_any) grant[grant_idx] = 1'b1;
  end

  // Move priority past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_first <= '0;
    end else if (advance && low_any) begin
      next_first <= (32'(grant_idx) == Width - 1) ? '0 : grant_idx + 1'b1;
    end
  end

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_is_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
`endif

endmodule
