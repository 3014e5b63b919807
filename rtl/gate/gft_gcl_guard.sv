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
    output logic                                  rescan_req,
    output logic                                  rescan_bank,
    output logic           [   GclIdxW-1:0]       rescan_idx,
    output gft_gcl_epoch_t                        rescan_epoch,
    input  logic                                  rescan_grant,
    input  logic                                  rescan_valid,
    input  gft_gcl_epoch_t                        rescan_tag_epoch,
    input  gft_gcl_row_t                          rd_row,
    output logic           [MaxClasses-1:0][31:0] open_until
);

  localparam int unsigned NumBound = (NumGates < MaxClasses) ? NumGates : MaxClasses;
  // The walker stays this far ahead of the time, beyond the longest frame
  localparam int unsigned LookAheadNs = 20480;
  localparam gft_gcl_ns_t OpenEndedNs = 32'd1 << 30;
  // Closes held per class between the time and the walker
  localparam int unsigned CloseDepth = 32;
  localparam int unsigned CountW = $clog2(CloseDepth + 1);
  // A queued close lies less than 2^15 ns from the time, so its low 16 bits
  // are kept and the rest is taken from the time
  localparam int unsigned CloseW = 16;
  // A lost class left out of the running refill restarts it with this many
  // closes left, or with fewer while the refill carries an open class
  localparam int unsigned RefillAt = 28;
  localparam int unsigned RefillUrgent = 8;

  logic [31:0] bound_q[NumBound];
  logic [31:0] bound_d[NumBound];
  logic [NumBound-1:0] track_q;
  logic [NumBound-1:0] track_d;
  logic [NumBound-1:0] mask_q;
  logic [NumBound-1:0] mask_d;
  logic [NumBound-1:0] wait_q;
  logic [NumBound-1:0] wait_d;
  logic rescan_busy;
  logic walked_q;
  logic restart_q;
  logic rescan_start_q;
  logic need_rescan;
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
  gft_gcl_pos_t rescan_pos_in;
  logic walk_active;
  gft_gcl_ns_t walk_position;
  logic walk_out_valid;
  gft_gcl_ns_t walk_out_start;
  gft_gcl_ns_t walk_out_end;
  gft_gcl_ns_t rescan_out_start;
  gft_gcl_ns_t rescan_out_end;
  logic [MaxGates-1:0] walk_out_gates;
  logic rescan_active;
  gft_gcl_ns_t rescan_position;
  logic rescan_out_valid;
  logic [MaxGates-1:0] rescan_out_gates;
  logic rescan_load;
  logic rescan_stop;
  logic handover;
  logic quiet;

  // Closes ahead of the time, as the walker passed them
  logic [CloseW-1:0] close_q[NumBound][CloseDepth];
  logic [CloseW-1:0] close_d[NumBound][CloseDepth];
  logic [CountW-1:0] count_q[NumBound];
  logic [CountW-1:0] count_d[NumBound];
  logic [NumBound-1:0] lost_q;
  logic [NumBound-1:0] lost_d;
  logic [31:0] tail_q[NumBound];
  logic [31:0] tail_d[NumBound];
  logic [NumBound-1:0] tail_valid_q;
  logic [NumBound-1:0] tail_valid_d;
  logic [NumBound-1:0] serve_q;
  logic [NumBound-1:0] serve_d;
  logic [NumBound-1:0] refill_open_q;
  logic [NumBound-1:0] refill_open_d;
  logic [NumBound-1:0] refill_close;
  logic [NumBound-1:0] walk_after_tail;
  logic [NumBound-1:0] refill_after_tail;
  logic [NumBound-1:0] refill_push;
  logic refill_due;
  logic refill_met;
  logic refill_load;
  logic [NumBound-1:0] walk_open_q;
  logic [NumBound-1:0] walk_open_d;
  gft_gcl_ns_t walked_end_q;
  gft_gcl_ns_t walked_end_d;
  logic walk_step;
  gft_gcl_ns_t walk_end_now;
  logic [NumBound-1:0] walk_open_now;
  logic [NumBound-1:0] walk_close;
  logic signed [CloseW-1:0] head_ahead[NumBound];
  logic signed [CloseW-1:0] second_ahead[NumBound];
  logic [NumBound-1:0] head_passed;
  logic [NumBound-1:0] second_passed;
  logic [NumBound-1:0] close_ahead;
  logic [NumBound-1:0] queue_clear;
  logic [31:0] close_next[NumBound];

  // Start the scanners at the main tracker's next event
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
      rescan_start_q <= 1'b0;
      walked_q <= 1'b0;
      raise_q <= 1'b0;
      raise_to_q <= '0;
      raise_open_q <= '0;
    end else begin
      horizon_q <= now_ns + LookAheadNs;
      restart_q <= swap_arrive || step_apply;
      rescan_start_q <= need_rescan;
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

  // Rescan from the main tracker for classes that reopened behind the walker
  assign rescan_load = restart_q || rescan_start_q;
  assign rescan_pos_in = restart_q ? '0 : start_pos;
  assign refill_met = gcl_reached32(rescan_position, walk_position);
  assign handover = rescan_active && !rescan_load &&
      (refill_met || ((mask_q == '0) && ((serve_q & lost_q) == '0)));
  assign rescan_stop = handover;
  assign rescan_busy = (rescan_active && !handover) || rescan_start_q;

  gft_gcl_scan #(
      .CFG  (CFG),
      .Depth(Depth)
  ) u_rescan (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (rescan_load),
      .load_pos    (rescan_pos_in),
      .pend        (pend),
      .stop        (rescan_stop),
      .run         (1'b1),
      .pend_near   (pend_near),
      .rd_req      (rescan_req),
      .rd_bank     (rescan_bank),
      .rd_idx      (rescan_idx),
      .rd_epoch    (rescan_epoch),
      .rd_grant    (rescan_grant),
      .rd_valid    (rescan_valid),
      .rd_tag_epoch(rescan_tag_epoch),
      .rd_row      (rd_row),
      .active      (rescan_active),
      .position    (rescan_position),
      .out_valid   (rescan_out_valid),
      .out_start   (rescan_out_start),
      .out_end     (rescan_out_end),
      .out_gates   (rescan_out_gates)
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

  // Look up the next close of each class in its queue
  // A head at or before the time is dropped in this cycle, so the second
  // entry stands in for it.
  assign walk_step = walk_out_valid && !quiet;
  assign walk_end_now = walk_step ? walk_out_end : walked_end_q;

  always_comb begin
    for (int c = 0; c < NumBound; c++) begin
      head_ahead[c] = signed'(close_q[c][0] - now_ns[CloseW-1:0]);
      second_ahead[c] = signed'(close_q[c][1] - now_ns[CloseW-1:0]);
      head_passed[c] = (count_q[c] != '0) && (head_ahead[c] <= 0);
      second_passed[c] = (count_q[c] > CountW'(1)) && (second_ahead[c] <= 0);
      close_ahead[c] = (count_q[c] != '0) &&
          (!head_passed[c] || ((count_q[c] > CountW'(1)) && !second_passed[c]));
      close_next[c] = now_ns + 32'(head_passed[c] ? second_ahead[c] : head_ahead[c]);
      queue_clear[c] = (count_q[c] == '0) || ((count_q[c] == CountW'(1)) && head_passed[c]) ||
          ((count_q[c] == CountW'(2)) && second_passed[c]);
      walk_open_now[c] = walk_step ? walk_out_gates[c] : walk_open_q[c];
      walk_close[c] = walk_step && walk_open_q[c] && !walk_out_gates[c];
      refill_close[c] = rescan_out_valid && !quiet && refill_open_q[c] && !rescan_out_gates[c];
      walk_after_tail[c] = !tail_valid_q[c] || gcl_before32(tail_q[c], walk_out_start);
      refill_after_tail[c] = !tail_valid_q[c] || gcl_before32(tail_q[c], rescan_out_start);
      refill_push[c] = refill_close[c] && lost_q[c] && serve_q[c] && refill_after_tail[c];
    end
  end

  // Restart the refill for a lost class that it no longer serves
  // A class left out waits until half its queue is free, so that a class
  // that keeps its queue full does not restart the refill at every close.
  always_comb begin
    refill_due = 1'b0;
    for (int c = 0; c < NumBound; c++) begin
      if (lost_q[c] && !serve_q[c] && (count_q[c] <= CountW'(RefillAt)) &&
          ((mask_q == '0) || (count_q[c] <= CountW'(RefillUrgent)))) begin
        refill_due = 1'b1;
      end
    end
  end
  assign refill_load = rescan_start_q && !restart_q;

  // A class that reopens while the rescan runs waits for the next rescan,
  // because restarting the running one could keep it from ever finishing
  always_comb begin
    need_rescan = 1'b0;
    for (int c = 0; c < NumBound; c++) begin
      bound_d[c] = bound_q[c];
      track_d[c] = track_q[c];
      mask_d[c]  = mask_q[c];
      wait_d[c]  = wait_q[c];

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

      // Drop a close once the time has reached it
      close_d[c] = close_q[c];
      count_d[c] = count_q[c];
      lost_d[c] = lost_q[c];
      tail_d[c] = tail_q[c];
      tail_valid_d[c] = tail_valid_q[c];
      serve_d[c] = serve_q[c];
      refill_open_d[c] = refill_open_q[c];
      walk_open_d[c] = walk_open_q[c];
      if (head_passed[c]) begin
        for (int k = 0; k < CloseDepth - 1; k++) begin
          close_d[c][k] = close_q[c][k+1];
        end
        count_d[c] = count_q[c] - 1'b1;
      end

      // Queue every close the walker passes while the class is not tracked
      // A close that finds the queue full makes the class lost, and the
      // walker queues none of its closes until the refill has caught up.
      // Closes at or before the tail were queued by the refill already.
      if (walk_step) begin
        walk_open_d[c] = walk_out_gates[c];
        if (walk_close[c] && !track_q[c] && !lost_q[c] && walk_after_tail[c]) begin
          if (count_d[c] == CountW'(CloseDepth)) begin
            lost_d[c]  = 1'b1;
            serve_d[c] = 1'b0;
          end else begin
            for (int k = 0; k < CloseDepth; k++) begin
              if (count_d[c] == CountW'(k)) close_d[c][k] = walk_out_start[CloseW-1:0];
            end
            count_d[c] = count_d[c] + 1'b1;
            tail_d[c] = walk_out_start;
            tail_valid_d[c] = 1'b1;
          end
        end
      end

      // Queue the closes of a lost class that the refill serves
      // A close that finds the queue full leaves the class out for the rest
      // of this refill, because the closes after it would leave a gap.
      if (rescan_out_valid && !quiet) refill_open_d[c] = rescan_out_gates[c];
      if (refill_push[c]) begin
        if (count_d[c] == CountW'(CloseDepth)) begin
          serve_d[c] = 1'b0;
        end else begin
          for (int k = 0; k < CloseDepth; k++) begin
            if (count_d[c] == CountW'(k)) close_d[c][k] = rescan_out_start[CloseW-1:0];
          end
          count_d[c] = count_d[c] + 1'b1;
          tail_d[c] = rescan_out_start;
          tail_valid_d[c] = 1'b1;
        end
      end

      // Forget the closes behind a tracked class, which all lie in the past
      if (track_q[c]) begin
        count_d[c] = '0;
        lost_d[c]  = 1'b0;
      end

      // Same for the classes under rescan
      if (rescan_out_valid && !quiet && mask_q[c]) begin
        if (rescan_out_gates[c]) begin
          if (!gcl_before32(
                  bound_q[c], rescan_out_start
              ) && gcl_before32(
                  bound_q[c], rescan_out_end
              )) begin
            bound_d[c] = rescan_out_end;
          end
        end else if (gcl_before32(bound_q[c], rescan_out_end)) begin
          mask_d[c] = 1'b0;
        end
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

      // Hand the rescanned classes back to the walker, start the waiting ones
      // A lost class that the refill served up to the walker has every close
      // before the walker queued, so the walker queues its closes again.
      if (handover) begin
        track_d[c] = track_d[c] || mask_d[c];
        mask_d[c]  = wait_d[c];
        wait_d[c]  = 1'b0;
        if (wait_q != '0) need_rescan = 1'b1;
        if (refill_met && serve_d[c]) lost_d[c] = 1'b0;
        serve_d[c] = 1'b0;
      end

      // Follow the engine's own transitions
      if (fire) begin
        if (gates_before[c] && !gates_after[c]) begin
          track_d[c] = 1'b0;
          mask_d[c]  = 1'b0;
          wait_d[c]  = 1'b0;
        end else if (!gates_before[c] && gates_after[c]) begin
          bound_d[c] = event_at;
          if (!walk_active || event_walked) begin
            track_d[c] = 1'b1;
          end else if (!quiet && close_ahead[c]) begin
            bound_d[c] = close_next[c];
          end else if (!quiet && !lost_q[c] && queue_clear[c] && walk_close[c]) begin
            bound_d[c] = walk_out_start;
          end else if (!quiet && !lost_q[c] && queue_clear[c] && walk_open_now[c]) begin
            bound_d[c] = walk_end_now;
            track_d[c] = 1'b1;
          end else if (!quiet && lost_q[c] && queue_clear[c] && refill_push[c]) begin
            bound_d[c] = rescan_out_start;
          end else if (!quiet && lost_q[c] && serve_q[c] && queue_clear[c] && rescan_active &&
                       gcl_before32(now_ns, rescan_position)) begin
            // Every close of a served class up to the refill is queued, so
            // the refill carries the class on from there
            bound_d[c] = rescan_position;
            if (handover) track_d[c] = 1'b1;
            else mask_d[c] = 1'b1;
          end else if (rescan_busy || (handover && wait_q != '0)) begin
            wait_d[c] = 1'b1;
          end else begin
            mask_d[c]   = 1'b1;
            need_rescan = 1'b1;
          end
        end
      end

      // Serve every lost class from the tracker on, and the waiting classes
      // The refill sees each class open before its first entry, so the first
      // closed entry after a close already queued is queued too. That only
      // takes a place in the queue, because the class cannot open before it.
      if (refill_load) begin
        serve_d[c] = lost_d[c];
        mask_d[c]  = mask_d[c] || wait_d[c];
        wait_d[c]  = 1'b0;
        refill_open_d[c] = 1'b1;
      end
      if (!lost_d[c]) serve_d[c] = 1'b0;

      // Forget the tail of an empty queue, so that it never ages past the
      // 32-bit compare
      if (count_d[c] == '0) tail_valid_d[c] = 1'b0;

      // Let the restarted walker carry every open class again
      if (restart_q) begin
        track_d[c] = gates_after[c];
        mask_d[c] = 1'b0;
        wait_d[c] = 1'b0;
        count_d[c] = '0;
        lost_d[c] = 1'b0;
        tail_valid_d[c] = 1'b0;
        serve_d[c] = 1'b0;
        walk_open_d[c] = gates_after[c];
      end

      // Take the bounds of the new timeline after a step
      if (apply) begin
        bound_d[c] = apply_event;
        track_d[c] = apply_gates[c];
        mask_d[c] = 1'b0;
        wait_d[c] = 1'b0;
        count_d[c] = '0;
        lost_d[c] = 1'b0;
        tail_valid_d[c] = 1'b0;
        serve_d[c] = 1'b0;
        walk_open_d[c] = apply_gates[c];
      end
    end
    if (refill_due && !rescan_start_q) need_rescan = 1'b1;
    if (restart_q || apply) need_rescan = 1'b0;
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
      mask_q  <= '0;
      wait_q  <= '0;
    end else begin
      for (int c = 0; c < NumBound; c++) begin
        bound_q[c] <= bound_d[c];
      end
      track_q <= track_d;
      mask_q  <= mask_d;
      wait_q  <= wait_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumBound; c++) begin
        for (int k = 0; k < CloseDepth; k++) begin
          close_q[c][k] <= '0;
        end
        count_q[c] <= '0;
        tail_q[c] <= '0;
      end
      lost_q <= '0;
      tail_valid_q <= '0;
      serve_q <= '0;
      refill_open_q <= '0;
      walk_open_q <= '0;
      walked_end_q <= '0;
    end else begin
      for (int c = 0; c < NumBound; c++) begin
        for (int k = 0; k < CloseDepth; k++) begin
          close_q[c][k] <= close_d[c][k];
        end
        count_q[c] <= count_d[c];
        tail_q[c] <= tail_d[c];
      end
      lost_q <= lost_d;
      tail_valid_q <= tail_valid_d;
      serve_q <= serve_d;
      refill_open_q <= refill_open_d;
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
  rescan_and_walker_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (track_q & mask_q) == '0 && (track_q & wait_q) == '0 && (mask_q & wait_q) == '0)
  else $error("gft_gcl_guard: a class is both walked and rescanned");

  bounds_only_for_open_classes :
  assert property (@(posedge clk) disable iff (!rst_n) ((track_q | mask_q | wait_q) & ~NumBound'(gates_before)) == '0 || fire || restart_q || apply)
  else $error("gft_gcl_guard: a closed class is still tracked");
`endif

endmodule
