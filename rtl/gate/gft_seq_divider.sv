// Sequential divider

module gft_seq_divider #(
    parameter int unsigned DividendW = 64,
    parameter int unsigned DivisorW  = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic [DividendW-1:0] dividend,
    input  logic [ DivisorW-1:0] divisor,
    output logic                 busy,
    output logic                 done,
    output logic [DividendW-1:0] quotient,
    output logic [ DivisorW-1:0] remainder
);

  localparam int unsigned CountW = $clog2(DividendW + 1);
  localparam int unsigned LowW = DivisorW / 2;
  localparam int unsigned HighW = DivisorW + 1 - LowW;

  logic [CountW-1:0] count;
  logic high_phase;
  logic [DivisorW:0] partial;
  logic [LowW:0] low_diff;
  logic [LowW:0] low_q;
  logic [HighW:0] high_diff;
  logic fits;

  // Bring down the next dividend bit
  assign partial = {remainder, quotient[DividendW-1]};

  // Subtract the divisor in two halves on alternate cycles, so that no carry
  // runs across the whole word in one cycle
  assign low_diff = {1'b0, partial[LowW-1:0]} - {1'b0, divisor[LowW-1:0]};
  assign high_diff = {1'b0, partial[DivisorW:LowW]} - (HighW + 1)'(divisor[DivisorW-1:LowW]) -
      (HighW + 1)'(low_q[LowW]);
  assign fits = !high_diff[HighW];

  // Take one quotient bit every two cycles; a start while busy restarts with
  // the new operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      busy <= 1'b0;
      done <= 1'b0;
      high_phase <= 1'b0;
      low_q <= '0;
      quotient <= '0;
      remainder <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        count <= CountW'(DividendW);
        busy <= 1'b1;
        high_phase <= 1'b0;
        quotient <= dividend;
        remainder <= '0;
      end else if (busy && !high_phase) begin
        low_q <= low_diff;
        high_phase <= 1'b1;
      end else if (busy) begin
        high_phase <= 1'b0;
        quotient <= {quotient[DividendW-2:0], fits};
        remainder <= fits ? {high_diff[DivisorW-LowW-1:0], low_q[LowW-1:0]} : partial[DivisorW-1:0];
        count <= count - 1'b1;
        if (count == CountW'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  nonzero_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (divisor != '0))
  else $error("gft_seq_divider: division by zero");

`endif

endmodule
