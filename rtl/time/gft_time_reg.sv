// Time register at a unit input

module gft_time_reg
  import gft_pkg::*;
#(
    parameter type now_t = gft_now_t
) (
    input  logic clk,
    input  logic rst_n,
    input  now_t now_in,
    output now_t now
);

  // Keep every copy, because synthesis would otherwise join the equal
  // copies of all units into one register that drives the whole die
  (* keep *) now_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_in;
    end
  end

  assign now = now_q;

endmodule
