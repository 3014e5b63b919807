// Gate engine proof harness

module gft_gate_engine_formal
  import gft_pkg::*;
  import gft_formal_pkg::*;
  import gft_gcl_pkg::*;
#(
    parameter  gft_cfg_t    CFG      = FormalGateCfg,
    parameter  int unsigned NumGates = 8,
    localparam int unsigned Depth    = CFG.gcl_depth,
    localparam int unsigned IdxW     = $clog2(Depth),
    localparam int unsigned LenW     = IdxW + 1
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic [        47:0] time_start,
    input logic                rate_pick,
    input logic                write_go,
    input logic [    IdxW-1:0] write_idx,
    input logic [NumGates-1:0] write_gates,
    input logic [         1:0] write_op,
    input logic [        31:0] write_interval,
    input logic                commit_go,
    input logic [    LenW-1:0] commit_len,
    input logic [        31:0] commit_cycle,
    input logic [        31:0] commit_ext,
    input logic [        31:0] commit_lead
);

  localparam int unsigned MinIntervalNs = 100;
  localparam int unsigned MaxCycleNs = 1 << 29;
  localparam logic [MaxGates-1:0] AllOpen = MaxGates'({NumGates{1'b1}});

  // Time base without steps: 12 or 13 ns a cycle
  gft_lin_ns_t lin;
  gft_now_t now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lin <= 64'(time_start);
    end else begin
      lin <= lin + 64'd12 + 64'(rate_pick);
    end
  end

  always_comb begin
    now = '0;
    now.lin = lin;
    now.ptp.ns = lin[29:0];
  end

  // Unit under proof
  logic step_ready;
  logic gcl_wr_valid;
  logic gcl_wr_ready;
  gft_gcl_write_t gcl_wr;
  logic gcl_rd_rsp_valid;
  gft_gcl_entry_t gcl_rd_entry;
  logic swap_valid;
  gft_swap_t swap;
  gft_commit_status_t status;
  gft_gate_status_t gate;

  gft_gate_engine #(
      .CFG     (CFG),
      .NumGates(NumGates)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .step            ('0),
      .step_ready      (step_ready),
      .gcl_wr_valid    (gcl_wr_valid),
      .gcl_wr_ready    (gcl_wr_ready),
      .gcl_wr          (gcl_wr),
      .gcl_rd_valid    (1'b0),
      .gcl_rd_idx      ('0),
      .gcl_rd_rsp_valid(gcl_rd_rsp_valid),
      .gcl_rd_entry    (gcl_rd_entry),
      .swap_valid      (swap_valid),
      .swap            (swap),
      .status          (status),
      .gate            (gate)
  );

  // ---------------------------------------------------------------------
  // Register block: one admin write or one commit at a time, and neither
  // while a commit is pending

  logic write_start;
  logic admin_written;
  logic write_fire;
  logic [LenW-1:0] len_pick;

  assign write_start = write_go && !gcl_wr_valid && !status.pending && !commit_go;
  assign write_fire  = gcl_wr_valid && gcl_wr_ready;
  assign swap_valid  = commit_go && !gcl_wr_valid && !status.pending && admin_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_wr_valid <= 1'b0;
      gcl_wr <= '0;
    end else begin
      if (write_fire) gcl_wr_valid <= 1'b0;
      if (write_start) begin
        gcl_wr_valid <= 1'b1;
        gcl_wr.idx <= GclIdxW'(write_idx);
        gcl_wr.entry.op <= (write_op == 2'd3) ? GateSet : gft_gate_op_e'(write_op);
        gcl_wr.entry.gates <= MaxGates'(write_gates);
        gcl_wr.entry.interval_ns <= (write_interval < MinIntervalNs) ? MinIntervalNs :
            write_interval;
      end
    end
  end

  // Lengths run from 1 to the depth and cycles from the shortest interval to
  // the longest supported cycle
  assign len_pick = ((commit_len == '0) || (32'(commit_len) > Depth)) ? LenW'(1) : commit_len;

  always_comb begin
    swap = '0;
    // The seconds stay 0, so a lead of 2^30 ns or more is put 3 s ahead,
    // where the engine judges it far, as the time base would
    swap.change.sec = (commit_lead[31:30] != 2'd0) ? 48'd3 : 48'd0;
    swap.change.ns = lin[29:0] + commit_lead[29:0];
    swap.change_lin = lin[31:0] + commit_lead;
    swap.cycle_ns = (commit_cycle < MinIntervalNs) ? MinIntervalNs :
        (commit_cycle > MaxCycleNs) ? MaxCycleNs : commit_cycle;
    swap.ext_ns = commit_ext;
    swap.len = (GclIdxW + 1)'(len_pick);
  end

  // ---------------------------------------------------------------------
  // Ghost copy of both banks and of which one is operational

  logic [1:0][Depth-1:0][NumGates-1:0] ghost_bank;
  logic [1:0][Depth-1:0] ghost_written;
  logic ghost_oper;
  logic ghost_active;
  logic [LenW-1:0] ghost_oper_len;
  logic ghost_pending;
  logic [LenW-1:0] ghost_pend_len;

  // The unit reports the swap once its status leaves pending
  logic swap_seen;
  logic list_active;
  logic list_bank;
  logic [LenW-1:0] list_len;

  assign swap_seen = ghost_pending && !status.pending;
  assign list_active = ghost_active || swap_seen;
  assign list_bank = swap_seen ? !ghost_oper : ghost_oper;
  assign list_len = swap_seen ? ghost_pend_len : ghost_oper_len;

  // Commit only a list whose every entry has been written
  always_comb begin
    admin_written = 1'b1;
    for (int unsigned i = 0; i < Depth; i++) begin
      if ((i < 32'(len_pick)) && !ghost_written[!list_bank][i]) admin_written = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_bank <= '0;
      ghost_written <= '0;
      ghost_oper <= 1'b0;
      ghost_active <= 1'b0;
      ghost_oper_len <= '0;
      ghost_pending <= 1'b0;
      ghost_pend_len <= '0;
    end else begin
      if (write_fire) begin
        ghost_bank[!list_bank][gcl_wr.idx[IdxW-1:0]] <= gcl_wr.entry.gates[NumGates-1:0];
        ghost_written[!list_bank][gcl_wr.idx[IdxW-1:0]] <= 1'b1;
      end
      if (swap_seen) begin
        ghost_pending  <= 1'b0;
        ghost_oper     <= !ghost_oper;
        ghost_active   <= 1'b1;
        ghost_oper_len <= ghost_pend_len;
      end
      if (swap_valid) begin
        ghost_pending  <= 1'b1;
        ghost_pend_len <= len_pick;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Properties in the form the proof reads

  logic gates_from_list;
  logic gates_from_new;
  logic gates_same_cycle;
  logic status_together;
  logic oper_untouched;
  logic pending_q;
  logic swapped_q;

  // Gates are one entry of a list, or all open before any list
  function automatic logic in_list(logic [MaxGates-1:0] open, logic active, logic bank,
                                   logic [LenW-1:0] len);
    logic found;
    found = !active && (open == AllOpen);
    for (int unsigned i = 0; i < Depth; i++) begin
      if (active && (i < 32'(len)) && (open == MaxGates'(ghost_bank[bank][i]))) found = 1'b1;
    end
    return found;
  endfunction

  // The status reports a swap in the cycle its gates show it, so the gates
  // of each cycle belong to the list that the status of that cycle names
  assign gates_from_list  = in_list(gate.open, list_active, list_bank, list_len);
  assign gates_same_cycle = gates_from_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      swapped_q <= 1'b0;
    end else begin
      pending_q <= status.pending;
      swapped_q <= status.swapped;
    end
  end

  // The swap cycle shows entry 0 of the new list
  assign gates_from_new = !swap_seen || (gate.open == MaxGates'(ghost_bank[list_bank][0]));

  // Pending clears in exactly the cycle that swapped sets
  assign status_together = ((pending_q && !status.pending) == (!swapped_q && status.swapped))
      && !(status.pending && status.swapped);

  // An admin write never lands in the bank that is running or about to run,
  // and the clear after reset only writes while no entry has been written
  logic admin_we;

  assign admin_we = u_dut.ram_we && !u_dut.clearing;
  assign oper_untouched = !(admin_we && (u_dut.ram_addr[IdxW] == list_bank)) &&
      !(admin_we && ghost_pending) &&
      !(u_dut.clearing && (ghost_active || ghost_pending || (ghost_written != '0)));


  // ---------------------------------------------------------------------
  // Invariants that make the properties inductive

  localparam logic [2:0] OwnMain = 3'd0;
  localparam logic [2:0] OwnFirst = 3'd2;
  localparam int unsigned RowW = 2 + NumGates + 32;

  logic [IdxW:0] s1_addr;
  logic [IdxW:0] s2_addr;
  logic inv_ram;
  logic inv_reads;
  logic inv_main;
  logic inv_first;
  logic inv_status;
  logic [RowW-1:0] ram_row[2*Depth];

  // Track the address of every read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_addr <= '0;
      s2_addr <= '0;
    end else begin
      s1_addr <= u_dut.ram_addr;
      s2_addr <= s1_addr;
    end
  end

  function automatic logic [NumGates-1:0] row_gates(logic [RowW-1:0] row);
    return row[32+:NumGates];
  endfunction

  function automatic logic [NumGates-1:0] ghost_at(logic [IdxW:0] addr);
    return ghost_bank[addr[IdxW]][addr[IdxW-1:0]];
  endfunction

  function automatic logic trails(gft_gcl_epoch_t tag, gft_gcl_epoch_t epoch);
    return (tag == epoch) || (tag == epoch - 1'b1);
  endfunction

  function automatic logic written_at(logic [IdxW:0] addr);
    return ghost_written[addr[IdxW]][addr[IdxW-1:0]];
  endfunction

  // Written entries of both banks hold what was written
  always_comb begin
    inv_ram = 1'b1;
    for (int unsigned a = 0; a < 2 * Depth; a++) begin
      ram_row[a] = u_dut.u_ram.g_flops.mem[a];
      if (written_at((IdxW + 1)'(a)) && (row_gates(ram_row[a]) != ghost_at((IdxW + 1)'(a)))) begin
        inv_ram = 1'b0;
      end
    end
  end

  // A read that the main tracker or the entry 0 fetch will take carries
  // the entry it asked for
  always_comb begin
    logic [IdxW:0] main_addr;
    logic [IdxW:0] first_addr;
    logic main_s1;
    logic main_s2;
    logic first_s1;
    logic first_s2;
    main_addr = {u_dut.main_state.list.bank, u_dut.u_main.fetch_idx[IdxW-1:0]};
    first_addr = {u_dut.first_bank, IdxW'(0)};
    inv_reads = 1'b1;

    // One read at a time, and only while the requester waits for it
    main_s1 = u_dut.s1_valid && (u_dut.s1_owner == OwnMain) && (u_dut.s1_epoch == u_dut.u_main.epoch);
    main_s2 = u_dut.s2_valid && (u_dut.s2_owner == OwnMain) && (u_dut.s2_epoch == u_dut.u_main.epoch);
    first_s1 = u_dut.s1_valid && (u_dut.s1_owner == OwnFirst) && (u_dut.s1_epoch == u_dut.first_epoch);
    first_s2 = u_dut.s2_valid && (u_dut.s2_owner == OwnFirst) && (u_dut.s2_epoch == u_dut.first_epoch);
    if ((main_s1 && main_s2) || (u_dut.u_main.requested != (main_s1 || main_s2))) inv_reads = 1'b0;

    // The fetch kept at the issue still describes the slot the row fills
    if (u_dut.u_main.requested && u_dut.main_state.nxt_ready && u_dut.main_state.aft_ready) begin
      inv_reads = 1'b0;
    end
    if (u_dut.u_main.requested && ((u_dut.u_main.fetch_start_q != u_dut.u_main.fetch_start)
        || (u_dut.u_main.fetch_limit_q != u_dut.u_main.fetch_limit)
        || (u_dut.u_main.fetch_last_q != u_dut.u_main.last))) begin
      inv_reads = 1'b0;
    end
    // A truncated entry ends at the limit it was fetched against
    if (u_dut.main_state.nxt_ready && u_dut.main_state.nxt_trunc
        && (u_dut.main_state.nxt_end != u_dut.u_main.nxt_limit)) begin
      inv_reads = 1'b0;
    end
    if (u_dut.main_state.aft_ready && u_dut.main_state.aft_trunc
        && (u_dut.main_state.aft_end != u_dut.u_main.aft_limit)) begin
      inv_reads = 1'b0;
    end
    if (main_s2 && (u_dut.u_main.fetch_room_q
        != (u_dut.u_main.fetch_limit_q - u_dut.u_main.fetch_start_q))) begin
      inv_reads = 1'b0;
    end
    if ((first_s1 && first_s2) || (u_dut.first_need
        && (u_dut.first_requested != (first_s1 || first_s2)))) begin
      inv_reads = 1'b0;
    end

    // Tags trail the tracker's epoch by at most one
    if (u_dut.s1_valid && (u_dut.s1_owner == OwnMain) && !trails(
            u_dut.s1_epoch, u_dut.u_main.epoch
        )) begin
      inv_reads = 1'b0;
    end
    if (u_dut.s2_valid && (u_dut.s2_owner == OwnMain) && !trails(
            u_dut.s2_epoch, u_dut.u_main.epoch
        )) begin
      inv_reads = 1'b0;
    end
    if (u_dut.s1_valid && (u_dut.s1_owner == OwnFirst) && !trails(
            u_dut.s1_epoch, u_dut.first_epoch
        )) begin
      inv_reads = 1'b0;
    end
    if (u_dut.s2_valid && (u_dut.s2_owner == OwnFirst) && !trails(
            u_dut.s2_epoch, u_dut.first_epoch
        )) begin
      inv_reads = 1'b0;
    end
    if (u_dut.s1_valid && (u_dut.s1_owner == OwnMain) && (u_dut.s1_epoch == u_dut.u_main.epoch)) begin
      if ((s1_addr != main_addr) || !written_at(
              s1_addr
          ) || (u_dut.main_state.nxt_ready && u_dut.main_state.aft_ready)
          || !u_dut.main_state.active || (row_gates(
              u_dut.ram_rdata
          ) != ghost_at(
              s1_addr
          ))) begin
        inv_reads = 1'b0;
      end
    end
    if (u_dut.s2_valid && (u_dut.s2_owner == OwnMain) && (u_dut.s2_epoch == u_dut.u_main.epoch)) begin
      if ((s2_addr != main_addr) || !written_at(
              s2_addr
          ) || (u_dut.main_state.nxt_ready && u_dut.main_state.aft_ready)
          || !u_dut.main_state.active || (row_gates(
              u_dut.row_q
          ) != ghost_at(
              s2_addr
          ))) begin
        inv_reads = 1'b0;
      end
    end
    if (u_dut.s1_valid && (u_dut.s1_owner == OwnFirst) && (u_dut.s1_epoch == u_dut.first_epoch)
        && u_dut.first_need) begin
      if ((s1_addr != first_addr) || !written_at(
              s1_addr
          ) || (row_gates(
              u_dut.ram_rdata
          ) != ghost_at(
              s1_addr
          ))) begin
        inv_reads = 1'b0;
      end
    end
    if (u_dut.s2_valid && (u_dut.s2_owner == OwnFirst) && (u_dut.s2_epoch == u_dut.first_epoch)
        && u_dut.first_need) begin
      if ((s2_addr != first_addr) || !written_at(
              s2_addr
          ) || (row_gates(
              u_dut.row_q
          ) != ghost_at(
              s2_addr
          ))) begin
        inv_reads = 1'b0;
      end
    end
  end

  // The running list is the ghost's, and its current and next entries are
  // entries of it. The tracker and the ghost both change at the edge that
  // ends the swap cycle, so these compare registered state only.
  always_comb begin
    logic [IdxW:0] next_addr;
    logic [IdxW:0] aft_addr;
    next_addr = {u_dut.main_state.list.bank, u_dut.main_state.nxt_idx[IdxW-1:0]};
    aft_addr = {u_dut.main_state.list.bank, u_dut.u_main.aft_idx[IdxW-1:0]};
    inv_main  = (u_dut.main_state.active == ghost_active);
    if (u_dut.main_state.active) begin
      if ((u_dut.main_state.list.bank != ghost_oper)
          || (32'(u_dut.main_state.list.len) != 32'(ghost_oper_len))
          || (32'(u_dut.main_state.nxt_idx) >= 32'(ghost_oper_len)) || !u_dut.main_state.cur_valid
          || !in_list(
              u_dut.main_state.cur_gates, 1'b1, ghost_oper, ghost_oper_len
          )) begin
        inv_main = 1'b0;
      end
      if (u_dut.main_state.nxt_ready && ((u_dut.main_state.nxt_gates != MaxGates'(ghost_at(
              next_addr
          ))) || !written_at(
              next_addr
          ))) begin
        inv_main = 1'b0;
      end

      if (u_dut.main_state.aft_ready && (!u_dut.main_state.nxt_ready
          || (u_dut.main_state.aft_gates != MaxGates'(ghost_at(aft_addr)))
          || !written_at(aft_addr))) begin
        inv_main = 1'b0;
      end

      // The last entry always wraps
      if (u_dut.main_state.nxt_ready && !u_dut.main_state.nxt_trunc
          && (32'(u_dut.main_state.nxt_idx) + 1 >= 32'(ghost_oper_len))) begin
        inv_main = 1'b0;
      end
      if (u_dut.main_state.aft_ready && !u_dut.main_state.aft_trunc
          && (32'(u_dut.u_main.aft_idx) + 1 >= 32'(ghost_oper_len))) begin
        inv_main = 1'b0;
      end
    end else if (u_dut.main_state.list.bank != ghost_oper) begin
      inv_main = 1'b0;
    end
    if ((32'(ghost_oper_len) > Depth) || (ghost_active && (ghost_oper_len == '0))) begin
      inv_main = 1'b0;
    end
    for (int unsigned i = 0; i < Depth; i++) begin
      if (ghost_active && (i < 32'(ghost_oper_len)) && !ghost_written[ghost_oper][i]) begin
        inv_main = 1'b0;
      end
    end
  end

  // The pending list and its fetched entry 0 are the committed ones
  always_comb begin
    inv_first = !u_dut.first_need || u_dut.main_state.pending;
    if (u_dut.main_state.pending) begin
      if (!ghost_pending || (u_dut.pend.list.bank != !ghost_oper)
          || (32'(u_dut.pend.list.len) != 32'(ghost_pend_len))
          || (u_dut.first_bank != !ghost_oper) || (32'(u_dut.first_len) != 32'(ghost_pend_len))
          || (ghost_pend_len == '0) || (32'(ghost_pend_len) > Depth)
          || !ghost_written[!ghost_oper][0]) begin
        inv_first = 1'b0;
      end
      if (u_dut.first.ready && (u_dut.first.gates != MaxGates'(ghost_bank[!ghost_oper][0]))) begin
        inv_first = 1'b0;
      end
      if (u_dut.first.ready && u_dut.first_need) inv_first = 1'b0;
      if (u_dut.first.ready && (ghost_pend_len == LenW'(1)) && !u_dut.first.wrap) inv_first = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        if ((i < 32'(ghost_pend_len)) && !ghost_written[!ghost_oper][i]) inv_first = 1'b0;
      end
    end
  end

  // Only a commit sets pending, no step is ever in progress and nothing is
  // written or committed before the clear ends
  always_comb begin
    inv_status = 1'b1;
    if (u_dut.main_state.pending != ghost_pending) inv_status = 1'b0;
    if (status.pending && status.swapped) inv_status = 1'b0;
    if (u_dut.u_step.sh_state != '0) inv_status = 1'b0;
    if (gcl_wr_valid && ghost_pending) inv_status = 1'b0;
    if (!ghost_active && ghost_oper) inv_status = 1'b0;
    if (u_dut.step_swap_q) inv_status = 1'b0;
    if (u_dut.clearing && (ghost_active || ghost_pending || (ghost_written != '0))) begin
      inv_status = 1'b0;
    end
  end

`ifdef FORMAL
  // Start every trace in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

`ifdef GFT_COVER
  // Reach a swap from one running list to another
  always_comb if (rst_n) cover_first_swap : cover (swap_seen && !ghost_active);
  always_comb if (rst_n) cover_second_swap : cover (swap_seen && ghost_active);
`elsif GFT_SAME_CYCLE
  always_comb if (rst_n) gate_and_status_same_cycle : assert (gates_same_cycle);
`else
  always_comb if (rst_n) gate_in_list : assert (gates_from_list);

  always_comb if (rst_n) gate_swap_entry0 : assert (gates_from_new);

  always_comb if (rst_n) status_in_step : assert (status_together);

  always_comb if (rst_n) admin_write_to_admin : assert (oper_untouched);

  always_comb if (rst_n) inv_banks : assert (inv_ram);

  always_comb if (rst_n) inv_reads_in_flight : assert (inv_reads);

  always_comb if (rst_n) inv_running_list : assert (inv_main);

  always_comb if (rst_n) inv_pending_list : assert (inv_first);

  always_comb if (rst_n) inv_commit_status : assert (inv_status);
`endif
`endif

endmodule
