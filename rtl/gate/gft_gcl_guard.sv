// Guard band bounds

module gft_gcl_guard
  import gft_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned NumGates = 8,
    parameter int unsigned Depth = CFG.gcl_depth
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  gft_gcl_ns_t                           now_ns,
    input  gft_gcl_pend_t                         pend,
    input  logic                                  pend_near,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the position fields of the main tracker are read
    input  gft_gcl_track_t                        main,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  main_blocked,
    input  logic                                  fire,
    /* verilator lint_off UNUSEDSIGNAL */
    // Gates above the bounded classes are not read
    input  logic           [  MaxGates-1:0]       gates_before,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  MaxGates-1:0]       gates_after,
    input  logic           [           2:0]       next_sel,
    input  gft_gcl_ns_t                           next_start[3],
    input  logic                                  next_pending,
    input  gft_gcl_ns_t                           next_change,
    input  logic                                  swap_arrive,
    input  logic                                  swap_near,
    input  logic           [          31:0]       swap_change,
    input  logic                                  step_apply,
    input  logic                                  apply,
    input  logic           [  MaxGates-1:0]       apply_gates,
    input  gft_gcl_ns_t                           apply_event,
    output logic                                  walk_req,
    output logic                                  walk_bank,
    output logic           [   GclIdxW-1:0]       walk_idx,
    output gft_gcl_epoch_t                        walk_epoch,
    input  logic                                  walk_grant,
    input  logic                                  walk_valid,
    input  gft_gcl_epoch_t                        walk_tag_epoch,
    input  gft_gcl_row_t                          rd_row,
    output logic           [MaxClasses-1:0][31:0] open_until
);

  localparam int unsigned NumBound = (NumGates < MaxClasses) ? NumGates : MaxClasses;
  // The walker stays this far ahead of the time, beyond the longest frame
  localparam int unsigned LookAheadNs = 20480;
  localparam gft_gcl_ns_t OpenEndedNs = 32'd1 << 30;
  // No frame fits a window shorter than the shortest W and the margin
  localparam int unsigned MinWindowNs = 601;
  // Windows held per class: the one at the time, those that fit in the
  // look-ahead, and two more passed by the reads still in flight
  localparam int unsigned WindowDepth = 1 + LookAheadNs / MinWindowNs + 2;
  localparam int unsigned CountW = $clog2(WindowDepth + 1);
  // A queued close lies less than 2^15 ns from the time, so its low 16 bits
  // are kept and the rest is taken from the time. The start of a window is
  // queued no further than SpanNs before its close for the same reason.
  localparam int unsigned CloseW = 16;
  localparam gft_gcl_ns_t SpanNs = 32'd32767;
  // A window that closes further ahead than NearNs waits in its own register
  // until it comes this near. Only the rows in flight after an entry that
  // ends past the horizon pass such a close, and the walker reads on only
  // once the horizon has come within 20,480 ns of it, so a class has at most
  // one such window and it enters the queue before any later one.
  localparam gft_gcl_ns_t NearNs = 32'd30000;

  logic [31:0] bound_q[NumBound];
  logic [31:0] bound_d[NumBound];
  logic [NumBound-1:0] track_q;
  logic [NumBound-1:0] track_d;
  logic walked_q;
  logic restart_q;
  gft_gcl_ns_t horizon_q;
  gft_gcl_ns_t open_end;
  logic [31:0] inactive_bound;
  logic raise_q;
  gft_gcl_ns_t raise_to_q;
  logic [NumBound-1:0] raise_open_q;
  logic [2:0] start_first;
  logic [2:0] start_walked;
  logic change_walked;
  logic event_pend;
  gft_gcl_ns_t event_at;
  logic event_walked;

  gft_gcl_pos_t start_pos;
  logic walk_active;
  gft_gcl_ns_t walk_position;
  logic walk_out_valid;
  gft_gcl_ns_t walk_out_start;
  gft_gcl_ns_t walk_out_end;
  logic [MaxGates-1:0] walk_out_gates;
  logic quiet;

  // Windows ahead of the time, as the walker passed them
  logic [CloseW-1:0] from_q[NumBound][WindowDepth];
  logic [CloseW-1:0] from_d[NumBound][WindowDepth];
  logic [CloseW-1:0] close_q[NumBound][WindowDepth];
  logic [CloseW-1:0] close_d[NumBound][WindowDepth];
  logic [CountW-1:0] count_q[NumBound];
  logic [CountW-1:0] count_d[NumBound];
  logic [NumBound-1:0] walk_open_q;
  logic [NumBound-1:0] walk_open_d;
  gft_gcl_ns_t walk_from_q[NumBound];
  gft_gcl_ns_t walk_from_d[NumBound];
  gft_gcl_ns_t walked_end_q;
  gft_gcl_ns_t walked_end_d;
  logic walk_step;
  gft_gcl_ns_t walk_end_now;
  logic [NumBound-1:0] walk_open_now;
  gft_gcl_ns_t walk_from_now[NumBound];
  logic [NumBound-1:0] walk_close;
  logic [NumBound-1:0] walk_long;
  logic [NumBound-1:0] walk_push;
  logic [NumBound-1:0] walk_close_holds;
  logic [NumBound-1:0] walk_open_holds;
  logic signed [CloseW-1:0] head_ahead[NumBound];
  logic signed [CloseW-1:0] second_ahead[NumBound];
  logic signed [CloseW-1:0] head_from[NumBound];
  logic signed [CloseW-1:0] second_from[NumBound];
  logic [NumBound-1:0] head_passed;
  logic [NumBound-1:0] window_now;
  logic [31:0] window_close[NumBound];
  logic [NumBound-1:0] far_q;
  logic [NumBound-1:0] far_d;
  gft_gcl_ns_t far_from_q[NumBound];
  gft_gcl_ns_t far_from_d[NumBound];
  gft_gcl_ns_t far_close_q[NumBound];
  gft_gcl_ns_t far_close_d[NumBound];
  logic walk_near;
  logic [NumBound-1:0] far_near;
  logic [NumBound-1:0] far_now;
  logic [CloseW-1:0] walk_from_short[NumBound];
  logic [CloseW-1:0] far_from_short[NumBound];

  // Start the walker at the main tracker's next event
  always_comb begin
    start_pos = '0;
    if (main.pending && pend_near && (!main.active || main_blocked)) begin
      start_pos.valid = 1'b1;
      start_pos.list = pend.list;
      start_pos.start = pend.change;
      start_pos.cycle_end = pend.change_end;
    end else if (main.active) begin
      start_pos.valid = 1'b1;
      start_pos.list = main.list;
      start_pos.pending = main.pending;
      start_pos.idx = main.nxt_idx;
      start_pos.start = main.nxt_start;
      start_pos.cycle_end = main.nxt_wrap ? main.cycle_end + main.list.cycle_ns : main.cycle_end;
    end
  end

  // Track the horizon and the restart events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q <= '0;
      restart_q <= 1'b0;
      walked_q <= 1'b0;
      raise_q <= 1'b0;
      raise_to_q <= '0;
      raise_open_q <= '0;
    end else begin
      horizon_q <= now_ns + LookAheadNs;
      restart_q <= swap_arrive || step_apply;
      raise_q <= restart_q && start_pos.valid;
      raise_to_q <= start_pos.start;
      raise_open_q <= NumBound'(gates_after);
      if (restart_q) begin
        walked_q <= 1'b0;
      end else if (walk_out_valid && !quiet) begin
        walked_q <= 1'b1;
      end
    end
  end

  gft_gcl_scan #(
      .CFG  (CFG),
      .Depth(Depth)
  ) u_walker (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (restart_q),
      .load_pos    (start_pos),
      .pend        (pend),
      .stop        (1'b0),
      .run         (gcl_before32(walk_position, horizon_q)),
      .pend_near   (pend_near),
      .rd_req      (walk_req),
      .rd_bank     (walk_bank),
      .rd_idx      (walk_idx),
      .rd_epoch    (walk_epoch),
      .rd_grant    (walk_grant),
      .rd_valid    (walk_valid),
      .rd_tag_epoch(walk_tag_epoch),
      .rd_row      (rd_row),
      .active      (walk_active),
      .position    (walk_position),
      .out_valid   (walk_out_valid),
      .out_start   (walk_out_start),
      .out_end     (walk_out_end),
      .out_gates   (walk_out_gates)
  );

  // Entries walked before a restart belong to the old position
  assign quiet = apply || restart_q || swap_arrive;

  // Bound of a class with no list: open for 2^30 ns, or up to a pending swap
  assign open_end = now_ns + OpenEndedNs;
  assign inactive_bound = (main.pending && pend_near &&
      gcl_before32(pend.change, open_end)) ? pend.change : open_end;

  // Find the event after a transition of the engine
  // The next start is one of three registered times, picked by the kind of
  // transition. Each is compared on its own and the results are picked, so
  // that no compare follows another in the cycle.
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      start_first[k] = gcl_before32(next_change, next_start[k]);
      start_walked[k] = gcl_reached32(next_start[k], walk_position);
    end
  end
  assign change_walked = gcl_reached32(next_change, walk_position);
  assign event_pend = next_pending && ((next_sel & start_first) != '0);
  assign event_at = event_pend ? next_change : (next_sel[0] ? next_start[0] :
      next_sel[1] ? next_start[1] : next_start[2]);
  assign event_walked = event_pend ? change_walked : ((next_sel & start_walked) != '0);

  // Find the window of each class that holds the time
  // A head that closes at or before the time is dropped in this cycle, so
  // the second entry stands in for it. Queued windows close at least
  // MinWindowNs apart, so the second one has not closed yet.
  assign walk_step = walk_out_valid && !quiet;
  assign walk_end_now = walk_step ? walk_out_end : walked_end_q;

  always_comb begin
    for (int c = 0; c < NumBound; c++) begin
      head_ahead[c] = signed'(close_q[c][0] - now_ns[CloseW-1:0]);
      second_ahead[c] = signed'(close_q[c][1] - now_ns[CloseW-1:0]);
      head_from[c] = signed'(from_q[c][0] - now_ns[CloseW-1:0]);
      second_from[c] = signed'(from_q[c][1] - now_ns[CloseW-1:0]);
      head_passed[c] = (count_q[c] != '0) && (head_ahead[c] <= 0);
      if (head_passed[c]) begin
        window_now[c] = (count_q[c] > CountW'(1)) && (second_from[c] <= 0) && (second_ahead[c] > 0);
        window_close[c] = now_ns + 32'(second_ahead[c]);
      end else begin
        window_now[c] = (count_q[c] != '0) && (head_from[c] <= 0);
        window_close[c] = now_ns + 32'(head_ahead[c]);
      end
    end
  end

  // Find the far window that holds the time, or has come near
  assign walk_near = gcl_before32(walk_out_start, now_ns + NearNs);

  always_comb begin
    for (int c = 0; c < NumBound; c++) begin
      far_near[c] = far_q[c] && gcl_before32(far_close_q[c], now_ns + NearNs);
      far_now[c] = far_q[c] && !gcl_before32(now_ns, far_from_q[c]) &&
          gcl_before32(now_ns, far_close_q[c]);
      far_from_short[c] = (far_close_q[c] - far_from_q[c] > SpanNs) ?
          CloseW'(far_close_q[c] - SpanNs) : far_from_q[c][CloseW-1:0];
    end
  end

  // Follow the open stretch of each class at the walker
  // A stretch that started before the time and has not closed at the walker
  // is the window the class is in, so the walker carries its bound.
  always_comb begin
    for (int c = 0; c < NumBound; c++) begin
      walk_open_now[c] = walk_step ? walk_out_gates[c] : walk_open_q[c];
      walk_from_now[c] = (walk_step && !walk_open_q[c]) ? walk_out_start : walk_from_q[c];
      walk_close[c] = walk_step && walk_open_q[c] && !walk_out_gates[c];
      walk_long[c] = (walk_out_start - walk_from_q[c]) >= 32'(MinWindowNs);
      walk_push[c] = walk_close[c] && walk_long[c] && !track_q[c];
      walk_from_short[c] = (walk_out_start - walk_from_q[c] > SpanNs) ?
          CloseW'(walk_out_start - SpanNs) : walk_from_q[c][CloseW-1:0];
      walk_close_holds[c] = !gcl_before32(now_ns, walk_from_q[c]);
      walk_open_holds[c] = !gcl_before32(now_ns, walk_from_now[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumBound; c++) begin
      bound_d[c] = bound_q[c];
      track_d[c] = track_q[c];

      // Follow the open-ended bound until the walker takes over
      if (!main.active && !walked_q) begin
        bound_d[c] = inactive_bound;
      end

      // Extend a tracked class over each walked entry, stop at its close
      if (walk_out_valid && !quiet && track_q[c]) begin
        if (walk_out_gates[c]) begin
          if (!gcl_before32(
                  bound_q[c], walk_out_start
              ) && gcl_before32(
                  bound_q[c], walk_out_end
              )) begin
            bound_d[c] = walk_out_end;
          end
        end else if (gcl_before32(bound_q[c], walk_out_end)) begin
          track_d[c] = 1'b0;
        end
      end

      // Drop a window once the time has reached its close
      from_d[c] = from_q[c];
      close_d[c] = close_q[c];
      count_d[c] = count_q[c];
      walk_open_d[c] = walk_open_q[c];
      walk_from_d[c] = walk_from_q[c];
      far_d[c] = far_q[c];
      far_from_d[c] = far_from_q[c];
      far_close_d[c] = far_close_q[c];
      if (head_passed[c]) begin
        for (int k = 0; k < WindowDepth - 1; k++) begin
          from_d[c][k]  = from_q[c][k+1];
          close_d[c][k] = close_q[c][k+1];
        end
        count_d[c] = count_q[c] - 1'b1;
      end

      // Queue each window of MinWindowNs or more that the walker closes
      // A class the walker carries has its bound, so its window is not queued.
      if (walk_step) begin
        walk_open_d[c] = walk_out_gates[c];
        walk_from_d[c] = walk_from_now[c];
      end
      if (walk_push[c] && !walk_near) begin
        far_d[c] = 1'b1;
        far_from_d[c] = walk_from_q[c];
        far_close_d[c] = walk_out_start;
      end else if ((walk_push[c] || far_near[c]) && (count_d[c] != CountW'(WindowDepth))) begin
        for (int k = 0; k < WindowDepth; k++) begin
          if (count_d[c] == CountW'(k)) begin
            from_d[c][k]  = far_near[c] ? far_from_short[c] : walk_from_short[c];
            close_d[c][k] = far_near[c] ? far_close_q[c][CloseW-1:0] : walk_out_start[CloseW-1:0];
          end
        end
        count_d[c] = count_d[c] + 1'b1;
        far_d[c] = 1'b0;
      end

      // Forget the windows behind a tracked class, which all lie in the past
      if (track_q[c]) begin
        count_d[c] = '0;
        far_d[c] = 1'b0;
      end

      // Carry a class open at the restart up to the walker's first entry
      // The restarted walker skips the held end of a stretched cycle, and a
      // bound left short of its start would never be extended again.
      if (raise_q && raise_open_q[c] && !swap_arrive && gcl_before32(bound_q[c], raise_to_q)) begin
        bound_d[c] = raise_to_q;
      end

      // Cut every bound back to the change time of an arriving swap
      // The held end of a stretched old cycle keeps the state of the entry
      // before it, so no class open there closes before the change time.
      if (swap_arrive && swap_near && main.active && gcl_before32(swap_change, bound_q[c])) begin
        bound_d[c] = swap_change;
      end

      // Follow the engine's own transitions
      // A class that opens in a window shorter than MinWindowNs keeps the
      // end of its entry, because no frame fits there.
      if (fire) begin
        if (gates_before[c] && !gates_after[c]) begin
          track_d[c] = 1'b0;
        end else if (!gates_before[c] && gates_after[c]) begin
          bound_d[c] = event_at;
          if (!walk_active || event_walked) begin
            track_d[c] = 1'b1;
          end else if (!quiet && window_now[c]) begin
            bound_d[c] = window_close[c];
          end else if (!quiet && far_now[c]) begin
            bound_d[c] = far_close_q[c];
          end else if (!quiet && walk_close[c] && walk_close_holds[c]) begin
            bound_d[c] = walk_out_start;
          end else if (!quiet && walk_open_now[c] && walk_open_holds[c]) begin
            bound_d[c] = walk_end_now;
            track_d[c] = 1'b1;
          end
        end
      end

      // Let the restarted walker carry every open class again
      if (restart_q) begin
        track_d[c] = gates_after[c];
        count_d[c] = '0;
        far_d[c] = 1'b0;
        walk_open_d[c] = gates_after[c];
        walk_from_d[c] = start_pos.start;
      end

      // Take the bounds of the new timeline after a step
      if (apply) begin
        bound_d[c] = apply_event;
        track_d[c] = apply_gates[c];
        count_d[c] = '0;
        far_d[c] = 1'b0;
        walk_open_d[c] = apply_gates[c];
        walk_from_d[c] = apply_event;
      end
    end
  end

  // Follow the end of the walked entries
  always_comb begin
    walked_end_d = walk_end_now;
    if (restart_q) walked_end_d = start_pos.start;
    if (apply) walked_end_d = apply_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumBound; c++) begin
        bound_q[c] <= OpenEndedNs;
      end
      track_q <= '0;
    end else begin
      for (int c = 0; c < NumBound; c++) begin
        bound_q[c] <= bound_d[c];
      end
      track_q <= track_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumBound; c++) begin
        for (int k = 0; k < WindowDepth; k++) begin
          from_q[c][k]  <= '0;
          close_q[c][k] <= '0;
        end
        count_q[c] <= '0;
        walk_from_q[c] <= '0;
        far_from_q[c] <= '0;
        far_close_q[c] <= '0;
      end
      far_q <= '0;
      walk_open_q <= '0;
      walked_end_q <= '0;
    end else begin
      for (int c = 0; c < NumBound; c++) begin
        for (int k = 0; k < WindowDepth; k++) begin
          from_q[c][k]  <= from_d[c][k];
          close_q[c][k] <= close_d[c][k];
        end
        count_q[c] <= count_d[c];
        walk_from_q[c] <= walk_from_d[c];
        far_from_q[c] <= far_from_d[c];
        far_close_q[c] <= far_close_d[c];
      end
      far_q <= far_d;
      walk_open_q <= walk_open_d;
      walked_end_q <= walked_end_d;
    end
  end

  always_comb begin
    open_until = '0;
    for (int c = 0; c < NumBound; c++) begin
      open_until[c] = (!main.active && !walked_q) ? inactive_bound : bound_q[c];
    end
  end

`ifndef SYNTHESIS
  bounds_only_for_open_classes :
  assert property (@(posedge clk) disable iff (!rst_n) (track_q & ~NumBound'(gates_before)) == '0 || fire || restart_q || apply)
  else $error("gft_gcl_guard: a closed class is still tracked");

  for (genvar c = 0; c < NumBound; c++) begin : g_window_room
    one_far_window :
    assert property (@(posedge clk) disable iff (!rst_n) !(walk_push[c] && far_q[c] && !restart_q && !apply && !track_q[c]))
    else $error("gft_gcl_guard: class %0d passes a window with a far one waiting", c);

    window_queue_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) (walk_push[c] && walk_near) || far_near[c] |-> count_q[c] < CountW'(WindowDepth) || head_passed[c])
    else $error("gft_gcl_guard: window of class %0d dropped with its queue full", c);
  end
`endif

endmodule
