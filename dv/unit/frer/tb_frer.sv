// FRER unit test

module tb_frer;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumCtx = gft_num_ctx(CFG);
  localparam int unsigned NumStreams = CFG.num_streams;
  localparam int unsigned MaxH = CFG.frer_history;
  localparam int unsigned Latency = FrerLatency;
  localparam int unsigned CommitBound = 16 * ((CFG.num_ports + 5) / 6);
  localparam int unsigned MessageBound = 16 * ((NumCtx + 1 + 5) / 6);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "tb_frer: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_frer: %s", what);
    end
  endtask

  // Device under test
  gft_now_t now;
  logic req_valid;
  gft_frer_req_t req;
  gft_frer_rsp_t rsp;
  logic end_valid[NumCtx];
  logic end_ready[NumCtx];
  gft_frer_end_t end_msg[NumCtx];
  logic end_urgent[NumCtx];
  logic verdict_valid;
  gft_frer_verdict_t verdict;
  logic done_valid[NumCtx];
  logic done_ready[NumCtx];
  gft_frer_done_t done_msg[NumCtx];
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;
  logic latent_error;
  logic dec_valid;
  gft_decision_t dec;
  logic cut_valid;
  logic cut_ready;
  gft_ct_frer_t cut_msg;
  logic cut_waiting_valid[CFG.num_ports][gft_frer_pkg::FrerCutQueued];
  gft_ct_frer_t cut_waiting[CFG.num_ports][gft_frer_pkg::FrerCutQueued];
  logic [CFG.num_ports-1:0] report_valid;
  gft_ct_frer_t report[CFG.num_ports];

  // Good cut-through copies reach FRER through the commit queue
  gft_ct_frer #(
      .CFG(CFG)
  ) u_commits (
      .clk          (clk),
      .rst_n        (rst_n),
      .good_valid   (report_valid),
      .good         (report),
      .ct_frer_valid(cut_valid),
      .ct_frer_ready(cut_ready),
      .ct_frer      (cut_msg),
      .waiting_valid(cut_waiting_valid),
      .waiting      (cut_waiting)
  );

  gft_frer #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .req_valid    (req_valid),
      .req          (req),
      .rsp          (rsp),
      .end_valid    (end_valid),
      .end_ready    (end_ready),
      .end_msg      (end_msg),
      .end_urgent   (end_urgent),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_msg     (done_msg),
      .dec_valid    (dec_valid),
      .dec          (dec),
      .cut_valid    (cut_valid),
      .cut_ready    (cut_ready),
      .cut_msg      (cut_msg),
      .cut_waiting_valid(cut_waiting_valid),
      .cut_waiting  (cut_waiting),
      .latent_error (latent_error),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  // ---------------------------------------------------------------------
  // Reference model, one atomic step per accepted message
  // ---------------------------------------------------------------------

  typedef struct {
    int unsigned mode;
    logic [MaskW-1:0] split_mask;
    int unsigned hist_len;
    int unsigned reset_ticks;
    bit keep;
    bit [15:0] recovery;
    bit [63:0] history;
    bit take_any;
    bit [15:0] gen;
    bit [15:0] last_pass;
    bit latent_en;
    int unsigned latent_paths;
    int unsigned latent_difference;
    int unsigned latent_period;
    int unsigned latent_reset_period;
    bit rogue_ahead;
    longint unsigned counters[7];
  } model_row_t;

  typedef struct {
    bit valid;
    int unsigned stream;
    bit [15:0] seq;
    bit parked;
    int unsigned state;  // 0 wait, 1 passed, 2 lost
    bit lost_counted;
    int unsigned discard;  // 0 none, 1 duplicate, 2 rogue
    int unsigned writes;  // writes of its stream's row since its header
  } model_rec_t;

  // Records are partners only when made between the same two row writes,
  // and a record that has seen two writes or more has none
  function automatic bit model_partners(model_rec_t a, model_rec_t b);
    return a.valid && b.valid && a.discard == 0 && b.discard == 0 && a.stream == b.stream &&
        a.seq == b.seq && a.writes == b.writes && a.writes < 2;
  endfunction

  model_row_t rows[NumStreams];
  bit model_late_rogue;
  model_rec_t recs[  2*NumCtx];

  // Note the lost count of a number on its pending copies
  function automatic void model_mark_lost(int unsigned s, bit [15:0] seq);
    foreach (recs[i]) begin
      if (recs[i].valid && recs[i].stream == s && recs[i].seq == seq) recs[i].lost_counted = 1;
    end
  endfunction

  function automatic void model_commit(int unsigned s, bit [15:0] seq, bit lost_counted);
    bit [15:0] delta;
    bit [15:0] behind;
    model_row_t r;
    r = rows[s];
    delta = seq - r.recovery;
    behind = r.recovery - seq;
    r.counters[0]++;
    r.last_pass = now.tick;
    // Every commit but the next number in line is out of order
    if (!r.take_any && delta != 1) r.counters[2]++;
    if (r.take_any) begin
      r.take_any = 0;
      r.recovery = seq;
      r.history  = 64'd1;
    end else if (delta != 0 && delta < 16'h8000) begin
      // Numbers leaving the window that never arrived are lost
      for (int unsigned step = 0; step < delta; step++) begin
        if (!r.history[r.hist_len-1]) begin
          r.counters[4]++;
          model_mark_lost(s, 16'(r.recovery + step - (r.hist_len - 1)));
        end
        r.history = r.history << 1;
      end
      for (int unsigned i = r.hist_len; i < 64; i++) r.history[i] = 0;
      r.history[0] = 1;
      r.recovery   = seq;
    end else begin
      if (behind < r.hist_len) begin
        if (r.history[behind]) begin
          $error("tb_frer: model commits stream %0d number %0h twice", s, seq);
          errors++;
        end
        r.history[behind] = 1;
      end else begin
        // Counted lost while pending, and committed after all
        if (lost_counted && r.counters[4] != 0) r.counters[4]--;
      end
    end
    rows[s] = r;
  endfunction

  function automatic int unsigned key(int unsigned s, bit [15:0] seq);
    return s * 65536 + seq;
  endfunction

  function automatic gft_frer_rsp_t model_header(gft_frer_req_t q);
    gft_frer_rsp_t a;
    int unsigned idx;
    int unsigned match_count;
    bit partner_lost;
    bit [15:0] delta;
    bit [15:0] behind;
    bit ahead;
    bit in_window;
    a = '0;
    a.role = FrerNone;
    a.reason = DropNone;
    a.rtag_op = RtagKeep;
    a.seq = q.seq;
    if (!q.stream_valid || q.discard || q.stream >= NumStreams) return a;
    // A frame that already has an R-tag keeps it and draws no number
    if (rows[q.stream].mode == 2) begin
      a.split = 1;
      a.split_mask = rows[q.stream].split_mask;
      if (!q.rtag) begin
        a.seq = rows[q.stream].gen;
        a.rtag_op = RtagInsert;
        rows[q.stream].gen++;
      end
      return a;
    end
    if (rows[q.stream].mode != 3 || !q.rtag) return a;
    a.rtag_op = rows[q.stream].keep ? RtagKeep : RtagStrip;
    idx = 2 * q.ctx + q.slot;
    if (recs[idx].valid) begin
      a.drop   = 1;
      a.reason = DropFrerDuplicate;
      return a;
    end
    match_count  = 0;
    partner_lost = 0;
    foreach (recs[i]) begin
      if (recs[i].valid && recs[i].discard == 0 && recs[i].writes == 0 &&
          recs[i].stream == q.stream && recs[i].seq == q.seq) begin
        match_count++;
        if (recs[i].state == 2) partner_lost = 1;
      end
    end
    delta = q.seq - rows[q.stream].recovery;
    behind = rows[q.stream].recovery - q.seq;
    ahead = (delta != 0) && (delta < 16'h8000);
    in_window = !ahead && (behind < rows[q.stream].hist_len);
    // A discarded copy keeps a record until its end, where it is counted
    if (!rows[q.stream].take_any && ahead &&
        (rows[q.stream].rogue_ahead ? (delta >= rows[q.stream].hist_len) :
         (delta >= 32768 - rows[q.stream].hist_len))) begin
      a.reason = DropFrerRogue;
    end else if (match_count >= 2 || partner_lost) begin
      a.reason = DropFrerDuplicate;
    end else if (match_count == 1) begin
      a.role = FrerParked;
    end else if (rows[q.stream].take_any || ahead ||
                 (in_window && !rows[q.stream].history[behind])) begin
      a.role = FrerAccepted;
    end else if (in_window) begin
      a.reason = DropFrerDuplicate;
    end else begin
      a.reason = DropFrerRogue;
    end
    if (a.reason != DropNone) begin
      a.drop = 1;
      a.role = FrerDiscarded;
    end
    recs[idx].valid = 1;
    recs[idx].stream = q.stream;
    recs[idx].seq = q.seq;
    recs[idx].parked = (a.role == FrerParked);
    recs[idx].state = 0;
    recs[idx].lost_counted = 0;
    recs[idx].writes = 0;
    recs[idx].discard = (a.reason == DropFrerRogue) ? 2 : (a.reason == DropFrerDuplicate) ? 1 : 0;
    return a;
  endfunction

  function automatic bit model_blocked(int unsigned ctx, bit slot);
    model_rec_t r;
    r = recs[2*ctx+slot];
    return r.valid && r.parked && r.state != 2;
  endfunction

  function automatic bit model_end(int unsigned ctx, bit slot, bit good, bit ended_bad = 0);
    int unsigned idx;
    bit pass;
    idx = 2 * ctx + slot;
    model_late_rogue = 0;
    if (!recs[idx].valid || recs[idx].state == 1) begin
      $error("tb_frer: end message for record %0d not expected", idx);
      errors++;
      return 0;
    end
    if (model_blocked(ctx, slot) && good) begin
      $error("tb_frer: end message of a parked copy taken while its partner is pending");
      errors++;
    end

    // Count a discarded copy unless its frame ended bad
    if (recs[idx].discard != 0) begin
      if (!ended_bad) rows[recs[idx].stream].counters[(recs[idx].discard == 2) ? 3 : 1]++;
      recs[idx].valid = 0;
      return 0;
    end
    begin
      model_row_t r;
      bit [15:0] behind;
      bit [15:0] delta;
      bit behind_window;
      bit stale_seen;
      r = rows[recs[idx].stream];
      delta = recs[idx].seq - r.recovery;
      behind = r.recovery - recs[idx].seq;
      behind_window = !r.take_any && !(delta != 0 && delta < 16'h8000) && behind >= r.hist_len;
      // A copy from before a row write is a duplicate once the new stream
      // committed its number
      stale_seen = recs[idx].writes != 0 && !r.take_any && !(delta != 0 && delta < 16'h8000) &&
          behind < r.hist_len && r.history[behind];
      pass = good && recs[idx].state == 0 && !behind_window && !stale_seen;
      model_late_rogue = good && recs[idx].state == 0 && behind_window;
      if (model_late_rogue) rows[recs[idx].stream].counters[3]++;
      if (good && recs[idx].state == 0 && stale_seen) rows[recs[idx].stream].counters[1]++;
    end
    if (good && recs[idx].state == 2) rows[recs[idx].stream].counters[1]++;
    if (pass) begin
      recs[idx].state = 1;
    end else begin
      if (!recs[idx].parked) begin
        foreach (recs[i]) begin
          if (i != idx && model_partners(recs[i], recs[idx])) recs[i].parked = 0;
        end
      end
      recs[idx].valid = 0;
    end
    return pass;
  endfunction

  function automatic void model_done(int unsigned ctx, bit slot, bit admitted);
    int unsigned idx;
    idx = 2 * ctx + slot;
    if (!recs[idx].valid || recs[idx].state != 1) begin
      $error("tb_frer: done message for record %0d not expected", idx);
      errors++;
      return;
    end
    // A copy from before a write of its row commits nothing, but once
    // admitted it has left, and its partner loses the number all the same
    if (admitted && recs[idx].writes == 0)
      model_commit(recs[idx].stream, recs[idx].seq, recs[idx].lost_counted);
    foreach (recs[i]) begin
      if (i != idx && model_partners(recs[i], recs[idx])) begin
        recs[i].parked = 0;
        if (admitted) recs[i].state = 2;
      end
    end
    recs[idx].valid = 0;
  endfunction

  function automatic gft_tbl_rsp_t model_table(gft_tbl_req_t t);
    gft_tbl_rsp_t a;
    int unsigned s;
    int unsigned c;
    bit counter;
    a = '0;
    counter = t.index[15];
    s = counter ? t.index[14:3] : t.index[14:0];
    c = t.index[2:0];
    if ((t.op != TblRead && t.op != TblWrite) || s >= NumStreams || (counter && c == 7)) begin
      a.err = 1;
      return a;
    end
    if (counter) begin
      a.data = TblDataW'(rows[s].counters[c]);
      if (t.op == TblWrite) rows[s].counters[c] = 0;
      return a;
    end
    if (t.op == TblWrite && t.data[1:0] == 3 && (t.data[25:19] < 2 || t.data[25:19] > MaxH)) begin
      a.err = 1;
      return a;
    end
    if (t.op == TblWrite && t.data[43] && t.data[46:44] < 2) begin
      a.err = 1;
      return a;
    end
    a.data[1:0] = 2'(rows[s].mode);
    a.data[18:2] = rows[s].split_mask;
    a.data[25:19] = 7'(rows[s].hist_len);
    a.data[41:26] = 16'(rows[s].reset_ticks);
    a.data[42] = rows[s].keep;
    a.data[43] = rows[s].latent_en;
    a.data[46:44] = 3'(rows[s].latent_paths);
    a.data[62:47] = 16'(rows[s].latent_difference);
    a.data[78:63] = 16'(rows[s].latent_period);
    a.data[94:79] = 16'(rows[s].latent_reset_period);
    a.data[95] = rows[s].rogue_ahead;
    if (t.op == TblWrite) begin
      rows[s].mode = t.data[1:0];
      rows[s].split_mask = t.data[18:2];
      rows[s].hist_len = t.data[25:19];
      rows[s].reset_ticks = t.data[41:26];
      rows[s].keep = t.data[42];
      rows[s].latent_en = t.data[43];
      rows[s].latent_paths = t.data[46:44];
      rows[s].latent_difference = t.data[62:47];
      rows[s].latent_period = t.data[78:63];
      rows[s].latent_reset_period = t.data[94:79];
      rows[s].rogue_ahead = t.data[95];
      rows[s].recovery = 0;
      rows[s].history = 0;
      rows[s].take_any = 1;
      rows[s].gen = 0;
      rows[s].last_pass = now.tick;
      // A parked copy cut off from its accepted copy by a second write loses its number
      foreach (recs[i]) begin
        if (recs[i].valid && recs[i].stream == s) begin
          recs[i].writes++;
          if (recs[i].writes == 2 && recs[i].parked && recs[i].discard == 0) recs[i].state = 2;
        end
      end
    end
    return a;
  endfunction

  // ---------------------------------------------------------------------
  // Monitor: apply each accepted message to the model and check the answer
  // exactly Latency cycles later
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    int kind;  // 0 response, 1 verdict, 2 table
    gft_frer_rsp_t rsp;
    gft_frer_verdict_t verdict;
    gft_tbl_rsp_t tbl;
  } expect_t;

  expect_t expected[$];

  // Verdicts of ends taken beside the lanes, which come in a free cycle
  expect_t verdicts_owed[$];
  localparam int unsigned OwedBound = 96;

  // Per copy bookkeeping for the scenario drivers
  typedef struct {
    int unsigned stream;
    bit [15:0] seq;
    bit good;
    bit admit;
    gft_frer_role_e role;
  } copy_t;

  copy_t in_slot[2*NumCtx];
  bit verdict_seen[2*NumCtx];
  bit verdict_pass[2*NumCtx];
  bit rsp_seen[2*NumCtx];
  gft_frer_rsp_t rsp_got[2*NumCtx];
  int unsigned delivered[int unsigned];
  int unsigned duplicates = 0;
  bit model_on = 1'b1;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      // Answers due now; a verdict or table answer must be expected
      bit verdict_due;
      bit table_due;
      verdict_due = 0;
      table_due   = 0;
      while (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t e;
        e = expected.pop_front();
        if (e.kind == 1) verdict_due = 1;
        if (e.kind == 2) table_due = 1;
        case (e.kind)
          0: check(rsp == e.rsp, $sformatf("response %p, model %p", rsp, e.rsp));
          1: begin
            check(verdict_valid && verdict == e.verdict, $sformatf(
                  "verdict %0d %p, model %p", verdict_valid, verdict, e.verdict));
          end
          default: begin
            check(tbl_rsp_valid && tbl_rsp == e.tbl, $sformatf(
                  "table answer %p, model %p", tbl_rsp, e.tbl));
          end
        endcase
      end
      if (verdict_valid && !verdict_due) begin
        bit found;
        found = 0;
        foreach (verdicts_owed[i]) begin
          if (!found && verdicts_owed[i].verdict.ctx == verdict.ctx &&
              verdicts_owed[i].verdict.slot == verdict.slot) begin
            check(!verdict.pass, $sformatf("verdict %p of an end taken beside the lanes", verdict));
            verdicts_owed.delete(i);
            found = 1;
          end
        end
        check(found, "verdict only in answer to an end message");
      end else begin
        check(verdict_valid == verdict_due, "verdict only in answer to an end message");
      end
      foreach (verdicts_owed[i]) begin
        check(verdicts_owed[i].due > cycle,
              $sformatf("no verdict for context %0d slot %0d in time",
                        verdicts_owed[i].verdict.ctx, verdicts_owed[i].verdict.slot));
      end
      check(tbl_rsp_valid == table_due, "table answer only in answer to a request");

      // Messages accepted in this cycle, in the order the pipeline takes them
      if (req_valid) begin
        expect_t e;
        e = '{due: cycle + Latency, kind: 0, rsp: model_header(req), default: '0};
        expected.push_back(e);
      end
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (end_valid[i] && end_ready[i]) begin
          expect_t e;
          bit beside;
          e = '{due: cycle + Latency, kind: 1, default: '0};
          e.verdict.ctx = CtxW'(i);
          e.verdict.slot = end_msg[i].slot;
          beside = !end_msg[i].good && recs[2*i+end_msg[i].slot].discard == 0;
          e.verdict.pass = model_end(i, end_msg[i].slot, end_msg[i].good, end_msg[i].ended_bad);
          e.verdict.rogue = model_late_rogue;
          // A frame that ended bad gets no verdict, and one that is not good
          // otherwise gets one that does not pass in a free cycle
          if (beside && !end_msg[i].ended_bad) begin
            e.due = cycle + OwedBound;
            verdicts_owed.push_back(e);
          end else if (!end_msg[i].ended_bad) begin
            expected.push_back(e);
          end
        end
        if (done_valid[i] && done_ready[i]) begin
          model_done(i, done_msg[i].slot, done_msg[i].admitted);
          if (done_msg[i].admitted) begin
            int unsigned k;
            k = key(in_slot[2*i+done_msg[i].slot].stream, in_slot[2*i+done_msg[i].slot].seq);
            if (delivered.exists(k)) begin
              duplicates++;
              $error("tb_frer: stream %0d number %0h delivered twice",
                     in_slot[2*i+done_msg[i].slot].stream, in_slot[2*i+done_msg[i].slot].seq);
            end
            delivered[k] = 1;
          end
        end
      end
      if (tbl_req_valid && tbl_req_ready) begin
        expect_t e;
        e = '{due: cycle + Latency, kind: 2, tbl: model_table(tbl_req), default: '0};
        expected.push_back(e);
      end
    end
  end

  // Ends taken that get a verdict, oldest first, so that the verdict of a
  // discarded copy is not taken for a later copy of the same slot
  typedef struct {
    int unsigned ctx;
    bit slot;
    bit discarded;
  } judged_t;

  judged_t judged[$];

  // Verdicts and responses for the drivers
  always @(posedge clk) begin
    if (verdict_valid) begin
      bit discarded;
      discarded = 0;
      foreach (judged[i]) begin
        if (judged[i].ctx == verdict.ctx && judged[i].slot == verdict.slot) begin
          discarded = judged[i].discarded;
          judged.delete(i);
          break;
        end
      end
      if (!discarded) begin
        verdict_seen[2*verdict.ctx+verdict.slot] = 1;
        verdict_pass[2*verdict.ctx+verdict.slot] = verdict.pass;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  longint unsigned last_header = 0;
  semaphore header_port = new(1);

  task automatic table_op(input gft_tbl_op_e op, input int unsigned index,
                          input logic [TblDataW-1:0] data, output gft_tbl_rsp_t answer);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req.op = op;
    tbl_req.index = 16'(index);
    tbl_req.data = data;
    // Sample ready in the middle of the cycle, after the inputs settled
    forever begin
      #1;
      if (tbl_req_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
    repeat (Latency - 1) @(posedge clk);
    @(negedge clk);
    answer = tbl_rsp;
  endtask

  task automatic write_stream(input int unsigned s, input int unsigned mode,
                              input int unsigned hist, input int unsigned mask = 0,
                              input bit keep = 0, input int unsigned reset_ticks = 0,
                              input int unsigned paths = 0, input int unsigned difference = 0,
                              input int unsigned period = 0, input int unsigned reset_period = 0,
                              input bit rogue_ahead = 0);
    logic [TblDataW-1:0] data;
    gft_tbl_rsp_t answer;
    data = '0;
    data[1:0] = 2'(mode);
    data[18:2] = MaskW'(mask);
    data[25:19] = 7'(hist);
    data[41:26] = 16'(reset_ticks);
    data[42] = keep;
    data[43] = (paths != 0);
    data[46:44] = 3'(paths);
    data[62:47] = 16'(difference);
    data[78:63] = 16'(period);
    data[94:79] = 16'(reset_period);
    data[95] = rogue_ahead;
    table_op(TblWrite, s, data, answer);
    check(!answer.err, $sformatf("row write of stream %0d", s));
  endtask

  // History length within the build's range
  function automatic int unsigned fit(int unsigned want);
    return (want > MaxH) ? MaxH : want;
  endfunction

  // Send one header; two headers are at least two cycles apart
  task automatic header(input int unsigned ctx, input bit slot, input int unsigned s,
                        input bit [15:0] seq, input bit rtag = 1, input bit discard = 0);
    header_port.get(1);
    @(negedge clk);
    while (cycle < last_header + 2) @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.ctx = CtxW'(ctx);
    req.slot = slot;
    req.port = PortW'(ctx);
    req.stream_valid = 1'b1;
    req.stream = StreamW'(s);
    req.rtag = rtag;
    req.seq = seq;
    req.discard = discard;
    last_header = cycle;
    rsp_seen[2*ctx+slot] = 0;
    in_slot[2*ctx+slot].stream = s;
    in_slot[2*ctx+slot].seq = seq;
    verdict_seen[2*ctx+slot] = 0;
    @(negedge clk);
    req_valid = 1'b0;
    header_port.put(1);
    repeat (Latency - 1) @(posedge clk);
    @(negedge clk);
    rsp_got[2*ctx+slot] = rsp;
    rsp_seen[2*ctx+slot] = 1;
    in_slot[2*ctx+slot].role = rsp.role;
  endtask

  // Ends each context still owes, in header order, as a writer sends them.
  // Copies discarded at the header get a good end from end_discards unless
  // a case sends their ends itself.
  typedef struct {
    bit slot;
    bit discarded;
  } owed_t;

  typedef struct {
    longint unsigned due;
    int unsigned ctx;
    bit slot;
  } asked_t;

  owed_t owed[NumCtx][$];
  asked_t asked[$];
  semaphore end_port[NumCtx];
  bit auto_discard_ends = 1'b1;

  function automatic bit recovers(gft_frer_role_e role);
    return (role == FrerAccepted) || (role == FrerParked);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (end_valid[i] && end_ready[i] && owed[i].size() > 0) begin
          if (!end_msg[i].ended_bad) begin
            judged.push_back('{ctx: i, slot: end_msg[i].slot, discarded: owed[i][0].discarded});
          end
          void'(owed[i].pop_front());
        end
      end
      while (asked.size() > 0 && asked[0].due == cycle) begin
        asked_t q;
        q = asked.pop_front();
        if (rsp.role != FrerNone) begin
          owed[q.ctx].push_back('{slot: q.slot, discarded: (rsp.role == FrerDiscarded)});
        end
      end
      if (req_valid) asked.push_back('{due: cycle + Latency, ctx: req.ctx, slot: req.slot});
    end
  end

  function automatic bit discard_first(int unsigned ctx);
    return auto_discard_ends && (owed[ctx].size() > 0) && owed[ctx][0].discarded;
  endfunction

  // Cycle of the last word of each context's next end, if a case sets one;
  // else the end is offered as its last word arrives
  longint unsigned last_word[NumCtx];
  bit last_word_set[NumCtx];
  bit end_fresh[NumCtx];

  initial foreach (end_fresh[i]) end_fresh[i] = 1'b1;

  always @(posedge clk) begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (end_valid[i] && end_ready[i]) end_fresh[i] <= 1'b1;
    end
  end

  // Count the cycles since the last word in every end message, as a writer does
  always @(negedge clk) begin
    #2;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (end_valid[i]) begin
        longint unsigned gone;
        if (end_fresh[i]) begin
          if (!last_word_set[i]) last_word[i] = cycle;
          last_word_set[i] = 1'b0;
          end_fresh[i] = 1'b0;
        end
        gone = cycle - last_word[i];
        end_msg[i].elapsed = (gone > 511) ? 9'd511 : 9'(gone);
      end
    end
  end

  // Present one end until it is taken
  task automatic offer_end(input int unsigned ctx, input bit slot, input bit good,
                           input bit ended_bad, input bit over_sdu = 1'b0);
    @(negedge clk);
    end_valid[ctx] = 1'b1;
    end_msg[ctx].ctx = CtxW'(ctx);
    end_msg[ctx].slot = slot;
    end_msg[ctx].good = good;
    end_msg[ctx].ended_bad = ended_bad;
    end_msg[ctx].over_sdu = over_sdu;
    forever begin
      #1;
      if (end_ready[ctx]) break;
      @(negedge clk);
    end
    @(negedge clk);
    end_valid[ctx] = 1'b0;
  endtask

  // Offer an end message; returns once it was taken
  task automatic send_end(input int unsigned ctx, input bit slot, input bit good,
                          input bit ended_bad = 1'b0, input bit over_sdu = 1'b0);
    forever begin
      while (discard_first(ctx)) @(negedge clk);
      end_port[ctx].get(1);
      if (!discard_first(ctx)) break;
      end_port[ctx].put(1);
    end
    offer_end(ctx, slot, good, ended_bad, over_sdu);
    end_port[ctx].put(1);
  endtask

  // End the discarded copies at the head of a context's list
  task automatic end_discards(input int unsigned ctx);
    forever begin
      @(posedge clk);
      if (discard_first(ctx) && end_port[ctx].try_get(1)) begin
        if (discard_first(ctx)) offer_end(ctx, owed[ctx][0].slot, 1'b0, 1'b0);
        end_port[ctx].put(1);
      end
    end
  endtask

  // Start the enders outside the main process, whose cases wait on their forks
  initial begin
    foreach (end_port[i]) begin
      end_port[i] = new(1);
      fork
        automatic int unsigned ctx = i;
        end_discards(ctx);
      join_none
    end
  end

  task automatic send_done(input int unsigned ctx, input bit slot, input bit admitted);
    @(negedge clk);
    done_valid[ctx] = 1'b1;
    done_msg[ctx].ctx = CtxW'(ctx);
    done_msg[ctx].slot = slot;
    done_msg[ctx].admitted = admitted;
    forever begin
      #1;
      if (done_ready[ctx]) break;
      @(negedge clk);
    end
    @(negedge clk);
    done_valid[ctx] = 1'b0;
  endtask

  task automatic wait_verdict(input int unsigned ctx, input bit slot, output bit pass);
    while (!verdict_seen[2*ctx+slot]) @(posedge clk);
    pass = verdict_pass[2*ctx+slot];
  endtask

  // End, verdict and done of one copy
  task automatic finish(input int unsigned ctx, input bit slot, input bit good, input bit admitted,
                        output bit pass);
    send_end(ctx, slot, good);
    wait_verdict(ctx, slot, pass);
    if (pass) send_done(ctx, slot, admitted);
  endtask

  task automatic settle();
    repeat (12) @(posedge clk);
  endtask

  // One copy with a role that passes on its own
  task automatic deliver(input int unsigned ctx, input bit slot, input int unsigned s,
                         input bit [15:0] seq);
    bit pass;
    header(ctx, slot, s, seq);
    if (recovers(rsp_got[2*ctx+slot].role)) finish(ctx, slot, 1, 1, pass);
  endtask

  function automatic longint unsigned model_counter(int unsigned s, int unsigned c);
    return rows[s].counters[c];
  endfunction

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  int unsigned slot_of[NumCtx];

  function automatic bit next_slot(int unsigned ctx);
    bit s;
    s = slot_of[ctx][0];
    slot_of[ctx]++;
    return s;
  endfunction

  task automatic expect_role(input int unsigned ctx, input bit slot, input gft_frer_role_e role,
                             input gft_drop_e reason, input string what);
    check(rsp_got[2*ctx+slot].role == role && rsp_got[2*ctx+slot].reason == reason, $sformatf(
          "%s: role %s reason %s",
          what,
          rsp_got[2*ctx+slot].role.name(),
          rsp_got[2*ctx+slot].reason.name()
          ));
  endtask

  task automatic case_wrap(input int unsigned s, input int unsigned h);
    bit sa;
    bit pass;
    $display("tb_frer: sequence wrap, history %0d", h);
    write_stream(s, 3, h);
    // Leave a gap only where the history can bridge it
    for (int n = -6; n <= 3; n++) begin
      if (n == -2 && h >= 3) continue;
      sa = next_slot(0);
      deliver(0, sa, s, 16'(n));
    end
    // A late number across zero is taken once
    sa = next_slot(1);
    header(1, sa, s, 16'hfffe);
    expect_role(1, sa, (h >= 6) ? FrerAccepted : FrerDiscarded,
                (h >= 6) ? DropNone : DropFrerRogue, "late number across zero");
    if (recovers(rsp_got[2+sa].role)) finish(1, sa, 1, 1, pass);
    sa = next_slot(1);
    header(1, sa, s, 16'h0003);
    expect_role(1, sa, FrerDiscarded, DropFrerDuplicate, "duplicate after wrap");
    // Rogue: far behind the window
    sa = next_slot(1);
    header(1, sa, s, 16'(3 - h));
    expect_role(1, sa, FrerDiscarded, DropFrerRogue, "rogue number");
    settle();
  endtask

  task automatic case_take_any(input int unsigned s);
    bit sa;
    bit pass;
    $display("tb_frer: take-any after a row write");
    write_stream(s, 3, fit(4));
    for (int n = 100; n < 104; n++) begin
      sa = next_slot(0);
      deliver(0, sa, s, 16'(n));
    end
    write_stream(s, 3, fit(4));
    sa = next_slot(0);
    header(0, sa, s, 16'h1000);
    expect_role(0, sa, FrerAccepted, DropNone, "take-any after a row write");
    finish(0, sa, 1, 1, pass);
    sa = next_slot(1);
    header(1, sa, s, 16'd101);
    expect_role(1, sa, FrerDiscarded, DropFrerRogue, "old number after take-any");
    settle();
  endtask

  // Zero skew: copy A then copy B of one number, two cycles apart
  task automatic pair(input int unsigned s, input bit [15:0] seq, output bit a, output bit b);
    a = next_slot(0);
    b = next_slot(1);
    fork
      header(0, a, s, seq);
      begin
        @(negedge clk);
        @(negedge clk);
        header(1, b, s, seq);
      end
    join
  endtask

  task automatic case_zero_skew(input int unsigned s);
    bit a;
    bit b;
    bit pass_a;
    bit pass_b;
    $display("tb_frer: zero skew with one path bad or refused");
    write_stream(s, 3, fit(8));
    pair(s, 16'd10, a, b);
    expect_role(0, a, FrerAccepted, DropNone, "first copy");
    expect_role(1, b, FrerParked, DropNone, "second copy");
    finish(0, a, 0, 1, pass_a);
    finish(1, b, 1, 1, pass_b);
    check(!pass_a && pass_b, "copy A bad: copy B passes");
    pair(s, 16'd11, a, b);
    finish(0, a, 1, 0, pass_a);
    finish(1, b, 1, 1, pass_b);
    check(pass_a && pass_b, "copy A not admitted: copy B passes");
    pair(s, 16'd12, a, b);
    finish(0, a, 1, 1, pass_a);
    finish(1, b, 1, 1, pass_b);
    check(pass_a && !pass_b, "copy A admitted: copy B discarded");
    settle();
  endtask

  // Counterexamples of the message model
  task automatic case_parked_first(input int unsigned s);
    bit a;
    bit b;
    bit pass_a;
    bit pass_b;
    $display("tb_frer: parked copy ending before the accepted one");
    write_stream(s, 3, fit(8));

    // The parked copy's end waits for the accepted copy, which is refused
    pair(s, 16'd20, a, b);
    fork
      send_end(1, b, 1);
      begin
        repeat (20) @(posedge clk);
        check(!verdict_seen[2+b], "parked end held while the accepted copy arrives");
        finish(0, a, 1, 0, pass_a);
      end
    join
    wait_verdict(1, b, pass_b);
    check(pass_a && pass_b, "accepted copy refused: parked copy passes");
    send_done(1, b, 1);

    // Same, with the accepted copy admitted
    pair(s, 16'd21, a, b);
    fork
      send_end(1, b, 1);
      finish(0, a, 1, 1, pass_a);
    join
    wait_verdict(1, b, pass_b);
    check(pass_a && !pass_b, "accepted copy admitted: parked copy discarded");

    // The accepted copy passes first and is then refused
    pair(s, 16'd22, a, b);
    send_end(0, a, 1);
    wait_verdict(0, a, pass_a);
    fork
      send_end(1, b, 1);
      begin
        repeat (10) @(posedge clk);
        send_done(0, a, 0);
      end
    join
    wait_verdict(1, b, pass_b);
    check(pass_a && pass_b, "passed copy refused: parked copy passes");
    send_done(1, b, 1);
    settle();
  endtask

  task automatic case_bad_number(input int unsigned s);
    bit a;
    bit pass;
    $display("tb_frer: corrupted number in a copy that ends bad");
    write_stream(s, 3, fit(8));
    for (int n = 30; n < 33; n++) begin
      a = next_slot(0);
      deliver(0, a, s, 16'(n));
    end
    a = next_slot(1);
    header(1, a, s, 16'd30 + 16'd3000);
    expect_role(1, a, FrerAccepted, DropNone, "corrupted number far ahead accepted");
    finish(1, a, 0, 1, pass);
    check(!pass, "corrupted copy far ahead ends bad");
    a = next_slot(1);
    header(1, a, s, 16'd33);
    expect_role(1, a, FrerAccepted, DropNone, "corrupted number within the history accepted");
    finish(1, a, 0, 1, pass);
    check(!pass, "corrupted copy ends bad");
    a = next_slot(1);
    header(1, a, s, 16'd31);
    expect_role(1, a, FrerDiscarded, DropFrerDuplicate, "window did not move");
    a = next_slot(0);
    deliver(0, a, s, 16'd33);
    check(delivered.exists(key(s, 33)), "next number passes");
    settle();
  endtask

  task automatic case_two_pending(input int unsigned s);
    bit a0;
    bit a1;
    bit b0;
    bit b1;
    bit p0;
    bit p1;
    bit p2;
    bit p3;
    $display("tb_frer: two paths with different pending numbers");
    write_stream(s, 3, fit(8));
    a0 = next_slot(0);
    b0 = next_slot(1);
    header(0, a0, s, 16'd40);
    header(1, b0, s, 16'd41);
    expect_role(0, a0, FrerAccepted, DropNone, "path A number 40");
    expect_role(1, b0, FrerAccepted, DropNone, "path B number 41");
    a1 = next_slot(0);
    b1 = next_slot(1);
    header(0, a1, s, 16'd41);
    header(1, b1, s, 16'd40);
    expect_role(0, a1, FrerParked, DropNone, "path A number 41");
    expect_role(1, b1, FrerParked, DropNone, "path B number 40");
    fork
      finish(0, a0, 1, 1, p0);
      finish(1, b0, 1, 1, p1);
    join
    fork
      finish(0, a1, 1, 1, p2);
      finish(1, b1, 1, 1, p3);
    join
    check(p0 && p1 && !p2 && !p3, "each number passes once");
    settle();
  endtask

  task automatic case_modes();
    bit a;
    $display("tb_frer: split, pass, off and no R-tag");
    write_stream(1, 2, 2, 17'h0000a);
    for (int n = 0; n < 3; n++) begin
      a = next_slot(2);
      header(2, a, 1, 16'h5555, 0);
      check(
          rsp_got[4+a].split && rsp_got[4+a].seq == 16'(n) &&
            rsp_got[4+a].split_mask == 17'h0000a && rsp_got[4+a].rtag_op == RtagInsert,
          "split draws the generation number");
    end
    write_stream(2, 1, 2);
    a = next_slot(2);
    header(2, a, 2, 16'd7);
    check(rsp_got[4+a].role == FrerNone && !rsp_got[4+a].drop, "pass mode");
    write_stream(3, 3, fit(4), 0, 1);
    a = next_slot(2);
    header(2, a, 3, 16'd7, 0);
    check(rsp_got[4+a].role == FrerNone && rsp_got[4+a].rtag_op == RtagKeep, "no R-tag");
    a = next_slot(2);
    header(2, a, 3, 16'd7, 1, 1);
    check(rsp_got[4+a].role == FrerNone, "discarded frame");
    settle();
  endtask

  // Commits ahead by more than one count as out of order, as do late ones
  task automatic case_out_of_order(input int unsigned s);
    bit a;
    bit [15:0] numbers[5] = '{16'd50, 16'd51, 16'd54, 16'd53, 16'd55};
    $display("tb_frer: out of order commits ahead and behind");
    write_stream(s, 3, fit(8));
    foreach (numbers[i]) begin
      a = next_slot(0);
      deliver(0, a, s, numbers[i]);
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("number %0d", numbers[i]));
    end
    check(model_counter(s, 2) == 2, $sformatf(
          "model counts numbers 54 and 53 out of order, %0d", model_counter(s, 2)));
    settle();
  endtask

  task automatic case_reset_timer(input int unsigned s);
    bit a;
    bit pass;
    gft_tbl_rsp_t answer;
    $display("tb_frer: reset timer");
    write_stream(s, 3, fit(4), 0, 0, 5);
    a = next_slot(0);
    deliver(0, a, s, 16'd500);
    settle();
    // Hold the model off while the sweeper runs, then apply its reset
    model_on = 1'b0;
    now.tick = now.tick + 16'd6;
    repeat (2 * NumStreams + 20) @(posedge clk);
    rows[s].take_any = 1;
    rows[s].counters[5]++;
    model_on = 1'b1;
    a = next_slot(0);
    header(0, a, s, 16'd100);
    expect_role(0, a, FrerAccepted, DropNone, "take-any after the reset timer");
    finish(0, a, 1, 1, pass);
    table_op(TblRead, 16'h8000 + s * 8 + 5, '0, answer);
    check(answer.data[63:0] == 1, "one reset counted");
    settle();
  endtask

  // A number ahead of the window by the history length or more restarts it,
  // and a number is never passed twice: each one below is offered again
  // from the other path after it passed, and only numbers behind the
  // window are rogue
  task automatic case_window_restart(input int unsigned s, input int unsigned h);
    bit a;
    bit b;
    bit pass;
    bit [15:0] first;
    bit [15:0] far;
    $display("tb_frer: window restart ahead, history %0d", h);
    clear_counters(s);
    write_stream(s, 3, h);
    first = 16'd60;
    a = next_slot(0);
    deliver(0, a, s, first);

    // Exactly the history length ahead: passed, the window restarts there
    a = next_slot(0);
    header(0, a, s, 16'(first + h));
    expect_role(0, a, FrerAccepted, DropNone, "history length ahead");
    finish(0, a, 1, 1, pass);
    check(pass, "history length ahead passes");
    b = next_slot(1);
    header(1, b, s, 16'(first + h));
    expect_role(1, b, FrerDiscarded, DropFrerDuplicate, "history length ahead, again");

    // A skipped number still in the new window passes once
    b = next_slot(1);
    header(1, b, s, 16'(first + 1));
    expect_role(1, b, FrerAccepted, DropNone, "skipped number inside the new window");
    finish(1, b, 1, 1, pass);
    check(pass, "skipped number passes");
    a = next_slot(0);
    header(0, a, s, 16'(first + 1));
    expect_role(0, a, FrerDiscarded, DropFrerDuplicate, "skipped number, again");

    // Far ahead: the old window is behind it and rogue
    far = 16'(first + h + 1000);
    a = next_slot(0);
    deliver(0, a, s, far);
    check(delivered.exists(key(s, far)), "number far ahead passes");
    for (int k = 0; k <= h; k++) begin
      b = next_slot(1);
      header(1, b, s, 16'(first + k));
      expect_role(1, b, FrerDiscarded, DropFrerRogue, $sformatf("%0d behind the restarted window",
                                                            first + k));
    end
    b = next_slot(1);
    header(1, b, s, far);
    expect_role(1, b, FrerDiscarded, DropFrerDuplicate, "far number, again");

    // A pending copy whose number a restart leaves behind is rogue at its end
    a = next_slot(0);
    header(0, a, s, 16'(far + 1));
    expect_role(0, a, FrerAccepted, DropNone, "next number pending");
    b = next_slot(1);
    deliver(1, b, s, 16'(far + 1 + h + 5));
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(!pass, "pending copy left behind by a restart is not passed");

    // Half the sequence space less the history ahead is the farthest new
    // number, and the old number is then behind the window
    a = next_slot(0);
    header(0, a, s, 16'(far + 1 + h + 5 + 32768 - h));
    expect_role(0, a, FrerDiscarded, DropFrerRogue, "half the space less the history ahead");
    a = next_slot(0);
    deliver(0, a, s, 16'(far + 1 + h + 5 + 32767 - h));
    b = next_slot(1);
    header(1, b, s, 16'(far + 1 + h + 5));
    expect_role(1, b, FrerDiscarded, DropFrerRogue, "old number half the space behind");
    settle();
  endtask

  // A stray number far ahead of a running stream, then the next good
  // numbers, under the restart rule and under the rule of IEEE 802.1CB
  task automatic case_rogue_ahead(input int unsigned s, input int unsigned h, input bit ieee);
    bit a;
    bit pass;
    bit [15:0] first;
    $display("tb_frer: stray number far ahead, history %0d, %s rule", h,
             ieee ? "IEEE 802.1CB" : "restart");
    clear_counters(s);
    write_stream(s, 3, h, 0, 0, 0, 0, 0, 0, 0, ieee);
    // Numbers apart from every other case of the stream
    first = ieee ? 16'd4000 : 16'd500;
    for (int k = 0; k < 3; k++) begin
      a = next_slot(0);
      deliver(0, a, s, 16'(first + k));
    end

    // Stray copies exactly the history length ahead and far ahead
    a = next_slot(0);
    header(0, a, s, 16'(first + 2 + h));
    if (ieee) begin
      expect_role(0, a, FrerDiscarded, DropFrerRogue, "stray number the history length ahead");
    end else begin
      expect_role(0, a, FrerAccepted, DropNone, "stray number the history length ahead");
      finish(0, a, 1, 1, pass);
      check(pass, "stray number passes under the restart rule");
    end
    a = next_slot(0);
    header(0, a, s, 16'(first + 2 + h + 900));
    if (ieee) begin
      expect_role(0, a, FrerDiscarded, DropFrerRogue, "stray number far ahead");
    end else begin
      expect_role(0, a, FrerAccepted, DropNone, "stray number far ahead");
      finish(0, a, 1, 1, pass);
    end

    // The next good numbers
    for (int k = 3; k < 6; k++) begin
      a = next_slot(0);
      header(0, a, s, 16'(first + k));
      if (ieee) begin
        expect_role(0, a, FrerAccepted, DropNone, $sformatf("good number %0d after strays",
                                                             first + k));
        finish(0, a, 1, 1, pass);
        check(pass, "good number after strays passes");
      end else begin
        expect_role(0, a, FrerDiscarded, DropFrerRogue, $sformatf("good number %0d behind restart",
                                                              first + k));
      end
    end
    settle();
    expect_counter(s, 3, ieee ? 2 : 3, "rogue count after strays");
  endtask

  // A stray number almost half the sequence space ahead while the other
  // path lags by up to the history less one: no late copy passes twice
  task automatic case_stray_half(input int unsigned s, input int unsigned h, input bit ieee);
    bit a;
    bit b;
    bit pass;
    bit [15:0] first;
    bit [15:0] recovery;
    int unsigned lag;
    $display("tb_frer: stray number half the space ahead, history %0d, %s rule", h,
             ieee ? "IEEE 802.1CB" : "restart");
    clear_counters(s);
    write_stream(s, 3, h, 0, 0, 0, 0, 0, 0, 0, ieee);
    first = ieee ? 16'd9000 : 16'd8000;
    lag = (h > 1) ? h - 1 : 1;
    for (int unsigned k = 0; k < lag + 1; k++) begin
      a = next_slot(0);
      deliver(0, a, s, 16'(first + k));
    end
    recovery = 16'(first + lag);

    // Strays at half the space less one, and at half the space less the history
    foreach (int_pair[i]) begin
      a = next_slot(0);
      header(0, a, s, 16'(recovery + int_pair[i]));
      expect_role(0, a, FrerDiscarded, DropFrerRogue, $sformatf("stray %0d ahead", int_pair[i]));
    end

    // The farthest restart under the restart rule
    if (!ieee) begin
      a = next_slot(0);
      deliver(0, a, s, 16'(recovery + 32767 - h));
    end

    // The lagging path's copies of the committed numbers
    for (int unsigned k = 0; k < lag + 1; k++) begin
      b = next_slot(1);
      header(1, b, s, 16'(first + k));
      if (recovers(rsp_got[2+b].role)) begin
        finish(1, b, 1, 1, pass);
        check(!pass, $sformatf("late copy of %0d not passed again", first + k));
      end else begin
        check(rsp_got[2+b].reason == (ieee ? DropFrerDuplicate : DropFrerRogue), $sformatf(
              "late copy of %0d: reason %s", first + k, rsp_got[2+b].reason.name()));
      end
    end
    settle();
  endtask

  int unsigned int_pair[2];

  // Start a reused stream with its counters at zero
  task automatic clear_counters(input int unsigned s);
    gft_tbl_rsp_t answer;
    for (int unsigned c = 0; c < 7; c++) table_op(TblWrite, 16'h8000 + s * 8 + c, '0, answer);
  endtask

  // A copy that ends good after its number left the window is rogue
  task automatic case_end_behind(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    int unsigned h;
    gft_tbl_rsp_t answer;
    h = fit(4);
    $display("tb_frer: copy ending good after its number left the window");
    clear_counters(s);
    write_stream(s, 3, h);
    a = next_slot(0);
    deliver(0, a, s, 16'd79);
    a = next_slot(0);
    header(0, a, s, 16'd80);
    expect_role(0, a, FrerAccepted, DropNone, "number 80 pending");
    for (int n = 81; n <= 80 + h; n++) begin
      b = next_slot(1);
      deliver(1, b, s, 16'(n));
    end
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(!pass, "copy behind the window is not passed at its end");
    table_op(TblRead, 16'h8000 + s * 8 + 3, '0, answer);
    check(answer.data[63:0] == 1, $sformatf("one rogue copy, counter reads %0d",
                                            answer.data[63:0]));
    settle();
  endtask

  // A number counted lost when it left the window is taken back when it
  // commits after all
  task automatic case_lost_commit(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    int unsigned h;
    longint unsigned lost_before;
    gft_tbl_rsp_t answer;
    h = fit(4);
    $display("tb_frer: lost count of a number that commits late");
    clear_counters(s);
    write_stream(s, 3, h);
    a = next_slot(0);
    deliver(0, a, s, 16'd89);
    a = next_slot(0);
    header(0, a, s, 16'd90);
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "number 90 passed at its end");
    for (int n = 91; n <= 90 + h; n++) begin
      b = next_slot(1);
      deliver(1, b, s, 16'(n));
    end
    settle();
    table_op(TblRead, 16'h8000 + s * 8 + 4, '0, answer);
    lost_before = answer.data[63:0];
    send_done(0, a, 1);
    settle();
    table_op(TblRead, 16'h8000 + s * 8 + 4, '0, answer);
    check(answer.data[63:0] + 1 == lost_before, $sformatf(
          "lost count %0d after the late commit, %0d before", answer.data[63:0], lost_before));
    settle();
  endtask

  // A number passed before its row was written again commits nothing when
  // its done message comes after the write, so the new window and the lost
  // count stay as the new stream left them
  task automatic case_take_any_commit(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    longint unsigned lost_before;
    gft_tbl_rsp_t answer;
    $display("tb_frer: done message of a copy passed before its row was written");
    write_stream(s, 3, fit(4));
    clear_counters(s);
    a = next_slot(0);
    deliver(0, a, s, 16'd1010);
    a = next_slot(0);
    header(0, a, s, 16'd1011);
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "number 1011 passed at its end");
    write_stream(s, 3, fit(4));
    b = next_slot(1);
    deliver(1, b, s, 16'd1200);
    send_done(0, a, 1);
    settle();
    expect_counter(s, 4, 0, "no number lost after the row write");
    expect_counter(s, 0, 2, "1010 and 1200 passed, 1011 committed nothing");
    expect_counter(s, 2, 0, "nothing out of order");

    // A number counted lost while pending still has its count taken back
    a = next_slot(0);
    header(0, a, s, 16'd1201);
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "number 1201 passed at its end");
    for (int n = 1202; n <= 1201 + fit(4); n++) begin
      b = next_slot(1);
      deliver(1, b, s, 16'(n));
    end
    settle();
    table_op(TblRead, 16'h8000 + s * 8 + 4, '0, answer);
    lost_before = answer.data[63:0];
    send_done(0, a, 1);
    settle();
    expect_counter(s, 4, lost_before - 1, "1201 counted lost while pending, then committed");
    settle();
  endtask

  // Latent error test over tick pulses
  bit tick_on = 0;
  longint unsigned tick_pulses = 0;
  int unsigned latent_pulses = 0;

  always @(negedge clk) now.tick_pulse <= tick_on;
  always @(posedge clk) begin
    if (now.tick_pulse) tick_pulses++;
    if (latent_error) latent_pulses++;
  end

  task automatic latent_run(input int unsigned s, input int unsigned units, input bit both,
                            inout int unsigned n);
    longint unsigned stop_at;
    bit a;
    bit b;
    bit pass_a;
    bit pass_b;
    stop_at = tick_pulses + longint'(units) * 1024;
    while (tick_pulses < stop_at) begin
      if (both) begin
        pair(s, 16'(n), a, b);
        finish(0, a, 1, 1, pass_a);
        finish(1, b, 1, 1, pass_b);
      end else begin
        a = next_slot(0);
        deliver(0, a, s, 16'(n));
      end
      n++;
    end
  endtask

  task automatic case_latent(input int unsigned s);
    int unsigned n;
    int unsigned errors_before;
    gft_tbl_rsp_t answer;
    $display("tb_frer: latent error test");
    clear_counters(s);
    write_stream(s, 3, fit(8), 0, 0, 0, 2, 2, 2, 3);
    latent_pulses = 0;
    n = 200;
    tick_on = 1;
    latent_run(s, 5, 1, n);
    check(latent_pulses == 0, $sformatf("two healthy paths: %0d latent errors", latent_pulses));
    latent_run(s, 4, 0, n);
    check(latent_pulses >= 1, "one path broken for whole periods");
    $display("tb_frer: %0d latent errors with one path broken", latent_pulses);
    latent_run(s, 4, 1, n);
    errors_before = latent_pulses;
    latent_run(s, 5, 1, n);
    check(latent_pulses == errors_before, "no latent error once the reset has taken the new balance");
    tick_on = 0;
    settle();
    rows[s].counters[6] += latent_pulses;
    table_op(TblRead, 16'h8000 + s * 8 + 6, '0, answer);
    check(answer.data[63:0] == latent_pulses, $sformatf(
          "counter 6 reads %0d, %0d interrupts", answer.data[63:0], latent_pulses));
    settle();
  endtask

  // A SPLIT frame that already has an R-tag goes to the split mask with its
  // own R-tag and leaves the sequence generator alone
  task automatic case_split_rtag(input int unsigned s);
    bit a;
    $display("tb_frer: split of a frame that already has an R-tag");
    write_stream(s, 2, 2, 17'h00002);
    a = next_slot(0);
    header(0, a, s, 16'h1234, 1);
    check(rsp_got[a].split && rsp_got[a].split_mask == 17'h00002 && !rsp_got[a].drop, $sformatf(
          "R-tagged frame sent to the split mask, split %0d mask %0h", rsp_got[a].split,
          rsp_got[a].split_mask));
    check(rsp_got[a].rtag_op == RtagKeep && rsp_got[a].seq == 16'h1234, $sformatf(
          "R-tagged frame keeps its own R-tag, %s with %0h", rsp_got[a].rtag_op.name(),
          rsp_got[a].seq));
    for (int n = 0; n < 2; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'h5555, 0);
      check(rsp_got[a].rtag_op == RtagInsert && rsp_got[a].seq == 16'(n), $sformatf(
            "frame without an R-tag draws %0d, want %0d", rsp_got[a].seq, n));
      a = next_slot(0);
      header(0, a, s, 16'h0777, 1);
      check(rsp_got[a].rtag_op == RtagKeep && rsp_got[a].seq == 16'h0777,
            "second R-tagged frame keeps its R-tag");
    end
    settle();
  endtask

  // Path a delivers every number and path b corrupts every frame, so its
  // copies end bad. They must not be counted, and the balance then moves
  // by one a number as if path b lost them all.
  task automatic case_latent_corrupt(input int unsigned s);
    longint unsigned stop_at;
    longint unsigned discarded;
    int unsigned n;
    int unsigned numbers;
    bit a;
    bit b;
    bit pass;
    gft_tbl_rsp_t answer;
    $display("tb_frer: latent error test with one path corrupting every frame");
    clear_counters(s);
    write_stream(s, 3, fit(8), 0, 0, 0, 2, 3, 4, 0);
    latent_pulses = 0;
    auto_discard_ends = 0;
    n = 400;
    numbers = 0;
    tick_on = 1;
    stop_at = tick_pulses + 3 * 4 * 1024 + 64;
    while (tick_pulses < stop_at) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      if (recovers(rsp_got[a].role)) finish(0, a, 1, 1, pass);
      b = next_slot(1);
      header(1, b, s, 16'(n));
      if (rsp_got[2+b].role != FrerNone) send_end(1, b, 0, 1);
      n++;
      numbers++;
    end
    tick_on = 0;
    auto_discard_ends = 1;
    settle();
    table_op(TblRead, 16'h8000 + s * 8 + 1, '0, answer);
    discarded = answer.data[63:0];
    check(discarded == 0, $sformatf("%0d of %0d corrupt copies counted discarded", discarded,
                                    numbers));
    check(latent_pulses >= 2, $sformatf("%0d latent errors in three periods of a corrupting path",
                                        latent_pulses));
    $display("tb_frer: %0d numbers, %0d latent errors with one path corrupting", numbers,
             latent_pulses);
    rows[s].counters[6] += latent_pulses;
    table_op(TblRead, 16'h8000 + s * 8 + 6, '0, answer);
    check(answer.data[63:0] == latent_pulses, $sformatf(
          "counter 6 reads %0d, %0d interrupts", answer.data[63:0], latent_pulses));
    settle();
  endtask

  // ---------------------------------------------------------------------
  // Two member paths with skew and loss
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned time_at;
    int unsigned ctx;
    int unsigned stream;
    bit [15:0] seq;
    bit good;
    bit admit;
  } arrival_t;

  arrival_t arrivals[$];
  int unsigned arrived_good[int unsigned];

  // Frames arrive every FrameCycles per path; a copy's end follows its
  // header after EndCycles
  localparam int unsigned FrameCycles = 24;
  localparam int unsigned EndCycles = 14;

  task automatic copy_life(input arrival_t a, input bit slot);
    bit pass;
    header(a.ctx, slot, a.stream, a.seq);
    if (rsp_got[2*a.ctx+slot].role == FrerDiscarded) begin
      repeat (EndCycles + $urandom_range(3)) @(posedge clk);
      send_end(a.ctx, slot, 0, !a.good && ($urandom_range(1) == 1));
    end else if (rsp_got[2*a.ctx+slot].role != FrerNone) begin
      repeat (EndCycles + $urandom_range(3)) @(posedge clk);
      // Half the bad copies end bad at ingress and get no verdict
      if (!a.good && ($urandom_range(1) == 1)) begin
        send_end(a.ctx, slot, 0, 1);
        pass = 0;
      end else begin
        send_end(a.ctx, slot, a.good);
        wait_verdict(a.ctx, slot, pass);
      end
      if (pass) begin
        repeat ($urandom_range(1, 6)) @(posedge clk);
        send_done(a.ctx, slot, a.admit);
      end
    end
  endtask

  task automatic run_paths(input int unsigned streams[], input int unsigned hists[],
                           input int unsigned frames, input int unsigned loss_pct,
                           input int unsigned bad_pct, input int unsigned refuse_pct,
                           input bit [15:0] first);
    int unsigned ctx_of[2];
    int unsigned base;
    int unsigned lost_both;
    int unsigned missing;
    int unsigned dup_before;
    longint unsigned start;
    $display("tb_frer: two paths, %0d streams, %0d frames, loss %0d%%, bad %0d%%, refused %0d%%",
             streams.size(), frames, loss_pct, bad_pct, refuse_pct);
    arrivals.delete();
    arrived_good.delete();
    foreach (streams[i]) write_stream(streams[i], 3, hists[i]);
    start = cycle + 20;
    dup_before = duplicates;

    // Arrival times: each path lags the source by 0 to H-1 frames
    foreach (streams[i]) begin
      for (int unsigned p = 0; p < 2; p++) begin
        longint unsigned t_prev;
        int unsigned lag;
        int unsigned ctx;
        ctx = 2 * i + p;
        lag = 0;
        t_prev = 0;
        for (int unsigned n = 0; n < frames; n++) begin
          arrival_t a;
          longint unsigned t;
          if (n % 40 == 0) lag = $urandom_range(hists[i] - 1);
          t = start + longint'(n) * FrameCycles * 2 + longint'(lag) * FrameCycles * 2 + i * 4;
          if (t < t_prev + FrameCycles) t = t_prev + FrameCycles;
          t_prev = t;
          if ($urandom_range(99) < loss_pct) continue;
          a.time_at = t;
          a.ctx = ctx;
          a.stream = streams[i];
          a.seq = first + 16'(n);
          a.good = ($urandom_range(99) >= bad_pct);
          a.admit = ($urandom_range(99) >= refuse_pct);
          arrivals.push_back(a);
          if (a.good && a.admit) arrived_good[key(a.stream, a.seq)] = 1;
        end
      end
    end
    arrivals.sort() with (item.time_at);
    auto_discard_ends = 0;

    // Play the arrivals; each copy runs on its own
    foreach (arrivals[k]) begin
      bit slot;
      while (cycle < arrivals[k].time_at) @(posedge clk);
      slot = next_slot(arrivals[k].ctx);
      fork
        automatic arrival_t a = arrivals[k];
        automatic bit s = slot;
        copy_life(a, s);
      join_none
      @(posedge clk);
      @(posedge clk);
    end
    wait fork;
    auto_discard_ends = 1;
    settle();

    lost_both = 0;
    missing   = 0;
    foreach (arrived_good[k]) begin
      if (!delivered.exists(k)) begin
        missing++;
        $error("tb_frer: stream %0d number %0h arrived good and was not delivered", k / 65536,
               k % 65536);
      end
    end
    check(missing == 0, $sformatf("%0d numbers that one path delivered are missing", missing));
    check(duplicates == dup_before, "no number delivered twice");
    foreach (streams[i]) begin
      for (int unsigned n = 0; n < frames; n++) begin
        if (!delivered.exists(key(streams[i], first + 16'(n)))) lost_both++;
      end
    end
    $display("tb_frer: %0d numbers missing at the output, all lost or refused on both paths",
             lost_both);
  endtask

  // Headers in consecutive cycles, one per context given
  task automatic header_burst(input int unsigned ctxs[], input bit slots[], input int unsigned s,
                              input bit [15:0] seqs[], input bit rtag = 1'b1);
    header_port.get(1);
    @(negedge clk);
    while (cycle < last_header + 2) @(negedge clk);
    foreach (ctxs[i]) begin
      req_valid = 1'b1;
      req = '0;
      req.ctx = CtxW'(ctxs[i]);
      req.slot = slots[i];
      req.port = PortW'(ctxs[i]);
      req.stream_valid = 1'b1;
      req.stream = StreamW'(s);
      req.rtag = rtag;
      req.seq = seqs[i];
      rsp_seen[2*ctxs[i]+slots[i]] = 0;
      in_slot[2*ctxs[i]+slots[i]].stream = s;
      in_slot[2*ctxs[i]+slots[i]].seq = seqs[i];
      verdict_seen[2*ctxs[i]+slots[i]] = 0;
      last_header = cycle;
      @(negedge clk);
      // Keep the answer of the header sent Latency cycles before
    end
    req_valid = 1'b0;
    header_port.put(1);
    repeat (Latency) @(posedge clk);
    @(negedge clk);
  endtask

  // Headers of one stream back to back, as cut-through classes send them:
  // each must see the row and records the one before it left
  task automatic case_back_to_back(input int unsigned s, input int unsigned split);
    int unsigned ctxs[];
    bit slots[];
    bit [15:0] seqs[];
    bit pass;
    $display("tb_frer: headers of one stream in consecutive cycles");
    write_stream(s, 3, fit(8));
    write_stream(split, 2, 0, 6);

    // One number on three paths: accepted, parked, then two records found
    ctxs = '{0, 1, 2};
    slots = '{next_slot(0), next_slot(1), next_slot(2)};
    seqs = '{16'd20, 16'd20, 16'd20};
    header_burst(ctxs, slots, s, seqs);
    finish(0, slots[0], 1, 1, pass);
    check(pass, "first copy of 20 passes");
    finish(1, slots[1], 1, 1, pass);
    check(!pass, "parked copy of 20 discarded");

    // Two new numbers: both accepted, the second against the first's newest
    ctxs = '{0, 1};
    slots = '{next_slot(0), next_slot(1)};
    seqs = '{16'd21, 16'd22};
    header_burst(ctxs, slots, s, seqs);
    finish(0, slots[0], 1, 1, pass);
    check(pass, "21 passes");
    finish(1, slots[1], 1, 1, pass);
    check(pass, "22 passes");

    // The other paths' copies, back to back, are duplicates
    ctxs = '{2, 1};
    slots = '{next_slot(2), next_slot(1)};
    seqs = '{16'd22, 16'd21};
    header_burst(ctxs, slots, s, seqs);

    // Split numbers drawn back to back follow each other
    ctxs = '{0, 1, 2};
    slots = '{next_slot(0), next_slot(1), next_slot(2)};
    header_burst(ctxs, slots, split, seqs, 1'b0);
    settle();
  endtask

  // Decision of a copy whose frame cuts through
  task automatic cut_decision(input int unsigned ctx, input bit slot, input bit [15:0] seq,
                              input int s = -1);
    @(negedge clk);
    dec_valid = 1'b1;
    dec = '0;
    dec.ctx = CtxW'(ctx);
    dec.slot = slot;
    dec.seq = seq;
    dec.stream = StreamW'((s < 0) ? in_slot[2*ctx+slot].stream : s);
    dec.frer_role = FrerAccepted;
    dec.ct_mask = MaskW'(1);
    @(negedge clk);
    dec_valid = 1'b0;
  endtask

  // Report a good cut-through copy of a frame to the commit queue
  task automatic cut_report(input int unsigned ctx, input bit slot, input bit [15:0] seq,
                            input int unsigned port = 0, input int s = -1);
    @(negedge clk);
    report_valid[port] = 1'b1;
    report[port].ctx = CtxW'(ctx);
    report[port].slot = slot;
    report[port].seq = seq;
    report[port].stream = StreamW'((s < 0) ? in_slot[2*ctx+slot].stream : s);
    @(negedge clk);
    report_valid[port] = 1'b0;
  endtask

  // Good cut-through copy of a frame; returns once FRER took its commit
  task automatic cut_good(input int unsigned ctx, input bit slot, input bit [15:0] seq,
                          input int s = -1);
    cut_report(ctx, slot, seq, 0, s);
    forever begin
      @(posedge clk);
      if (cut_valid && cut_ready && (32'(cut_msg.ctx) == ctx) && (cut_msg.slot == slot) &&
          (cut_msg.seq == seq))
        break;
    end
    @(negedge clk);
  endtask

  // Headers of no stream in every cycle, which take every FRER cycle
  task automatic header_flood(input int unsigned ctx, input int unsigned cycles);
    header_port.get(1);
    @(negedge clk);
    while (cycle < last_header + 2) @(negedge clk);
    for (int unsigned i = 0; i < cycles; i++) begin
      req_valid = 1'b1;
      req = '0;
      req.ctx = CtxW'(ctx);
      req.slot = i[0];
      req.port = PortW'(ctx);
      last_header = cycle;
      @(negedge clk);
    end
    req_valid = 1'b0;
    header_port.put(1);
  endtask

  // A kept record whose own commit never comes is released when its wait
  // runs out, while commits of other frames keep the queue busy in every
  // cycle, and the other path's parked copy then passes
  task automatic case_release_beside_commits(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    bit stop;
    longint unsigned end_at;
    $display("tb_frer: kept record released while other commits stream through the queue");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd700);
    cut_decision(0, a, 16'd700);
    b = next_slot(1);
    header(1, b, s, 16'd700);
    expect_role(1, b, FrerParked, DropNone, "other path's 700 parked");
    send_end(0, a, 0);
    end_at = cycle;
    stop = 0;
    fork
      begin
        // Commits of frames of contexts 1 and 2 that hold no record, enough
        // to keep one waiting behind the queue's output in every cycle
        for (int unsigned i = 0; !stop; i++) begin
          @(negedge clk);
          report_valid[1] = !(u_commits.entries[1][0].valid && u_commits.entries[2][0].valid);
          report[1].ctx = CtxW'(1 + (i % 2));
          report[1].slot = i[1];
          report[1].seq = 16'(2000 + i);
        end
        @(negedge clk);
        report_valid[1] = 1'b0;
      end
      begin
        fork
          send_end(1, b, 1);
          wait_verdict(1, b, pass);
        join
        check(pass, "parked 700 passes after the kept record's wait ran out");
        check(cycle - end_at < gft_frer_pkg::FrerCutWait + 40, $sformatf(
              "kept record released %0d cycles after its end", cycle - end_at));
        stop = 1;
      end
      begin
        repeat (3 * gft_frer_pkg::FrerCutWait) @(posedge clk);
        check(stop, "kept record released while other commits wait");
        stop = 1;
      end
    join_any
    wait (stop);
    repeat (4) @(posedge clk);
    if (pass) send_done(1, b, 1);
    settle();
    expect_counter(s, 0, 1, "700 passed once, by the parked copy");
  endtask

  // Two frames of one context, two apart and so of one slot, end truncated
  // with a good cut-through copy each, and their commits come while headers
  // take every cycle for longer than the wait. The header lane leaves the
  // outcome lane free, so the commits are taken within their bound. The
  // other path's copies are parked behind them. Each number leaves once.
  task automatic case_commits_wait_burst(input int unsigned s);
    bit first;
    bit middle;
    bit third;
    bit other[2];
    bit pass;
    bit [15:0] n;
    $display("tb_frer: two commits of one slot taken through a header flood");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    n = 16'd300;
    first = next_slot(0);
    header(0, first, s, n);
    cut_decision(0, first, n);
    send_end(0, first, 0);
    middle = next_slot(0);
    header(0, middle, s, 16'(n + 1));
    finish(0, middle, 1, 1, pass);
    check(pass, "middle frame passes");
    third = next_slot(0);
    check(third == first, "first and third frame share a slot");
    header(0, third, s, 16'(n + 2));
    cut_decision(0, third, 16'(n + 2));
    send_end(0, third, 0);
    other[0] = next_slot(1);
    header(1, other[0], s, n);
    expect_role(1, other[0], FrerParked, DropNone, "other path's copy of the first frame");
    fork
      header_flood(2, gft_frer_pkg::FrerCutWait + 120);
      begin
        // A commit of a frame with no record holds the queue's output
        repeat (10) @(posedge clk);
        cut_report(2, 1'b0, 16'd999, 2);
        repeat (10) @(posedge clk);
        cut_report(0, first, n);
        repeat (40) @(posedge clk);
        cut_report(0, third, 16'(n + 2), 1);
        repeat (CommitBound) @(posedge clk);
        check(!u_commits.entries[0][0].valid && !(cut_valid && (cut_msg.ctx == 0)),
              "commits of context 0 taken while headers take every cycle");
      end
    join
    fork
      send_end(1, other[0], 1);
      wait_verdict(1, other[0], pass);
    join
    check(!pass, "parked copy of a committed number is discarded");
    other[1] = next_slot(1);
    header(1, other[1], s, 16'(n + 2));
    expect_role(1, other[1], FrerDiscarded, DropFrerDuplicate,
                "other path's third number after commit");
    settle();
    expect_counter(s, 0, 3, "three numbers passed once each");
    expect_counter(s, 1, 2, "two copies discarded");
  endtask

  // Headers in every cycle for longer than any bound, while good ends, done
  // messages and a cut-through commit of other contexts still need the
  // outcome lane. Each must be taken within its bound of Lanes and waits.
  task automatic case_outcomes_under_headers(input int unsigned s);
    bit slot[3];
    bit pass;
    bit [15:0] n;
    longint unsigned start;
    $display("tb_frer: ends, done messages and a commit while headers take every cycle");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    n = 16'd500;
    slot[0] = next_slot(0);
    header(0, slot[0], s, n);
    slot[1] = next_slot(1);
    header(1, slot[1], s, 16'(n + 1));
    slot[2] = next_slot(2);
    header(2, slot[2], s, 16'(n + 2));
    cut_decision(2, slot[2], 16'(n + 2));
    fork
      header_flood(NumCtx - 1, 4 * MessageBound + 200);
      begin
        repeat (20) @(posedge clk);
        for (int unsigned i = 0; i < 2; i++) begin
          start = cycle;
          send_end(i, slot[i], 1);
          check(cycle - start <= MessageBound + 2, $sformatf(
                "good end of context %0d taken after %0d cycles under headers", i, cycle - start));
          wait_verdict(i, slot[i], pass);
          check(pass, $sformatf("number %0d passes under headers", n + i));
          start = cycle;
          send_done(i, slot[i], 1);
          check(cycle - start <= MessageBound + 2, $sformatf(
                "done message of context %0d taken after %0d cycles under headers", i,
                cycle - start));
        end
        send_end(2, slot[2], 0);
        start = cycle;
        cut_report(2, slot[2], 16'(n + 2), 1);
        while ((cycle - start <= CommitBound + 4) &&
               !(cut_valid && cut_ready && (cut_msg.ctx == 2))) begin
          @(posedge clk);
        end
        check(cycle - start <= CommitBound + 4, $sformatf(
              "commit of context 2 taken after %0d cycles under headers", cycle - start));
      end
    join
    settle();
    expect_counter(s, 0, 3, "three numbers passed under headers");
  endtask

  // A context's writer can hold records for 9 frames on a port context and
  // 6 on the CPU context before any end. Every one of them is accepted, and
  // one more header finds no free record and is dropped uncounted.
  task automatic case_ring_depth(input int unsigned s, input int unsigned ctx,
                                 input int unsigned depth);
    bit slot[$];
    bit extra;
    bit pass;
    bit [15:0] n;
    $display("tb_frer: %0d frames of context %0d in flight", depth, ctx);
    write_stream(s, 3, fit(32));
    clear_counters(s);
    n = 16'd800;
    for (int unsigned i = 0; i < depth; i++) begin
      slot.push_back(next_slot(ctx));
      header(ctx, slot[i], s, 16'(n + i));
      expect_role(ctx, slot[i], FrerAccepted, DropNone, $sformatf(
                  "frame %0d of %0d in flight accepted", i + 1, depth));
    end
    extra = next_slot(ctx);
    header(ctx, extra, s, 16'(n + depth));
    check(rsp_got[2*ctx+extra].drop && (rsp_got[2*ctx+extra].role == FrerNone) &&
          (rsp_got[2*ctx+extra].reason == DropFrerDuplicate),
          "header beyond the context's records dropped");
    for (int unsigned i = 0; i < depth; i++) begin
      verdict_seen[2*ctx+slot[i]] = 0;
      send_end(ctx, slot[i], 1);
      wait_verdict(ctx, slot[i], pass);
      check(pass, $sformatf("frame %0d of %0d in flight passes", i + 1, depth));
      if (pass) send_done(ctx, slot[i], 1);
    end
    settle();
    expect_counter(s, 0, depth, "every frame in flight passed once");
    expect_counter(s, 1, 0, "nothing counted discarded");
  endtask

  task automatic expect_counter(input int unsigned s, input int unsigned c, input longint want,
                                input string what);
    gft_tbl_rsp_t answer;
    table_op(TblRead, 16'h8000 + s * 8 + c, '0, answer);
    check(!answer.err && answer.data[63:0] == want, $sformatf(
          "%s: counter %0d reads %0d, want %0d", what, c, answer.data[63:0], want));
  endtask

  // Stored frame refused while its cut-through copy leaves good, in both
  // orders of the end and the commit, and with no good copy at all
  task automatic case_cut_through(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    $display("tb_frer: cut-through commits");
    write_stream(s, 3, fit(8));
    clear_counters(s);

    // End first: the record waits, the other path's copy is parked, then the commit lands
    a = next_slot(0);
    header(0, a, s, 16'd50);
    expect_role(0, a, FrerAccepted, DropNone, "cut-through copy 50 accepted");
    cut_decision(0, a, 16'd50);
    finish(0, a, 0, 0, pass);
    check(!pass, "refused stored frame of 50 not passed");
    b = next_slot(1);
    header(1, b, s, 16'd50);
    expect_role(1, b, FrerParked, DropNone, "other path's 50 parked behind the waiting record");
    fork
      send_end(1, b, 1);
      begin
        repeat (20) @(posedge clk);
        check(!verdict_seen[2+b], "parked end held while the cut-through copy may leave");
        cut_good(0, a, 16'd50);
      end
    join
    wait_verdict(1, b, pass);
    check(!pass, "parked 50 discarded after the cut-through commit");
    settle();
    expect_counter(s, 0, 1, "50 passed once");
    expect_counter(s, 1, 1, "parked 50 discarded");

    // Commit first: a later copy of the number is a duplicate, and the good stored frame passes
    // without a second commit
    a = next_slot(0);
    header(0, a, s, 16'd51);
    cut_decision(0, a, 16'd51);
    cut_good(0, a, 16'd51);
    settle();
    b = next_slot(1);
    header(1, b, s, 16'd51);
    expect_role(1, b, FrerDiscarded, DropFrerDuplicate, "51 after its cut-through commit");
    finish(0, a, 1, 1, pass);
    check(pass, "stored frame of committed 51 passes");
    settle();
    expect_counter(s, 0, 2, "51 passed once");

    // No good cut-through copy: the wait runs out and the parked copy passes
    a = next_slot(0);
    header(0, a, s, 16'd52);
    cut_decision(0, a, 16'd52);
    finish(0, a, 0, 0, pass);
    b = next_slot(1);
    header(1, b, s, 16'd52);
    expect_role(1, b, FrerParked, DropNone, "other path's 52 parked");
    fork
      send_end(1, b, 1);
      begin
        repeat (gft_frer_pkg::FrerCutWait - 40) @(posedge clk);
        check(!verdict_seen[2+b], "parked 52 held during the wait");
      end
    join
    wait_verdict(1, b, pass);
    check(pass, "parked 52 passes after the wait ran out");
    send_done(1, b, 1);
    settle();
    expect_counter(s, 0, 3, "52 passed by the other path");

    // Stored copies passed but none admitted: the done message keeps the record too
    a = next_slot(0);
    header(0, a, s, 16'd53);
    cut_decision(0, a, 16'd53);
    finish(0, a, 1, 0, pass);
    check(pass, "stored frame of 53 passes");
    b = next_slot(1);
    header(1, b, s, 16'd53);
    expect_role(1, b, FrerParked, DropNone, "other path's 53 parked after a done without admission");
    cut_good(0, a, 16'd53);
    finish(1, b, 1, 1, pass);
    check(!pass, "parked 53 discarded after the cut-through commit");
    settle();
    expect_counter(s, 0, 4, "53 passed once");
    expect_counter(s, 1, 3, "parked 53 and the duplicate 51 discarded");
    settle();
  endtask

  // A record waiting for a cut-through commit leaves the ring, so three more
  // copies of its context find records. Two waits at once both leave it.
  task automatic case_cut_wait_ring(input int unsigned s);
    bit a;
    bit pass;
    bit first;
    bit second;
    $display("tb_frer: headers of a context while its record waits for a cut-through copy");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    first = next_slot(0);
    header(0, first, s, 16'd60);
    cut_decision(0, first, 16'd60);
    finish(0, first, 0, 0, pass);
    check(!pass, "refused stored frame of 60 not passed");
    for (int n = 61; n <= 63; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("%0d accepted while 60 waits", n));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes while 60 waits", n));
      end
    end
    cut_good(0, first, 16'd60);
    settle();
    expect_counter(s, 0, 4, "60 to 63 passed once");

    // Two stored frames fail within the wait, each with a cut-through copy
    $display("tb_frer: two records of one context waiting for cut-through copies");
    first = next_slot(0);
    header(0, first, s, 16'd64);
    cut_decision(0, first, 16'd64);
    finish(0, first, 0, 0, pass);
    check(!pass, "refused stored frame of 64 not passed");
    second = next_slot(0);
    header(0, second, s, 16'd65);
    cut_decision(0, second, 16'd65);
    finish(0, second, 0, 0, pass);
    check(!pass, "refused stored frame of 65 not passed");
    for (int n = 66; n <= 68; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("%0d accepted while 64 and 65 wait", n));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes while 64 and 65 wait", n));
      end
    end
    cut_good(0, first, 16'd64);
    cut_good(0, second, 16'd65);
    settle();
    expect_counter(s, 0, 9, "64 to 68 passed once each");
    expect_counter(s, 1, 0, "no copy discarded");

    // Another path's copy of a committed number is a duplicate, or rogue
    // once 68 has moved the window past it
    for (int n = 64; n <= 65; n++) begin
      a = next_slot(1);
      header(1, a, s, 16'(n));
      expect_role(1, a, FrerDiscarded, (68 - n < fit(8)) ? DropFrerDuplicate : DropFrerRogue,
                  $sformatf("%0d from the other path after its commit", n));
    end
    settle();
  endtask

  // Several stored frames of one context fail within the wait, each with a
  // cut-through copy, and the context's next frames still find records
  task automatic case_cut_wait_many(input int unsigned s, input int unsigned waits);
    bit a;
    bit pass;
    bit waiting[];
    bit [15:0] first;
    $display("tb_frer: %0d records of one context waiting for cut-through copies", waits);
    write_stream(s, 3, fit(8));
    clear_counters(s);
    first = 16'd120;
    waiting = new[waits];
    for (int unsigned i = 0; i < waits; i++) begin
      waiting[i] = next_slot(0);
      header(0, waiting[i], s, 16'(first + i));
      cut_decision(0, waiting[i], 16'(first + i));
      send_end(0, waiting[i], 0);
    end
    for (int unsigned n = first + waits; n < first + waits + 4; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("%0d accepted while %0d records wait",
                                                          n, waits));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes while %0d records wait", n, waits));
      end
    end
    for (int unsigned i = 0; i < waits; i++) cut_good(0, waiting[i], 16'(first + i));
    settle();
    expect_counter(s, 0, waits + 4, "every number passed once");
    expect_counter(s, 1, 0, "no copy discarded");
    for (int unsigned i = 0; i < waits; i++) begin
      a = next_slot(1);
      header(1, a, s, 16'(first + i));
      expect_role(1, a, FrerDiscarded, (waits + 3 - i < fit(8)) ? DropFrerDuplicate : DropFrerRogue,
                  $sformatf("%0d from the other path after its cut-through commit", first + i));
    end
    settle();
  endtask

  // Good frames truncated one after another, each with a cut-through copy
  // that fails, so every wait runs out. The last words come a given number
  // of hundredths of a cycle apart: 5376 for 64-byte frames at a 12-byte
  // gap, 4192 at the shortest spacing that Receive allows. Every frame must
  // find a place aside, and the headers after them wrap the whole ring
  // while the last records are still kept.
  task automatic case_cut_wait_spaced(input int unsigned s, input int unsigned waits,
                                      input int unsigned spacing, input bit [15:0] first);
    bit a;
    bit pass;
    bit slot;
    int unsigned after;
    longint unsigned start;
    $display("tb_frer: %0d truncated frames of one context %0d.%02d cycles apart, no commits",
             waits, spacing / 100, spacing % 100);
    write_stream(s, 3, fit(8));
    clear_counters(s);
    after = 1 + 5 + gft_frer_pkg::gft_end_depth(CFG) + 1;
    start = cycle + 20;
    for (int unsigned i = 0; i < waits; i++) begin
      longint unsigned word_at;
      slot = next_slot(0);
      header(0, slot, s, first + 16'(i));
      cut_decision(0, slot, first + 16'(i));
      word_at = start + (i * spacing) / 100;
      check(cycle <= word_at, $sformatf("frame %0d ready by its last word", i));
      while (cycle < word_at) @(posedge clk);
      last_word[0] = word_at;
      last_word_set[0] = 1'b1;
      send_end(0, slot, 0);
    end
    for (int unsigned n = 0; n < after; n++) begin
      a = next_slot(0);
      header(0, a, s, first + 16'(waits + n));
      expect_role(0, a, FrerAccepted, DropNone,
                  $sformatf("%0d accepted after %0d waits", first + 16'(waits + n), waits));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes after %0d waits", first + 16'(waits + n), waits));
      end
    end
    repeat (gft_frer_pkg::FrerCutWait + 40) @(posedge clk);
    expect_counter(s, 0, after, "only the numbers after the waits passed");
    expect_counter(s, 1, 0, "no copy discarded");
    settle();
  endtask

  // Frames over their stream's max SDU, each with a cut-through copy, which
  // is stomped. Each record is released at its end, so the other path's
  // parked copy of the first number passes without waiting for the commit
  // wait, and seven such frames at the shortest spacing need no place aside.
  task automatic case_cut_over_sdu(input int unsigned s, input int unsigned frames);
    bit b;
    bit pass;
    bit parked_pass;
    bit parked_done;
    bit slot;
    longint unsigned end_at;
    longint unsigned verdict_at;
    longint unsigned start;
    $display("tb_frer: %0d frames over their max SDU with cut-through copies", frames);
    write_stream(s, 3, fit(8));
    clear_counters(s);

    // Park the other path's copy of the first number, then end the first
    // frame over its max SDU
    slot = next_slot(0);
    header(0, slot, s, 16'd1500);
    expect_role(0, slot, FrerAccepted, DropNone, "1500 accepted");
    cut_decision(0, slot, 16'd1500);
    b = next_slot(1);
    header(1, b, s, 16'd1500);
    expect_role(1, b, FrerParked, DropNone, "other path's 1500 parked");
    parked_done = 1'b0;
    fork
      begin
        send_end(1, b, 1);
        wait_verdict(1, b, parked_pass);
        verdict_at = cycle;
        if (parked_pass) send_done(1, b, 1);
        parked_done = 1'b1;
      end
    join_none
    end_at = cycle;
    send_end(0, slot, 0, 0, 1);
    wait (parked_done);
    $display("tb_frer: parked 1500 judged %0d cycles after the end over max SDU",
             verdict_at - end_at);
    check(parked_pass, "parked 1500 passes after the end over max SDU");
    check(verdict_at < end_at + MessageBound + 20,
          $sformatf("parked 1500 judged %0d cycles after the end, want below %0d",
                    verdict_at - end_at, MessageBound + 20));
    settle();
    expect_counter(s, 0, 1, "1500 passed once by the parked copy");

    // Frames over their max SDU at the shortest spacing keep no record
    start = cycle + 20;
    for (int unsigned i = 0; i < frames; i++) begin
      longint unsigned word_at;
      slot = next_slot(0);
      header(0, slot, s, 16'(1501 + i));
      cut_decision(0, slot, 16'(1501 + i));
      word_at = start + (i * 4192) / 100;
      while (cycle < word_at) @(posedge clk);
      last_word[0] = word_at;
      last_word_set[0] = 1'b1;
      send_end(0, slot, 0, 0, 1);
    end
    settle();
    for (int unsigned i = 0; i < frames; i++) begin
      b = next_slot(1);
      header(1, b, s, 16'(1501 + i));
      expect_role(1, b, FrerAccepted, DropNone,
                  $sformatf("other path's %0d accepted after the end over max SDU", 1501 + i));
      if (rsp_got[2+b].role == FrerAccepted) begin
        finish(1, b, 1, 1, pass);
        check(pass, $sformatf("other path's %0d passes", 1501 + i));
      end
    end
    settle();
    expect_counter(s, 0, frames + 1, "every number passed once");
    expect_counter(s, 1, 0, "no copy discarded");
  endtask

  // A parked copy at the end stage of one context holds its end queue
  // while the accepted copy on another context is still arriving. Every
  // frame the writer can hold behind it, the closing ones and a full end
  // queue, brings a new number, and none of them may be discarded.
  task automatic case_end_stage_held(input int unsigned s, input int unsigned ctx,
                                     input int unsigned other);
    int unsigned behind;
    bit a;
    bit g;
    bit slot[$];
    bit pass;
    behind = 5 + gft_frer_pkg::gft_end_depth(CFG);
    $display("tb_frer: %0d new numbers behind a held end stage of context %0d", behind, ctx);
    write_stream(s, 3, fit(32));
    clear_counters(s);

    // Park the copy at the end stage against an accepted copy still arriving
    a = next_slot(other);
    header(other, a, s, 16'd900);
    expect_role(other, a, FrerAccepted, DropNone, "accepted copy of 900");
    g = next_slot(ctx);
    header(ctx, g, s, 16'd900);
    expect_role(ctx, g, FrerParked, DropNone, "parked copy of 900");
    fork
      send_end(ctx, g, 1);
    join_none

    // Send the frames behind it, each with a new number
    for (int unsigned i = 0; i < behind; i++) begin
      slot.push_back(next_slot(ctx));
      header(ctx, slot[i], s, 16'(901 + i));
      expect_role(ctx, slot[i], FrerAccepted, DropNone, $sformatf(
                  "number %0d, frame %0d of %0d behind the held end stage, accepted", 901 + i,
                  i + 1, behind));
    end

    // Let the accepted copy pass, so the parked one is discarded and the rest follow
    verdict_seen[2*ctx+g] = 0;
    finish(other, a, 1, 1, pass);
    check(pass, "accepted copy of 900 passes");
    wait_verdict(ctx, g, pass);
    check(!pass, "parked copy of 900 discarded");
    for (int unsigned i = 0; i < behind; i++) begin
      verdict_seen[2*ctx+slot[i]] = 0;
      send_end(ctx, slot[i], 1);
      wait_verdict(ctx, slot[i], pass);
      check(pass, $sformatf("number %0d passes", 901 + i));
      if (pass) send_done(ctx, slot[i], 1);
    end
    settle();
    expect_counter(s, 0, behind + 1, "every number passed once");
    expect_counter(s, 1, 1, "only the parked copy counted discarded");
  endtask

  // An accepted and a parked copy of one number, both made before a row
  // write. The accepted copy passes against the new state. When one of its
  // copies is admitted the number has left, so the parked copy must be
  // discarded; when none is, the parked copy takes over and passes.
  task automatic case_old_partner(input int unsigned s);
    bit a;
    bit b;
    bit c;
    bit pass;
    $display("tb_frer: parked partner of a copy from before a row write");
    write_stream(s, 3, fit(8));
    for (int admitted = 1; admitted >= 0; admitted--) begin
      bit [15:0] n;
      n = (admitted != 0) ? 16'd100 : 16'd110;
      clear_counters(s);
      a = next_slot(0);
      header(0, a, s, n);
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("accepted copy of %0d", n));
      b = next_slot(1);
      header(1, b, s, n);
      expect_role(1, b, FrerParked, DropNone, $sformatf("parked copy of %0d", n));
      write_stream(s, 3, fit(8));
      clear_counters(s);

      // The new stream commits a lower number, so take-any is clear
      c = next_slot(2);
      deliver(2, c, s, n - 16'd10);

      send_end(0, a, 1);
      wait_verdict(0, a, pass);
      check(pass, $sformatf("old accepted copy of %0d passes against the new state", n));
      if (pass) send_done(0, a, 1'(admitted));
      send_end(1, b, 1);
      wait_verdict(1, b, pass);
      if (admitted != 0) begin
        check(!pass, $sformatf("old parked copy of %0d discarded after its partner left", n));
      end else begin
        check(pass, $sformatf("old parked copy of %0d passes when its partner was not admitted",
                              n));
      end
      if (pass) send_done(1, b, 1);
      settle();
      expect_counter(s, 0, 1, "only the new stream's number counted passed");
      expect_counter(s, 1, admitted, "a discarded old parked copy counted discarded");
    end
  endtask

  // Two row writes with no header between. A SPLIT stream draws 0 again,
  // and RECOVER records from before both writes are no partners of those
  // made between them.
  task automatic case_two_writes(input int unsigned split, input int unsigned s);
    bit a;
    bit b;
    bit c;
    bit d;
    bit pass;
    $display("tb_frer: two row writes with no header between");
    write_stream(split, 2, 2, 17'h00006);
    for (int n = 0; n < 3; n++) begin
      a = next_slot(0);
      header(0, a, split, 16'h5555, 0);
      check(rsp_got[a].rtag_op == RtagInsert && rsp_got[a].seq == 16'(n),
            $sformatf("split number %0d before the writes, drew %0d", n, rsp_got[a].seq));
    end
    write_stream(split, 2, 2, 17'h00006);
    write_stream(split, 2, 2, 17'h00006);
    for (int n = 0; n < 2; n++) begin
      a = next_slot(0);
      header(0, a, split, 16'h5555, 0);
      check(rsp_got[a].rtag_op == RtagInsert && rsp_got[a].seq == 16'(n),
            $sformatf("split number %0d after two writes, drew %0d", n, rsp_got[a].seq));
    end

    // Old pair of 200, a copy between the writes, and one after both
    write_stream(s, 3, fit(8));
    a = next_slot(0);
    header(0, a, s, 16'd200);
    expect_role(0, a, FrerAccepted, DropNone, "first copy of 200 accepted");
    b = next_slot(1);
    header(1, b, s, 16'd200);
    expect_role(1, b, FrerParked, DropNone, "second copy of 200 parked");
    write_stream(s, 3, fit(8));
    c = next_slot(2);
    header(2, c, s, 16'd200);
    expect_role(2, c, FrerAccepted, DropNone, "200 after one write accepted");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    d = next_slot(3);
    header(3, d, s, 16'd200);
    expect_role(3, d, FrerAccepted, DropNone, "200 after two writes accepted");

    // The oldest copies first: their done messages reach nothing newer
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "copy of 200 from before both writes passes");
    if (pass) send_done(0, a, 1);
    send_end(1, b, 1);
    wait_verdict(1, b, pass);
    check(!pass, "parked copy from before both writes discarded");
    if (pass) send_done(1, b, 1);
    finish(2, c, 1, 1, pass);
    check(pass, "copy of 200 from between the writes passes");
    finish(3, d, 1, 1, pass);
    check(pass, "copy of 200 after both writes passes");
    settle();
    expect_counter(s, 0, 1, "200 committed once, by the copy after both writes");
    expect_counter(s, 1, 1, "the old parked copy counted discarded");
    expect_counter(s, 2, 0, "nothing out of order");
  endtask

  // Copies passed or kept before their stream's row is written again. Their
  // done message and cut-through commit come after the write and commit
  // nothing, so the new stream's first numbers are accepted and pass.
  task automatic case_commit_after_write(input int unsigned s);
    bit a;
    bit kept;
    bit pass;
    $display("tb_frer: commits of copies from before a row write");
    write_stream(s, 3, fit(8));
    a = next_slot(0);
    deliver(0, a, s, 16'd30000);

    // A copy passed at its end, and a truncated one kept for its commit
    a = next_slot(0);
    header(0, a, s, 16'd30001);
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "30001 passed at its end");
    kept = next_slot(1);
    header(1, kept, s, 16'd30002);
    expect_role(1, kept, FrerAccepted, DropNone, "30002 accepted");
    cut_decision(1, kept, 16'd30002);
    send_end(1, kept, 0);

    // Write the row, then commit both
    write_stream(s, 3, fit(8));
    clear_counters(s);
    send_done(0, a, 1);
    cut_good(1, kept, 16'd30002, s);
    settle();
    expect_counter(s, 0, 0, "nothing committed after the row write");

    // The new stream's numbers from 0 on
    for (int n = 0; n < 4; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("new number %0d accepted", n));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("new number %0d passes", n));
      end
    end
    settle();
    expect_counter(s, 0, 4, "the four new numbers passed");
    expect_counter(s, 2, 0, "nothing out of order");
    expect_counter(s, 3, 0, "nothing rogue");

    // A header of an old number after the write is judged afresh, not
    // parked against a record from before it
    kept = next_slot(1);
    header(1, kept, s, 16'd30010);
    expect_role(1, kept, FrerAccepted, DropNone, "30010 before the write accepted");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd30010);
    expect_role(0, a, FrerAccepted, DropNone, "30010 after the write accepted");
    if (rsp_got[a].role == FrerAccepted) begin
      finish(0, a, 1, 1, pass);
      check(pass, "30010 after the write passes");
    end
    send_end(1, kept, 1);
    wait_verdict(1, kept, pass);
    check(!pass, "30010 from before the write discarded at its end");
    if (pass) send_done(1, kept, 1);
    settle();
    expect_counter(s, 0, 1, "30010 committed once, by the copy after the write");
    expect_counter(s, 1, 1, "30010 from before the write counted discarded");
    repeat (gft_frer_pkg::FrerCutWait + 40) @(posedge clk);
  endtask

  // The same truncated frames, with the first end taken late. Its record
  // is released 192 cycles after its last word all the same, so the
  // seventh frame finds a place aside, and the other path's parked copy of
  // the first number passes once that wait has run out.
  task automatic case_cut_wait_late(input int unsigned s, input int unsigned waits,
                                    input int unsigned late);
    bit a;
    bit b;
    bit pass;
    bit parked_pass;
    bit parked_done;
    bit slot;
    longint unsigned start;
    longint unsigned first_word;
    longint unsigned verdict_at;
    $display("tb_frer: %0d truncated frames of one context at the port rate, %s %0d cycles late",
             waits, "the first end", late);
    write_stream(s, 3, fit(8));
    clear_counters(s);
    parked_done = 1'b0;
    start = cycle + 40;
    first_word = start;
    for (int unsigned i = 0; i < waits; i++) begin
      longint unsigned word_at;
      slot = next_slot(0);
      header(0, slot, s, 16'(170 + i));
      cut_decision(0, slot, 16'(170 + i));
      if (i == 0) begin
        b = next_slot(1);
        header(1, b, s, 16'd170);
        expect_role(1, b, FrerParked, DropNone, "other path's 170 parked");
        fork
          begin
            send_end(1, b, 1);
            wait_verdict(1, b, parked_pass);
            verdict_at = cycle;
            if (parked_pass) send_done(1, b, 1);
            parked_done = 1'b1;
          end
        join_none
      end
      word_at = start + (i * 5376 + 99) / 100;
      while (cycle < word_at + ((i == 0) ? late : 0)) @(posedge clk);
      last_word[0] = word_at;
      last_word_set[0] = 1'b1;
      send_end(0, slot, 0);
    end
    wait (parked_done);
    $display("tb_frer: parked 170 judged %0d cycles after the first frame's last word",
             verdict_at - first_word);
    check(parked_pass, "parked 170 passes after the first record's wait");
    // Release in the cycle the wait runs out, 3 stages to execute, then the
    // parked end's lane wait and 4 stages to its verdict
    check(verdict_at >= first_word + gft_frer_pkg::FrerCutWait + 7 &&
              verdict_at <= first_word + gft_frer_pkg::FrerCutWait + 8 + MessageBound,
          $sformatf("parked 170 judged %0d cycles after the first last word, want %0d to %0d",
                    verdict_at - first_word, gft_frer_pkg::FrerCutWait + 7,
                    gft_frer_pkg::FrerCutWait + 8 + MessageBound));
    for (int unsigned n = 170 + waits; n < 170 + waits + 4; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("%0d accepted after %0d waits", n, waits));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes after %0d waits", n, waits));
      end
    end
    repeat (gft_frer_pkg::FrerCutWait + 40) @(posedge clk);
    expect_counter(s, 0, 5, "170 by the parked copy and the numbers after the waits passed");
    expect_counter(s, 1, 0, "no copy discarded");
    settle();
  endtask

  // Frames that end bad at ingress, back to back, each with a cut-through
  // copy. Their copies are stomped, so the records are released at once and
  // the other path's copies are accepted and pass.
  task automatic case_cut_bad_many(input int unsigned s, input int unsigned frames);
    bit a;
    bit pass;
    bit slot;
    $display("tb_frer: %0d frames of one context with cut-through copies end bad", frames);
    write_stream(s, 3, fit(8));
    clear_counters(s);
    for (int unsigned i = 0; i < frames; i++) begin
      slot = next_slot(0);
      header(0, slot, s, 16'(160 + i));
      cut_decision(0, slot, 16'(160 + i));
      send_end(0, slot, 0, 1);
    end
    for (int unsigned i = 0; i < frames; i++) begin
      a = next_slot(1);
      header(1, a, s, 16'(160 + i));
      expect_role(1, a, FrerAccepted, DropNone,
                  $sformatf("other path's %0d accepted after its bad end", 160 + i));
      if (rsp_got[2+a].role == FrerAccepted) begin
        finish(1, a, 1, 1, pass);
        check(pass, $sformatf("other path's %0d passes", 160 + i));
      end
    end
    for (int unsigned n = 160 + frames; n < 160 + frames + 4; n++) begin
      a = next_slot(0);
      header(0, a, s, 16'(n));
      expect_role(0, a, FrerAccepted, DropNone, $sformatf("%0d accepted after %0d bad ends", n,
                                                          frames));
      if (rsp_got[a].role == FrerAccepted) begin
        finish(0, a, 1, 1, pass);
        check(pass, $sformatf("%0d passes after %0d bad ends", n, frames));
      end
    end
    settle();
    expect_counter(s, 0, frames + 4, "every number passed once");
    expect_counter(s, 1, 0, "no copy discarded");
  endtask

  // A parked copy whose partner waits aside for its cut-through commit is
  // given up by its context, then the commit lands
  task automatic case_cut_given_up(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    $display("tb_frer: parked copy given up while its partner waits aside");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd130);
    cut_decision(0, a, 16'd130);
    finish(0, a, 0, 0, pass);
    check(!pass, "truncated stored frame of 130 not passed");
    b = next_slot(1);
    header(1, b, s, 16'd130);
    expect_role(1, b, FrerParked, DropNone, "other path's 130 parked behind the kept record");

    // The parked end is held until its context marks it urgent
    @(negedge clk);
    end_valid[1] = 1'b1;
    end_msg[1].ctx = CtxW'(1);
    end_msg[1].slot = b;
    end_msg[1].good = 1'b1;
    end_msg[1].ended_bad = 1'b0;
    repeat (20) @(negedge clk);
    check(!end_ready[1] && !verdict_seen[2+b], "parked end held while 130 waits aside");
    end_urgent[1] = 1'b1;
    forever begin
      #1;
      if (end_ready[1]) break;
      @(negedge clk);
    end
    @(negedge clk);
    end_valid[1] = 1'b0;
    end_urgent[1] = 1'b0;
    wait_verdict(1, b, pass);
    check(!pass, "given-up parked copy of 130 discarded");
    cut_good(0, a, 16'd130);
    settle();
    expect_counter(s, 0, 1, "130 committed by its cut-through copy");
    expect_counter(s, 1, 1, "given-up parked copy counted discarded");
    b = next_slot(1);
    header(1, b, s, 16'd130);
    expect_role(1, b, FrerDiscarded, DropFrerDuplicate, "130 again after its commit");
    settle();
  endtask

  // Frames of three streams on one context carry the same number, and the
  // first and the third share a slot. The first waits aside for a
  // cut-through copy that never comes, and the commit of the third must
  // name the third, not the kept first.
  task automatic case_cut_same_number(input int unsigned s_kept, input int unsigned s_between,
                                      input int unsigned s_good);
    bit kept;
    bit between;
    bit good;
    bit other;
    bit pass;
    $display("tb_frer: commit of a frame whose slot and number a kept frame of another stream shares");
    write_stream(s_kept, 3, fit(8));
    write_stream(s_between, 3, fit(8));
    write_stream(s_good, 3, fit(8));
    clear_counters(s_kept);
    clear_counters(s_between);
    clear_counters(s_good);

    // Send the frame that is kept, then one of another slot
    kept = next_slot(0);
    header(0, kept, s_kept, 16'd900);
    cut_decision(0, kept, 16'd900);
    finish(0, kept, 0, 0, pass);
    check(!pass, "over-size stored frame of the kept stream not passed");
    between = next_slot(0);
    header(0, between, s_between, 16'd900);
    finish(0, between, 1, 1, pass);
    check(pass, "frame between passes");

    // Commit the good frame while it is still arriving
    good = next_slot(0);
    check(good == kept, "kept and good frames share a slot");
    header(0, good, s_good, 16'd900);
    expect_role(0, good, FrerAccepted, DropNone, "good frame accepted");
    cut_decision(0, good, 16'd900);
    cut_good(0, good, 16'd900);
    settle();
    expect_counter(s_good, 0, 1, "good frame committed by its cut-through copy");
    expect_counter(s_kept, 0, 0, "kept frame not committed by the good frame's copy");
    finish(0, good, 1, 1, pass);
    check(pass, "stored copy of the good frame passes without a second commit");
    settle();
    expect_counter(s_good, 0, 1, "good frame passed once");

    // Pass the kept stream's number from the other path once the wait runs out
    other = next_slot(1);
    header(1, other, s_kept, 16'd900);
    expect_role(1, other, FrerParked, DropNone, "other path parked behind the kept frame");
    finish(1, other, 1, 1, pass);
    check(pass, "other path's copy passes after the kept frame's wait");
    settle();
    expect_counter(s_kept, 0, 1, "kept stream's number passed once");
    expect_counter(s_kept, 1, 0, "kept stream's copy not discarded");
  endtask

  // Frames of two streams on one context share a slot and a number. The
  // older frame's commit comes while the newer one is pending, and must
  // commit the older frame's stream only. Then a newer frame's report comes
  // after its done message committed its number, while an older kept frame
  // of another stream with the same slot and number waits, and must commit
  // nothing.
  task automatic case_cut_streams_share(input int unsigned s_old, input int unsigned s_new,
                                        input int unsigned s_kept, input int unsigned s_done);
    bit older;
    bit between;
    bit newer;
    bit other;
    bit pass;
    $display("tb_frer: commits of two streams on one context that share a slot and a number");
    write_stream(s_old, 3, fit(8));
    write_stream(s_new, 3, fit(8));
    write_stream(s_kept, 3, fit(8));
    write_stream(s_done, 3, fit(8));
    clear_counters(s_old);
    clear_counters(s_new);
    clear_counters(s_kept);
    clear_counters(s_done);

    // The older frame's commit while the newer frame is pending
    older = next_slot(0);
    header(0, older, s_old, 16'd950);
    cut_decision(0, older, 16'd950);
    between = next_slot(0);
    header(0, between, s_old, 16'd951);
    newer = next_slot(0);
    check(newer == older, "older and newer frames share a slot");
    header(0, newer, s_new, 16'd950);
    expect_role(0, newer, FrerAccepted, DropNone, "newer frame accepted");
    cut_decision(0, newer, 16'd950);
    cut_good(0, older, 16'd950, s_old);
    settle();
    expect_counter(s_old, 0, 1, "older frame's number committed by its own copy");
    expect_counter(s_new, 0, 0, "newer frame not committed by the older frame's copy");
    other = next_slot(1);
    header(1, other, s_new, 16'd950);
    expect_role(1, other, FrerParked, DropNone, "other path's copy of the newer number parked");
    finish(0, older, 1, 1, pass);
    check(pass, "older stored frame passes without a second commit");
    finish(0, between, 1, 1, pass);
    check(pass, "frame between passes");
    cut_good(0, newer, 16'd950, s_new);
    settle();
    expect_counter(s_new, 0, 1, "newer frame committed by its own copy");
    finish(0, newer, 1, 1, pass);
    check(pass, "newer stored frame passes without a second commit");
    finish(1, other, 1, 1, pass);
    check(!pass, "other path's copy discarded after the newer frame's commit");
    settle();
    expect_counter(s_old, 0, 2, "older stream passed 950 and 951 once each");
    expect_counter(s_new, 0, 1, "newer stream passed 950 once");
    expect_counter(s_new, 1, 1, "other path's copy counted discarded");

    // A late report of a frame that its done message committed, while an
    // older frame of the same slot and number waits aside
    older = next_slot(0);
    header(0, older, s_kept, 16'd960);
    cut_decision(0, older, 16'd960);
    finish(0, older, 0, 0, pass);
    check(!pass, "truncated older frame not passed");
    between = next_slot(0);
    header(0, between, s_kept, 16'd961);
    finish(0, between, 1, 1, pass);
    check(pass, "frame between passes");
    newer = next_slot(0);
    check(newer == older, "kept and newer frames share a slot");
    header(0, newer, s_done, 16'd960);
    cut_decision(0, newer, 16'd960);
    finish(0, newer, 1, 1, pass);
    check(pass, "newer frame passes at its stored end");
    settle();
    expect_counter(s_done, 0, 1, "newer frame committed by its done message");
    cut_good(0, newer, 16'd960, s_done);
    settle();
    expect_counter(s_kept, 0, 1, "kept frame's number not committed by the late report");
    expect_counter(s_done, 0, 1, "late report commits nothing more");
    other = next_slot(1);
    header(1, other, s_kept, 16'd960);
    expect_role(1, other, FrerParked, DropNone, "other path parked behind the kept frame");
    finish(1, other, 1, 1, pass);
    check(pass, "other path's copy passes after the kept frame's wait");
    settle();
    expect_counter(s_kept, 0, 2, "kept stream passed 960 once, by the other path");
    expect_counter(s_kept, 1, 0, "kept stream's copies not discarded");
  endtask

  // The parked copy's failed end is released beside the lanes in the cycle
  // in which the accepted copy's done message commits and a third path's
  // header of the same number arrives. The header is parked against the
  // committing copy only, and its good end is then discarded.
  task automatic case_release_meets_commit(input int unsigned s);
    bit a;
    bit b;
    bit c;
    bit pass;
    longint unsigned done_at;
    longint unsigned end_at;
    longint unsigned header_at;
    $display("tb_frer: parked copy released beside a commit and a header of its number");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd910);
    b = next_slot(1);
    header(1, b, s, 16'd910);
    expect_role(1, b, FrerParked, DropNone, "second path's 910 parked");
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "accepted 910 passes");
    settle();

    // Present the done message, the parked end and the header in one cycle
    c = next_slot(2);
    done_at = 0;
    end_at = 0;
    header_at = 0;
    fork
      begin
        header(2, c, s, 16'd910);
      end
      begin
        @(negedge clk);
        header_at = cycle;
      end
      begin
        @(negedge clk);
        done_valid[0] = 1'b1;
        done_msg[0].ctx = CtxW'(0);
        done_msg[0].slot = a;
        done_msg[0].admitted = 1'b1;
        forever begin
          #1;
          if (done_ready[0]) break;
          @(negedge clk);
        end
        done_at = cycle;
        @(negedge clk);
        done_valid[0] = 1'b0;
      end
      begin
        end_port[1].get(1);
        @(negedge clk);
        end_valid[1] = 1'b1;
        end_msg[1].ctx = CtxW'(1);
        end_msg[1].slot = b;
        end_msg[1].good = 1'b0;
        end_msg[1].ended_bad = 1'b0;
        forever begin
          #1;
          if (end_ready[1]) break;
          @(negedge clk);
        end
        end_at = cycle;
        @(negedge clk);
        end_valid[1] = 1'b0;
        end_port[1].put(1);
      end
    join
    check(done_at == header_at && end_at == header_at, $sformatf(
          "done taken at %0d, parked end at %0d, header at %0d, wanted one cycle", done_at, end_at,
          header_at));
    expect_role(2, c, FrerParked, DropNone, "third path's 910 parked against the committing copy");
    send_end(2, c, 1);
    wait_verdict(2, c, pass);
    check(!pass, "third path's 910 discarded after the commit");
    settle();
    expect_counter(s, 0, 1, "910 passed once");
    expect_counter(s, 1, 1, "third path's copy counted discarded");
  endtask

  // A good cut-through copy reaches FRER while the done message of its
  // frame's stored copy commits the number in the outcome lane. The commit
  // has nothing left to commit and is dropped without a lane cycle.
  task automatic case_cut_behind_done(input int unsigned s);
    bit a;
    bit pass;
    bit lane_taken;
    bit dropped;
    bit stop;
    $display("tb_frer: cut-through commit behind the committing done message of its frame");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd920);
    cut_decision(0, a, 16'd920);
    send_end(0, a, 1);
    wait_verdict(0, a, pass);
    check(pass, "stored copy of 920 passes");
    settle();
    lane_taken = 0;
    dropped = 0;
    stop = 0;
    fork
      send_done(0, a, 1);
      cut_report(0, a, 16'd920);
      begin
        while (!stop) begin
          @(posedge clk);
          if (cut_valid && cut_ready && (32'(cut_msg.ctx) == 0) && (cut_msg.slot == a) &&
              (cut_msg.seq == 16'd920)) begin
            if (u_dut.cut_take) lane_taken = 1;
            else dropped = 1;
          end
        end
      end
      begin
        repeat (40) @(posedge clk);
        stop = 1;
      end
    join
    check(dropped && !lane_taken, "commit behind the done message dropped without a lane cycle");
    settle();
    expect_counter(s, 0, 1, "920 passed once");
  endtask

  // A good cut-through copy taken in the cycles right after its stored
  // frame's failed end, while that end moves the record aside
  task automatic case_cut_after_end(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    $display("tb_frer: cut-through commit right behind the failed stored end");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    for (int gap = 0; gap < 4; gap++) begin
      bit [15:0] n;
      n = 16'(90 + gap);
      a = next_slot(0);
      header(0, a, s, n);
      cut_decision(0, a, n);
      send_end(0, a, 0);
      repeat (gap) @(posedge clk);
      cut_good(0, a, n);
      settle();
      b = next_slot(1);
      header(1, b, s, n);
      expect_role(1, b, FrerDiscarded, DropFrerDuplicate,
                  $sformatf("%0d after its commit %0d cycles behind the end", n, gap));
      expect_counter(s, 0, gap + 1, $sformatf("%0d committed by its cut-through copy", n));
    end
    settle();
  endtask

  // Longest path to a cut-through commit after its stored frame's last
  // word, which the end here is taken at, to the commit's issue: a delay
  // line of 64, eight pops of the egress FIFO at most 3 cycles apart, 3 for
  // an inserted tag, the egress register and 96 for the second commit of a
  // context in the queue on 16 ports
  localparam int unsigned CutPathLongest = 64 + 8 * 3 + 3 + 1 + 96;

  // A stored frame fails and its good cut-through copy takes the longest path
  task automatic case_cut_longest(input int unsigned s);
    bit a;
    bit b;
    bit pass;
    longint unsigned end_at;
    longint unsigned cut_at;
    $display("tb_frer: cut-through commit at the end of the longest path");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd110);
    cut_decision(0, a, 16'd110);
    b = next_slot(1);
    header(1, b, s, 16'd110);
    expect_role(1, b, FrerParked, DropNone, "other path's 110 parked");

    // Take the failed end and note its issue cycle
    @(negedge clk);
    end_valid[0] = 1'b1;
    end_msg[0].ctx = CtxW'(0);
    end_msg[0].slot = a;
    end_msg[0].good = 1'b0;
    forever begin
      #1;
      if (end_ready[0]) break;
      @(negedge clk);
    end
    end_at = cycle;
    @(negedge clk);
    end_valid[0] = 1'b0;

    // The parked copy ends good meanwhile and waits
    fork
      send_end(1, b, 1);
    join_none
    // The queue's entry and output register come first
    while (cycle < end_at + CutPathLongest - 3) @(negedge clk);
    check(!verdict_seen[2+b], "parked 110 held until the commit");
    cut_good(0, a, 16'd110);
    cut_at = cycle - 1;
    check(cut_at == end_at + CutPathLongest, $sformatf(
          "commit taken %0d cycles after the end", cut_at - end_at));
    check(cut_at + 3 <= end_at + gft_frer_pkg::FrerCutWait, $sformatf(
          "commit executed %0d cycles after the end, within the wait of %0d",
          cut_at + 3 - end_at, gft_frer_pkg::FrerCutWait));
    wait_verdict(1, b, pass);
    check(!pass, "parked 110 discarded after the late commit");
    settle();
    expect_counter(s, 0, 1, "110 committed by its cut-through copy at the end of the path");
    expect_counter(s, 1, 1, "parked 110 discarded");
  endtask

  // A parked copy's held end and two more frames of its context
  task automatic case_three_frames(input int unsigned s);
    bit a;
    bit b0;
    bit b1;
    bit b2;
    bit pass_a;
    bit pass;
    $display("tb_frer: three frames of one context behind a parked copy");
    write_stream(s, 3, fit(8));
    clear_counters(s);
    a = next_slot(0);
    header(0, a, s, 16'd80);
    b0 = next_slot(1);
    header(1, b0, s, 16'd80);
    expect_role(1, b0, FrerParked, DropNone, "80 parked");
    b1 = next_slot(1);
    header(1, b1, s, 16'd81);
    expect_role(1, b1, FrerAccepted, DropNone, "81 behind the parked copy");
    b2 = next_slot(1);
    header(1, b2, s, 16'd82);
    expect_role(1, b2, FrerAccepted, DropNone, "82, the context's third frame");
    fork
      send_end(1, b0, 1);
      begin
        repeat (20) @(posedge clk);
        finish(0, a, 1, 1, pass_a);
      end
    join
    wait_verdict(1, b0, pass);
    check(pass_a && !pass, "80 passed by path A, parked copy discarded");
    verdict_seen[2+b1] = 0;
    finish(1, b1, 1, 1, pass);
    check(pass, "81 passes");
    verdict_seen[2+b2] = 0;
    finish(1, b2, 1, 1, pass);
    check(pass, "82 passes");
    settle();
    expect_counter(s, 0, 3, "80 to 82 passed");
    expect_counter(s, 1, 1, "one copy discarded");
  endtask

  // Latent error tests under the heaviest header load of the 16-port build:
  // every port's header every 54 cycles, all in one burst, the CPU port's
  // every 16 cycles, and a table request in every other cycle. Each test
  // must take place within 4,096 cycles after it falls due.
  localparam int unsigned LatentDueBound = 4096;

  bit load_on = 0;
  longint unsigned ticks_seen = 0;
  longint unsigned tick_at[longint unsigned];
  longint unsigned latent_at[$];
  longint unsigned latent_ticks[$];

  always @(posedge clk) begin
    if (now.tick_pulse) begin
      ticks_seen++;
      tick_at[ticks_seen] = cycle;
    end
    if (latent_error) begin
      latent_at.push_back(cycle);
      latent_ticks.push_back(ticks_seen);
    end
  end

  task automatic case_latent_sweep(input int unsigned s);
    int unsigned queued;
    longint unsigned stop_at;
    longint unsigned written_ticks;
    longint unsigned worst;
    int unsigned tests;
    bit a;
    $display("tb_frer: latent error tests under full header load");
    // Turn off the other rows, so that every latent error comes from this one
    for (int unsigned t = 0; t < NumStreams; t++) begin
      if (t != s) write_stream(t, 0, 2);
    end
    clear_counters(s);
    write_stream(s, 3, fit(8), 0, 0, 0, 2, 0, 1, 0);
    a = next_slot(0);
    deliver(0, a, s, 16'd300);
    settle();
    latent_at.delete();
    latent_ticks.delete();
    written_ticks = ticks_seen;
    tick_on = 1;
    stop_at = cycle + 24 * 1024;
    queued = 0;
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req.op = TblRead;
    tbl_req.index = 16'(s);
    tbl_req.data = '0;
    while (cycle < stop_at) begin
      if (cycle % 54 == 0) queued += 16;
      if (cycle % 16 == 0) queued += 1;
      req_valid = (queued != 0);
      req = '0;
      req.ctx = CtxW'(queued % NumCtx);
      req.slot = 1'b0;
      if (queued != 0) queued--;
      @(negedge clk);
    end
    req_valid = 1'b0;

    // Drop the table request only once it is taken
    forever begin
      #1;
      if (tbl_req_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
    tick_on = 0;
    settle();

    // Each test falls due one period of 1,024 ticks after the row write or
    // the test before it
    worst = 0;
    tests = 0;
    foreach (latent_at[i]) begin
      longint unsigned after;
      longint unsigned due;
      after = (i == 0) ? written_ticks : latent_ticks[i-1];
      due = tick_at.exists(after + 1024) ? tick_at[after+1024] : 0;
      check(due != 0 && latent_at[i] + 2 >= due, $sformatf(
            "latent test %0d in cycle %0d, due in cycle %0d", i, latent_at[i], due));
      if (due != 0) begin
        tests++;
        if (latent_at[i] > due && latent_at[i] - due > worst) worst = latent_at[i] - due;
      end
    end
    $display("tb_frer: %0d latent tests, the latest %0d cycles after it fell due", tests, worst);
    check(tests >= 4, $sformatf("%0d latent tests under load", tests));
    check(worst <= LatentDueBound, $sformatf("latent test %0d cycles after it fell due", worst));
    settle();
  endtask

  // Compare every counter of a stream with the model
  task automatic check_counters(input int unsigned s);
    gft_tbl_rsp_t answer;
    for (int unsigned c = 0; c < 7; c++) begin
      longint unsigned want;
      want = model_counter(s, c);
      table_op(TblRead, 16'h8000 + s * 8 + c, '0, answer);
      check(!answer.err && answer.data[63:0] == want, $sformatf(
            "stream %0d counter %0d reads %0d, model %0d", s, c, answer.data[63:0], want));
    end
  endtask

  initial begin
    int unsigned  streams[];
    int unsigned  hists  [];
    int unsigned  h_mid;
    gft_tbl_rsp_t answer;
    void'($urandom(32'd17));
    now = '0;
    req_valid = 1'b0;
    req = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    dec_valid = 1'b0;
    dec = '0;
    report_valid = '0;
    for (int unsigned i = 0; i < CFG.num_ports; i++) report[i] = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      end_valid[i] = 1'b0;
      end_msg[i] = '0;
      end_urgent[i] = 1'b0;
      done_valid[i] = 1'b0;
      done_msg[i] = '0;
      slot_of[i] = 0;
    end
    foreach (rows[s]) begin
      rows[s] = '{default: 0};
    end
    foreach (recs[i]) recs[i] = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Rows read as off after reset
    $display("tb_frer: table port");
    table_op(TblRead, 0, '0, answer);
    check(!answer.err && answer.data == '0, "row 0 is off after reset");
    table_op(TblRead, 16'h8000 + 7, '0, answer);
    check(answer.err, "counter 7 does not exist");
    table_op(TblAdd, 0, '0, answer);
    check(answer.err, "add is refused");
    table_op(TblWrite, 0, {{(TblDataW - 26) {1'b0}}, 7'd1, 17'd0, 2'd3}, answer);
    check(answer.err, "history 1 is refused");
    table_op(TblRead, NumStreams, '0, answer);
    check(answer.err, "stream out of range");

    case_modes();
    case_split_rtag(0);
    case_wrap(4, MaxH);
    case_wrap(5, 2);
    case_take_any(6);
    case_zero_skew(7);
    case_parked_first(8);
    case_bad_number(9);
    case_two_pending(10);
    case_reset_timer(11);
    case_back_to_back(3, 2);
    // Numbers two ahead are rogue with a history of 2
    if (MaxH >= 4) case_out_of_order(15);
    for (int unsigned s = 4; s < 12; s++) check_counters(s);
    check_counters(15);
    case_window_restart(4, fit(8));
    case_window_restart(2, 2);
    check_counters(2);
    case_rogue_ahead(3, fit(8), 0);
    case_rogue_ahead(3, fit(8), 1);
    case_rogue_ahead(2, 2, 1);
    int_pair = '{32767, 32768 - fit(32)};
    case_stray_half(3, fit(32), 0);
    case_stray_half(3, fit(32), 1);
    int_pair = '{32767, 32766};
    case_stray_half(2, 2, 0);
    check_counters(3);
    check_counters(2);
    case_end_behind(5);
    case_lost_commit(6);
    case_take_any_commit(7);
    case_latent(8);
    case_latent_corrupt(9);
    for (int unsigned s = 4; s < 10; s++) check_counters(s);

    // Histories 2, the default 32 where the build has it, and the build's own
    h_mid   = (MaxH >= 32) ? 32 : MaxH;
    streams = '{12, 13, 14};
    hists   = '{2, h_mid, MaxH};
    run_paths(streams, hists, 300, 10, 0, 0, 16'hff00);
    for (int unsigned s = 12; s < 15; s++) check_counters(s);
    streams = '{12, 13};
    hists   = '{MaxH, 2};
    run_paths(streams, hists, 200, 10, 5, 5, 16'h7ff0);
    for (int unsigned s = 12; s < 14; s++) check_counters(s);

    // The model keeps two records per context and takes no cut-through commits
    model_on = 1'b0;
    case_cut_through(NumStreams - 2);
    case_three_frames(NumStreams - 1);
    case_cut_wait_ring(NumStreams - 3);
    case_cut_wait_many(NumStreams - 6, 3);
    case_cut_wait_many(NumStreams - 7, gft_frer_pkg::FrerAsidePerCtx);
    case_cut_wait_spaced(NumStreams - 10, gft_frer_pkg::FrerAsidePerCtx + 1, 5376, 16'd140);
    case_cut_wait_spaced(NumStreams - 10, gft_frer_pkg::FrerAsidePerCtx + 1, 4192, 16'd400);
    case_cut_wait_late(NumStreams - 10, gft_frer_pkg::FrerAsidePerCtx + 1, 40);
    case_cut_wait_late(NumStreams - 10, gft_frer_pkg::FrerAsidePerCtx + 1, 100);
    case_cut_bad_many(NumStreams - 11, gft_frer_pkg::FrerAsidePerCtx + 3);
    case_cut_after_end(NumStreams - 4);
    case_cut_longest(NumStreams - 5);
    case_cut_given_up(NumStreams - 9);
    case_commits_wait_burst(NumStreams - 12);
    case_outcomes_under_headers(NumStreams - 14);
    case_ring_depth(NumStreams - 15, 1, 1 + 5 + gft_frer_pkg::gft_end_depth(CFG));
    case_ring_depth(NumStreams - 15, gft_cpu_ctx(CFG), gft_frer_pkg::FrerRecCpu);
    case_release_beside_commits(NumStreams - 13);
    case_release_meets_commit(NumStreams - 2);
    case_cut_behind_done(NumStreams - 6);
    case_cut_same_number(NumStreams - 3, NumStreams - 4, NumStreams - 5);
    case_cut_streams_share(NumStreams - 3, NumStreams - 4, NumStreams - 5, NumStreams - 6);
    case_latent_sweep(NumStreams - 8);
    case_cut_over_sdu(NumStreams - 9, gft_frer_pkg::FrerAsidePerCtx + 1);
    case_commit_after_write(NumStreams - 11);
    case_end_stage_held(NumStreams - 12, 1, 2);
    case_old_partner(NumStreams - 13);
    case_two_writes(NumStreams - 14, NumStreams - 15);

    $display("tb_frer: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_frer: failed");
    $finish;
  end

endmodule
