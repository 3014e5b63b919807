// Ingress frame-order queues

module gft_ing_order #(
    parameter  type         end_t      = logic,
    parameter  type         cap_t      = logic,
    parameter  type         dec_t      = logic,
    parameter  int unsigned Ctx        = 0,
    parameter  int unsigned CloseDepth = 5,
    parameter  int unsigned DecDepth   = 8,
    parameter  int unsigned NumW       = 5,
    // Age limit of a closing frame, checked in simulation when not 0
    parameter  int unsigned CloseBound = 0,
    localparam int unsigned CloseW     = $clog2(CloseDepth),
    localparam int unsigned DecW       = $clog2(DecDepth)
) (
    input logic clk,
    input logic rst_n,

    // Frame end, in frame order
    input  logic            close_push,
    input  logic [NumW-1:0] close_num,
    input  end_t            close_end,
    // The frame has no last beat to wait for
    input  logic            close_done,
    output logic            close_full,
    output logic [CloseW:0] close_count,
    output logic            close_busy,

    // Last beat of the oldest frame not yet written
    input logic beat_last,

    // Allocation result of the oldest frame not yet captured
    input  logic            capture,
    input  cap_t            capture_data,
    output logic            cap_open,
    output logic [NumW-1:0] cap_num,
    output end_t            cap_end,

    // Oldest closing frame, taken once closed
    output logic            head_closed,
    output logic [NumW-1:0] head_num,
    output end_t            head_end,
    output cap_t            head_cap,
    input  logic            close_pop,

    // Decisions, in frame order
    input  logic            dec_push,
    input  dec_t            dec_in,
    input  logic            dec_pop,
    output logic            dec_ready,
    output dec_t            dec_head,
    output logic [NumW-1:0] dec_head_num,
    output dec_t [DecDepth-1:0] dec_list,
    output logic [DecDepth-1:0] dec_live,

    // Decision of the frame being allocated, if it has come
    input  logic [NumW-1:0] alloc_num,
    output logic            alloc_decided,
    output dec_t            alloc_dec
);

  // ---------------------------------------------------------------------
  // Closing frames, written at the end and completed at the capture

  end_t [CloseDepth-1:0] cq_end;
  cap_t [CloseDepth-1:0] cq_cap_data;
  logic [CloseDepth-1:0][NumW-1:0] cq_num;
  logic [CloseDepth-1:0] cq_valid;
  logic [CloseDepth-1:0] cq_cap;
  logic [CloseDepth-1:0] cq_done;
  logic [CloseW-1:0] cq_head;
  logic [CloseW-1:0] cq_tail;
  logic [CloseW-1:0] cq_next_cap;
  logic [CloseW-1:0] cq_next_done;
  logic done_open;

  function automatic logic [CloseW-1:0] cq_next(logic [CloseW-1:0] index);
    return (32'(index) == CloseDepth - 1) ? '0 : index + 1'b1;
  endfunction

  // Select the head, the tail and the next capture by a loop, because the depth need not be a
  // power of two
  always_comb begin
    close_full = 1'b0;
    head_end = '0;
    head_cap = '0;
    head_num = '0;
    head_closed = 1'b0;
    cap_open = 1'b0;
    cap_num = '0;
    cap_end = '0;
    for (int unsigned e = 0; e < CloseDepth; e++) begin
      if (32'(cq_tail) == e) close_full = cq_valid[e];
      if (32'(cq_head) == e) begin
        head_end = cq_end[e];
        head_cap = cq_cap_data[e];
        head_num = cq_num[e];
        head_closed = cq_valid[e] && cq_cap[e] && cq_done[e];
      end
      if (32'(cq_next_cap) == e) begin
        cap_open = cq_valid[e] && !cq_cap[e];
        cap_num = cq_num[e];
        cap_end = cq_end[e];
      end
    end
  end

  assign close_busy = (cq_valid != '0);

  // Find the oldest frame still waiting for its last beat, past the frames that had none
  always_comb begin
    cq_next_done = cq_tail;
    done_open = 1'b0;
    for (int unsigned k = 0; k < CloseDepth; k++) begin
      for (int unsigned e = 0; e < CloseDepth; e++) begin
        if ((e == (32'(cq_head) + k) % CloseDepth) && !done_open && cq_valid[e] && !cq_done[e])
        begin
          cq_next_done = CloseW'(e);
          done_open = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_valid     <= '0;
      cq_cap       <= '0;
      cq_done      <= '0;
      cq_head      <= '0;
      cq_tail      <= '0;
      cq_next_cap  <= '0;
      close_count  <= '0;
    end else begin
      close_count <= close_count + (CloseW + 1)'(close_push) - (CloseW + 1)'(close_pop);

      if (close_push) begin
        cq_valid[cq_tail] <= 1'b1;
        cq_cap[cq_tail]   <= 1'b0;
        cq_done[cq_tail]  <= close_done;
        cq_tail <= cq_next(cq_tail);
      end

      if (beat_last) begin
        cq_done[cq_next_done] <= 1'b1;
      end

      if (capture) begin
        cq_cap[cq_next_cap] <= 1'b1;
        cq_next_cap <= cq_next(cq_next_cap);
      end

      if (close_pop) begin
        cq_valid[cq_head] <= 1'b0;
        cq_head <= cq_next(cq_head);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_push) begin
      cq_end[cq_tail] <= close_end;
      cq_num[cq_tail] <= close_num;
    end
    if (capture) begin
      cq_cap_data[cq_next_cap] <= capture_data;
    end
  end

  // ---------------------------------------------------------------------
  // Decisions. The head belongs to frame dec_head_num, the next one to
  // come to frame dec_num.

  dec_t [DecDepth-1:0] dq;
  logic [DecW-1:0] dq_head;
  logic [DecW-1:0] dq_tail;
  logic [NumW-1:0] dec_num;
  logic [NumW-1:0] dq_count;
  logic [NumW-1:0] alloc_offset;
  logic [DecW:0] alloc_index;

  function automatic logic [DecW-1:0] dq_next(logic [DecW-1:0] index);
    return (32'(index) == DecDepth - 1) ? '0 : index + 1'b1;
  endfunction

  // Find the decision of the frame being allocated by its distance from the head
  assign dq_count = dec_num - dec_head_num;
  assign dec_ready = (dq_count != '0);
  assign alloc_offset = alloc_num - dec_head_num;
  assign alloc_decided = (alloc_offset < dq_count);

  always_comb begin
    alloc_index = (DecW + 1)'(dq_head) + (DecW + 1)'(alloc_offset);
    if (32'(alloc_index) >= DecDepth) alloc_index = alloc_index - (DecW + 1)'(DecDepth);
  end

  // Select by a loop, because the depth need not be a power of two
  always_comb begin
    alloc_dec = '0;
    dec_head = '0;
    for (int unsigned e = 0; e < DecDepth; e++) begin
      if (32'(alloc_index) == e) alloc_dec = dq[e];
      if (32'(dq_head) == e) dec_head = dq[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_head      <= '0;
      dq_tail      <= '0;
      dec_num      <= '0;
      dec_head_num <= '0;
      dec_live     <= '0;
    end else begin
      if (dec_pop) begin
        dq_head <= dq_next(dq_head);
        dec_head_num <= dec_head_num + 1'b1;
        dec_live[dq_head] <= 1'b0;
      end
      if (dec_push) begin
        dq_tail <= dq_next(dq_tail);
        dec_num <= dec_num + 1'b1;
        dec_live[dq_tail] <= 1'b1;
      end
    end
  end

  assign dec_list = dq;

  always_ff @(posedge clk) begin
    if (dec_push) begin
      dq[dq_tail] <= dec_in;
    end
  end

`ifndef SYNTHESIS
  // Check the age of every frame still closing, where a bound is given. The CPU context has none.
  if (CloseBound != 0) begin : g_close_bound
    int unsigned cycle;
    int unsigned close_born[CloseDepth];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle <= 0;
      end else begin
        cycle <= cycle + 1;
        if (close_push) close_born[cq_tail] <= cycle;
      end
    end

    for (genvar e = 0; e < CloseDepth; e++) begin : g_close_age
      close_in_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          (cq_valid[e] && !(cq_cap[e] && cq_done[e]))
          |-> (cycle - close_born[e] <= CloseBound))
      else $error("gft_ing_writer %0d: frame still closing %0d cycles after its end", Ctx,
                  cycle - close_born[e]);
    end
  end

  close_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> !close_full)
  else $error("gft_ing_writer %0d: close queue overflow, a frame end lost", Ctx);

  last_beat_of_closing_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_last |-> done_open)
  else $error("gft_ing_writer %0d: last beat with no frame closing", Ctx);

  capture_of_closing_frame :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> cap_open)
  else $error("gft_ing_writer %0d: capture with no frame to capture", Ctx);

  pop_of_closed_frame :
  assert property (@(posedge clk) disable iff (!rst_n) close_pop |-> head_closed)
  else $error("gft_ing_writer %0d: closing frame taken before it closed", Ctx);

  decision_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> (32'(dq_count) < DecDepth))
  else $error("gft_ing_writer %0d: decision queue overflow", Ctx);

  decision_pop_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_pop |-> dec_ready)
  else $error("gft_ing_writer %0d: decision taken before it came", Ctx);
`endif

endmodule
