// Level synchronizer

module gft_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] d,
    output logic [Width-1:0] q
);

  logic [Stages-1:0][Width-1:0] chain;

  // Shift through the flop chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= {Stages{ResetValue}};
    end else begin
      chain <= {chain[Stages-2:0], d};
    end
  end

  assign q = chain[Stages-1];

`ifndef SYNTHESIS
  initial begin
    if (Stages < 2) $error("gft_sync: at least two stages");
  end
`endif

endmodule
