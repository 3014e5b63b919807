// Merge sublayer receiver

module gft_mms_rx
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type mac_word_t = gft_mac_word_t,
    parameter type word_t = gft_word_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  mac_word_t     in,
    input  gft_ptp_time_t in_stamp,
    input  logic          soft_reset,
    output logic          exp_valid,
    output word_t         exp,
    output gft_ptp_time_t exp_stamp,
    output logic          pre_valid,
    output word_t         pre,
    output gft_ptp_time_t pre_stamp,
    output logic [   5:0] stat_ev
);

  // Reassembled frame limits without the FCS
  localparam int unsigned CountW = 12;
  localparam int unsigned MinBytes = MinFrameBytes - 4;
  localparam int unsigned MaxBytes = MaxFrameBytes - 4;
  localparam int unsigned FlushDepth = 3;
  // The ingress writer of a port context closes a frame within CloseBound cycles of its last
  // word (see gft_ing_writer). An empty frame of a lost start must not end sooner, and two
  // ordinary frame ends are never closer than a minimum frame and its gap (53 cycles).
  localparam int unsigned WheelRound = 2 * gft_wheel_slots(CFG);
  localparam int unsigned GrantRound = 3 * gft_num_ctx(CFG);
  localparam int unsigned CloseBound = ((WheelRound > GrantRound) ? WheelRound : GrantRound) + 4;
  localparam int unsigned LostGap = (CloseBound + 2 > 53) ? CloseBound + 2 : 53;
  localparam int unsigned GapW = $clog2(LostGap + 1);
  localparam int unsigned LostMax = 7;

  function automatic logic is_start(logic [7:0] delim);
    return delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3};
  endfunction

  function automatic logic is_cont(logic [7:0] delim);
    return delim inside {DelimCont0, DelimCont1, DelimCont2, DelimCont3};
  endfunction

  function automatic logic [1:0] delim_count(logic [7:0] delim);
    case (delim)
      DelimStart1, DelimCont1: return 2'd1;
      DelimStart2, DelimCont2: return 2'd2;
      DelimStart3, DelimCont3: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Fragment counts use the SMD-S codes
  function automatic logic [7:0] fragment_code(logic [1:0] count);
    case (count)
      2'd0: return DelimStart0;
      2'd1: return DelimStart1;
      2'd2: return DelimStart2;
      default: return DelimStart3;
    endcase
  endfunction

  function automatic logic [3:0] keep_of(logic [2:0] count);
    case (count)
      3'd0: return 4'b0000;
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // Sort mPackets by their delimiter
  logic route_pre;
  logic word_pre;
  logic pre_word;

  assign word_pre = in.word.sof ? (is_start(in.delim) || is_cont(in.delim)) : route_pre;
  assign pre_word = in_valid && word_pre;

  // Express stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_pre <= 1'b0;
      exp_valid <= 1'b0;
      exp <= '0;
      exp_stamp <= '0;
    end else begin
      if (in_valid && in.word.sof) route_pre <= word_pre;
      exp_valid <= in_valid && !word_pre;
      if (in_valid && !word_pre) begin
        exp <= in.word;
        if (in.word.sof) exp_stamp <= in_stamp;
      end
    end
  end

  // Reassembly state
  logic open;
  logic [1:0] frame_count;
  logic [1:0] fragment_next;
  logic packet_keep;
  logic packet_start;
  logic sof_sent;
  logic [CountW-1:0] byte_count;
  logic [23:0] acc_data;
  logic [1:0] acc_count;
  logic hold_valid;
  logic [31:0] hold_data;
  gft_ptp_time_t frame_stamp;
  gft_ptp_time_t lost_stamp;

  // Check the first word of an mPacket
  logic first;
  logic start;
  logic cont;
  logic cont_ok;
  logic frame_match;
  logic fragment_match;
  logic keep_now;

  assign first = pre_word && in.word.sof;
  assign start = first && is_start(in.delim);
  assign cont = first && is_cont(in.delim);
  assign frame_match = delim_count(in.delim) == frame_count;
  assign fragment_match = in.word.data[7:0] == fragment_code(fragment_next);
  assign cont_ok = open && frame_match && fragment_match;
  assign keep_now = start || (cont ? cont_ok : (pre_word && !in.word.sof && packet_keep));

  // A start begins from an empty frame
  logic base_hold_valid;
  logic base_sof_sent;
  logic [1:0] base_acc_count;
  logic [23:0] base_acc_data;
  logic [CountW-1:0] base_count;

  assign base_hold_valid = !start && hold_valid;
  assign base_sof_sent = !start && sof_sent;
  assign base_acc_count = start ? '0 : acc_count;
  assign base_acc_data = start ? '0 : acc_data;
  assign base_count = start ? '0 : byte_count;

  // Pack the kept bytes behind the leftover ones
  logic [2:0] new_count;
  logic [31:0] new_data;
  logic [55:0] combined;
  logic [2:0] total;
  logic [CountW-1:0] count_next;

  always_comb begin
    logic [2:0] lanes;
    lanes = gft_keep_bytes(in.word.keep);
    if (cont) begin
      new_data  = {8'h00, in.word.data[31:8]};
      new_count = (lanes != 0) ? lanes - 3'd1 : 3'd0;
    end else begin
      new_data  = in.word.data;
      new_count = lanes;
    end
    for (int i = 0; i < 4; i++) begin
      if (3'(i) >= new_count) new_data[8*i+:8] = 8'h00;
    end
  end

  assign combined = {32'd0, base_acc_data} | ({24'd0, new_data} << {base_acc_count, 3'b000});
  assign total = {1'b0, base_acc_count} + new_count;
  assign count_next = base_count + CountW'(new_count);

  // Decide how the frames go on
  logic end_old;
  logic over;
  logic error_self;
  logic append;
  logic final_end;
  logic abort_by_reset;

  assign end_old = open && (start || (cont && !cont_ok));

  // A continuation with no reassembly open is a lost start. It is counted
  // as a frame of one empty word that ends with RxFragment. The empty frame
  // is held until LostGap cycles after the last frame end, so that the
  // ingress writer has closed that frame, and is sent between mPackets with
  // no frame open. A frame that starts meanwhile goes first, and the empty
  // frame waits LostGap cycles after its end. At most LostMax empty frames
  // are held, and a lost start beyond them counts its Delimiter error only.
  logic orphan;
  logic lost_wait;
  logic lost_due;
  logic [2:0] lost_count;
  logic lost_keep;
  logic lost_send;
  logic [GapW-1:0] end_gap;
  logic gap_ok;
  assign orphan = cont && !open;
  assign lost_due = (orphan && in.word.eof)
      || (lost_wait && pre_word && !in.word.sof && in.word.eof);
  // The count restarts at a frame end on the output, so that end does not pass
  assign gap_ok = (end_gap >= GapW'(LostGap)) && !(pre_valid && pre.eof);
  assign over = count_next > CountW'(MaxBytes);
  assign error_self = keep_now && (over || (in.word.eof && in.word.bad));
  // A soft reset that aborts an mPacket is no reassembly error
  assign abort_by_reset = soft_reset && in.word.err == RxAbort;
  assign append = keep_now && !error_self;
  assign final_end = append && in.word.eof && !in.mcrc;

  // Words of a frame end, sent one a cycle after it
  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [3:0]  keep;
    logic [31:0] data;
    logic        bad;
    gft_rx_err_e err;
  } flush_t;

  flush_t [FlushDepth-1:0] flush;
  logic [1:0] flush_count;
  flush_t [FlushDepth-1:0] end_words;
  logic [1:0] end_count;

  // A soft reset drops the open reassembly, suspended or not, once the
  // aborted mPacket and any frame end have gone
  logic reset_close;
  assign reset_close = soft_reset && open && !in_valid && (flush_count == 0);

  // Send a held lost start between mPackets, with no frame open or draining
  assign lost_send = (lost_count != '0) && gap_ok && !in_valid && !open && (flush_count == 0);
  assign lost_keep = lost_due && (lost_count != 3'(LostMax));

  always_comb begin
    end_words = '0;
    end_count = '0;
    if (base_hold_valid) begin
      end_words[end_count].data = hold_data;
      end_words[end_count].keep = 4'b1111;
      end_count = end_count + 1'b1;
    end
    if (total >= 3'd4) begin
      end_words[end_count].data = combined[31:0];
      end_words[end_count].keep = 4'b1111;
      end_count = end_count + 1'b1;
    end
    if (total > 3'd4) begin
      end_words[end_count].data = {8'h00, combined[55:32]};
      end_words[end_count].keep = keep_of(total - 3'd4);
      end_count = end_count + 1'b1;
    end else if (total != 3'd0 && total < 3'd4) begin
      end_words[end_count].data = combined[31:0];
      end_words[end_count].keep = keep_of(total);
      end_count = end_count + 1'b1;
    end
    end_words[0].sof = !base_sof_sent;
    if (end_count != 0) begin
      end_words[end_count-1].eof = 1'b1;
      if (count_next < CountW'(MinBytes)) begin
        end_words[end_count-1].bad = 1'b1;
        end_words[end_count-1].err = RxRunt;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      frame_count <= '0;
      fragment_next <= '0;
      packet_keep <= 1'b0;
      packet_start <= 1'b0;
      sof_sent <= 1'b0;
      byte_count <= '0;
      acc_data <= '0;
      acc_count <= '0;
      hold_valid <= 1'b0;
      hold_data <= '0;
      frame_stamp <= '0;
      lost_stamp <= '0;
      lost_wait <= 1'b0;
      lost_count <= '0;
      end_gap <= GapW'(LostGap);
      flush <= '0;
      flush_count <= '0;
      pre_valid <= 1'b0;
      pre <= '0;
      pre_stamp <= '0;
    end else begin
      pre_valid <= 1'b0;

      // Count the cycles since the last frame end
      if (pre_valid && pre.eof) begin
        end_gap <= '0;
      end else if (!gap_ok) begin
        end_gap <= end_gap + 1'b1;
      end

      // Drain the end of a finished frame
      if (flush_count != 0) begin
        pre_valid <= 1'b1;
        pre <= word_t'({
          flush[0].sof, flush[0].eof, flush[0].keep, flush[0].data, flush[0].bad, flush[0].err
        });
        if (flush[0].sof) pre_stamp <= frame_stamp;
        flush[0] <= flush[1];
        flush[1] <= flush[2];
        flush_count <= flush_count - 1'b1;
      end

      // Hold a lost start until its continuation ends
      if (orphan) begin
        lost_wait  <= !in.word.eof;
        lost_stamp <= in_stamp;
      end
      if (lost_due && !orphan) begin
        lost_wait <= 1'b0;
      end
      lost_count <= lost_count + 3'(lost_keep) - 3'(lost_send);

      // Send a held lost start
      if (lost_send) begin
        pre_valid <= 1'b1;
        pre <= word_t'({1'b1, 1'b1, 4'b0000, 32'd0, 1'b1, RxFragment});
        pre_stamp <= lost_stamp;
      end

      // Close the frame that was open before this word
      if (end_old && sof_sent) begin
        pre_valid <= 1'b1;
        pre <= word_t'({1'b0, 1'b1, 4'b1111, hold_data, 1'b1, RxFragment});
      end

      // Close this frame on its own error
      if (error_self && base_sof_sent) begin
        pre_valid <= 1'b1;
        pre <= word_t'({
          1'b0,
          1'b1,
          4'b1111,
          hold_data,
          1'b1,
          abort_by_reset ? RxAbort : RxFragment
        });
      end

      if (reset_close) begin
        pre_valid <= 1'b1;
        pre <= word_t'({
          !sof_sent,
          1'b1,
          sof_sent ? 4'b1111 : 4'b0000,
          sof_sent ? hold_data : 32'd0,
          1'b1,
          RxAbort
        });
        if (!sof_sent) pre_stamp <= frame_stamp;
        open <= 1'b0;
        packet_keep <= 1'b0;
        hold_valid <= 1'b0;
        acc_count <= '0;
        sof_sent <= 1'b0;
      end

      if (first) begin
        packet_keep  <= keep_now && !in.word.eof;
        packet_start <= start;
      end
      if (start) begin
        frame_count   <= delim_count(in.delim);
        fragment_next <= '0;
        frame_stamp   <= in_stamp;
      end

      if (error_self || end_old) begin
        open <= 1'b0;
        packet_keep <= 1'b0;
        hold_valid <= 1'b0;
        acc_count <= '0;
        sof_sent <= 1'b0;
      end

      if (append) begin
        open <= 1'b1;
        byte_count <= count_next;
        packet_keep <= !in.word.eof;
        if (final_end) begin
          flush <= end_words;
          flush_count <= end_count;
          open <= 1'b0;
          hold_valid <= 1'b0;
          acc_count <= '0;
          sof_sent <= 1'b0;
        end else begin
          if (total >= 3'd4) begin
            if (base_hold_valid) begin
              pre_valid <= 1'b1;
              pre <= word_t'({!base_sof_sent, 1'b0, 4'b1111, hold_data, 1'b0, RxOk});
              if (!base_sof_sent) pre_stamp <= frame_stamp;
            end
            sof_sent   <= base_hold_valid || base_sof_sent;
            hold_valid <= 1'b1;
            hold_data  <= combined[31:0];
            acc_data   <= combined[55:32];
            acc_count  <= 2'(total - 3'd4);
          end else begin
            sof_sent   <= base_sof_sent;
            hold_valid <= base_hold_valid;
            acc_data   <= combined[23:0];
            acc_count  <= 2'(total);
          end
          // The first continuation after the start carries count 0
          if (in.word.eof && !(first ? start : packet_start)) begin
            fragment_next <= fragment_next + 1'b1;
          end
        end
      end
    end
  end

  // Report the statistics events: fragment, reassembled, then the delimiter,
  // fragment count, lost end and bad mPacket errors
  logic packet_cont;

  assign packet_cont = first ? cont : !packet_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ev <= '0;
    end else begin
      stat_ev[0] <= append && in.word.eof && packet_cont;
      stat_ev[1] <= final_end && packet_cont && (count_next >= CountW'(MinBytes));
      stat_ev[2] <= cont && !cont_ok && (!open || !frame_match);
      stat_ev[3] <= cont && open && frame_match && !fragment_match;
      stat_ev[4] <= start && open;
      stat_ev[5] <= error_self && !abort_by_reset;
    end
  end

`ifndef SYNTHESIS
  // The MAC leaves two idle cycles between frames, so a frame end has drained before the next
  // mPacket sends a word or ends
  logic direct_send;
  assign direct_send = lost_send || reset_close || (end_old && sof_sent)
      || (error_self && base_sof_sent) ||
      (append && !final_end && total >= 3'd4 && base_hold_valid);

  flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_count != 0 |-> !direct_send)
  else $error("gft_mms_rx: frame end collides with the next mPacket");

  flush_drained :
  assert property (@(posedge clk) disable iff (!rst_n) final_end |-> flush_count <= 2'd1)
  else $error("gft_mms_rx: frame end overwrites the last one");

  pre_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_valid && !pre.eof |-> pre.keep == 4'b1111 && !pre.bad);

  pre_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_valid |-> pre.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}
      || (pre.eof && pre.bad && pre.keep == 4'b0000));

  lost_wait_alone :
  assert property (@(posedge clk) disable iff (!rst_n) lost_wait |-> !open && !first)
  else $error("gft_mms_rx: mPacket starts before a lost start has ended");

  lost_count_full :
  cover property (@(posedge clk) disable iff (!rst_n) lost_due && !lost_keep);

  lost_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pre_valid && pre.sof && pre.eof && pre.keep == 4'b0000 && pre.err == RxFragment)
      |-> $past(end_gap) >= GapW'(LostGap) && !$past(pre_valid && pre.eof))
  else $error("gft_mms_rx: lost start sent before the writer can take it");

  sent_implies_held :
  assert property (@(posedge clk) disable iff (!rst_n) sof_sent |-> hold_valid);
`endif

endmodule
