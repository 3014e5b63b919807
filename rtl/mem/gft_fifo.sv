// Flop FIFO with valid and ready on both sides

module gft_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in_valid,
    output logic              in_ready,
    input  T                  in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output T                  out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T entries[Depth];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic push;
  logic pop;

  assign in_ready = (count < CountW'(Depth));
  assign out_valid = (count != '0);

  // Select the head by a loop, because the depth need not be a power of two
  always_comb begin
    out_data = '0;
    for (int unsigned index = 0; index < Depth; index++) if (32'(rd_ptr) == index) out_data = entries[index];
  end

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[wr_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  // The check is constant when Depth + 1 is a power of two
  /* verilator lint_off CMPCONST */
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  /* verilator lint_on CMPCONST */

  // A held request keeps its data until taken
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (in_valid && !in_ready) |=> in_valid && $stable(
      in_data
  ))
  else $error("gft_fifo: input dropped or changed while stalled");

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (out_valid && !out_ready) |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
