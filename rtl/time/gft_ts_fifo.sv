// Timestamp FIFO

module gft_ts_fifo
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type ts_entry_t = gft_ts_entry_t,
    localparam int unsigned Depth = CFG.ts_fifo_depth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   push_valid,
    input  ts_entry_t              push,
    input  logic                   pop,
    output ts_entry_t              head,
    output logic      [CountW-1:0] count,
    output logic                   overflow
);

  logic in_ready;
  logic in_valid;
  logic out_valid;

  // Offer only pushes that fit, so a dropped one never looks stalled
  assign in_valid = push_valid && in_ready && !clear;

  gft_fifo #(
      .T    (ts_entry_t),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (push),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (count)
  );

  // Drop a push into a full FIFO, and any push while held clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else begin
      overflow <= push_valid && !in_ready && !clear;
    end
  end

`ifndef SYNTHESIS
  overflow_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> $past(count) == CountW'(Depth))
  else $error("gft_ts_fifo: overflow below the depth");

  // A pop of an empty FIFO is ignored
  empty_pop_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && !out_valid && !push_valid) |=> count == '0);

  empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0 && !overflow);
`endif

endmodule
