// Step register at a unit input

module gft_step_reg
  import gft_pkg::*;
#(
    parameter type step_t = gft_step_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  step_t step_in,
    output step_t step
);

  // Keep every copy, as for the time
  (* keep *) step_t step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= step_in;
    end
  end

  assign step = step_q;

endmodule
