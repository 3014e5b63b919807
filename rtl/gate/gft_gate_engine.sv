// Gate control engine

module gft_gate_engine
  import gft_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned NumGates = 8,
    parameter int unsigned Depth = CFG.gcl_depth,
    parameter type now_t = gft_now_t,
    parameter type step_t = gft_step_t,
    parameter type gcl_write_t = gft_gcl_write_t,
    parameter type gcl_entry_t = gft_gcl_entry_t,
    parameter type swap_t = gft_swap_t,
    parameter type status_t = gft_commit_status_t,
    parameter type gate_t = gft_gate_status_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tick and the high half of the linear time are not used here
    input  now_t                     now,
    /* verilator lint_on UNUSEDSIGNAL */
    input  step_t                    step,
    output logic                     step_ready,
    input  logic                     gcl_wr_valid,
    output logic                     gcl_wr_ready,
    input  gcl_write_t               gcl_wr,
    input  logic                     gcl_rd_valid,
    input  logic       [GclIdxW-1:0] gcl_rd_idx,
    output logic                     gcl_rd_rsp_valid,
    output gcl_entry_t               gcl_rd_entry,
    input  logic                     swap_valid,
    input  swap_t                    swap,
    output status_t                  status,
    output gate_t                    gate
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned RowW = 2 + NumGates + 32;
  // The readiness passes a register at the top and the time base's state,
  // and the apply the register at the engine's input, so an apply arrives
  // three cycles after the shadow was found ready. Neither the shadow nor
  // the list may move in the two cycles before it, so the swap guard of
  // 40 ns grows by that lead.
  localparam logic [31:0] StepLeadNs = 32'd26;
  localparam logic [31:0] SwapGuardNs = 32'd40 + StepLeadNs;
  // The entry after the shadow's next one may still be on its way when the
  // step applies, as long as the main tracker can read it again before the
  // next one ends: the lead, the apply cycle, a read of four cycles and one
  // cycle for an entry shorter than a cycle, with room to spare
  localparam logic [31:0] AfterNextNs = 32'd128;

  typedef enum logic [2:0] {
    OwnMain,
    OwnShadow,
    OwnFirst,
    OwnAdmin,
    OwnWalk
  } owner_e;

  // RAM port
  logic ram_req;
  logic ram_we;
  logic [IdxW:0] ram_addr;
  logic [RowW-1:0] ram_wdata;
  logic [RowW-1:0] ram_rdata;
  logic [RowW-1:0] row_q;
  gft_gcl_row_t row;
  logic s1_valid;
  owner_e s1_owner;
  gft_gcl_epoch_t s1_epoch;
  logic s2_valid;
  owner_e s2_owner;
  gft_gcl_epoch_t s2_epoch;

  // Requests
  /* verilator lint_off UNUSEDSIGNAL */
  // Indices have the package width and the RAM takes the low bits
  logic [GclIdxW-1:0] main_idx;
  logic [GclIdxW-1:0] shadow_idx;
  logic [GclIdxW-1:0] admin_rd_idx;
  logic [GclIdxW-1:0] walk_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic main_req;
  logic main_bank;
  gft_gcl_epoch_t main_epoch;
  logic shadow_req;
  logic shadow_bank;
  gft_gcl_epoch_t shadow_epoch;
  logic first_req;
  logic admin_rd_pending;
  logic walk_req;
  logic walk_bank;
  gft_gcl_epoch_t walk_epoch;
  logic grant_main;
  logic grant_shadow;
  logic grant_first;
  logic grant_write;
  logic grant_read;
  logic grant_walk;
  logic ram_free;
  logic [2:0] admin_wait;
  logic admin_turn;

  // Trackers
  gft_gcl_track_t main_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of these tracker states are read here
  gft_gcl_track_t main_next;
  gft_gcl_track_t shadow_state;
  logic shadow_blocked;
  logic [MaxGates-1:0] shadow_gates;
  logic [MaxGates-1:0] shadow_skipped;
  logic shadow_hold;
  logic shadow_fire_both;
  /* verilator lint_on UNUSEDSIGNAL */
  gft_gcl_track_t shadow_next;
  gft_gcl_track_t shadow_init;
  /* verilator lint_off UNUSEDSIGNAL */
  // The change time is kept whole from the swap
  gft_gcl_pend_t pend_in;
  /* verilator lint_on UNUSEDSIGNAL */
  gft_gcl_pend_t pend;
  gft_gcl_first_t first;
  logic main_load;
  logic main_blocked;
  logic main_fire_entry;
  logic main_fire_swap;
  logic main_fire_both;
  logic [MaxGates-1:0] main_gates;
  logic [MaxGates-1:0] main_skipped;
  logic main_hold;
  logic shadow_load;
  logic shadow_fire_entry;
  logic shadow_fire_swap;
  gft_gcl_ns_t shadow_time;
  logic admin_bank;

  // Entry 0 of the pending list
  logic first_need;
  gft_gcl_epoch_t first_epoch;
  logic first_requested;
  gft_ptp_time_t first_change;
  gft_gcl_ns_t first_change_lin;
  gft_gcl_ns_t first_change_end;
  gft_ptp_time_t stepped_change;
  logic stepped_valid;
  logic [31:0] first_cycle;
  logic [GclLenW-1:0] first_len;
  logic first_bank;
  gft_gcl_ns_t first_hold_from;
  logic first_row_valid;
  logic first_row_wrap;
  gft_gcl_ns_t first_end;
  logic [MaxGates-1:0] first_row_gates;
  gft_gate_op_e first_row_op;

  // Step placement
  logic step_tracking;
  logic step_no_list;
  logic swap_soon;
  logic main_near;
  logic swap_near;
  logic shadow_near;

  // List clear after reset
  logic clearing;
  logic clear_grant;
  logic [IdxW:0] clear_addr;

  // Status
  logic swapped_q;
  gft_ptp_time_t swap_time_q;
  logic swap_now;
  logic step_swap;
  logic step_swap_q;
  gft_gcl_ns_t shadow_event;
  logic event_is_change;
  logic quiet_change;
  logic quiet_start;
  logic shadow_quiet;
  logic shadow_after_far;
  logic [2:0] ready_age;
  logic swap_next;

  // Arbitrate the one RAM port, trackers first
  assign grant_main = main_req;
  assign grant_shadow = !grant_main && shadow_req;
  assign grant_first = !grant_main && !shadow_req && first_req;
  // The walker goes ahead of the admin port, so that software writing its
  // next list cannot hold the look-ahead back. An admin access that has
  // waited seven cycles for the walker goes first.
  assign ram_free = !clearing && !main_req && !shadow_req && !first_req;
  assign admin_turn = (admin_wait == 3'd7);
  assign gcl_wr_ready = ram_free && (!walk_req || admin_turn);
  assign grant_write = gcl_wr_ready && gcl_wr_valid;
  assign grant_read = gcl_wr_ready && !gcl_wr_valid && admin_rd_pending;
  assign grant_walk = ram_free && walk_req && !grant_write && !grant_read;

  // Count the cycles an admin access waits for the walker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_wait <= '0;
    end else if (grant_write || grant_read || !(gcl_wr_valid || admin_rd_pending)) begin
      admin_wait <= '0;
    end else if (grant_walk) begin
      admin_wait <= admin_wait + 1'b1;
    end
  end

  assign admin_bank = !main_state.list.bank;

  always_comb begin
    ram_req  = 1'b1;
    ram_we   = 1'b0;
    ram_addr = '0;
    if (grant_main) begin
      ram_addr = {main_bank, main_idx[IdxW-1:0]};
    end else if (grant_shadow) begin
      ram_addr = {shadow_bank, shadow_idx[IdxW-1:0]};
    end else if (grant_first) begin
      ram_addr = {first_bank, IdxW'(0)};
    end else if (grant_write) begin
      ram_we   = 1'b1;
      ram_addr = {admin_bank, gcl_wr.idx[IdxW-1:0]};
    end else if (grant_read) begin
      ram_addr = {admin_bank, admin_rd_idx[IdxW-1:0]};
    end else if (grant_walk) begin
      ram_addr = {walk_bank, walk_idx[IdxW-1:0]};
    end else if (clearing) begin
      ram_we   = 1'b1;
      ram_addr = clear_addr;
    end else begin
      ram_req = 1'b0;
    end
  end

  assign ram_wdata = clearing ? '0 :
      {gcl_wr.entry.op, gcl_wr.entry.gates[NumGates-1:0], gcl_wr.entry.interval_ns};

  // Clear both banks after reset, one row per cycle
  // The RAM holds no reset, and an entry never written must read as zero.
  // Until the last row is clear gcl_wr_ready stays low, which also holds
  // admin reads and, in the registers, commits.
  assign clear_grant = clearing && !main_req && !shadow_req && !first_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clear_grant) begin
      clear_addr <= clear_addr + 1'b1;
      if (32'(clear_addr) == 2 * Depth - 1) begin
        clearing <= 1'b0;
      end
    end
  end

  gft_ram_1p #(
      .Depth(2 * Depth),
      .Width(RowW)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Tag each read and register its row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_owner <= OwnMain;
      s1_epoch <= '0;
      s2_valid <= 1'b0;
      s2_owner <= OwnMain;
      s2_epoch <= '0;
    end else begin
      s1_valid <= ram_req && !ram_we;
      s1_epoch <= grant_main ? main_epoch : grant_shadow ? shadow_epoch :
          grant_first ? first_epoch : walk_epoch;
      if (grant_main) s1_owner <= OwnMain;
      else if (grant_shadow) s1_owner <= OwnShadow;
      else if (grant_first) s1_owner <= OwnFirst;
      else if (grant_read) s1_owner <= OwnAdmin;
      else s1_owner <= OwnWalk;
      s2_valid <= s1_valid;
      s2_owner <= s1_owner;
      s2_epoch <= s1_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      row_q <= ram_rdata;
    end
  end

  assign row.op = gft_gate_op_e'(row_q[RowW-1-:2]);
  assign row.gates = MaxGates'(row_q[32+:NumGates]);
  assign row.interval_ns = row_q[31:0];

  // Admin reads for the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_rd_pending <= 1'b0;
      admin_rd_idx <= '0;
    end else if (gcl_rd_valid) begin
      admin_rd_pending <= 1'b1;
      admin_rd_idx <= gcl_rd_idx;
    end else if (grant_read) begin
      admin_rd_pending <= 1'b0;
    end
  end

  assign gcl_rd_rsp_valid = s2_valid && (s2_owner == OwnAdmin);
  assign gcl_rd_entry.op = row.op;
  assign gcl_rd_entry.gates = row.gates;
  assign gcl_rd_entry.interval_ns = row.interval_ns;

  // Describe a newly committed list, which lives in the admin bank
  always_comb begin
    pend_in.change = swap.change_lin;
    pend_in.change_end = swap.change_lin + swap.cycle_ns;
    pend_in.hold_from = swap.change_lin - swap.ext_ns;
    pend_in.list.bank = !(main_load ? shadow_next.list.bank :
        main_fire_swap ? pend.list.bank : main_state.list.bank);
    pend_in.list.len = GclLenW'(swap.len);
    pend_in.list.cycle_ns = swap.cycle_ns;
  end

  // Hold the pending swap once for every cursor
  assign pend.change = first_change_lin;
  assign pend.change_end = first_change_end;
  assign pend.hold_from = first_hold_from;
  assign pend.list.bank = first_bank;
  assign pend.list.len = first_len;
  assign pend.list.cycle_ns = first_cycle;

  // Fetch entry 0 of the pending list
  assign first_req = first_need && !first_requested;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= '0;
      first_need <= 1'b0;
      first_epoch <= '0;
      first_requested <= 1'b0;
      first_change <= '0;
      first_change_lin <= '0;
      first_change_end <= '0;
      first_cycle <= '0;
      first_len <= '0;
      first_bank <= 1'b0;
      first_hold_from <= '0;
      first_row_valid <= 1'b0;
      first_row_wrap <= 1'b0;
      first_end <= '0;
      first_row_gates <= '0;
      first_row_op <= GateSet;
    end else if (swap_valid) begin
      first.ready <= 1'b0;
      first_row_valid <= 1'b0;
      first_need <= 1'b1;
      first_epoch <= first_epoch + 1'b1;
      first_requested <= 1'b0;
      first_change <= swap.change;
      first_change_lin <= swap.change_lin;
      first_change_end <= pend_in.change_end;
      first_cycle <= pend_in.list.cycle_ns;
      first_len <= pend_in.list.len;
      first_bank <= pend_in.list.bank;
      first_hold_from <= pend_in.hold_from;
    end else begin
      if (grant_first) begin
        first_requested <= 1'b1;
      end
      first_row_valid <= 1'b0;
      if (s2_valid && (s2_owner == OwnFirst) && (s2_epoch == first_epoch) && first_need) begin
        first_need <= 1'b0;
        first_row_valid <= 1'b1;
        first_row_gates <= row.gates;
        first_row_op <= row.op;
        first_row_wrap <= (first_len == GclLenW'(1)) || (row.interval_ns >= first_cycle);
        first_end <= first_change_lin + row.interval_ns;
      end
      if (first_row_valid) begin
        first.ready <= 1'b1;
        first.gates <= first_row_gates;
        first.op <= first_row_op;
        first.wrap <= first_row_wrap;
        first.end_ns <= first_row_wrap ? first_change_end : first_end;
      end
    end
  end

  assign swap_near = gcl_ptp_near(swap.change, now.ptp);

  // Flag a pending change time within 2^30 ns of each timeline
  // Only these compares of the PTP time see a change time far ahead, so the
  // trackers and scanners hold 32-bit times. The flag follows an arriving
  // swap in the cycle its pending list is taken. The stepped timeline
  // compares the change time less the step's split, registered first. It
  // lags a new swap or split by a cycle, so the step placement waits for
  // stepped_valid, and the shadow reads the flag only after that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_near <= 1'b0;
      shadow_near <= 1'b0;
      stepped_change <= '0;
      stepped_valid <= 1'b0;
    end else begin
      main_near <= swap_valid ? swap_near : gcl_ptp_near(first_change, now.ptp);
      stepped_change <= gcl_ptp_back(first_change, step.split_sec, step.split_ns);
      stepped_valid <= step.split && !swap_valid;
      shadow_near <= gcl_ptp_near(stepped_change, now.ptp);
    end
  end

  // Run the operational list
  assign main_load = step.apply && step_tracking;

  gft_gcl_tracker #(
      .CFG  (CFG),
      .Depth(Depth)
  ) u_main (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_ns     (now.lin[31:0]),
      .load        (main_load),
      .load_state  (shadow_next),
      .pend_load   (swap_valid),
      .pend        (pend),
      .pend_near   (main_near),
      .first       (first),
      .rd_req      (main_req),
      .rd_bank     (main_bank),
      .rd_idx      (main_idx),
      .rd_epoch    (main_epoch),
      .rd_grant    (grant_main),
      .rd_valid    (s2_valid && (s2_owner == OwnMain)),
      .rd_tag_epoch(s2_epoch),
      .rd_row      (row),
      .state       (main_state),
      .state_next  (main_next),
      .blocked     (main_blocked),
      .fire_entry  (main_fire_entry),
      .fire_swap   (main_fire_swap),
      .fire_both   (main_fire_both),
      .gates_now   (main_gates),
      .gates_skipped(main_skipped),
      .hold_now    (main_hold)
  );

  // Place the list on the stepped timeline while a step is pending
  gft_gcl_step u_step (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_lin       (now.lin[31:0]),
      .now_ptp       (now.ptp),
      .step_pending  (step.pending),
      .step_apply    (step.apply),
      .step_delta    (step.delta_ns[31:0]),
      .step_split_sec(step.split_sec),
      .step_split_ns (step.split_ns),
      .stepped_valid (stepped_valid),
      .stepped_change(stepped_change),
      .swap_valid    (swap_valid),
      .main_state    (main_state),
      .main_fire_swap(main_fire_swap),
      .first_change  (first_change_lin),
      .pend_list     (pend.list),
      .shadow_load   (shadow_load),
      .shadow_init   (shadow_init),
      .tracking      (step_tracking),
      .no_list       (step_no_list)
  );

  // Follow the same list on the stepped timeline from there
  assign shadow_time = now.lin[31:0] + step.delta_ns[31:0];

  gft_gcl_tracker #(
      .CFG  (CFG),
      .Depth(Depth)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_ns     (shadow_time),
      .load        (shadow_load),
      .load_state  (shadow_init),
      .pend_load   (1'b0),
      .pend        (pend),
      .pend_near   (shadow_near),
      .first       (first),
      .rd_req      (shadow_req),
      .rd_bank     (shadow_bank),
      .rd_idx      (shadow_idx),
      .rd_epoch    (shadow_epoch),
      .rd_grant    (grant_shadow),
      .rd_valid    (s2_valid && (s2_owner == OwnShadow)),
      .rd_tag_epoch(s2_epoch),
      .rd_row      (row),
      .state       (shadow_state),
      .state_next  (shadow_next),
      .blocked     (shadow_blocked),
      .fire_entry  (shadow_fire_entry),
      .fire_swap   (shadow_fire_swap),
      .fire_both   (shadow_fire_both),
      .gates_now   (shadow_gates),
      .gates_skipped(shadow_skipped),
      .hold_now    (shadow_hold)
  );

  // Hold the step off just before a swap, so that a swap never falls in the
  // cycle the step applies. The low 32 bits suffice once the change time is
  // near, and a change time further ahead would otherwise hold a step back
  // whenever its low 32 bits lie behind those of the time.
  assign swap_soon = main_state.pending && main_near &&
      (signed'(pend.change - now.lin[31:0]) < signed'(SwapGuardNs));

  // Report ready only while the shadow's next event is beyond the lead. The
  // time is compared with both candidate events at once, and the result is
  // chosen after, so that the choice of the event stays off the sum.
  assign quiet_change = gcl_before_sum32(shadow_time, pend.change, -StepLeadNs);
  assign quiet_start = gcl_before_sum32(shadow_time, shadow_state.nxt_start, -StepLeadNs);
  assign shadow_quiet = event_is_change ? quiet_change : quiet_start;

  // Let the entry after the next one be read again after the apply
  assign shadow_after_far = gcl_before_sum32(shadow_time, shadow_state.nxt_end, -AfterNextNs);

  assign step_ready = step.pending && !swap_soon && ((step_tracking && !shadow_load &&
      shadow_state.cur_valid && shadow_state.nxt_ready &&
      (shadow_state.aft_ready || shadow_after_far) && !shadow_fire_entry && !shadow_fire_swap &&
      shadow_quiet) || step_no_list);

  // Guard band bounds
  logic [MaxGates-1:0] gates_before;

  // The event is taken from the shadow's registered state. A shadow entry
  // that fires in the step's own cycle leaves it in the past, which only
  // holds the bounds back until the restarted walker lifts them.
  assign event_is_change = shadow_state.pending && shadow_near &&
      gcl_before32(pend.change, shadow_state.nxt_start);
  assign shadow_event = event_is_change ? pend.change : shadow_state.nxt_start;
  // A class that closes and reopens within one clock cycle counts as reopened
  assign gates_before = ((main_state.active && main_state.cur_valid) ? main_state.cur_gates : '1) &
      main_skipped;

  gft_gcl_guard #(
      .CFG     (CFG),
      .NumGates(NumGates),
      .Depth   (Depth)
  ) u_guard (
      .clk             (clk),
      .rst_n           (rst_n),
      .now_ns          (now.lin[31:0]),
      .pend            (pend),
      .pend_near       (main_near),
      .main            (main_state),
      .main_blocked    (main_blocked),
      .fire            ((main_fire_entry || main_fire_swap) && !main_load),
      .gates_before    (gates_before),
      .gates_after     (main_gates),
      .next_sel        ({main_fire_swap, main_fire_both, main_fire_entry && !main_fire_both}),
      .next_start      ('{main_state.nxt_end, main_state.aft_end, first.end_ns}),
      .next_pending    (swap_valid ? swap_near : (main_state.pending && !main_fire_swap && main_near)),
      .next_change     (swap_valid ? swap.change_lin : pend.change),
      .swap_arrive     (swap_valid),
      .swap_near       (swap_near),
      .swap_change     (swap.change_lin),
      .step_apply      (step.apply),
      .apply           (main_load),
      .apply_gates     (shadow_next.cur_valid ? shadow_next.cur_gates : '1),
      .apply_event     (shadow_event),
      .walk_req        (walk_req),
      .walk_bank       (walk_bank),
      .walk_idx        (walk_idx),
      .walk_epoch      (walk_epoch),
      .walk_grant      (grant_walk),
      .walk_valid      (s2_valid && (s2_owner == OwnWalk)),
      .walk_tag_epoch  (s2_epoch),
      .rd_row          (row),
      .open_until      (gate.open_until)
  );

  // Report the swap in the cycle the gates show it
  // A swap at its change time shows on the gates at once, so its status is
  // taken from the compare. A swap carried by a step shows on both one cycle
  // later, when the tracker takes the loaded position and the time has
  // moved, so its time is taken in that cycle too.
  assign swap_now = main_fire_swap && !main_load;
  assign step_swap = main_load && shadow_next.active &&
      (!main_state.active || (shadow_next.list.bank != main_state.list.bank));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_swap_q <= 1'b0;
      swapped_q   <= 1'b0;
      swap_time_q <= '0;
    end else begin
      step_swap_q <= step_swap;
      if (swap_valid) begin
        swapped_q <= 1'b0;
      end else if (swap_now || step_swap_q) begin
        swapped_q   <= 1'b1;
        swap_time_q <= now.ptp;
      end
    end
  end

  assign status.pending = main_state.pending && !swap_now;
  assign status.swapped = swapped_q || swap_now || step_swap_q;
  assign status.swap_time = (swap_now || step_swap_q) ? now.ptp : swap_time_q;

  assign gate.open = MaxGates'(main_gates[NumGates-1:0]);
  assign gate.hold = main_hold;

  // Show the next change of the list for the readers' read-ahead. The
  // pending swap comes first when there is no list yet or it holds the next
  // entry back.
  assign swap_next = main_state.pending && main_near && first.ready &&
      (!main_state.active || main_blocked);
  assign gate.next_valid = swap_next ||
      (main_state.active && main_state.nxt_ready && !main_blocked);
  assign gate.next_open = swap_next ? MaxGates'(first.gates[NumGates-1:0]) :
      MaxGates'(main_state.nxt_gates[NumGates-1:0]);
  assign gate.next_ns = swap_next ? pend.change : main_state.nxt_start;

`ifndef SYNTHESIS
  write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gcl_wr_valid && !gcl_wr_ready) |=> gcl_wr_valid && $stable(
      gcl_wr
  ))
  else $error("gft_gate_engine: admin write dropped or changed while stalled");

  write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_wr_valid |-> (32'(gcl_wr.idx) < Depth));

  read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_rd_valid |-> (32'(gcl_rd_idx) < Depth));

  swap_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_valid |-> (swap.len != '0) && (32'(swap.len) <= Depth) && (swap.cycle_ns != '0))
  else $error("gft_gate_engine: swap with length %0d or cycle %0d", swap.len, swap.cycle_ns);

  // Count the cycles since the engine last reported ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_age <= '1;
    else if (step_ready) ready_age <= '0;
    else if (ready_age != '1) ready_age <= ready_age + 1'b1;
  end

  apply_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) step.apply |-> ready_age < 3'd4)
  else $error("gft_gate_engine: step applied %0d cycles after the shadow was ready", ready_age);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_main, grant_shadow, grant_first, grant_write, grant_read, grant_walk}
  ));


  main_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) main_state.active |-> main_state.cur_valid);

  no_list_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
      clearing |-> !swap_valid && !main_req && !shadow_req && !first_req)
  else $error("gft_gate_engine: list in use before both banks were cleared");
`endif

endmodule
