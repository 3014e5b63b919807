// Cell manager properties for the simulator

module gft_cell_mgr_sva #(
    parameter int unsigned Cells       = 16,
    parameter int unsigned IdW         = 4,
    parameter int unsigned ReturnBound = 19,
    parameter int unsigned FrameBound  = 190
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     10:0]      free_cells,
    input logic [      4:0]      held_count,
    input logic [Cells-1:0]      held,
    input logic                  alloc_ok,
    input logic [      9:0]      alloc_cell_id,
    input logic                  ret_fire,
    input logic [  IdW-1:0]      ret_frame,
    input logic [      4:0]      ret_cells,
    input logic [Cells-1:0]      zero,
    input logic [Cells-1:0]      writer,
    input logic [Cells-1:0][4:0] cells_of,
    input logic                  pipe_busy,
    input logic                  rams_clear,
    input logic [      4:0]      held_total,
    input logic                  invariants
);

  int unsigned failures = 0;
  int unsigned allocs = 0;
  int unsigned returns = 0;
  int unsigned returned_cells = 0;

  // Count the events each property judges
  always_ff @(posedge clk) begin
    if (rst_n) begin
      allocs  <= allocs + 32'(alloc_ok);
      returns <= returns + 32'(ret_fire);
      if (ret_fire) returned_cells <= returned_cells + 32'(ret_cells);
    end
  end

  cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_cells) + 32'(held_count) == Cells)
  else begin
    failures++;
    $error("gft_cell_mgr_sva: %0d free and %0d held of %0d cells", free_cells, held_count, Cells);
  end

  cell_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok |-> (32'(alloc_cell_id) < Cells) && !held[alloc_cell_id[IdW-1:0]])
  else begin
    failures++;
    $error("gft_cell_mgr_sva: cell %0d handed out while held", alloc_cell_id);
  end

  frame_returned_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_fire |-> zero[ret_frame] && !writer[ret_frame] && (ret_cells == cells_of[ret_frame]))
  else begin
    failures++;
    $error("gft_cell_mgr_sva: frame %0d returned %0d cells of %0d", ret_frame, ret_cells,
           cells_of[ret_frame]);
  end

  // The free pipeline returns a frame at least every ReturnBound cycles
  pipeline_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_busy |-> ##[0:ReturnBound-1] (ret_fire || !pipe_busy))
  else begin
    failures++;
    $error("gft_cell_mgr_sva: free pipeline held a frame for %0d cycles", ReturnBound);
  end

  // Every frame released by its last reference is back within FrameBound
  for (genvar f = 0; f < Cells; f++) begin : g_frame
    frame_returned_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        zero[f]
    ) |-> ##[0:FrameBound] (ret_fire && (ret_frame == IdW'(f))))
    else begin
      failures++;
      $error("gft_cell_mgr_sva: frame %0d not returned within %0d cycles", f, FrameBound);
    end
  end

  // The proof's ghost count and its invariants hold in every cycle
  held_counted :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == held_count)
  else begin
    failures++;
    $error("gft_cell_mgr_sva: %0d cells counted held, %0d marked", held_total, held_count);
  end

  proof_invariants :
  assert property (@(posedge clk) disable iff (!rst_n) invariants)
  else begin
    failures++;
    $error("gft_cell_mgr_sva: a proof invariant does not hold");
  end

  ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) rams_clear)
  else begin
    failures++;
    $error("gft_cell_mgr_sva: RAM read and write of one row in one cycle");
  end

endmodule
