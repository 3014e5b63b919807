// Stream filter unit test

module tb_psfp;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Streams = CFG.num_streams;
  localparam int unsigned RowBits = 122;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned CyclesPerUs = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_psfp: watchdog expired");
  end

  // Count an unknown result as a failure
  task automatic check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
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
  logic [NumCtx-1:0] charge_valid;
  logic [NumCtx-1:0] charge_ready;
  gft_meter_charge_t [NumCtx-1:0] charge;

  gft_psfp #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req          (req),
      .rsp          (rsp),
      .sg_open      (sg_open),
      .charge_valid (charge_valid),
      .charge_ready (charge_ready),
      .charge       (charge),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  // Reference rows, kept as the command data
  logic [RowBits-1:0] rows[Streams];

  // Reference meters: exact levels in millibits and the time of the last
  // update in microseconds since the reset release
  typedef struct {
    longint level_committed;
    longint level_excess;
    longint time_us;
  } meter_state_t;

  typedef struct {
    longint unsigned at_cycle;
    meter_state_t    state;
  } snapshot_t;

  meter_state_t meters[Streams];
  snapshot_t history[Streams][$];
  longint unsigned run_cycle = 0;
  int unsigned exact_checks = 0;
  int unsigned loose_checks = 0;
  int unsigned greens = 0;
  int unsigned yellows = 0;
  int unsigned reds = 0;

  always @(posedge clk) if (rst_n) run_cycle <= run_cycle + 1;

  function automatic longint meter_us(longint unsigned at_cycle);
    return longint'(at_cycle / CyclesPerUs);
  endfunction

  function automatic bit row_metered(int unsigned stream);
    return rows[stream][16] && rows[stream][121];
  endfunction

  function automatic longint limit_committed(int unsigned stream);
    return longint'(rows[stream][72:49]) * 8000;
  endfunction

  function automatic longint limit_excess(int unsigned stream);
    return longint'(rows[stream][120:97]) * 8000;
  endfunction

  function automatic longint rate_committed(int unsigned stream);
    return longint'(rows[stream][48:17]);
  endfunction

  function automatic longint rate_excess(int unsigned stream);
    return longint'(rows[stream][96:73]);
  endfunction

  function automatic longint min_of(longint left, longint right);
    return (left < right) ? left : right;
  endfunction

  // Fill both buckets to a time
  function automatic meter_state_t fill_to(int unsigned stream, meter_state_t state,
                                           longint time_us);
    meter_state_t next;
    longint elapsed;
    elapsed = time_us - state.time_us;
    next.level_committed = min_of(state.level_committed + elapsed * rate_committed(stream),
                                  limit_committed(stream));
    next.level_excess = min_of(state.level_excess + elapsed * rate_excess(stream),
                               limit_excess(stream));
    next.time_us = time_us;
    return next;
  endfunction

  function automatic void meter_reset(int unsigned stream, longint unsigned at_cycle);
    meters[stream].level_committed = limit_committed(stream);
    meters[stream].level_excess = limit_excess(stream);
    meters[stream].time_us = meter_us(at_cycle);
    history[stream].delete();
    history[stream].push_back('{at_cycle: at_cycle, state: meters[stream]});
  endfunction

  function automatic void meter_charge(gft_meter_charge_t item, longint unsigned at_cycle);
    int unsigned stream;
    meter_state_t next;
    stream = int'(item.stream);
    next = fill_to(stream, meters[stream], meter_us(at_cycle));
    if (item.yellow) next.level_excess -= longint'(item.len) * 8000;
    else next.level_committed -= longint'(item.len) * 8000;
    meters[stream] = next;
    history[stream].push_back('{at_cycle: at_cycle, state: next});
    while (history[stream].size() > 1 && history[stream][1].at_cycle + 16 < at_cycle) begin
      void'(history[stream].pop_front());
    end
  endfunction

  // Answers allowed for a request: a charge taken up to eight cycles
  // earlier may or may not be seen, and the time may be up to three
  // cycles late
  function automatic void allowed_answers(gft_psfp_req_t request, logic [MaxGates-1:0] gates,
                                          longint unsigned at_cycle,
                                          output gft_psfp_rsp_t answers[$]);
    gft_psfp_rsp_t answer;
    logic [RowBits-1:0] row;
    int unsigned stream;
    answers.delete();
    answer = '0;
    answer.reason = DropNone;
    stream = int'(request.stream);
    if (!request.stream_valid || stream >= Streams || !rows[stream][16]) begin
      answers.push_back(answer);
      return;
    end
    row = rows[stream];
    answer.max_sdu = row[10:0];
    if (row[15] && !gates[row[14:11]]) begin
      answer.drop   = 1'b1;
      answer.reason = DropStreamGate;
      answers.push_back(answer);
      return;
    end
    if (!row_metered(stream)) begin
      answers.push_back(answer);
      return;
    end
    for (int index = 0; index < history[stream].size(); index++) begin
      if (history[stream][index].at_cycle + 8 >= at_cycle || index == history[stream].size() - 1 ||
          history[stream][index+1].at_cycle + 8 >= at_cycle) begin
        for (int late = 0; late <= 3; late += 3) begin
          meter_state_t state;
          gft_psfp_rsp_t colored;
          bit green;
          bit yellow;
          bit known;
          state = fill_to(stream, history[stream][index].state, meter_us(at_cycle + late));
          green = (limit_committed(stream) != 0) && (state.level_committed > 0);
          yellow = (limit_excess(stream) != 0) && (state.level_excess > 0);
          colored = answer;
          if (!green && !yellow) begin
            colored.drop   = 1'b1;
            colored.reason = DropMeter;
          end else begin
            colored.metered = 1'b1;
            colored.yellow  = !green;
          end
          known = 0;
          foreach (answers[other]) if (answers[other] == colored) known = 1;
          if (!known) answers.push_back(colored);
        end
      end
    end
  endfunction

  // Requests answered PsfpLatency edges later, at most every other cycle
  // unless back_to_back is set
  typedef struct {
    longint unsigned time_stamp;
    gft_psfp_rsp_t   allowed[$];
    gft_psfp_req_t   request;
  } pending_t;

  pending_t pending[$];
  bit requests_on = 0;
  int unsigned request_lo = 0;
  int unsigned request_hi = 0;
  int unsigned answers = 0;
  int unsigned gate_drops = 0;
  gft_psfp_rsp_t last_answer;

  function automatic string show(gft_psfp_rsp_t answer);
    return $sformatf("drop %0d reason %0d sdu %0d metered %0d yellow %0d", answer.drop,
                     answer.reason, answer.max_sdu, answer.metered, answer.yellow);
  endfunction

  // Directed requests from the meter tests
  bit directed_req = 0;
  gft_psfp_req_t directed;
  bit back_to_back = 0;

  // Header pairs after a charge: the meter writes a charge back four cycles
  // after taking it, and every header from that cycle on must see it
  localparam int unsigned ChargeSeenCycles = 4;
  bit pair_armed = 0;
  int unsigned pair_offset = 0;
  int unsigned pair_stream = 0;
  longint unsigned pair_charge_stamp = 0;
  longint unsigned pair_first = '1;
  int unsigned pair_checks = 0;

  always @(negedge clk) begin
    while (pending.size() > 0 && pending[0].time_stamp + PsfpLatency == cycle) begin
      pending_t item;
      bit found;
      string choices;
      item = pending.pop_front();
      answers++;
      last_answer = rsp;
      if (rsp.drop && rsp.reason == DropStreamGate) gate_drops++;
      if (rsp.drop && rsp.reason == DropMeter) reds++;
      if (!rsp.drop && rsp.metered && rsp.yellow) yellows++;
      if (!rsp.drop && rsp.metered && !rsp.yellow) greens++;
      if (item.allowed.size() == 1) exact_checks++;
      else loose_checks++;
      if (item.time_stamp == pair_first || item.time_stamp == pair_first + 1) begin
        bit seen;
        seen = (item.time_stamp - pair_charge_stamp >= ChargeSeenCycles);
        pair_checks++;
        check(seen ? (rsp.drop && rsp.reason == DropMeter) : (!rsp.drop && rsp.metered &&
              !rsp.yellow), $sformatf("header %0d cycles after its charge: %s, charge seen %0d",
              item.time_stamp - pair_charge_stamp, show(rsp), seen));
      end
      found = 0;
      choices = "";
      foreach (item.allowed[index]) begin
        if (rsp == item.allowed[index]) found = 1;
        choices = {choices, " | ", show(item.allowed[index])};
      end
      check(found, $sformatf("stream %0d valid %0d: %s, expected%s", item.request.stream,
                             item.request.stream_valid, show(rsp), choices));
    end
    sg_open <= MaxGates'($urandom);
    if (cycle == pair_first || cycle == pair_first + 1) begin
      req_valid <= 1'b1;
      req <= '{stream_valid: 1'b1, stream: StreamW'(pair_stream), tc: '0};
    end else if (directed_req) begin
      req_valid <= 1'b1;
      req <= directed;
      directed_req = 0;
    end else if (requests_on && (back_to_back || !req_valid) && $urandom_range(3) != 0) begin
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

  // Check each request against the gates of its own cycle, and apply each
  // charge at the edge that takes it
  always @(posedge clk) begin
    if (req_valid) begin
      pending_t item;
      item.time_stamp = cycle;
      item.request = req;
      allowed_answers(req, sg_open, run_cycle, item.allowed);
      pending.push_back(item);
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (charge_valid[ctx] && charge_ready[ctx]) begin
        meter_charge(charge[ctx], run_cycle);
        if (ctx == 0 && pair_armed) begin
          pair_armed = 0;
          pair_charge_stamp = cycle;
          pair_first = cycle + pair_offset;
        end
      end
    end
  end

  // Charge drivers, one per context
  task automatic send_charge(int unsigned ctx, int unsigned stream, bit yellow, int unsigned len);
    @(negedge clk);
    charge_valid[ctx] = 1'b1;
    charge[ctx] = '{stream: StreamW'(stream), yellow: yellow, len: LenW'(len)};
    @(posedge clk);
    while (!charge_ready[ctx]) @(posedge clk);
    @(negedge clk);
    charge_valid[ctx] = 1'b0;
  endtask

  // Send random charges from every context at once, each at random gaps
  task automatic charges_from_every_context(int unsigned per_context);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      fork
        automatic int unsigned me = ctx;
        begin
          for (int count = 0; count < per_context; count++) begin
            repeat ($urandom_range(60)) @(negedge clk);
            send_charge(me, $urandom_range(15, 8), ($urandom_range(3) == 0),
                        $urandom_range(2000, 64));
          end
        end
      join_none
    end
    wait fork;
  endtask

  // One directed frame: color it, then charge it unless it was red
  task automatic meter_frame(int unsigned ctx, int unsigned stream, int unsigned len,
                             output gft_psfp_rsp_t answer);
    @(negedge clk);
    while (req_valid) @(negedge clk);
    directed = '{stream_valid: 1'b1, stream: StreamW'(stream), tc: '0};
    directed_req = 1;
    repeat (PsfpLatency + 2) @(negedge clk);
    answer = last_answer;
    if (!answer.drop) send_charge(ctx, stream, answer.yellow, len);
  endtask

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
    meter_reset(stream, run_cycle);
    check(!answer.err, "row write");
  endtask

  // Write a metered row with the gate unused
  task automatic meter_row(int unsigned stream, int unsigned cir, int unsigned cbs,
                           int unsigned eir, int unsigned ebs);
    gft_tbl_rsp_t answer;
    logic [RowBits-1:0] row;
    row = '0;
    row[16] = 1'b1;
    row[48:17] = cir;
    row[72:49] = cbs;
    row[96:73] = eir;
    row[120:97] = ebs;
    row[121] = 1'b1;
    rows[stream] = row;
    command(TblWrite, 16'(stream), TblDataW'(row), answer);
    meter_reset(stream, run_cycle);
    check(!answer.err, "meter row write");
  endtask

  // Count the colors of a run of frames
  task automatic meter_run(int unsigned ctx, int unsigned stream, int unsigned frames,
                           int unsigned len, int unsigned gap_cycles, output int unsigned green,
                           output int unsigned yellow, output int unsigned red);
    gft_psfp_rsp_t answer;
    green  = 0;
    yellow = 0;
    red    = 0;
    for (int frame = 0; frame < frames; frame++) begin
      meter_frame(ctx, stream, len, answer);
      if (answer.drop) red++;
      else if (answer.yellow) yellow++;
      else green++;
      repeat (gap_cycles) @(negedge clk);
    end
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
    charge_valid = '0;
    charge = '0;
    foreach (rows[stream]) begin
      rows[stream] = '0;
      meter_reset(stream, 0);
    end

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

    // A stream at eight times its committed rate: 1,000-byte frames every
    // 10 us against 100 Mbit/s and a 3,000-byte burst
    begin
      int unsigned green, yellow, red;
      $display("tb_psfp: stream above its committed rate");
      meter_row(1, 100000, 3000, 0, 0);
      meter_run(0, 1, 40, 1000, 800, green, yellow, red);
      $display("tb_psfp: %0d green, %0d yellow, %0d red", green, yellow, red);
      check(green >= 6 && green <= 10 && yellow == 0 && red == 40 - green, $sformatf(
            "above the committed rate: %0d green %0d yellow %0d red", green, yellow, red));

      // A burst drains the bucket, and an idle time refills it only up to
      // the burst size
      $display("tb_psfp: bursts after idle times");
      meter_row(2, 50000, 4000, 0, 0);
      meter_run(NumCtx - 1, 2, 16, 500, 20, green, yellow, red);
      $display("tb_psfp: first burst %0d green, %0d red", green, red);
      check(green >= 8 && green <= 9 && red == 16 - green, "first burst");
      repeat (700 * CyclesPerUs) @(negedge clk);
      meter_run(NumCtx - 1, 2, 16, 500, 20, green, yellow, red);
      $display("tb_psfp: second burst %0d green, %0d red", green, red);
      check(green >= 8 && green <= 9 && red == 16 - green, "second burst");

      // Committed, then excess, then red, with each bucket reaching exactly
      // zero
      $display("tb_psfp: yellow from the excess bucket");
      meter_row(3, 0, 1000, 0, 2000);
      meter_run(0, 3, 8, 500, 80, green, yellow, red);
      $display("tb_psfp: %0d green, %0d yellow, %0d red", green, yellow, red);
      check(green == 2 && yellow == 4 && red == 2, $sformatf(
            "excess bucket: %0d green %0d yellow %0d red", green, yellow, red));

      // Levels stay right across idle times longer than the stored time
      // range, which the refresh sweep covers
      $display("tb_psfp: idle times past the stored time range");
      meter_row(4, 1000, 1000, 0, 0);
      meter_run(0, 4, 1, 2000, 0, green, yellow, red);
      check(green == 1, "first frame of the idle test");
      repeat (5000 * CyclesPerUs) @(negedge clk);
      meter_run(0, 4, 1, 100, 0, green, yellow, red);
      check(red == 1, "still below zero after 5,000 us");
      repeat (4000 * CyclesPerUs) @(negedge clk);
      meter_run(0, 4, 1, 100, 0, green, yellow, red);
      check(green == 1, "above zero after 9,000 us");
    end

    // Two headers of one meter in consecutive cycles, placed around the
    // write-back of a charge that empties the committed bucket
    $display("tb_psfp: header pairs around a charge");
    for (int offset = 1; offset <= 6; offset++) begin
      meter_row(5, 0, 1000, 0, 0);
      repeat (20) @(negedge clk);
      pair_stream = 5;
      pair_offset = offset;
      pair_armed  = 1;
      send_charge(0, 5, 1'b0, 1000);
      repeat (20) @(negedge clk);
    end
    $display("tb_psfp: %0d pair headers checked", pair_checks);
    check(pair_checks == 12, $sformatf("%0d pair headers answered", pair_checks));

    // Charges from every context meet random requests
    $display("tb_psfp: charges from every context under random requests");
    for (int stream = 8; stream < 16; stream++) begin
      meter_row(stream, $urandom_range(100000, 10000), $urandom_range(6000, 500),
                $urandom_range(400000, 100000), $urandom_range(6000, 500));
    end
    request_lo  = 8;
    request_hi  = 15;
    requests_on = 1;
    charges_from_every_context(60);

    // The same with headers in consecutive cycles
    $display("tb_psfp: charges under back-to-back requests");
    back_to_back = 1;
    charges_from_every_context(30);
    back_to_back = 0;
    requests_on = 0;
    repeat (8) @(negedge clk);
    $display("tb_psfp: %0d green, %0d yellow, %0d red in all; %0d exact and %0d loose checks",
             greens, yellows, reds, exact_checks, loose_checks);
    check(reds > 50 && yellows > 5 && greens > 200 && exact_checks > 4 * loose_checks,
          "colors of the random run");

    // Refused commands
    $display("tb_psfp: refused commands");
    command(TblWrite, 16'(Streams), '1, answer);
    check(answer.err, "row index past the end");
    command(TblAdd, 16'd0, '0, answer);
    check(answer.err, "add is not a filter operation");

    // Clear written rows again by a reset in mid-run
    $display("tb_psfp: rows cleared by a reset after writes");
    for (int stream = 0; stream < Streams; stream++) write_row(stream);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check(!tbl_req_ready, "commands refused while the rows clear again");
    wait (tbl_req_ready);
    foreach (rows[stream]) rows[stream] = '0;
    for (int stream = 0; stream < Streams; stream++) read_row(stream);

    check(answers > 2000 && gate_drops > 100, $sformatf(
          "%0d answers, %0d gate drops", answers, gate_drops));
    $display("tb_psfp: %0d answers, %0d gate drops", answers, gate_drops);
    $display("tb_psfp: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_psfp: failed");
    $finish;
  end

endmodule
