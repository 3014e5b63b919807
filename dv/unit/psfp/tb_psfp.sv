// Stream filter unit test

module tb_psfp;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Streams = CFG.num_streams;
  localparam int unsigned RowBits = 122;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_psfp: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_psfp: %s", what);
    end
  endtask

  // Device under test
  logic req_valid;
  gft_psfp_req_t req;
  gft_psfp_rsp_t rsp;
  logic [MaxGates-1:0] sg_open;
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;

  gft_psfp #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req          (req),
      .rsp          (rsp),
      .sg_open      (sg_open),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  // Reference rows, kept as the command data
  logic [RowBits-1:0] rows[Streams];

  function automatic gft_psfp_rsp_t model_answer(gft_psfp_req_t request,
                                                 logic [MaxGates-1:0] gates);
    gft_psfp_rsp_t answer;
    logic [RowBits-1:0] row;
    answer = '0;
    answer.reason = DropNone;
    if (!request.stream_valid || request.stream >= Streams) return answer;
    row = rows[request.stream];
    if (!row[16]) return answer;
    answer.max_sdu = row[10:0];
    if (row[15] && !gates[row[14:11]]) begin
      answer.drop   = 1'b1;
      answer.reason = DropStreamGate;
    end
    return answer;
  endfunction

  // Requests at most every other cycle, answered two rising edges later
  typedef struct {
    longint unsigned time_stamp;
    gft_psfp_rsp_t   want;
    gft_psfp_req_t   request;
  } pending_t;

  pending_t pending[$];
  bit requests_on = 0;
  int unsigned request_lo = 0;
  int unsigned request_hi = 0;
  int unsigned answers = 0;
  int unsigned gate_drops = 0;

  always @(negedge clk) begin
    while (pending.size() > 0 && pending[0].time_stamp + 2 == cycle) begin
      pending_t item;
      item = pending.pop_front();
      answers++;
      if (item.want.drop) gate_drops++;
      check(rsp == item.want, $sformatf(
            "stream %0d valid %0d: drop %0d reason %0d sdu %0d yellow %0d, expected drop %0d sdu %0d",
            item.request.stream,
            item.request.stream_valid,
            rsp.drop,
            rsp.reason,
            rsp.max_sdu,
            rsp.yellow,
            item.want.drop,
            item.want.max_sdu
            ));
    end
    sg_open <= MaxGates'($urandom);
    if (requests_on && !req_valid && $urandom_range(3) != 0) begin
      gft_psfp_req_t request;
      request.stream_valid = ($urandom_range(7) != 0);
      request.stream = StreamW'($urandom_range(request_lo, request_hi));
      request.tc = ClassW'($urandom);
      req_valid <= 1'b1;
      req <= request;
    end else begin
      req_valid <= 1'b0;
    end
  end

  // Check each request against the gates of its own cycle
  always @(posedge clk) begin
    if (req_valid) begin
      pending.push_back('{time_stamp: cycle, want: model_answer(req, sg_open), request: req});
    end
  end

  task automatic command(input gft_tbl_op_e op, input logic [15:0] index,
                         input logic [TblDataW-1:0] data, output gft_tbl_rsp_t answer);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '{op: op, index: index, data: data};
    while (!tbl_req_ready) @(negedge clk);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid) @(negedge clk);
    answer = tbl_rsp;
  endtask

  function automatic logic [RowBits-1:0] random_row();
    logic [RowBits-1:0] row;
    row = {$urandom, $urandom, $urandom, $urandom};
    row[16] = ($urandom_range(4) != 0);
    row[15] = ($urandom_range(1) != 0);
    return row;
  endfunction

  task automatic write_row(int unsigned stream);
    gft_tbl_rsp_t answer;
    rows[stream] = random_row();
    command(TblWrite, 16'(stream), TblDataW'(rows[stream]), answer);
    check(!answer.err, "row write");
  endtask

  task automatic read_row(int unsigned stream);
    gft_tbl_rsp_t answer;
    command(TblRead, 16'(stream), '0, answer);
    check(!answer.err && answer.data == TblDataW'(rows[stream]), $sformatf(
          "row %0d read %h expected %h", stream, answer.data[RowBits-1:0], rows[stream]));
  endtask

  initial begin
    gft_tbl_rsp_t answer;

    req_valid = 1'b0;
    req = '0;
    sg_open = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    foreach (rows[stream]) rows[stream] = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check(!tbl_req_ready, "commands refused while the rows clear");
    wait (tbl_req_ready);
    $display("tb_psfp: rows cleared after %0d cycles", cycle);

    // Cleared rows pass everything
    $display("tb_psfp: cleared rows");
    request_lo  = 0;
    request_hi  = 255;
    requests_on = 1;
    repeat (200) @(negedge clk);
    requests_on = 0;
    repeat (4) @(negedge clk);

    // Write every row, read them back
    $display("tb_psfp: row writes and reads");
    for (int stream = 0; stream < Streams; stream++) write_row(stream);
    for (int stream = 0; stream < Streams; stream++) read_row(stream);

    // Requests over every row with random gate states
    $display("tb_psfp: gate and max SDU answers");
    requests_on = 1;
    repeat (4000) @(negedge clk);

    // Commands on one half meet requests on the other
    $display("tb_psfp: commands meeting requests");
    for (int round = 0; round < 2; round++) begin
      int unsigned half;
      half = Streams / 2;
      request_lo = (round == 0) ? 0 : half;
      request_hi = (round == 0) ? half - 1 : Streams - 1;
      repeat (4) @(negedge clk);
      for (int count = 0; count < 300; count++) begin
        int unsigned stream;
        stream = (round == 0) ? $urandom_range(half, Streams - 1) : $urandom_range(half - 1);
        if ($urandom_range(1) == 0) write_row(stream);
        else read_row(stream);
      end
    end
    requests_on = 0;
    repeat (4) @(negedge clk);
    for (int stream = 0; stream < Streams; stream++) read_row(stream);

    // Refused commands
    $display("tb_psfp: refused commands");
    command(TblWrite, 16'(Streams), '1, answer);
    check(answer.err, "row index past the end");
    command(TblAdd, 16'd0, '0, answer);
    check(answer.err, "add is not a filter operation");

    check(answers > 2000 && gate_drops > 100, $sformatf(
          "%0d answers, %0d gate drops", answers, gate_drops));
    $display("tb_psfp: %0d answers, %0d gate drops", answers, gate_drops);
    $display("tb_psfp: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_psfp: failed");
    $finish;
  end

endmodule
