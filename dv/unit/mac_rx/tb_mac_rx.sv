// MAC receiver unit test

module tb_mac_rx;
  import gft_pkg::*;

  localparam int unsigned NumFrames = 700;
  localparam int unsigned NumAborts = 120;
  localparam int unsigned Watchdog = 2_000_000;
  localparam longint unsigned NsPerSecond = 64'd1_000_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_mac_rx: watchdog expired");
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_mac_rx: ERROR %s", what);
    end
  endtask

  // Reference CRC-32, bit by bit, as zlib computes it
  function automatic logic [31:0] ref_crc(input byte unsigned bytes[$], input int count);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Time broadcast, advanced at the rising edge
  gft_now_t now;
  logic jump_small;
  logic jump_wrap;

  initial begin
    now = '0;
    now.ptp.sec = 48'd5;
    now.ptp.ns = 30'd999_000_000;
  end

  always @(posedge clk) begin
    automatic gft_ptp_time_t next = now.ptp;
    if ($urandom_range(4999) == 0) next.ns = 30'($urandom_range(30000));
    else if ($urandom_range(4999) == 0) next.ns = 30'd999_999_000;
    else if (next.ns + 30'd13 >= 30'd1_000_000_000) begin
      next.ns  = next.ns + 30'd13 - 30'd1_000_000_000;
      next.sec = next.sec + 1;
    end else next.ns = next.ns + 30'd13;
    now.ptp <= next;
  end

  // Two receivers: a whole-frame port and a merge-capable port
  logic [31:0] rx_data[2];
  logic [3:0] rx_ctrl[2];
  logic rx_valid[2];
  gft_port_cfg_t port_cfg[2];
  logic out_valid[2];
  gft_mac_word_t out[2];
  gft_ptp_time_t out_stamp[2];
  logic [3:0] size_ev[2];

  // Length errors by FCS: expected from the model, seen at the port
  int unsigned size_expected[2][4];
  int unsigned size_seen[2][4];
  bit size_counting = 0;

  always @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      for (int k = 0; k < 4; k++) if (size_counting && size_ev[port][k]) size_seen[port][k]++;
    end
  end

  gft_mac_rx #(
      .MergeCapable(1'b0)
  ) u_plain (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_data  (rx_data[0]),
      .rx_ctrl  (rx_ctrl[0]),
      .rx_valid (rx_valid[0]),
      .now      (now),
      .port_cfg (port_cfg[0]),
      .out_valid(out_valid[0]),
      .out      (out[0]),
      .out_stamp(out_stamp[0]),
      .size_ev  (size_ev[0])
  );

  gft_mac_rx #(
      .MergeCapable(1'b1)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_data  (rx_data[1]),
      .rx_ctrl  (rx_ctrl[1]),
      .rx_valid (rx_valid[1]),
      .now      (now),
      .port_cfg (port_cfg[1]),
      .out_valid(out_valid[1]),
      .out      (out[1]),
      .out_stamp(out_stamp[1]),
      .size_ev  (size_ev[1])
  );

  // Expected frame: exact, or an abort that may be absent or cut short
  class frame_c;
    byte unsigned bytes[$];
    logic bad;
    gft_rx_err_e err;
    logic mcrc;
    logic [7:0] delim;
    gft_ptp_time_t stamp;
    bit abort;
    bit may_be_absent;
    bit check_stamp;
    int max_bytes;
  endclass

  frame_c expected[2][$];
  int unsigned received_frames[2];
  int unsigned err_seen[2][8];
  int unsigned mcrc_seen[2];

  // Stamp model: delimiter time less the latency, in whole nanoseconds
  function automatic gft_ptp_time_t ref_stamp(input gft_ptp_time_t at, input logic [15:0] latency);
    longint unsigned total;
    gft_ptp_time_t   result;
    total = 64'(at.sec) * NsPerSecond + 64'(at.ns) - 64'(latency);
    result.sec = 48'(total / NsPerSecond);
    result.ns = 30'(total % NsPerSecond);
    return result;
  endfunction

  function automatic logic is_smd(input logic [7:0] delim);
    return delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3,
                         DelimCont0, DelimCont1, DelimCont2, DelimCont3};
  endfunction

  // Frame on the wire as the generator sends it
  typedef enum int {
    EndTerminate,
    EndIdle,
    EndStart
  } end_kind_e;

  // Control codes in the Start or preamble word
  typedef enum int {
    EarlyNone,
    EarlyStart,
    EarlyPreamble,
    EarlyBoth,
    EarlyRestart
  } early_kind_e;

  class wire_c;
    byte unsigned bytes[$];
    logic [7:0] delim;
    bit bad_preamble;
    early_kind_e early;
    int delim_index;
    int code_at;
    end_kind_e end_kind;
    logic [31:0] data[$];
    logic [3:0] ctrl[$];
    int start_merged;
  endclass

  // Build the words of one frame; EndStart in lane 0 leaves that word to the next frame
  function automatic void build_words(wire_c w);
    int total;
    int lane;
    logic [31:0] data;
    logic [3:0] ctrl;
    w.data.delete();
    w.ctrl.delete();
    w.data.push_back({{3{BytePreamble}}, CodeStart});
    w.ctrl.push_back(4'b0001);
    if (w.bad_preamble) begin
      w.data[0][8*$urandom_range(1, 3)+:8] = 8'h54;
    end
    w.data.push_back({w.delim, {3{BytePreamble}}});
    w.ctrl.push_back(4'b0000);
    if (w.bad_preamble && $urandom_range(1)) begin
      w.data[0] = {{3{BytePreamble}}, CodeStart};
      w.data[1][8*$urandom_range(0, 2)+:8] = 8'hd5;
    end
    w.delim_index = 1;
    case (w.early)
      EarlyStart: begin
        lane = $urandom_range(1, 3);
        w.data[0][8*lane+:8] = ($urandom_range(1)) ? CodeError : CodeTerminate;
        w.ctrl[0][lane] = 1'b1;
      end
      EarlyPreamble: begin
        lane = $urandom_range(0, 3);
        w.data[1][8*lane+:8] = ($urandom_range(1)) ? CodeError : CodeIdle;
        w.ctrl[1][lane] = 1'b1;
      end
      EarlyBoth: begin
        w.data[1] = {CodeIdle, CodeIdle, CodeError, CodeStart};
        w.ctrl[1] = 4'b1111;
      end
      EarlyRestart: begin
        w.data.push_front({{3{BytePreamble}}, CodeStart});
        w.ctrl.push_front(4'b0001);
        w.delim_index = 2;
      end
      default: ;
    endcase
    total = w.bytes.size();
    lane  = 0;
    data  = '0;
    ctrl  = '0;
    for (int i = 0; i <= total; i++) begin
      if (i == w.code_at) begin
        data[8*lane+:8] = CodeError;
        ctrl[lane] = 1'b1;
      end else if (i < total) begin
        data[8*lane+:8] = w.bytes[i];
        ctrl[lane] = 1'b0;
      end else begin
        case (w.end_kind)
          EndTerminate: data[8*lane+:8] = CodeTerminate;
          EndIdle: data[8*lane+:8] = CodeIdle;
          default: data[8*lane+:8] = CodeStart;
        endcase
        ctrl[lane] = 1'b1;
        if (w.end_kind == EndStart && lane == 0) begin
          w.start_merged = 1;
          return;
        end
        for (int l = lane + 1; l < 4; l++) begin
          data[8*l+:8] = CodeIdle;
          ctrl[l] = 1'b1;
        end
        w.data.push_back(data);
        w.ctrl.push_back(ctrl);
        return;
      end
      lane++;
      if (lane == 4) begin
        w.data.push_back(data);
        w.ctrl.push_back(ctrl);
        lane = 0;
        data = '0;
        ctrl = '0;
      end
    end
  endfunction

  // Receive model: what the MAC must deliver for one frame
  function automatic frame_c model(input wire_c w, input bit merge);
    frame_c f;
    int wire_bytes;
    bit limited;
    bit known;
    bit code;
    bit oversize;
    bit runt;
    logic [31:0] fcs;
    logic [31:0] tail;
    int out_bytes;
    bit code_end;
    f = new();
    f.check_stamp = 1;
    if (w.early inside {EarlyStart, EarlyPreamble, EarlyBoth}) begin
      // The frame ends on its Start or preamble word with no byte
      f.err = RxCode;
      f.bad = 1'b1;
      f.mcrc = 1'b0;
      f.delim = DelimExpress;
      f.check_stamp = 0;
      return f;
    end
    known = (w.delim == DelimExpress) || (merge && is_smd(w.delim));
    limited = !(merge && is_smd(w.delim));
    wire_bytes = (w.code_at >= 0) ? w.code_at : w.bytes.size();
    oversize = limited && wire_bytes > int'(MaxFrameBytes);
    // Only a Terminate follows the FCS, so any other end keeps every byte
    code_end = !oversize && (w.code_at >= 0 || w.end_kind != EndTerminate);
    code = !known || code_end;
    runt = limited && wire_bytes < int'(MinFrameBytes);
    out_bytes = oversize ? int'(MaxFrameBytes) : code_end ? wire_bytes : wire_bytes - 4;
    if (out_bytes < 0) out_bytes = 0;
    for (int i = 0; i < out_bytes; i++) f.bytes.push_back(w.bytes[i]);
    fcs  = '0;
    tail = '1;
    if (wire_bytes >= 4) begin
      fcs = ref_crc(w.bytes, wire_bytes - 4);
      tail = {
        w.bytes[wire_bytes-1], w.bytes[wire_bytes-2], w.bytes[wire_bytes-3], w.bytes[wire_bytes-4]
      };
    end
    f.mcrc = 1'b0;
    if (code) f.err = RxCode;
    else if (oversize) f.err = RxOversize;
    else if (runt) f.err = RxRunt;
    else if (wire_bytes > 4 && tail == fcs) f.err = RxOk;
    else if (wire_bytes > 4 && merge && is_smd(w.delim) && tail == (fcs ^ McrcXor)) begin
      f.err  = RxOk;
      f.mcrc = 1'b1;
    end else f.err = RxFcs;
    f.bad = f.err != RxOk;
    f.delim = w.delim;
    f.abort = 0;
    f.may_be_absent = 0;
    return f;
  endfunction

  // Length error of a frame for the statistics: 0 undersize, 1 fragment,
  // 2 long, 3 jabber, -1 none
  function automatic int size_kind(input wire_c w, input bit merge);
    int wire_bytes;
    bit fcs_right;
    if (w.early inside {EarlyStart, EarlyPreamble, EarlyBoth}) return -1;
    if (!(w.delim == DelimExpress || (merge && is_smd(w.delim)))) return -1;
    if (merge && is_smd(w.delim)) return -1;
    wire_bytes = (w.code_at >= 0) ? w.code_at : w.bytes.size();
    fcs_right = (w.bytes.size() >= 4) && (ref_crc(w.bytes, w.bytes.size() - 4) == {
      w.bytes[w.bytes.size()-1], w.bytes[w.bytes.size()-2], w.bytes[w.bytes.size()-3],
      w.bytes[w.bytes.size()-4]
    });
    if (wire_bytes > int'(MaxFrameBytes)) begin
      return (w.code_at < 0 && w.end_kind == EndTerminate && fcs_right) ? 2 : 3;
    end
    if (w.code_at >= 0 || w.end_kind != EndTerminate) return -1;
    if (wire_bytes < int'(MinFrameBytes)) return fcs_right ? 0 : 1;
    return -1;
  endfunction

  // Random frame of the mix for one port
  function automatic wire_c random_frame(input bit merge, input bit clean);
    wire_c w;
    int length;
    int pick;
    logic [31:0] fcs;
    w = new();
    pick = $urandom_range(99);
    if (clean) length = $urandom_range(100, 400);
    else if (pick < 55) length = $urandom_range(64, 300);
    else if (pick < 65) length = $urandom_range(1400, 2000);
    else if (pick < 75) length = $urandom_range(1990, 2010);
    else if (pick < 90) length = $urandom_range(1, 70);
    else length = $urandom_range(2001, 2100);
    for (int i = 0; i < length; i++) w.bytes.push_back(8'($urandom));
    w.delim = DelimExpress;
    pick = $urandom_range(99);
    if (!clean && merge && pick < 50) begin
      case ($urandom_range(
          7
      ))
        0: w.delim = DelimStart0;
        1: w.delim = DelimStart1;
        2: w.delim = DelimStart2;
        3: w.delim = DelimStart3;
        4: w.delim = DelimCont0;
        5: w.delim = DelimCont1;
        6: w.delim = DelimCont2;
        default: w.delim = DelimCont3;
      endcase
    end else if (!clean && pick >= 50 && pick < 54) begin
      w.delim = 8'hab;
    end else if (!clean && !merge && pick >= 54 && pick < 58) begin
      w.delim = DelimStart1;
    end
    if (length > 4) begin
      fcs  = ref_crc(w.bytes, length - 4);
      pick = $urandom_range(99);
      if (!clean && merge && pick < 40) fcs = fcs ^ McrcXor;
      else if (!clean && pick < 52) fcs = fcs ^ (32'h1 << $urandom_range(31));
      for (int i = 0; i < 4; i++) w.bytes[length-4+i] = fcs[8*i+:8];
    end
    w.bad_preamble = !clean && $urandom_range(39) == 0;
    pick = $urandom_range(99);
    w.early = (clean || pick >= 8) ? EarlyNone : early_kind_e'(1 + pick % 4);
    w.code_at = (!clean && $urandom_range(24) == 0) ? $urandom_range(length - 1) : -1;
    pick = $urandom_range(99);
    w.end_kind = (clean || pick < 90) ? EndTerminate : (pick < 95) ? EndIdle : EndStart;
    w.start_merged = 0;
    build_words(w);
    return w;
  endfunction

  // Drive one word, after a random gap
  task automatic drive_word(input int port, input logic [31:0] data, input logic [3:0] ctrl,
                            input int max_gap);
    repeat ($urandom_range(
        max_gap
    )) begin
      @(negedge clk);
      rx_valid[port] = 1'b0;
      rx_data[port]  = $urandom;
      rx_ctrl[port]  = 4'($urandom);
    end
    @(negedge clk);
    rx_valid[port] = 1'b1;
    rx_data[port]  = data;
    rx_ctrl[port]  = ctrl;
  endtask

  task automatic drive_idle(input int port, input int count);
    repeat (count) begin
      @(negedge clk);
      rx_valid[port] = $urandom_range(1);
      rx_data[port]  = {4{CodeIdle}};
      rx_ctrl[port]  = 4'b1111;
    end
  endtask

  // Queue the frames that one wire frame gives
  function automatic void expect_frame(input int port, input wire_c w);
    frame_c f;
    wire_c plain;
    if (w.early == EarlyBoth) expected[port].push_back(model(w, port == 1));
    if (w.early == EarlyRestart) begin
      plain = new();
      plain.early = EarlyStart;
      expected[port].push_back(model(plain, port == 1));
    end
    f = model(w, port == 1);
    expected[port].push_back(f);
    if (size_kind(w, port == 1) >= 0) size_expected[port][size_kind(w, port == 1)]++;
  endfunction

  // Send a stream of random frames and predict each
  task automatic run_traffic(input int port, input int count);
    wire_c w;
    frame_c f;
    int max_gap;
    for (int n = 0; n < count; n++) begin
      w = random_frame(port == 1, 0);
      port_cfg[port].rx_latency_ns = 16'($urandom);
      max_gap = ($urandom_range(3) == 0) ? 0 : 3;
      expect_frame(port, w);
      f = expected[port][$];
      for (int i = 0; i < w.data.size(); i++) begin
        drive_word(port, w.data[i], w.ctrl[i], max_gap);
        if (i == w.delim_index) f.stamp = ref_stamp(now.ptp, port_cfg[port].rx_latency_ns);
      end
      if (!w.start_merged) drive_idle(port, $urandom_range(2));
      if (n % 100 == 0) $display("tb_mac_rx: port %0d frame %0d", port, n);
    end
    // Close a frame left open by a Start in lane 0
    drive_word(port, {4{CodeIdle}}, 4'b1111, 0);
    drive_idle(port, 4);
  endtask

  // Wire frame of the given length with a right FCS
  function automatic wire_c make_frame(input int length, input int code_at = -1,
                                       input end_kind_e end_kind = EndTerminate,
                                       input early_kind_e early = EarlyNone,
                                       input logic [7:0] delim = DelimExpress);
    wire_c w;
    logic [31:0] fcs;
    w = new();
    for (int i = 0; i < length; i++) w.bytes.push_back(8'($urandom));
    if (length >= 4) begin
      fcs = ref_crc(w.bytes, length - 4);
      for (int i = 0; i < 4; i++) w.bytes[length-4+i] = fcs[8*i+:8];
    end
    w.delim = delim;
    w.bad_preamble = 0;
    w.early = early;
    w.code_at = code_at;
    w.end_kind = end_kind;
    w.start_merged = 0;
    build_words(w);
    return w;
  endfunction

  // Send one frame with the given gap and predict it
  task automatic send_frame(input int port, input wire_c w, input int max_gap);
    frame_c f;
    expect_frame(port, w);
    f = expected[port][$];
    for (int i = 0; i < w.data.size(); i++) begin
      drive_word(port, w.data[i], w.ctrl[i], max_gap);
      if (i == w.delim_index) f.stamp = ref_stamp(now.ptp, port_cfg[port].rx_latency_ns);
    end
    if (!w.start_merged) drive_idle(port, 2);
  endtask

  // Frames that end within their first four bytes or on their Start or
  // preamble word, which must each be passed on as a bad frame
  task automatic run_short(input int port);
    wire_c w;
    for (int length = 0; length <= 4; length++) begin
      send_frame(port, make_frame(length), 1);
      if (port == 1) send_frame(port, make_frame(length, -1, EndTerminate, EarlyNone, DelimStart0), 1);
    end
    for (int at = 0; at <= 4; at++) send_frame(port, make_frame(64, at), 1);
    for (int kind = int'(EarlyStart); kind <= int'(EarlyRestart); kind++) begin
      repeat (4) send_frame(port, make_frame(100, -1, EndTerminate, early_kind_e'(kind)), 1);
    end

    // Back to back Start words with a control code, then a long code end
    // followed at once by another
    w = make_frame(64, -1, EndTerminate, EarlyStart);
    for (int n = 0; n < 20; n++) begin
      expect_frame(port, w);
      drive_word(port, w.data[0], w.ctrl[0], 0);
    end
    w = make_frame(64, 14);
    expect_frame(port, w);
    for (int i = 0; i < w.data.size(); i++) drive_word(port, w.data[i], w.ctrl[i], 0);
    w = make_frame(64, -1, EndTerminate, EarlyStart);
    expect_frame(port, w);
    drive_word(port, w.data[0], w.ctrl[0], 0);
    w = make_frame(64, -1, EndTerminate, EarlyBoth);
    expect_frame(port, w);
    drive_word(port, w.data[0], w.ctrl[0], 0);
    drive_word(port, w.data[1], w.ctrl[1], 0);
    drive_idle(port, 4);
  endtask

  // Good frames with one preamble byte other than 0x55
  task automatic run_preamble(input int port);
    wire_c w;
    for (int position = 1; position <= 6; position++) begin
      w = make_frame(100);
      if (position <= 3) w.data[0][8*position+:8] = 8'($urandom_range(0, 255)) ^ 8'h80;
      else w.data[1][8*(position-4)+:8] = 8'h55 ^ 8'($urandom_range(1, 255));
      send_frame(port, w, 1);
    end
  endtask

  // Frames ended by a control code other than Terminate keep every byte
  task automatic run_code_ends(input int port);
    send_frame(port, make_frame(128, 44), 1);
    for (int at = 5; at <= 16; at++) send_frame(port, make_frame(128, at), $urandom_range(1));
    for (int length = 5; length <= 12; length++) begin
      send_frame(port, make_frame(length, -1, EndIdle), 1);
      send_frame(port, make_frame(length + 64, -1, EndIdle), 1);
    end
    send_frame(port, make_frame(90, -1, EndStart), 1);
    send_frame(port, make_frame(100), 1);
  endtask

  // End a directed phase with nothing left expected
  task automatic settle_phase();
    repeat (20) @(posedge clk);
    for (int port = 0; port < 2; port++) begin
      check(expected[port].size() == 0, $sformatf(
            "port %0d: %0d frames of the phase never arrived", port, expected[port].size()));
      expected[port].delete();
    end
    $display("tb_mac_rx: %0d failed checks so far", errors);
  endtask

  // Abort frames by soft reset or disable at random points
  task automatic run_aborts(input int port, input int count);
    wire_c w;
    frame_c f;
    int abort_at;
    int data_words;
    for (int n = 0; n < count; n++) begin
      w = random_frame(port == 1, 1);
      port_cfg[port].rx_latency_ns = 16'($urandom);
      abort_at = $urandom_range(w.data.size() - 2);
      data_words = (abort_at < 2) ? 0 : abort_at - 2;
      f = model(w, port == 1);
      f.abort = 1;
      f.bad = 1'b1;
      f.err = RxAbort;
      f.max_bytes = 4 * data_words;
      f.may_be_absent = 0;
      // A frame cut before its delimiter carries no stamp
      f.check_stamp = abort_at >= 2;
      if (abort_at >= 1) expected[port].push_back(f);
      for (int i = 0; i < w.data.size(); i++) begin
        if (i == abort_at) begin
          @(negedge clk);
          rx_valid[port] = 1'b0;
          if ($urandom_range(1)) port_cfg[port].soft_reset = 1'b1;
          else port_cfg[port].enable = 1'b0;
        end
        if (i == abort_at + 3) begin
          port_cfg[port].soft_reset = 1'b0;
          port_cfg[port].enable = 1'b1;
        end
        drive_word(port, w.data[i], w.ctrl[i], 2);
        if (i == 1) f.stamp = ref_stamp(now.ptp, port_cfg[port].rx_latency_ns);
      end
      port_cfg[port].soft_reset = 1'b0;
      port_cfg[port].enable = 1'b1;
      drive_idle(port, 2);

      // A whole frame sent while the port is held is never received
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        port_cfg[port].soft_reset = 1'b1;
        w = random_frame(port == 1, 1);
        for (int i = 0; i < w.data.size(); i++) drive_word(port, w.data[i], w.ctrl[i], 1);
        drive_idle(port, 2);
        port_cfg[port].soft_reset = 1'b0;
      end
    end
  endtask

  // Collect frames and compare them with the model
  byte unsigned got_bytes[2][$];
  gft_ptp_time_t got_stamp[2];
  logic got_open[2];
  logic [7:0] got_delim[2];

  task automatic compare(input int port, input logic bad, input gft_rx_err_e err, input logic mcrc);
    frame_c f;
    bit match;
    forever begin
      if (expected[port].size() == 0) begin
        check(0, $sformatf("port %0d: frame of %0d bytes not expected", port, got_bytes[port].size()
              ));
        return;
      end
      f = expected[port][0];
      if (f.abort) begin
        // A started frame passes on every word it had received
        match = err == RxAbort && bad && got_bytes[port].size() == f.max_bytes;
        for (int i = 0; i < got_bytes[port].size() && match; i++) begin
          if (got_bytes[port][i] != f.bytes[i]) match = 0;
        end
        if (!match && f.may_be_absent) begin
          void'(expected[port].pop_front());
          continue;
        end
        void'(expected[port].pop_front());
        check(match && (!f.check_stamp || got_stamp[port] == f.stamp), $sformatf(
              "port %0d: aborted frame wrong (%0d bytes, err %s, allowed %0d)",
              port,
              got_bytes[port].size(),
              err.name(),
              f.max_bytes
              ));
        return;
      end
      void'(expected[port].pop_front());
      match = got_bytes[port].size() == f.bytes.size();
      for (int i = 0; i < got_bytes[port].size() && match; i++) begin
        if (got_bytes[port][i] != f.bytes[i]) match = 0;
      end
      check(
          match, $sformatf(
          "port %0d: bytes differ (got %0d, want %0d)", port, got_bytes[port].size(), f.bytes.size()
          ));
      check(bad == f.bad && err == f.err, $sformatf(
            "port %0d: status %0d %s, want %0d %s (%0d bytes)",
            port,
            bad,
            err.name(),
            f.bad,
            f.err.name(),
            f.bytes.size()
            ));
      check(mcrc == f.mcrc, $sformatf("port %0d: mcrc %0d, want %0d", port, mcrc, f.mcrc));
      check(got_delim[port] == f.delim, $sformatf(
            "port %0d: delimiter %h, want %h", port, got_delim[port], f.delim));
      check(!f.check_stamp || got_stamp[port] == f.stamp, $sformatf(
            "port %0d: stamp %0d.%0d, want %0d.%0d",
            port,
            got_stamp[port].sec,
            got_stamp[port].ns,
            f.stamp.sec,
            f.stamp.ns
            ));
      return;
    end
  endtask

  // The merge sublayer relies on two idle cycles ahead of each mPacket
  localparam int unsigned MinIdle = 2;
  int unsigned since_eof[2];

  for (genvar port = 0; port < 2; port++) begin : g_monitor
    always @(negedge clk) begin
      since_eof[port]++;
      if (rst_n && out_valid[port]) begin
        if (out[port].word.sof) begin
          if (got_open[port]) check(0, $sformatf("port %0d: start inside a frame", port));
          if (since_eof[port] <= MinIdle && is_smd(out[port].delim)) begin
            check(0, $sformatf(
                  "port %0d: frame starts %0d cycles after the last end", port, since_eof[port]));
          end
          got_bytes[port].delete();
          got_open[port]  = 1'b1;
          got_stamp[port] = out_stamp[port];
          got_delim[port] = out[port].delim;
        end else if (!got_open[port]) begin
          check(0, $sformatf("port %0d: word outside a frame", port));
        end
        if (!out[port].word.eof && out[port].word.keep != 4'b1111) begin
          check(0, $sformatf("port %0d: partial word inside a frame", port));
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (out[port].word.keep[lane]) got_bytes[port].push_back(out[port].word.data[8*lane+:8]);
        end
        if (out[port].word.eof) since_eof[port] = 0;
        if (out[port].word.eof && got_open[port]) begin
          got_open[port] = 1'b0;
          received_frames[port]++;
          err_seen[port][out[port].word.err]++;
          if (out[port].mcrc) mcrc_seen[port]++;
          compare(port, out[port].word.bad, out[port].word.err, out[port].mcrc);
        end
      end
    end
  end

  // Stimulus
  initial begin
    byte unsigned check_bytes[$];
    string check_text;
    gft_rx_err_e kind;
    for (int port = 0; port < 2; port++) begin
      rx_data[port] = '0;
      rx_ctrl[port] = '0;
      rx_valid[port] = 1'b0;
      port_cfg[port] = '0;
      port_cfg[port].enable = 1'b1;
      got_open[port] = 1'b0;
      received_frames[port] = 0;
      since_eof[port] = MinIdle + 1;
    end

    // Check the reference CRC against the standard check value
    check_text = "123456789";
    foreach (check_text[i]) check_bytes.push_back(check_text[i]);
    check(ref_crc(check_bytes, 9) == 32'hcbf4_3926, "reference CRC check value");

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_mac_rx: frames that end within four bytes or on a control code early");
    size_counting = 1;
    fork
      run_short(0);
      run_short(1);
    join
    settle_phase();
    $display("tb_mac_rx: preamble bytes not checked");
    fork
      run_preamble(0);
      run_preamble(1);
    join
    settle_phase();
    $display("tb_mac_rx: code ends keep their last four bytes");
    fork
      run_code_ends(0);
      run_code_ends(1);
    join
    settle_phase();

    $display("tb_mac_rx: random traffic");
    fork
      run_traffic(0, NumFrames);
      run_traffic(1, NumFrames);
    join
    repeat (10) @(posedge clk);
    size_counting = 0;
    for (int port = 0; port < 2; port++) begin
      for (int k = 0; k < 4; k++) begin
        check(size_seen[port][k] == size_expected[port][k], $sformatf(
              "port %0d length error kind %0d seen %0d times, expected %0d", port, k,
              size_seen[port][k], size_expected[port][k]));
      end
    end
    $display("tb_mac_rx: aborts");
    fork
      run_aborts(0, NumAborts);
      run_aborts(1, NumAborts);
    join
    $display("tb_mac_rx: random traffic after aborts");
    foreach (size_expected[port, k]) size_expected[port][k] = size_seen[port][k];
    size_counting = 1;
    fork
      run_traffic(0, NumFrames / 4);
      run_traffic(1, NumFrames / 4);
    join
    repeat (20) @(posedge clk);

    // Statistics events of the length errors
    for (int port = 0; port < 2; port++) begin
      $display("tb_mac_rx: port %0d undersize %0d, fragments %0d, long %0d, jabbers %0d", port,
               size_seen[port][0], size_seen[port][1], size_seen[port][2], size_seen[port][3]);
      for (int k = 0; k < 4; k++) begin
        check(size_seen[port][k] == size_expected[port][k], $sformatf(
              "port %0d length error kind %0d seen %0d times, expected %0d", port, k,
              size_seen[port][k], size_expected[port][k]));
      end
    end

    for (int port = 0; port < 2; port++) begin
      while (expected[port].size() != 0 && expected[port][0].may_be_absent) begin
        void'(expected[port].pop_front());
      end
      check(expected[port].size() == 0, $sformatf(
            "port %0d: %0d frames never arrived", port, expected[port].size()));
      $display("tb_mac_rx: port %0d received %0d frames, %0d with mCRC", port,
               received_frames[port], mcrc_seen[port]);
      for (int e = 0; e <= int'(RxAbort); e++) begin
        kind = gft_rx_err_e'(e);
        $display("tb_mac_rx: port %0d %s %0d", port, kind.name(), err_seen[port][e]);
      end
    end

    $display("tb_mac_rx: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_mac_rx: failed");
    $finish;
  end

endmodule
