// FRER recovery properties for the simulator

module gft_frer_sva #(
    parameter int unsigned NumPaths     = 3,
    parameter int unsigned Window       = 16,
    parameter int unsigned ReleaseBound = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     verdict_seen,
    input logic                     verdict_pass,
    input logic                     verdict_good,
    input logic                     verdict_recover,
    input logic                     verdict_parked,
    input logic                     verdict_given_up,
    input logic [         3:0]      verdict_index,
    input logic                     verdict_behind,
    input logic [  Window-1:0]      committed,
    input logic [  Window-1:0]      passed_open,
    input logic [  Window-1:0]      cut_delivered,
    input logic                     verdict_cut_left,
    input logic                     cut_once,
    input logic                     kept_for_cut,
    input logic                     kept_released,
    input logic                     commit_fire,
    input logic                     records_owned,
    input logic [NumPaths-1:0][1:0] slot_free,
    input logic [NumPaths-1:0][1:0] record_valid
);

  int unsigned failures = 0;
  int unsigned passes = 0;
  int unsigned commits = 0;
  int unsigned good_discards = 0;
  int unsigned parked_passes = 0;
  int unsigned given_up = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      passes <= passes + 32'(verdict_seen && verdict_pass && verdict_recover);
      commits <= commits + 32'(commit_fire);
      good_discards <= good_discards
          + 32'(verdict_seen && !verdict_pass && verdict_good && verdict_recover);
      parked_passes <= parked_passes
          + 32'(verdict_seen && verdict_pass && verdict_recover && verdict_parked);
      given_up <= given_up + 32'(verdict_seen && verdict_given_up);
    end
  end

  frer_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_seen && verdict_pass && verdict_recover
      |-> !committed[verdict_index] && !passed_open[verdict_index] &&
          (!cut_delivered[verdict_index] || verdict_cut_left))
  else begin
    failures++;
    $error("gft_frer_sva: number %0d passed again", verdict_index);
  end

  frer_good_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_seen && !verdict_pass && verdict_good && verdict_recover && !verdict_given_up
      |-> committed[verdict_index] || cut_delivered[verdict_index] || verdict_behind)
  else begin
    failures++;
    $error("gft_frer_sva: good copy of number %0d discarded", verdict_index);
  end

  frer_records_owned :
  assert property (@(posedge clk) disable iff (!rst_n) records_owned)
  else begin
    failures++;
    $error("gft_frer_sva: a record has no copy in flight");
  end

  frer_cut_once :
  assert property (@(posedge clk) disable iff (!rst_n) cut_once)
  else begin
    failures++;
    $error("gft_frer_sva: cut-through copy of a delivered number");
  end

  frer_kept_for_cut :
  assert property (@(posedge clk) disable iff (!rst_n) kept_for_cut)
  else begin
    failures++;
    $error("gft_frer_sva: record kept without a failed cut-through frame");
  end

  frer_kept_released :
  assert property (@(posedge clk) disable iff (!rst_n) kept_released)
  else begin
    failures++;
    $error("gft_frer_sva: kept record stays after its commit");
  end

  for (genvar p = 0; p < NumPaths; p++) begin : g_path
    for (genvar s = 0; s < 2; s++) begin : g_slot
      frer_records_released :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          slot_free[p][s]
      ) |-> ##[0:ReleaseBound] !record_valid[p][s])
      else begin
        failures++;
        $error("gft_frer_sva: record of path %0d slot %0d kept after its copy", p, s);
      end
    end
  end

endmodule
