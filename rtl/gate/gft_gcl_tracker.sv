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
    input  gft_lin_ns_t                   time_ns,
    input  logic                          load,
    input  gft_gcl_track_t                load_state,
    input  logic                          pend_load,
    input  gft_gcl_pend_t                 pend,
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
    output logic           [MaxGates-1:0] gates_now,
    output logic                          hold_now
);

  gft_gcl_track_t q;
  gft_gcl_track_t d;
  gft_gcl_track_t run;
  gft_gcl_epoch_t epoch;
  logic requested;
  logic take;
  logic last;
  gft_lin_ns_t raw_end;
  gft_lin_ns_t cycle_limit;
  logic trunc;

  // Hold the next entry back when the pending swap cuts or stretches before it
  assign blocked = q.pend.pending &&
      ((q.pend.change <= q.nxt_start) ||
       (q.nxt_wrap && ((q.pend.change - q.nxt_start) < 64'(q.pend.ext_ns))));

  // Change state in the first cycle at or after the event
  // An entry cut by the swap within the same cycle is skipped
  assign fire_swap = q.pend.pending && first.ready && (time_ns >= q.pend.change);
  assign fire_entry = q.active && q.nxt_ready && (time_ns >= q.nxt_start) && !blocked && !fire_swap;

  // Precompute the end of the fetched entry
  assign take = rd_valid && (rd_tag_epoch == epoch) && !load && !fire_swap;
  assign last = ({1'b0, q.nxt_idx} == (q.list.len - 1'b1));
  assign raw_end = q.nxt_start + 64'(rd_row.interval_ns);
  assign cycle_limit = q.nxt_wrap ? q.cycle_after : q.cycle_end;
  assign trunc = last || (raw_end >= cycle_limit);

  // Advance on this cycle's events, or take a loaded position
  always_comb begin
    run = q;
    run.cycle_after = q.cycle_end + 64'(q.list.cycle_ns);
    if (fire_entry) begin
      run.cur_valid = 1'b1;
      run.cur_gates = q.nxt_gates;
      run.hold = gcl_hold_after(q.nxt_op, q.hold);
      if (q.nxt_wrap) begin
        run.cycle_start = q.cycle_end;
        run.cycle_end   = q.cycle_after;
      end
      run.nxt_idx   = q.nxt_trunc ? '0 : q.nxt_idx + 1'b1;
      run.nxt_start = q.nxt_end;
      run.nxt_wrap  = q.nxt_trunc;
      run.nxt_ready = 1'b0;
    end else if (fire_swap) begin
      run.active = 1'b1;
      run.list = q.pend.list;
      run.pend.pending = 1'b0;
      run.cycle_start = q.pend.change;
      run.cycle_end = q.pend.change_end;
      run.cur_valid = 1'b1;
      run.cur_gates = first.gates;
      run.hold = gcl_hold_after(first.op, q.hold);
      run.nxt_idx = first.wrap ? '0 : GclIdxW'(1);
      run.nxt_start = first.end_ns;
      run.nxt_wrap = first.wrap;
      run.nxt_ready = 1'b0;
    end
    if (take) begin
      run.nxt_gates = rd_row.gates;
      run.nxt_op = rd_row.op;
      run.nxt_end = trunc ? cycle_limit : raw_end;
      run.nxt_trunc = trunc;
      run.nxt_ready = 1'b1;
    end
    d = load ? load_state : run;
    if (pend_load) begin
      run.pend = pend;
      d.pend   = pend;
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

  // Fetch the next entry once its position is known
  assign rd_req   = q.active && !q.nxt_ready && !requested;
  assign rd_bank  = q.list.bank;
  assign rd_idx   = q.nxt_idx;
  assign rd_epoch = epoch;

  // Show the gates of this cycle
  always_comb begin
    if (fire_entry) begin
      gates_now = q.nxt_gates;
      hold_now  = gcl_hold_after(q.nxt_op, q.hold);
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
  assert property (@(posedge clk) disable iff (!rst_n) fire_entry |-> (q.nxt_end >= q.nxt_start))
  else $error("gft_gcl_tracker: entry ends before it starts");
`endif

endmodule
