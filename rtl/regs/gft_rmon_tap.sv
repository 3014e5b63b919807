// Frame end tap for the port counters

module gft_rmon_tap
  import gft_pkg::*;
#(
    parameter int unsigned FcsBytes = 4,
    // Hold each frame until its end on the wire is reported
    parameter bit WaitSent = 1'b0,
    parameter int unsigned SentDepth = 4,
    parameter type word_t = gft_word_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     take,
    // Only the framing, keep and status fields are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                    word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ClassW-1:0] tc,
    input  logic                     sent_valid,
    input  logic                     sent_cut,
    output logic                     end_valid,
    output logic        [  LenW-1:0] end_len,
    output gft_rx_err_e              end_err,
    output logic                     end_good,
    output logic                     end_bcast,
    output logic                     end_mcast,
    output logic        [ClassW-1:0] end_tc
);

  typedef struct packed {
    logic [LenW-1:0]   len;
    gft_rx_err_e       err;
    logic              good;
    logic              bcast;
    logic              mcast;
    logic [ClassW-1:0] tc;
  } summary_t;

  logic [LenW-1:0] count;
  logic [LenW-1:0] word_bytes;
  logic [ClassW-1:0] frame_tc;

  // Count the kept lanes of a word
  always_comb begin
    word_bytes = '0;
    for (int lane = 0; lane < 4; lane++) begin
      word_bytes = word_bytes + LenW'(word.keep[lane]);
    end
  end

  // Classify the destination address from the first two words
  logic second;
  logic group;
  logic first_ones;
  logic bcast;
  logic group_now;
  logic ones_now;

  assign group_now = word.sof ? word.data[0] : group;
  assign ones_now = second ? (first_ones && (word.data[15:0] == 16'hffff) && (word.keep[1:0] == 2'b11))
                           : (!word.sof && bcast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
      group <= 1'b0;
      first_ones <= 1'b0;
      bcast <= 1'b0;
      frame_tc <= '0;
    end else if (take) begin
      second <= word.sof && !word.eof;
      group <= group_now;
      bcast <= ones_now;
      if (word.sof) first_ones <= (word.data == 32'hffff_ffff) && (word.keep == 4'b1111);
      if (word.sof) frame_tc <= tc;
    end
  end

  // Count bytes from the first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (take && word.eof) begin
      count <= '0;
    end else if (take) begin
      count <= (word.sof ? '0 : count) + word_bytes;
    end
  end

  // Summarize each frame at its last word
  logic last_valid;
  summary_t last;

  assign last_valid = take && word.eof;

  always_comb begin
    last.len   = (word.sof ? '0 : count) + word_bytes + LenW'(FcsBytes);
    last.err   = word.bad ? ((word.err == RxOk) ? RxCode : word.err) : RxOk;
    last.good  = !word.bad;
    last.bcast = ones_now;
    last.mcast = group_now && !ones_now;
    last.tc    = word.sof ? tc : frame_tc;
  end

  // Pair each frame with its end on the wire, which can come first when the
  // frame is cut there while its last words still pass the tap
  logic report;
  summary_t done;
  logic frame_room;
  logic sent_room;
  logic flush;

  if (WaitSent) begin : g_wait
    logic frame_valid;
    summary_t frame_head;
    logic sent_head_valid;
    logic sent_head_cut;

    // Empty the queues one cycle after the clear, because the wire end of a
    // frame that left just before a soft reset arrives in its first cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush <= 1'b0;
      end else begin
        flush <= clear;
      end
    end

    gft_fifo #(
        .T    (summary_t),
        .Depth(SentDepth)
    ) u_frames (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (flush),
        .in_valid (last_valid),
        .in_ready (frame_room),
        .in_data  (last),
        .out_valid(frame_valid),
        .out_ready(report),
        .out_data (frame_head),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    gft_fifo #(
        .T    (logic),
        .Depth(SentDepth)
    ) u_sent (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (flush),
        .in_valid (sent_valid),
        .in_ready (sent_room),
        .in_data  (sent_cut),
        .out_valid(sent_head_valid),
        .out_ready(report),
        .out_data (sent_head_cut),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign report = frame_valid && sent_head_valid;

    // A frame cut on the wire never ends good
    always_comb begin
      done = frame_head;
      done.good = frame_head.good && !sent_head_cut;
    end
  end else begin : g_direct
    logic unused_sent;

    assign unused_sent = ^{clear, sent_valid, sent_cut};
    assign flush = 1'b0;
    assign frame_room = 1'b1;
    assign sent_room = 1'b1;
    assign report = last_valid;
    assign done = last;
  end

  // Report each frame end one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
      end_len   <= '0;
      end_err   <= RxOk;
      end_good  <= 1'b0;
      end_bcast <= 1'b0;
      end_mcast <= 1'b0;
      end_tc    <= '0;
    end else begin
      end_valid <= report;
      end_len   <= done.len;
      end_err   <= done.err;
      end_good  <= done.good;
      end_bcast <= done.bcast;
      end_mcast <= done.mcast;
      end_tc    <= done.tc;
    end
  end

`ifndef SYNTHESIS
  frames_fit :
  assert property (@(posedge clk) disable iff (!rst_n || flush) last_valid |-> frame_room)
  else $error("gft_rmon_tap: more frames between the tap and the wire than it holds");

  sent_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sent_valid |-> sent_room)
  else $error("gft_rmon_tap: more wire ends ahead of the tap than it holds");
`endif

endmodule
