// Gate list scanner

module gft_gcl_scan
  import gft_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Depth = CFG.gcl_depth
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load,
    input  gft_gcl_pos_t                  load_pos,
    input  logic                          stop,
    input  logic                          run,
    /* verilator lint_off UNUSEDSIGNAL */
    // A scanner works out the new list's cycle ends itself
    input  gft_gcl_pend_t                 pend,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          pend_near,
    output logic                          rd_req,
    output logic                          rd_bank,
    output logic           [ GclIdxW-1:0] rd_idx,
    output gft_gcl_epoch_t                rd_epoch,
    input  logic                          rd_grant,
    input  logic                          rd_valid,
    input  gft_gcl_epoch_t                rd_tag_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    // A scanner needs the gates and the interval, not the operation
    input  gft_gcl_row_t                  rd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          active,
    output gft_gcl_ns_t                   position,
    output logic                          out_valid,
    output gft_gcl_ns_t                   out_start,
    output gft_gcl_ns_t                   out_end,
    output logic           [MaxGates-1:0] out_gates
);

  /* verilator lint_off UNUSEDSIGNAL */
  // The valid flag of a position is read only at the load
  gft_gcl_pos_t pos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GclIdxW-1:0] issue_idx;
  gft_gcl_epoch_t epoch;
  logic to_new;
  logic to_new_q;
  gft_gcl_ns_t limit_q;
  gft_gcl_ns_t wrap_at_q;
  gft_gcl_ns_t next_cycle_end_q;
  logic [31:0] cycle_q;

  logic take;
  logic issue_last;
  logic last;
  gft_gcl_ns_t raw_end;
  gft_gcl_ns_t room;
  logic trunc;
  gft_gcl_ns_t entry_end;

  // Settle the limits of the current cycle against the pending swap
  assign to_new = pos.pending && pend_near &&
      (gcl_reached32(pos.cycle_end, pend.change) ||
       (gcl_before32(pend.hold_from, pos.cycle_end) &&
        gcl_before_sum32(pend.change, pos.cycle_end, pos.list.cycle_ns)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_new_q <= 1'b0;
      limit_q <= '0;
      wrap_at_q <= '0;
      next_cycle_end_q <= '0;
      cycle_q <= '0;
    end else begin
      to_new_q <= to_new;
      limit_q <= (to_new && gcl_before32(pend.change, pos.cycle_end)) ? pend.change :
          pos.cycle_end;
      wrap_at_q <= to_new ? pend.change : pos.cycle_end;
      cycle_q <= to_new ? pend.list.cycle_ns : pos.list.cycle_ns;
      next_cycle_end_q <= wrap_at_q + cycle_q;
    end
  end

  // Walk one entry per returned row
  // An interval is compared with the room left before the limit, so that a
  // long one cannot wrap the 32-bit sum. A row that returns in the cycle of a
  // stop is dropped, because the owner has already handed its classes on.
  assign take = active && rd_valid && (rd_tag_epoch == epoch) && !load && !stop;
  assign last = ({1'b0, pos.idx} == (pos.list.len - 1'b1));
  assign raw_end = pos.start + rd_row.interval_ns;
  assign room = limit_q - pos.start;
  assign trunc = last || (signed'(room) <= 0) || (rd_row.interval_ns >= room);
  assign entry_end = trunc ? wrap_at_q : raw_end;
  assign issue_last = ({1'b0, issue_idx} == (pos.list.len - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      pos <= '0;
      issue_idx <= '0;
      epoch <= '0;
    end else if (load) begin
      active <= load_pos.valid;
      pos <= load_pos;
      issue_idx <= load_pos.idx;
      epoch <= epoch + 1'b1;
    end else if (stop) begin
      active <= 1'b0;
      epoch  <= epoch + 1'b1;
    end else if (take && trunc) begin
      // Restart the reads at entry 0, dropping the rows read ahead
      pos.start <= wrap_at_q;
      pos.idx <= '0;
      pos.cycle_end <= next_cycle_end_q;
      if (to_new_q) begin
        pos.list <= pend.list;
        pos.pending <= 1'b0;
      end
      issue_idx <= '0;
      epoch <= epoch + 1'b1;
    end else begin
      if (take) begin
        pos.start <= raw_end;
        pos.idx   <= pos.idx + 1'b1;
      end
      if (rd_req && rd_grant) begin
        issue_idx <= issue_last ? '0 : issue_idx + 1'b1;
      end
    end
  end

  // Read ahead one row per cycle
  assign rd_req   = active && run && !load && !stop;
  assign rd_bank  = pos.list.bank;
  assign rd_idx   = issue_idx;
  assign rd_epoch = epoch;
  assign position = pos.start;

  // Hand each walked entry on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_start <= '0;
      out_end   <= '0;
      out_gates <= '0;
    end else begin
      out_valid <= take;
      if (take) begin
        out_start <= pos.start;
        out_end   <= entry_end;
        out_gates <= rd_row.gates;
      end
    end
  end

`ifndef SYNTHESIS
  index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (32'(pos.idx) < Depth))
  else $error("gft_gcl_scan: entry %0d beyond the depth", pos.idx);

  nothing_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !out_valid)
  else $error("gft_gcl_scan: entry handed on after a stop");

  entries_move_forward :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> gcl_before32(pos.start, entry_end))
  else $error("gft_gcl_scan: walked entry does not move forward");
`endif

endmodule
