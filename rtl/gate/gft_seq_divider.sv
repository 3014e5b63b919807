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

  logic [CountW-1:0] count;
  logic [DivisorW:0] partial;
  logic fits;

  // Bring down the next dividend bit
  assign partial = {remainder, quotient[DividendW-1]};
  assign fits = (partial >= {1'b0, divisor});

  // Shift and subtract one quotient bit per cycle; a start while busy
  // restarts with the new operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      busy <= 1'b0;
      done <= 1'b0;
      quotient <= '0;
      remainder <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        count <= CountW'(DividendW);
        busy <= 1'b1;
        quotient <= dividend;
        remainder <= '0;
      end else if (busy) begin
        quotient <= {quotient[DividendW-2:0], fits};
        remainder <= fits ? DivisorW'(partial - {1'b0, divisor}) : partial[DivisorW-1:0];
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
