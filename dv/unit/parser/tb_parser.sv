// Header parser unit test

module tb_parser;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned NumFrames = 3000;
  localparam int unsigned Watchdog = 1_000_000;
  localparam int unsigned NumDuts = 2;
  localparam int unsigned MaxLatency = 2;

  // A preemptable context and the CPU context
  localparam int unsigned CtxPre = CFG.num_ports;
  localparam int unsigned CtxCpu = gft_cpu_ctx(CFG);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_parser: watchdog expired");
  end

  // Count an unknown result as a failure
  task automatic check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $display("tb_parser: ERROR %s", what);
    end
  endtask

  // Devices under test share one input stream
  logic in_valid;
  gft_word_t in_word;
  gft_ptp_time_t in_stamp;
  gft_cpu_meta_t in_meta;
  logic hdr_valid[NumDuts];
  logic hdr_ready;
  gft_hdr_t hdr[NumDuts];
  logic hdr_shed[NumDuts];
  logic ts_valid[NumDuts];
  gft_ts_entry_t ts[NumDuts];

  gft_parser #(
      .CFG(CFG),
      .Ctx(CtxPre)
  ) u_pre (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in       (in_word),
      .in_stamp (in_stamp),
      .in_meta  (in_meta),
      .hdr_valid(hdr_valid[0]),
      .hdr_ready(hdr_ready),
      .hdr      (hdr[0]),
      .hdr_shed (hdr_shed[0]),
      .ts_valid (ts_valid[0]),
      .ts       (ts[0])
  );

  gft_parser #(
      .CFG(CFG),
      .Ctx(CtxCpu)
  ) u_cpu (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in       (in_word),
      .in_stamp (in_stamp),
      .in_meta  (in_meta),
      .hdr_valid(hdr_valid[1]),
      .hdr_ready(hdr_ready),
      .hdr      (hdr[1]),
      .hdr_shed (hdr_shed[1]),
      .ts_valid (ts_valid[1]),
      .ts       (ts[1])
  );

  // Expected events
  class event_c;
    gft_hdr_t hdr;
    longint unsigned due;
    bit timed;
    bit bad;
  endclass

  event_c expected_hdr[NumDuts][$];
  gft_ts_entry_t expected_ts[NumDuts][$];
  logic slot_model[NumDuts];
  int unsigned stats_short = 0;
  int unsigned stats_tagged = 0;
  int unsigned stats_rtag = 0;
  int unsigned stats_ts = 0;
  int unsigned stats_ptp_general = 0;
  int unsigned stats_rtag_ts = 0;
  int unsigned stats_shed = 0;
  int unsigned stats_bad_taken = 0;
  event_c open_event[NumDuts];
  int unsigned short_bad_rate = 0;

  // Random frame bytes with the header kinds mixed
  function automatic void random_frame(output byte unsigned bytes[$]);
    int length;
    int kind;
    int pick;
    bytes.delete();
    for (int i = 0; i < 12; i++) bytes.push_back(8'($urandom));
    if ($urandom_range(3) == 0) begin
      for (int i = 0; i < 6; i++) bytes[i] = MacLinkLocal[8*(5-i)+:8];
    end
    if ($urandom_range(1)) begin
      bytes.push_back(EtypeVlan[15:8]);
      bytes.push_back(EtypeVlan[7:0]);
      bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom));
    end
    kind = $urandom_range(3);
    case (kind)
      0: begin
        bytes.push_back(EtypeRtag[15:8]);
        bytes.push_back(EtypeRtag[7:0]);
        bytes.push_back(8'h00);
        bytes.push_back(8'h00);
        bytes.push_back(8'($urandom));
        bytes.push_back(8'($urandom));
        // Half of the R-tags carry a gPTP message
        if ($urandom_range(1)) begin
          bytes.push_back(EtypePtp[15:8]);
          bytes.push_back(EtypePtp[7:0]);
          bytes.push_back(8'($urandom_range(1) ? $urandom_range(3) : $urandom_range(15)) | 8'h10);
          for (int i = 1; i < 44; i++) bytes.push_back(8'($urandom));
        end
      end
      1: begin
        bytes.push_back(EtypePtp[15:8]);
        bytes.push_back(EtypePtp[7:0]);
        bytes.push_back(8'($urandom_range(1) ? $urandom_range(3) : $urandom_range(15)) | 8'h10);
        for (int i = 1; i < 44; i++) bytes.push_back(8'($urandom));
      end
      2: begin
        // An 0x8100 or 0xF1C1 lookalike one position off
        bytes.push_back(8'h08);
        bytes.push_back(8'h00);
        bytes.push_back(8'hf1);
        bytes.push_back(8'hc1);
      end
      default: ;
    endcase
    pick = $urandom_range(99);
    if (pick < 30) length = $urandom_range(1, 24);
    else if (pick < 50) length = $urandom_range(25, 60);
    else length = $urandom_range(60, 200);
    while (bytes.size() < length) bytes.push_back(8'($urandom));
    while (bytes.size() > length) void'(bytes.pop_back());
  endfunction

  function automatic byte unsigned byte_at(input byte unsigned bytes[$], input int index);
    return (index < bytes.size()) ? bytes[index] : 8'h00;
  endfunction

  // Model of the header event and the timestamp entry
  function automatic void model(input int dut, input byte unsigned bytes[$],
                                input gft_ptp_time_t stamp, input gft_cpu_meta_t meta,
                                output gft_hdr_t h, output bit ts_push, output gft_ts_entry_t t,
                                output int due_byte);
    int n;
    bit vlan;
    bit type_seen;
    logic [15:0] tci;
    logic [3:0] message;
    int seq_at;
    int ptp_at;
    n = bytes.size();
    h = '0;
    h.ctx = CtxW'(dut == 0 ? CtxPre : CtxCpu);
    h.port = PortW'(dut == 0 ? 0 : CFG.num_ports);
    h.slot = slot_model[dut];
    slot_model[dut] = !slot_model[dut];
    for (int i = 0; i < 6; i++) begin
      h.dmac[8*(5-i)+:8] = byte_at(bytes, i);
      h.smac[8*(5-i)+:8] = byte_at(bytes, 6 + i);
    end
    vlan = n >= 14 && {byte_at(bytes, 12), byte_at(bytes, 13)} == EtypeVlan;
    h.vlan_tagged = vlan;
    if (vlan) begin
      tci = {byte_at(bytes, 14), byte_at(bytes, 15)};
      h.pcp = tci[15:13];
      h.dei = tci[12];
      h.vid = tci[11:0];
      h.ethertype = {byte_at(bytes, 16), byte_at(bytes, 17)};
      type_seen = n >= 18;
    end else begin
      h.ethertype = {byte_at(bytes, 12), byte_at(bytes, 13)};
      type_seen   = n >= 14;
    end
    h.rtag = type_seen && h.ethertype == EtypeRtag;
    ptp_at = vlan ? 18 : 14;
    if (h.rtag) begin
      h.seq = vlan ?
          {byte_at(bytes, 20), byte_at(bytes, 21)} : {byte_at(bytes, 16), byte_at(bytes, 17)};
      // The EtherType behind the R-tag, once its two bytes are in
      if (n >= ptp_at + 6) begin
        h.ethertype = {byte_at(bytes, ptp_at + 4), byte_at(bytes, ptp_at + 5)};
        ptp_at = ptp_at + 6;
      end
    end
    due_byte = (vlan && h.rtag) ? 21 : 17;
    h.short_frame = n <= due_byte;
    if (h.short_frame) due_byte = n - 1;
    if (dut == 1) h.cpu = meta;

    // gPTP: message type in the first PTP byte, sequenceId at PTP bytes 30 and 31
    message = byte_at(bytes, ptp_at);
    seq_at = ptp_at + 30;
    ts_push = type_seen && h.ethertype == EtypePtp && message < 4 && n >= seq_at + 2;
    if (dut == 0 && ts_push && h.rtag) stats_rtag_ts++;
    t.time_stamp = stamp;
    t.seq_id = {byte_at(bytes, seq_at), byte_at(bytes, seq_at + 1)};
    t.msg_type = message;
    if (dut == 0) begin
      if (h.short_frame) stats_short++;
      if (vlan) stats_tagged++;
      if (h.rtag) stats_rtag++;
      if (ts_push) stats_ts++;
      if (type_seen && h.ethertype == EtypePtp && message >= 4) stats_ptp_general++;
    end
  endfunction

  // Send one frame, with gaps unless back to back
  task automatic send_frame(input bit back_to_back);
    byte unsigned bytes[$];
    gft_ptp_time_t stamp;
    gft_cpu_meta_t meta;
    gft_hdr_t h;
    gft_ts_entry_t t;
    bit ts_push;
    int due_byte;
    int words;
    event_c e[NumDuts];
    bit frame_bad;
    random_frame(bytes);
    frame_bad = $urandom_range(7) == 0;
    // A port passes on frames under 60 bytes only as bad frames
    if ($urandom_range(99) < short_bad_rate) begin
      frame_bad = 1'b1;
      while (bytes.size() > 8) void'(bytes.pop_back());
    end else if (short_bad_rate != 0) begin
      while (bytes.size() < 60) bytes.push_back(8'($urandom));
    end
    stamp = {16'($urandom), $urandom, 30'($urandom)};
    meta = gft_cpu_meta_t'({$urandom, $urandom});
    for (int dut = 0; dut < NumDuts; dut++) begin
      model(dut, bytes, stamp, meta, h, ts_push, t, due_byte);
      e[dut] = new();
      e[dut].hdr = h;
      e[dut].timed = back_to_back;
      e[dut].bad = frame_bad;
      expected_hdr[dut].push_back(e[dut]);
      // A timestamp is kept only for a frame that ends good
      if (ts_push && !frame_bad) expected_ts[dut].push_back(t);
    end
    words = (bytes.size() + 3) / 4;
    for (int w = 0; w < words; w++) begin
      if (!back_to_back) begin
        repeat ($urandom_range(
            2
        )) begin
          @(negedge clk);
          in_valid = 1'b0;
          in_word  = gft_word_t'({$urandom, $urandom});
        end
      end
      @(negedge clk);
      in_valid = 1'b1;
      in_word = '0;
      in_word.sof = w == 0;
      in_word.eof = w == words - 1;
      in_word.bad = in_word.eof && frame_bad;
      in_word.err = in_word.bad ? RxFcs : RxOk;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < bytes.size()) begin
          in_word.keep[lane] = 1'b1;
          in_word.data[8*lane+:8] = bytes[4*w+lane];
        end else begin
          in_word.data[8*lane+:8] = 8'($urandom);
        end
      end
      if (w == 0) begin
        for (int dut = 0; dut < NumDuts; dut++) open_event[dut] = e[dut];
      end
      in_stamp = (w == 0) ? stamp : {16'($urandom), $urandom, 30'($urandom)};
      in_meta  = (w == 0) ? meta : gft_cpu_meta_t'({$urandom, $urandom});
      if (w == due_byte / 4) begin
        for (int dut = 0; dut < NumDuts; dut++) e[dut].due = cycle;
      end
    end
    // Spread events out while the consumer may stall
    if (!back_to_back && words < 6) begin
      repeat (6 - words) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
    end
  endtask

  // Consumer: stalls of at most three cycles, never while back to back
  logic stall_allowed;

  logic slow_consumer = 1'b0;

  always @(negedge clk) begin
    if (slow_consumer) hdr_ready <= $urandom_range(3) == 0;
    else if (!stall_allowed) hdr_ready <= 1'b1;
    else if (!hdr_ready) hdr_ready <= 1'b1;
    else hdr_ready <= $urandom_range(3) != 0;
  end

  // Compare events as they leave
  for (genvar dut = 0; dut < NumDuts; dut++) begin : g_monitor
    always @(posedge clk) begin
      event_c e;
      gft_ts_entry_t t;
      if (rst_n && hdr_valid[dut] && hdr_ready) begin
        if (expected_hdr[dut].size() == 0) begin
          check(0, $sformatf("dut %0d: header not expected", dut));
        end else begin
          e = expected_hdr[dut].pop_front();
          check(hdr[dut] == e.hdr, $sformatf("dut %0d: header %h, want %h", dut, hdr[dut], e.hdr));
          if (e.timed) begin
            check(cycle - e.due <= MaxLatency, $sformatf(
                  "dut %0d: header %0d cycles after its byte", dut, cycle - e.due));
          end
        end
      end
      // A frame that ends bad before its header is taken has its header shed, and no other
      if (rst_n && in_valid && in_word.eof) begin
        logic waiting;
        int at;
        waiting = 1'b0;
        at = 0;
        for (int i = 0; i < expected_hdr[dut].size(); i++) begin
          if (expected_hdr[dut][i] == open_event[dut]) begin
            waiting = 1'b1;
            at = i;
          end
        end
        if (open_event[dut].bad && waiting) begin
          check(hdr_shed[dut], $sformatf("dut %0d: bad frame's waiting header not shed", dut));
          expected_hdr[dut].delete(at);
          stats_shed += (dut == 0);
        end else begin
          check(!hdr_shed[dut], $sformatf("dut %0d: header shed, frame bad %0d, waiting %0d", dut,
                                          open_event[dut].bad, waiting));
          stats_bad_taken += (dut == 0 && open_event[dut].bad);
        end
      end else if (rst_n) begin
        check(!hdr_shed[dut], $sformatf("dut %0d: header shed without a last word", dut));
      end
      if (rst_n && ts_valid[dut]) begin
        if (expected_ts[dut].size() == 0) begin
          check(0, $sformatf("dut %0d: timestamp not expected", dut));
        end else begin
          t = expected_ts[dut].pop_front();
          check(ts[dut] == t, $sformatf("dut %0d: timestamp %h, want %h", dut, ts[dut], t));
        end
      end
    end
  end

  // Stimulus
  initial begin
    in_valid = 1'b0;
    in_word = '0;
    in_stamp = '0;
    in_meta = '0;
    hdr_ready = 1'b1;
    stall_allowed = 1'b0;
    for (int dut = 0; dut < NumDuts; dut++) slot_model[dut] = 1'b0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_parser: frames with gaps and consumer stalls");
    stall_allowed = 1'b1;
    for (int n = 0; n < NumFrames; n++) begin
      send_frame(0);
      if (n % 500 == 0) $display("tb_parser: frame %0d", n);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);

    $display("tb_parser: back-to-back frames");
    stall_allowed = 1'b0;
    repeat (2) @(negedge clk);
    for (int n = 0; n < NumFrames; n++) begin
      send_frame(1);
      if (n % 500 == 0) $display("tb_parser: frame %0d", n);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);

    // Runts of at most 8 bytes back to back among other frames, while the consumer takes a
    // header only now and then, as the header pipeline does when every port sends runts
    $display("tb_parser: runts back to back with a slow consumer");
    short_bad_rate = 60;
    slow_consumer = 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < NumFrames; n++) begin
      send_frame(0);
      if (n % 500 == 0) $display("tb_parser: frame %0d", n);
    end
    @(negedge clk);
    in_valid = 1'b0;
    slow_consumer = 1'b0;
    short_bad_rate = 0;
    repeat (200) @(negedge clk);
    $display("tb_parser: %0d headers shed, %0d headers of bad frames taken", stats_shed,
             stats_bad_taken);
    check(stats_shed > NumFrames / 4, "headers of bad frames shed");
    check(stats_bad_taken != 0, "headers of bad frames taken before their end");

    for (int dut = 0; dut < NumDuts; dut++) begin
      check(expected_hdr[dut].size() == 0, $sformatf(
            "dut %0d: %0d headers missing", dut, expected_hdr[dut].size()));
      check(expected_ts[dut].size() == 0, $sformatf(
            "dut %0d: %0d timestamps missing", dut, expected_ts[dut].size()));
    end
    $display("tb_parser: %0d short, %0d tagged, %0d R-tags, %0d gPTP events, %0d gPTP general",
             stats_short, stats_tagged, stats_rtag, stats_ts, stats_ptp_general);
    $display("tb_parser: %0d gPTP events behind an R-tag", stats_rtag_ts);
    check(stats_rtag_ts != 0, "gPTP events behind an R-tag seen");
    $display("tb_parser: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_parser: failed");
    $finish;
  end

endmodule
