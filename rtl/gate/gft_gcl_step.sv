// Step placement

module gft_gcl_step
  import gft_pkg::*;
  import gft_gcl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  gft_lin_ns_t    now_lin,
    input  logic           step_pending,
    input  logic           step_apply,
    input  gft_lin_ns_t    step_delta,
    input  logic           swap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the list, the pending flag, the cycle start and hold are read
    input  gft_gcl_track_t main_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           main_fire_swap,
    input  gft_lin_ns_t    first_change,
    input  gft_gcl_list_t  pend_list,
    output logic           shadow_load,
    output gft_gcl_track_t shadow_init,
    output logic           tracking,
    output logic           no_list
);

  // Wide sums of the step placement run one chunk per cycle
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = 64 / ChunkW;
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
  gft_lin_ns_t sh_t0;
  gft_lin_ns_t sh_anchor;
  gft_gcl_list_t sh_list;
  logic sh_pending;
  gft_gcl_ns_t sh_cycle_start;
  logic signed [63:0] sh_diff;
  logic [63:0] sh_diff_neg;
  gft_gcl_ns_t sh_next;
  gft_gcl_ns_t sh_prev;
  logic [31:0] sh_offset;
  logic [2:0] sh_chunk;
  logic [1:0] sh_lag;
  logic [63:0] sh_cycle;
  logic [63:0] sh_cycle2;
  logic [ChunkW:0] sh_diff_sum;
  logic [ChunkW:0] sh_neg_sum;
  logic [ChunkW:0] sh_next_sum;
  logic [ChunkW:0] sh_prev_sum;
  logic [ChunkW:0] sh_below_one_sum;
  logic [ChunkW:0] sh_below_two_sum;
  logic [ChunkW:0] sh_back_sum;
  logic [ChunkW:0] sh_end_sum;
  logic sh_diff_borrow;
  logic sh_neg_borrow;
  logic sh_next_carry;
  logic sh_prev_borrow;
  logic sh_below_one;
  logic sh_below_two;
  logic sh_back_over;
  logic sh_end_borrow;
  logic sh_in_cycle;
  logic sh_in_next;
  logic sh_in_prev;
  logic sh_div_start;
  logic sh_div_busy;
  logic sh_div_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the remainder places the stepped cycle
  logic [63:0] sh_div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] sh_div_remainder;
  gft_lin_ns_t step_target;
  gft_lin_ns_t main_cycle_start;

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

  // Widen the running cycle start, which lies less than a cycle behind the time
  assign main_cycle_start = now_lin - 64'(gft_gcl_ns_t'(now_lin[31:0] - main_state.cycle_end + main_state.list.cycle_ns));

  // Find the start of the cycle that holds the stepped time
  assign step_target = now_lin + step_delta;
  assign sh_in_cycle = !sh_diff[63] && sh_below_one;
  assign sh_in_next = !sh_diff[63] && sh_below_two;
  assign sh_in_prev = sh_diff[63] && !sh_back_over;

  // Add one chunk of each sum, with the compares one chunk behind the
  // distances they read
  assign sh_cycle = 64'(sh_list.cycle_ns);
  assign sh_cycle2 = {sh_cycle[62:0], 1'b0};
  assign sh_lag = 2'(sh_chunk - 3'd1);
  assign sh_diff_sum = {1'b0, sh_t0[ChunkW*sh_chunk[1:0]+:ChunkW]} -
      {1'b0, sh_anchor[ChunkW*sh_chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(sh_diff_borrow);
  assign sh_neg_sum = {1'b0, sh_anchor[ChunkW*sh_chunk[1:0]+:ChunkW]} -
      {1'b0, sh_t0[ChunkW*sh_chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(sh_neg_borrow);
  assign sh_next_sum = {1'b0, sh_anchor[ChunkW*sh_chunk[1:0]+:ChunkW]} +
      {1'b0, sh_cycle[ChunkW*sh_chunk[1:0]+:ChunkW]} + (ChunkW + 1)'(sh_next_carry);
  assign sh_prev_sum = {1'b0, sh_anchor[ChunkW*sh_chunk[1:0]+:ChunkW]} -
      {1'b0, sh_cycle[ChunkW*sh_chunk[1:0]+:ChunkW]} - (ChunkW + 1)'(sh_prev_borrow);
  assign sh_below_one_sum = {1'b0, sh_diff[ChunkW*sh_lag+:ChunkW]} -
      {1'b0, sh_cycle[ChunkW*sh_lag+:ChunkW]} - (ChunkW + 1)'(sh_below_one);
  assign sh_below_two_sum = {1'b0, sh_diff[ChunkW*sh_lag+:ChunkW]} -
      {1'b0, sh_cycle2[ChunkW*sh_lag+:ChunkW]} - (ChunkW + 1)'(sh_below_two);
  assign sh_back_sum = {1'b0, sh_cycle[ChunkW*sh_lag+:ChunkW]} -
      {1'b0, sh_diff_neg[ChunkW*sh_lag+:ChunkW]} - (ChunkW + 1)'(sh_back_over);
  assign sh_end_sum = {1'b0, sh_t0[ChunkW*sh_chunk[0]+:ChunkW]} -
      {1'b0, sh_offset[ChunkW*sh_chunk[0]+:ChunkW]} - (ChunkW + 1)'(sh_end_borrow);
  assign sh_div_start = (sh_state == ShPick) && !shadow_load && !sh_in_next && !sh_in_prev;

  gft_seq_divider #(
      .DividendW(64),
      .DivisorW (32)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (sh_div_start),
      .dividend (sh_diff[63] ? sh_diff_neg : sh_diff),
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
      sh_next <= '0;
      sh_prev <= '0;
      sh_offset <= '0;
      sh_chunk <= '0;
      sh_diff_borrow <= 1'b0;
      sh_neg_borrow <= 1'b0;
      sh_next_carry <= 1'b0;
      sh_prev_borrow <= 1'b0;
      sh_below_one <= 1'b0;
      sh_below_two <= 1'b0;
      sh_back_over <= 1'b0;
      sh_end_borrow <= 1'b0;
    end else if (sh_abort) begin
      sh_state <= ShIdle;
    end else begin
      case (sh_state)
        ShIdle: begin
          if (step_pending && !swap_valid && !main_fire_swap) begin
            sh_t0 <= step_target;
            sh_state <= ShDiff;
            sh_chunk <= '0;
            sh_diff_borrow <= 1'b0;
            sh_neg_borrow <= 1'b0;
            sh_next_carry <= 1'b0;
            sh_prev_borrow <= 1'b0;
            sh_below_one <= 1'b0;
            sh_below_two <= 1'b0;
            sh_back_over <= 1'b0;
            if (main_state.pending && (step_target >= first_change)) begin
              sh_anchor <= first_change;
              sh_list   <= pend_list;
              sh_pending <= 1'b0;
            end else if (main_state.active) begin
              sh_anchor <= main_cycle_start;
              sh_list   <= main_state.list;
              sh_pending <= main_state.pending;
            end else begin
              sh_state <= ShNoList;
            end
          end
        end
        // Work out the distance both ways, the neighbouring cycle starts and
        // the compares with the cycle, one chunk per cycle
        ShDiff: begin
          sh_chunk <= sh_chunk + 3'd1;
          if (sh_chunk < 3'(Chunks)) begin
            sh_diff[ChunkW*sh_chunk[1:0]+:ChunkW] <= sh_diff_sum[ChunkW-1:0];
            sh_diff_neg[ChunkW*sh_chunk[1:0]+:ChunkW] <= sh_neg_sum[ChunkW-1:0];
            if (sh_chunk < 3'(NarrowChunks)) begin
              sh_next[ChunkW*sh_chunk[0]+:ChunkW] <= sh_next_sum[ChunkW-1:0];
              sh_prev[ChunkW*sh_chunk[0]+:ChunkW] <= sh_prev_sum[ChunkW-1:0];
            end
            sh_diff_borrow <= sh_diff_sum[ChunkW];
            sh_neg_borrow <= sh_neg_sum[ChunkW];
            sh_next_carry <= sh_next_sum[ChunkW];
            sh_prev_borrow <= sh_prev_sum[ChunkW];
          end
          if (sh_chunk != 3'd0) begin
            sh_below_one <= sh_below_one_sum[ChunkW];
            sh_below_two <= sh_below_two_sum[ChunkW];
            sh_back_over <= sh_back_sum[ChunkW];
          end
          if (sh_chunk == 3'(Chunks)) begin
            sh_state <= ShPick;
          end
        end
        ShPick: begin
          sh_state <= ShLoad;
          if (sh_in_cycle) begin
            sh_cycle_start <= sh_anchor[31:0];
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
            if (!sh_diff[63]) begin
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
