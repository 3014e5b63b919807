// Gate list position tracker

module gft_gcl_tracker
  import gft_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Depth = CFG.gcl_depth
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  gft_gcl_ns_t                   time_ns,
    input  logic                          load,
    input  gft_gcl_track_t                load_state,
    input  logic                          pend_load,
    input  gft_gcl_pend_t                 pend,
    input  logic                          pend_near,
    input  gft_gcl_first_t                first,
    output logic                          rd_req,
    output logic                          rd_bank,
    output logic           [ GclIdxW-1:0] rd_idx,
    output gft_gcl_epoch_t                rd_epoch,
    input  logic                          rd_grant,
    input  logic                          rd_valid,
    input  gft_gcl_epoch_t                rd_tag_epoch,
    input  gft_gcl_row_t                  rd_row,
    output gft_gcl_track_t                state,
    output gft_gcl_track_t                state_next,
    output logic                          blocked,
    output logic                          fire_entry,
    output logic                          fire_swap,
    output logic                          fire_both,
    output logic           [MaxGates-1:0] gates_now,
    output logic           [MaxGates-1:0] gates_skipped,
    output logic                          hold_now
);

  gft_gcl_track_t q;
  gft_gcl_track_t d;
  gft_gcl_track_t run;
  gft_gcl_epoch_t epoch;
  logic requested;
  logic take;
  logic fill_aft;
  logic [GclIdxW-1:0] aft_idx;
  logic [GclIdxW-1:0] fetch_idx;
  logic blocked_aft;
  logic change_set;
  gft_gcl_ns_t cycle_next_end;
  gft_gcl_ns_t nxt_limit;
  gft_gcl_ns_t aft_limit;
  gft_gcl_ns_t fetch_start;
  gft_gcl_ns_t fetch_limit;
  gft_gcl_ns_t fetch_start_q;
  gft_gcl_ns_t fetch_limit_q;
  gft_gcl_ns_t fetch_room_q;
  logic fetch_last_q;
  logic last;
  logic trunc;
  gft_gcl_ns_t row_end;
  logic hold_nxt;
  logic hold_aft;

  // The entry after the next one follows it directly
  assign aft_idx = q.nxt_trunc ? '0 : q.nxt_idx + 1'b1;
  assign cycle_next_end = q.cycle_end + q.list.cycle_ns;
  assign nxt_limit = q.nxt_wrap ? cycle_next_end : q.cycle_end;
  assign aft_limit = q.nxt_trunc ? q.nxt_end + q.list.cycle_ns : nxt_limit;

  // Hold an entry back when the pending swap cuts or stretches before it
  // A change time further ahead than the horizon can do neither yet. Only
  // the old cycle that holds the change time is held off, so an extension
  // longer than the old cycle reaches no earlier cycle start.
  assign change_set = q.pending && pend_near;
  assign blocked = change_set &&
      (gcl_reached32(q.nxt_start, pend.change) ||
       (q.nxt_wrap && gcl_before32(pend.hold_from, q.nxt_start) &&
        gcl_before_sum32(pend.change, q.nxt_start, q.list.cycle_ns)));
  assign blocked_aft = change_set &&
      (gcl_reached32(q.nxt_end, pend.change) ||
       (q.nxt_trunc && gcl_before32(pend.hold_from, q.nxt_end) &&
        gcl_before_sum32(pend.change, q.nxt_end, q.list.cycle_ns)));

  // Change state in the first cycle at or after the event
  // An entry cut by the swap within the same cycle is skipped, and so is an
  // entry that ends before the next cycle's time, hold included. Two cycle
  // wraps in one clock cycle need a cycle time below the supported minimum,
  // so the second entry waits for the next clock cycle then.
  assign fire_swap = change_set && first.ready && gcl_reached32(time_ns, pend.change);
  assign fire_entry = q.active && q.nxt_ready && gcl_reached32(time_ns, q.nxt_start) && !blocked &&
      !fire_swap;
  assign fire_both = fire_entry && q.aft_ready && gcl_reached32(time_ns, q.nxt_end) &&
      !blocked_aft && !(q.nxt_wrap && q.nxt_trunc);

  // Work out the end of the fetched entry, which fills the first empty slot
  // The start and limit are kept from the cycle the read is issued and the
  // room between them from the cycle after, so that each cycle has one
  // carry. They stay valid until the row returns, because only a fire of the
  // first slot can come in between and it moves the second slot up whole.
  // An interval is compared with the room left in its cycle, so that a long
  // one cannot wrap the 32-bit sum.
  assign take = rd_valid && (rd_tag_epoch == epoch) && !load && !fire_swap;
  assign fill_aft = q.nxt_ready;
  assign fetch_idx = fill_aft ? aft_idx : q.nxt_idx;
  assign fetch_start = fill_aft ? q.nxt_end : q.nxt_start;
  assign fetch_limit = fill_aft ? aft_limit : nxt_limit;
  assign last = ({1'b0, fetch_idx} == (q.list.len - 1'b1));
  assign trunc = fetch_last_q || (rd_row.interval_ns >= fetch_room_q);
  assign row_end = trunc ? fetch_limit_q : fetch_start_q + rd_row.interval_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_start_q <= '0;
      fetch_limit_q <= '0;
      fetch_room_q <= '0;
      fetch_last_q <= 1'b0;
    end else begin
      if (rd_req && rd_grant) begin
        fetch_start_q <= fetch_start;
        fetch_limit_q <= fetch_limit;
        fetch_last_q <= last;
      end
      fetch_room_q <= fetch_limit_q - fetch_start_q;
    end
  end

  assign hold_nxt = gcl_hold_after(q.nxt_op, q.hold);
  assign hold_aft = gcl_hold_after(q.aft_op, q.hold);

  // Advance on this cycle's events, or take a loaded position
  always_comb begin
    run = q;
    if (fire_both) begin
      run.cur_valid = 1'b1;
      run.cur_gates = q.aft_gates;
      run.hold = hold_aft;
      if (q.nxt_wrap || q.nxt_trunc) begin
        run.cycle_end   = cycle_next_end;
      end
      run.nxt_idx   = q.aft_trunc ? '0 : aft_idx + 1'b1;
      run.nxt_start = q.aft_end;
      run.nxt_wrap  = q.aft_trunc;
      run.nxt_ready = 1'b0;
      run.aft_ready = 1'b0;
    end else if (fire_entry) begin
      run.cur_valid = 1'b1;
      run.cur_gates = q.nxt_gates;
      run.hold = hold_nxt;
      if (q.nxt_wrap) begin
        run.cycle_end   = cycle_next_end;
      end
      run.nxt_idx   = aft_idx;
      run.nxt_start = q.nxt_end;
      run.nxt_wrap  = q.nxt_trunc;
      run.nxt_ready = q.aft_ready;
      run.nxt_gates = q.aft_gates;
      run.nxt_op    = q.aft_op;
      run.nxt_end   = q.aft_end;
      run.nxt_trunc = q.aft_trunc;
      run.aft_ready = 1'b0;
    end else if (fire_swap) begin
      run.active = 1'b1;
      run.list = pend.list;
      run.pending = 1'b0;
      run.cycle_end = pend.change_end;
      run.cur_valid = 1'b1;
      run.cur_gates = first.gates;
      run.hold = gcl_hold_after(first.op, q.hold);
      run.nxt_idx = first.wrap ? '0 : GclIdxW'(1);
      run.nxt_start = first.end_ns;
      run.nxt_wrap = first.wrap;
      run.nxt_ready = 1'b0;
      run.aft_ready = 1'b0;
    end

    // A row for the second slot moves up with it when the first one fires
    if (take && (!fill_aft || fire_entry)) begin
      run.nxt_gates = rd_row.gates;
      run.nxt_op    = rd_row.op;
      run.nxt_end   = row_end;
      run.nxt_trunc = trunc;
      run.nxt_ready = 1'b1;
    end else if (take) begin
      run.aft_gates = rd_row.gates;
      run.aft_op    = rd_row.op;
      run.aft_end   = row_end;
      run.aft_trunc = trunc;
      run.aft_ready = 1'b1;
    end
    d = load ? load_state : run;
    if (pend_load) begin
      run.pending = 1'b1;
      d.pending   = 1'b1;
    end
  end

  // Keep the position and the fetch state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= '0;
      epoch <= '0;
      requested <= 1'b0;
    end else begin
      q <= d;
      if (load || fire_swap) begin
        epoch <= epoch + 1'b1;
        requested <= 1'b0;
      end else if (take) begin
        requested <= 1'b0;
      end else if (rd_req && rd_grant) begin
        requested <= 1'b1;
      end
    end
  end

  // Fetch the next two entries, one read at a time
  assign rd_req   = q.active && !(q.nxt_ready && q.aft_ready) && !requested;
  assign rd_bank  = q.list.bank;
  assign rd_idx   = fetch_idx;
  assign rd_epoch = epoch;

  // Show the gates of this cycle
  always_comb begin
    if (fire_both) begin
      gates_now = q.aft_gates;
      hold_now  = hold_aft;
    end else if (fire_entry) begin
      gates_now = q.nxt_gates;
      hold_now  = hold_nxt;
    end else if (fire_swap) begin
      gates_now = first.gates;
      hold_now  = gcl_hold_after(first.op, q.hold);
    end else if (q.active && q.cur_valid) begin
      gates_now = q.cur_gates;
      hold_now  = q.hold;
    end else begin
      gates_now = '1;
      hold_now  = q.hold;
    end
  end

  // Gates passed through within one clock cycle, for the guard band
  assign gates_skipped = fire_both ? q.nxt_gates : '1;

  assign state = q;
  assign state_next = run;

`ifndef SYNTHESIS
  index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) q.active |-> (32'(q.nxt_idx) < Depth))
  else $error("gft_gcl_tracker: entry %0d beyond the depth", q.nxt_idx);

  one_fetch_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_req && rd_grant && !load && !fire_swap) |=> !rd_req);

  events_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_entry |-> gcl_reached32(q.nxt_end, q.nxt_start))
  else $error("gft_gcl_tracker: entry ends before it starts");

  cycle_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      q.active |-> gcl_reached32(time_ns, q.cycle_end - q.list.cycle_ns))
  else $error("gft_gcl_tracker: cycle start %0d ahead of the time", q.cycle_end - q.list.cycle_ns);

  second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) q.aft_ready |-> q.nxt_ready)
  else $error("gft_gcl_tracker: second entry fetched before the first");
`endif

endmodule
