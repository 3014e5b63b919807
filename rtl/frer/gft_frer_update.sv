// FRER stream row update

module gft_frer_update
  import gft_pkg::*;
  import gft_frer_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type rsp_t = gft_frer_rsp_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t,
    localparam int unsigned HistW = CFG.frer_history,
    localparam int unsigned RowW = gft_frer_row_bits(CFG.frer_history)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            op_valid,
    // The context and cut-through number serve the records only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_frer_op_t                    op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [ RowW-1:0] row_in,
    input  logic                [TickW-1:0] tick,
    input  logic          [LatentTimeW-1:0] latent_time,
    input  logic                            match_any,
    input  logic                            match_multi,
    input  logic                            partner_lost,
    input  logic                            self_valid,
    input  gft_frer_rec_state_e             self_state,
    input  logic                            self_committed,
    input  logic                            self_stale,
    input  logic                            self_parked,
    input  logic                            self_lost_counted,
    input  logic                            self_discarded,
    input  logic                            self_rogue,
    input  logic                            cut_commit,
    input  logic                [ SeqW-1:0] split_seq,
    output logic                [ RowW-1:0] row_out,
    output rsp_t                            rsp,
    output logic                            alloc,
    output gft_frer_role_e                  alloc_role,
    output logic                            alloc_rogue,
    output logic                            pass,
    output logic                            late_rogue,
    output logic                            leave_valid,
    output logic                [ SeqW-1:0] leave_first,
    output logic                [ SeqW-1:0] leave_span,
    output logic                            latent_error,
    output tbl_rsp_t                        tbl_rsp
);

  localparam int unsigned IdxW = (HistW > 1) ? $clog2(HistW) : 1;
  localparam int unsigned CountW = $clog2(HistW + 1);

  typedef struct packed {
    gft_frer_cfg_t                             cfg;
    logic [SeqW-1:0]                           recovery;
    logic [HistW-1:0]                          history;
    logic                                      take_any;
    logic [TickW-1:0]                          last_pass;
    logic [31:0]                               latent_base;
    logic [LatentTimeW-1:0]                    latent_test_at;
    logic [LatentTimeW-1:0]                    latent_reset_at;
    logic [FrerCounters-1:0][FrerCounterW-1:0] counters;
  } row_t;

  row_t row;
  row_t next;
  logic [FrerCounters-1:0][SeqW-1:0] increment;

  // Window position of the number
  logic [SeqW-1:0] seq;
  logic [SeqW-1:0] delta;
  logic [SeqW-1:0] behind;
  logic ahead;
  logic in_window;
  logic seen;
  logic [FrerHistLenW-1:0] hist_len;
  logic [HistW-1:0] len_mask;

  // Commit of a number ahead of the window
  logic far_ahead;
  logic [FrerHistLenW-1:0] shift;
  logic [HistW-1:0] leave_mask;
  logic [CountW-1:0] kept;
  logic [HistW-1:0] shifted;

  // Lost count of a commit ahead
  logic count_lost;
  logic [FrerCounterW-1:0] lost_up;

  // Reset timer
  logic [TickW-1:0] idle_ticks;

  // Behind the window, as a late copy can find its number
  logic behind_window;
  logic stale_seen;

  // Rogue ahead of the window
  logic rogue_ahead;

  // Latent error test
  logic [31:0] balance;
  logic [31:0] balance_change;
  logic [15:0] limit;
  logic over_limit;
  logic test_due;
  logic reset_due;

  // Commit of a number
  logic commit;

  logic is_recover;
  logic header_recover;

  // Copy discarded at the header, counted at its end
  logic discard;
  logic discard_rogue;

  // Add one to a counter by a tree of carries, each bit flipping when all
  // bits below it are set, rather than by a chain over its 64 bits
  function automatic logic [FrerCounterW-1:0] plus_one(logic [FrerCounterW-1:0] value);
    logic [FrerCounterW-1:0] all_set;
    all_set = value;
    for (int unsigned step = 1; step < FrerCounterW; step = 2 * step) begin
      for (int unsigned k = FrerCounterW - 1; k >= step; k--) begin
        all_set[k] = all_set[k] && all_set[k-step];
      end
    end
    return value ^ {all_set[FrerCounterW-2:0], 1'b1};
  endfunction

  function automatic logic [CountW-1:0] ones(logic [HistW-1:0] bits);
    logic [CountW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < HistW; i++) begin
      count = count + CountW'(bits[i]);
    end
    return count;
  endfunction

  assign row = row_t'(row_in);
  assign row_out = RowW'(next);
  assign hist_len = row.cfg.hist_len;
  assign is_recover = (row.cfg.mode == FrerModeRecover);

  // Place the number against the recovery number
  always_comb begin
    seq = op.seq;
    delta = seq - row.recovery;
    behind = row.recovery - seq;
    ahead = !delta[SeqW-1] && (delta != '0);
    in_window = !ahead && (behind < SeqW'(hist_len));
    seen = in_window && row.history[IdxW'(behind)];
    for (int unsigned i = 0; i < HistW; i++) begin
      len_mask[i] = (i < 32'(hist_len));
    end
  end

  // Shift the history for a number ahead of the window
  always_comb begin
    far_ahead = (delta >= SeqW'(hist_len));
    shift = far_ahead ? hist_len : FrerHistLenW'(delta);
    // Count the bits set that leave the history, every one for a number far
    // ahead and else those that the difference shifts out. Both counts start
    // from the low bits of the difference and only far_ahead selects.
    for (int unsigned i = 0; i < HistW; i++) begin
      leave_mask[i] = len_mask[i] && ((i + 32'(delta[FrerHistLenW-1:0])) >= 32'(hist_len));
    end
    kept = far_ahead ? ones(row.history & len_mask) : ones(row.history & leave_mask);
    shifted = far_ahead ? '0 : (row.history << shift);
  end

  // Add the numbers a commit ahead passes, less those kept in the history
  always_comb begin
    logic [SeqW:0] passed_over;
    logic [SeqW-1:0] low;
    logic [FrerCounterW-SeqW-1:0] high;
    logic carry;
    passed_over = {1'b0, row.counters[CntLost][SeqW-1:0]} + {1'b0, delta};
    low = passed_over[SeqW-1:0] - SeqW'(kept);
    high = row.counters[CntLost][FrerCounterW-1:SeqW];
    // Carry into the upper part when the sum less the kept bits still
    // overflows, which needs only the low bits of the sum against them
    carry = passed_over[SeqW] && ((passed_over[SeqW-1:CountW] != '0) ||
                                  (passed_over[CountW-1:0] >= kept));
    lost_up = {carry ? high + 1'b1 : high, low};
  end

  assign idle_ticks = tick - row.last_pass;
  assign header_recover = is_recover && op.req.rtag && !op.req.discard;

  assign behind_window = !ahead && !in_window;

  // A copy from before a row write has no partners after it, so its number
  // is checked against the new history at its end
  assign stale_seen = self_stale && !self_committed && !row.take_any && seen;

  // A number the history length or more ahead is rogue under the rule of
  // IEEE 802.1CB. The restart rule takes it up to half the sequence space
  // less the history, so that no late copy of the old window looks ahead of
  // the restarted one.
  assign rogue_ahead = ahead && (row.cfg.rogue_ahead ? far_ahead :
      (delta >= SeqW'(32'h8000 - 32'(hist_len))));

  // Balance of passed and discarded copies over the paths. Weigh the passed
  // copies by P - 1 as shifted rows, so that the change of the balance is
  // one sum of rows rather than a product followed by two differences. A
  // paths field of 0 weighs by -1 in 32 bits, which is 7 less 8.
  always_comb begin
    logic [2:0] weight;
    logic [31:0] passed;
    logic [31:0] weighed[3];
    logic [31:0] wrapped;
    weight = row.cfg.latent_paths - 3'd1;
    passed = row.counters[CntPassed][31:0];
    for (int unsigned b = 0; b < 3; b++) begin
      weighed[b] = (passed << b) & {32{weight[b]}};
    end
    wrapped = (passed << 3) & {32{row.cfg.latent_paths == 3'd0}};
    balance = weighed[0] + weighed[1] + weighed[2] - wrapped - row.counters[CntDiscarded][31:0];
    balance_change = weighed[0] + weighed[1] + weighed[2] - wrapped -
        row.counters[CntDiscarded][31:0] - row.latent_base;
    // Compare the magnitude without negating the change first. A negative
    // change is below -limit exactly when its complement is limit or more.
    limit = row.cfg.latent_difference;
    over_limit = balance_change[31] ?
        ((~balance_change[30:16] != '0) || (~balance_change[15:0] >= limit)) :
        ((balance_change[30:16] != '0) || (balance_change[15:0] > limit));
    test_due = (row.cfg.latent_period != '0) &&
        ((latent_time - row.latent_test_at) >= {row.cfg.latent_period, LatentUnitW'(0)});
    reset_due = (row.cfg.latent_reset_period != '0) &&
        ((latent_time - row.latent_reset_at) >= {row.cfg.latent_reset_period, LatentUnitW'(0)});
  end

  // A number that a cut-through copy committed is not committed again at
  // done, and a record from before a row write commits nothing
  assign commit = ((op.kind == OpDone) && op.flag && (self_state == RecPassed) && !self_committed &&
                   !self_stale) || ((op.kind == OpCut) && cut_commit);

  // Apply one operation
  always_comb begin
    next = row;
    increment = '0;
    rsp = '0;
    rsp.role = FrerNone;
    rsp.reason = DropNone;
    rsp.rtag_op = RtagKeep;
    rsp.seq = op.req.seq;
    alloc = 1'b0;
    alloc_role = FrerAccepted;
    alloc_rogue = 1'b0;
    discard = 1'b0;
    discard_rogue = 1'b0;
    pass = 1'b0;
    count_lost = 1'b0;
    late_rogue = 1'b0;
    latent_error = 1'b0;
    tbl_rsp = '0;

    case (op.kind)
      OpHeader: begin
        if (op.has_row && !op.req.discard) begin
          if (row.cfg.mode == FrerModeSplit) begin
            rsp.split = 1'b1;
            rsp.split_mask = row.cfg.split_mask;
            if (!op.req.rtag) begin
              rsp.seq = split_seq;
              rsp.rtag_op = RtagInsert;
            end
          end else if (header_recover) begin
            rsp.rtag_op = row.cfg.keep_rtag ? RtagKeep : RtagStrip;
            if (self_valid) begin
              rsp.drop   = 1'b1;
              rsp.reason = DropFrerDuplicate;
            end else if (!row.take_any && rogue_ahead) begin
              discard = 1'b1;
              discard_rogue = 1'b1;
            end else if (match_multi || partner_lost || (!row.take_any && seen)) begin
              discard = 1'b1;
            end else if (match_any) begin
              rsp.role = FrerParked;
              alloc = 1'b1;
              alloc_role = FrerParked;
            end else if (row.take_any || ahead || (in_window && !seen)) begin
              rsp.role = FrerAccepted;
              alloc = 1'b1;
            end else if (in_window) begin
              discard = 1'b1;
            end else begin
              discard = 1'b1;
              discard_rogue = 1'b1;
            end
          end
        end

        // Count a discarded copy only at its end, which a frame that ends
        // bad never reaches, so a path of corrupt frames moves the balance
        if (discard) begin
          rsp.drop = 1'b1;
          rsp.reason = discard_rogue ? DropFrerRogue : DropFrerDuplicate;
          rsp.role = FrerDiscarded;
          alloc = 1'b1;
          alloc_role = FrerDiscarded;
          alloc_rogue = discard_rogue;
        end
      end

      // A copy discarded at its header is counted here, because a bad end
      // is taken beside the pipeline. A good copy whose number fell behind
      // the window while it arrived is checked again and counted rogue. A
      // parked copy whose end comes while its accepted copy is pending was
      // given up by its context.
      OpEnd: begin
        if (self_discarded) begin
          if (self_rogue) begin
            increment[CntRogue] = 1;
          end else begin
            increment[CntDiscarded] = 1;
          end
        end else begin
          pass = op.flag && (self_state == RecWait) && !self_parked && !stale_seen &&
              (self_committed || row.take_any || !behind_window);
          if (op.flag && ((self_state == RecLost) ||
                          ((self_state == RecWait) && (self_parked || stale_seen)))) begin
            increment[CntDiscarded] = 1;
          end
          if (op.flag && (self_state == RecWait) && !self_parked && !self_committed &&
              !row.take_any && behind_window) begin
            increment[CntRogue] = 1;
            late_rogue = 1'b1;
          end
        end
      end

      OpDone, OpCut: begin
        if (commit) begin
          increment[CntPassed] = 1;
          next.last_pass = tick;
          if (row.take_any) begin
            next.take_any = 1'b0;
            next.recovery = seq;
            next.history  = HistW'(1);
          end else begin
            if (delta != SeqW'(1)) begin
              increment[CntOutOfOrder] = 1;
            end
            if (ahead) begin
              count_lost = 1'b1;
              next.recovery = seq;
              next.history = (shifted & len_mask) | HistW'(1);
            end else if (in_window) begin
              next.history[IdxW'(behind)] = 1'b1;
            end
          end
        end
      end

      OpTable: begin
        tbl_rsp.err = op.tbl_err;
        if (!op.tbl_err) begin
          if (op.tbl_counter) begin
            for (int unsigned c = 0; c < FrerCounters; c++) begin
              if (32'(op.tbl_select) == c) begin
                tbl_rsp.data = TblDataW'(row.counters[c]);
                if (op.tbl_write) next.counters[c] = '0;
              end
            end
          end else begin
            tbl_rsp.data = TblDataW'(row.cfg);
            if (op.tbl_write) begin
              next.cfg = op.tbl_cfg;
              next.recovery = '0;
              next.history = '0;
              next.take_any = 1'b1;
              next.last_pass = tick;
              next.latent_base = balance;
              next.latent_test_at = latent_time;
              next.latent_reset_at = latent_time;
            end
          end
        end
      end

      OpSweep: begin
        if (op.flag) begin
          next = '0;
        end else if (is_recover) begin
          if (!row.take_any && (row.cfg.reset_ticks != '0) &&
              (idle_ticks >= row.cfg.reset_ticks)) begin
            next.take_any = 1'b1;
            increment[CntResets] = 1;
          end
          if (row.cfg.latent_en && test_due) begin
            next.latent_test_at = latent_time;
            if (over_limit) begin
              increment[CntLatent] = 1;
              latent_error = 1'b1;
            end
          end
          if (row.cfg.latent_en && reset_due) begin
            next.latent_reset_at = latent_time;
            next.latent_base = balance;
          end
        end
      end

      default: ;
    endcase

    // Count final outcomes. A counter that moves is still the row's, so each
    // sum is taken from the row and only selected by the late decision. The
    // lost count adds the numbers passed to the counter first and takes the
    // bits kept in the history off last, because they are known last.
    for (int unsigned c = 0; c < FrerCounters; c++) begin
      if (c == CntLost) begin
        if (count_lost) next.counters[c] = lost_up;
      end else if (increment[c][0]) begin
        next.counters[c] = plus_one(row.counters[c]);
      end
    end

    // Take back the lost count of a number committed behind the window, but
    // only when it drew one while its copy was pending. A number left behind
    // by a return to take-any drew none, and a cleared counter stays at 0.
    if (commit && !row.take_any && behind_window && self_lost_counted &&
        (row.counters[CntLost] != '0)) begin
      next.counters[CntLost] = row.counters[CntLost] - FrerCounterW'(1);
    end
  end

  // Numbers a commit ahead moves out of the window or past it, from
  // R - L + 1 on, for the pending records to note their lost count
  assign leave_valid = op_valid && commit && !row.take_any && ahead;
  assign leave_first = row.recovery - SeqW'(hist_len) + SeqW'(1);
  assign leave_span = delta;

`ifndef SYNTHESIS
  // A number is committed once, so its history bit is still clear
  commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && commit && !row.take_any && in_window) |-> !seen)
  else $error("gft_frer_update: stream %0d commits number %0d twice", op.stream, seq);

  end_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && (op.kind == OpEnd)) |-> self_valid && (self_state != RecPassed))
  else $error("gft_frer_update: end message for record %0d not expected", op.rec);

  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && (op.kind == OpDone)) |-> self_valid && (self_state == RecPassed))
  else $error("gft_frer_update: done message for record %0d not expected", op.rec);

  // Headers that find their context's next record busy are discarded
  header_record_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_valid && (op.kind == OpHeader) && op.has_row && header_recover && self_valid);
`endif

endmodule
