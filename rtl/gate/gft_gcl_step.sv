// Step placement

module gft_gcl_step
  import gft_pkg::*;
  import gft_gcl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  gft_gcl_ns_t    now_lin,
    input  gft_ptp_time_t  now_ptp,
    input  logic           step_pending,
    input  logic           step_apply,
    input  gft_gcl_ns_t    step_delta,
    input  logic    [47:0] step_split_sec,
    input  logic    [30:0] step_split_ns,
    input  logic           stepped_valid,
    input  gft_ptp_time_t  stepped_change,
    input  logic           swap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the list, the pending flag, the cycle start and hold are read
    input  gft_gcl_track_t main_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           main_fire_swap,
    input  gft_gcl_ns_t    first_change,
    input  gft_gcl_list_t  pend_list,
    output logic           shadow_load,
    output gft_gcl_track_t shadow_init,
    output logic           tracking,
    output logic           no_list
);

  localparam logic [31:0] NsPerSecond = 32'd1_000_000_000;
  // The distance from the anchor to the stepped time is seconds times 10^9
  // plus ns, up to 2^47 s either way, summed 16 bits per cycle
  localparam int unsigned ChunkW = 16;
  localparam int unsigned DistW = 80;
  localparam int unsigned Chunks = DistW / ChunkW;
  localparam int unsigned ColumnW = ChunkW + 4;
  // The seconds and ns of the distance are signed, and only their sign
  // extends past these widths
  localparam int unsigned SecW = 49;
  localparam int unsigned NsW = 34;
  // The stepped cycle start and its neighbours keep the low 32 bits only
  localparam int unsigned NarrowChunks = 32 / ChunkW;

  typedef enum logic [3:0] {
    ShIdle,
    ShDiff,
    ShPick,
    ShDivide,
    ShEnd,
    ShLoad,
    ShTrack,
    ShNoList
  } shadow_e;

  // Shadow position
  shadow_e sh_state;
  logic sh_abort;
  gft_gcl_ns_t sh_t0;
  gft_gcl_ns_t sh_anchor;
  gft_gcl_list_t sh_list;
  logic sh_pending;
  gft_gcl_ns_t sh_cycle_start;
  logic [DistW-1:0] sh_diff;
  logic [DistW-1:0] sh_diff_neg;
  logic [SecW-1:0] sh_sec_rest;
  logic [NsW-1:0] sh_ns_rest;
  logic [3*ChunkW-1:0] sh_window;
  logic [ColumnW-ChunkW-1:0] sh_carry;
  logic [ColumnW-1:0] sh_column;
  gft_gcl_ns_t sh_next;
  gft_gcl_ns_t sh_prev;
  logic [31:0] sh_offset;
  logic [2:0] sh_chunk;
  logic [32:0] sh_cycle2;
  logic [ChunkW:0] sh_neg_sum;
  logic [ChunkW:0] sh_next_sum;
  logic [ChunkW:0] sh_prev_sum;
  logic [ChunkW:0] sh_end_sum;
  logic sh_neg_borrow;
  logic sh_next_carry;
  logic sh_prev_borrow;
  logic sh_end_borrow;
  logic sh_negative;
  logic sh_in_cycle;
  logic sh_in_next;
  logic sh_in_prev;
  logic sh_div_start;
  logic sh_div_busy;
  logic sh_div_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the remainder places the stepped cycle
  logic [DistW-1:0] sh_div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] sh_div_remainder;
  gft_gcl_ns_t step_target;
  gft_gcl_ns_t main_elapsed;
  gft_gcl_ns_t main_cycle_start;
  logic [47:0] pend_sec;
  logic signed [31:0] pend_ns;
  logic signed [33:0] run_ns;

  // Start again when the operational list changes under a pending step
  assign sh_abort = (sh_state != ShIdle) &&
      (step_apply || swap_valid || !step_pending || main_fire_swap);
  assign shadow_load = (sh_state == ShLoad) || sh_abort;

  always_comb begin
    shadow_init = '0;
    if ((sh_state == ShLoad) && !sh_abort) begin
      shadow_init.active = 1'b1;
      shadow_init.list = sh_list;
      shadow_init.pending = sh_pending;
      shadow_init.cycle_end = sh_cycle_start;
      shadow_init.cur_gates = '1;
      shadow_init.hold = main_state.hold;
      shadow_init.nxt_start = sh_cycle_start;
      shadow_init.nxt_wrap = 1'b1;
    end
  end

  // Find the running cycle start, which lies less than a cycle behind the time
  assign main_elapsed = now_lin - main_state.cycle_end + main_state.list.cycle_ns;
  assign main_cycle_start = now_lin - main_elapsed;

  // Take the distance to the stepped time as seconds and ns: from a passed
  // change time it is the time less the change time moved back by the step,
  // and from the running cycle start the step plus the time into the cycle
  assign step_target = now_lin + step_delta;
  assign pend_sec = now_ptp.sec - stepped_change.sec;
  assign pend_ns = signed'({2'b00, now_ptp.ns}) - signed'({2'b00, stepped_change.ns});
  assign run_ns = 34'(signed'(step_split_ns)) + signed'({2'b00, main_elapsed});

  // Sum one column of the seconds times 10^9 plus the ns; the window holds
  // the seconds from 32 bits below the chunk
  always_comb begin
    sh_column = ColumnW'(sh_carry) + ColumnW'(sh_ns_rest[ChunkW-1:0]);
    for (int bit_index = 0; bit_index < 30; bit_index++) begin
      if (NsPerSecond[bit_index]) begin
        sh_column = sh_column + ColumnW'(sh_window[2*ChunkW-bit_index+:ChunkW]);
      end
    end
  end

  // Negate the distance and add the neighbouring cycle starts one chunk per cycle
  assign sh_cycle2 = {sh_list.cycle_ns, 1'b0};
  assign sh_neg_sum = {1'b0, ChunkW'(0)} - {1'b0, sh_column[ChunkW-1:0]} -
      (ChunkW + 1)'(sh_neg_borrow);
  assign sh_next_sum = {1'b0, sh_anchor[ChunkW*sh_chunk[0]+:ChunkW]} +
      {1'b0, sh_list.cycle_ns[ChunkW*sh_chunk[0]+:ChunkW]} + (ChunkW + 1)'(sh_next_carry);
  assign sh_prev_sum = {1'b0, sh_anchor[ChunkW*sh_chunk[0]+:ChunkW]} -
      {1'b0, sh_list.cycle_ns[ChunkW*sh_chunk[0]+:ChunkW]} - (ChunkW + 1)'(sh_prev_borrow);
  assign sh_end_sum = {1'b0, sh_t0[ChunkW*sh_chunk[0]+:ChunkW]} -
      {1'b0, sh_offset[ChunkW*sh_chunk[0]+:ChunkW]} - (ChunkW + 1)'(sh_end_borrow);
  assign sh_div_start = (sh_state == ShPick) && !shadow_load && !sh_in_next && !sh_in_prev;

  gft_seq_divider #(
      .DividendW(DistW),
      .DivisorW (32)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (sh_div_start),
      .dividend (sh_negative ? sh_diff_neg : sh_diff),
      .divisor  (sh_list.cycle_ns),
      .busy     (sh_div_busy),
      .done     (sh_div_done),
      .quotient (sh_div_quotient),
      .remainder(sh_div_remainder)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_state <= ShIdle;
      sh_t0 <= '0;
      sh_anchor <= '0;
      sh_list <= '0;
      sh_pending <= 1'b0;
      sh_cycle_start <= '0;
      sh_diff <= '0;
      sh_diff_neg <= '0;
      sh_sec_rest <= '0;
      sh_ns_rest <= '0;
      sh_window <= '0;
      sh_carry <= '0;
      sh_next <= '0;
      sh_prev <= '0;
      sh_offset <= '0;
      sh_chunk <= '0;
      sh_neg_borrow <= 1'b0;
      sh_next_carry <= 1'b0;
      sh_prev_borrow <= 1'b0;
      sh_end_borrow <= 1'b0;
      sh_negative <= 1'b0;
      sh_in_cycle <= 1'b0;
      sh_in_next <= 1'b0;
      sh_in_prev <= 1'b0;
    end else if (sh_abort) begin
      sh_state <= ShIdle;
    end else begin
      case (sh_state)
        ShIdle: begin
          if (step_pending && stepped_valid && !swap_valid && !main_fire_swap) begin
            sh_t0 <= step_target;
            sh_state <= ShDiff;
            sh_chunk <= '0;
            sh_carry <= '0;
            sh_neg_borrow <= 1'b0;
            sh_next_carry <= 1'b0;
            sh_prev_borrow <= 1'b0;
            if (main_state.pending && gcl_ptp_reached(stepped_change, now_ptp)) begin
              sh_anchor <= first_change;
              sh_list <= pend_list;
              sh_pending <= 1'b0;
              sh_window <= {pend_sec[ChunkW-1:0], (2 * ChunkW)'(0)};
              sh_sec_rest <= SecW'(pend_sec[47:ChunkW]);
              sh_ns_rest <= NsW'(pend_ns);
            end else if (main_state.active) begin
              sh_anchor <= main_cycle_start;
              sh_list <= main_state.list;
              sh_pending <= main_state.pending;
              sh_window <= {step_split_sec[ChunkW-1:0], (2 * ChunkW)'(0)};
              sh_sec_rest <= SecW'(signed'(step_split_sec[47:ChunkW]));
              sh_ns_rest <= run_ns;
            end else begin
              sh_state <= ShNoList;
            end
          end
        end
        // Sum the distance and its negation from the low chunk up, and the
        // neighbouring cycle starts, then compare the distance with the cycle
        ShDiff: begin
          sh_chunk <= sh_chunk + 3'd1;
          if (sh_chunk < 3'(Chunks)) begin
            sh_diff <= {sh_column[ChunkW-1:0], sh_diff[DistW-1:ChunkW]};
            sh_diff_neg <= {sh_neg_sum[ChunkW-1:0], sh_diff_neg[DistW-1:ChunkW]};
            sh_carry <= sh_column[ColumnW-1:ChunkW];
            sh_neg_borrow <= sh_neg_sum[ChunkW];
            sh_window <= {sh_sec_rest[ChunkW-1:0], sh_window[3*ChunkW-1:ChunkW]};
            sh_sec_rest <= {{ChunkW{sh_sec_rest[SecW-1]}}, sh_sec_rest[SecW-1:ChunkW]};
            sh_ns_rest <= {{ChunkW{sh_ns_rest[NsW-1]}}, sh_ns_rest[NsW-1:ChunkW]};
            if (sh_chunk < 3'(NarrowChunks)) begin
              sh_next[ChunkW*sh_chunk[0]+:ChunkW] <= sh_next_sum[ChunkW-1:0];
              sh_prev[ChunkW*sh_chunk[0]+:ChunkW] <= sh_prev_sum[ChunkW-1:0];
              sh_next_carry <= sh_next_sum[ChunkW];
              sh_prev_borrow <= sh_prev_sum[ChunkW];
            end
          end
          if (sh_chunk == 3'(Chunks)) begin
            sh_state <= ShPick;
            sh_negative <= sh_diff[DistW-1];
            sh_in_cycle <= !sh_diff[DistW-1] && (sh_diff[DistW-1:32] == '0) &&
                (sh_diff[31:0] < sh_list.cycle_ns);
            sh_in_next <= !sh_diff[DistW-1] && (sh_diff[DistW-1:33] == '0) &&
                (sh_diff[32:0] < sh_cycle2);
            sh_in_prev <= sh_diff[DistW-1] && (sh_diff_neg[DistW-1:32] == '0) &&
                (sh_diff_neg[31:0] <= sh_list.cycle_ns);
          end
        end
        ShPick: begin
          sh_state <= ShLoad;
          if (sh_in_cycle) begin
            sh_cycle_start <= sh_anchor;
          end else if (sh_in_next) begin
            sh_cycle_start <= sh_next;
          end else if (sh_in_prev) begin
            sh_cycle_start <= sh_prev;
          end else begin
            sh_state <= ShDivide;
          end
        end
        // Step back from the stepped time to its cycle start
        ShDivide: begin
          if (sh_div_done) begin
            sh_state <= ShEnd;
            sh_chunk <= '0;
            sh_end_borrow <= 1'b0;
            if (!sh_negative) begin
              sh_offset <= sh_div_remainder;
            end else if (sh_div_remainder == '0) begin
              sh_offset <= '0;
            end else begin
              sh_offset <= sh_list.cycle_ns - sh_div_remainder;
            end
          end
        end
        ShEnd: begin
          sh_chunk <= sh_chunk + 3'd1;
          sh_cycle_start[ChunkW*sh_chunk[0]+:ChunkW] <= sh_end_sum[ChunkW-1:0];
          sh_end_borrow <= sh_end_sum[ChunkW];
          if (sh_chunk == 3'(NarrowChunks - 1)) begin
            sh_state <= ShLoad;
          end
        end
        ShLoad: begin
          sh_state <= ShTrack;
        end
        default: begin
        end
      endcase
    end
  end

  assign tracking = (sh_state == ShTrack);
  assign no_list = (sh_state == ShNoList);

`ifndef SYNTHESIS
  divider_working :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sh_state == ShDivide) |-> (sh_div_busy || sh_div_done));
`endif

endmodule
