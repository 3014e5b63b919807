// Gate engine swap properties for the simulator

module gft_gate_engine_sva
  import gft_pkg::*;
#(
    parameter int unsigned IdxW = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pending,
    input logic                swapped,
    input logic [MaxGates-1:0] open,
    input logic                swap_seen,
    input logic                gates_from_list,
    input logic [MaxGates-1:0] new_entry0,
    input logic                ram_we,
    input logic [      IdxW:0] ram_addr,
    input logic                list_bank,
    input logic                ghost_pending,
    input logic                banks_match,
    input logic                reads_match,
    input logic                running_match,
    input logic                pending_match,
    input logic                status_match
);

  int unsigned failures = 0;
  int unsigned swaps = 0;
  int unsigned writes = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      swaps  <= swaps + 32'(swap_seen);
      writes <= writes + 32'(ram_we);
    end
  end

  // The gates of one cycle are one entry of the list that the status of
  // the same cycle reports
  gate_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) gates_from_list)
  else begin
    failures++;
    $error("gft_gate_engine_sva: gates %h are no entry of the list in force", open);
  end

  // The swap cycle shows entry 0 of the new list on every gate at once, and
  // the status reports the swap in that cycle
  gate_swap_entry0 :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pending
  ) |-> (open == new_entry0) && $rose(
      swapped
  ))
  else begin
    failures++;
    $error("gft_gate_engine_sva: swap showed gates %h, entry 0 is %h", open, new_entry0);
  end

  // Pending clears exactly when swapped sets
  status_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      swapped
  ) |-> $fell(
      pending
  )) and(pending |-> !swapped))
  else begin
    failures++;
    $error("gft_gate_engine_sva: status pending %0b swapped %0b", pending, swapped);
  end

  swap_seen_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap_seen |=> !swap_seen || pending)
  else begin
    failures++;
    $error("gft_gate_engine_sva: swap reported twice");
  end

  // Admin writes land in the admin bank, and none while a commit waits
  admin_write_to_admin :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> (ram_addr[IdxW] != list_bank) && !ghost_pending)
  else begin
    failures++;
    $error("gft_gate_engine_sva: admin write to bank %0d while bank %0d runs", ram_addr[IdxW],
           list_bank);
  end

  // Induction invariants of the proof
  inv_banks :
  assert property (@(posedge clk) disable iff (!rst_n) banks_match)
  else begin
    failures++;
    $error("gft_gate_engine_sva: a written list entry differs from the ghost bank");
  end

  inv_reads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) reads_match)
  else begin
    failures++;
    $error("gft_gate_engine_sva: a RAM read in flight does not match its requester");
  end

  inv_running_list :
  assert property (@(posedge clk) disable iff (!rst_n) running_match)
  else begin
    failures++;
    $error("gft_gate_engine_sva: the main tracker's list differs from the ghost's running list");
  end

  inv_pending_list :
  assert property (@(posedge clk) disable iff (!rst_n) pending_match)
  else begin
    failures++;
    $error("gft_gate_engine_sva: the pending list or its entry 0 differs from the commit");
  end

  inv_commit_status :
  assert property (@(posedge clk) disable iff (!rst_n) status_match)
  else begin
    failures++;
    $error("gft_gate_engine_sva: pending %0b swapped %0b against the ghost's pending %0b", pending,
           swapped, ghost_pending);
  end

endmodule
