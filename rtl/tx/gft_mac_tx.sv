// Port MAC transmitter

module gft_mac_tx
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type edit_t = gft_edit_t,
    parameter type ts_t = gft_ts_entry_t,
    parameter bit AppendFcs = 1'b1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  gft_now_t             now,
    input  gft_port_cfg_t        port_cfg,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  gft_word_t            in,
    input  edit_t                in_edit,
    input  logic          [ 7:0] in_delim,
    input  logic                 abort,
    input  logic                 withhold,
    output logic          [31:0] tx_data,
    output logic          [ 3:0] tx_ctrl,
    output logic                 tx_valid,
    output logic                 ts_valid,
    output ts_t                  ts,
    output logic                 tx_start,
    output logic                 tx_withheld,
    output logic                 tx_pre_start,
    output logic                 tx_free_valid,
    output logic          [31:0] tx_free_ns,
    output logic                 exp_end_valid,
    output logic                 exp_end_cut,
    output logic                 term_sent,
    output logic                 cont_sent
);

  // Pacing: 25 words in every 64 cycles is 1 Gb/s at 80 MHz
  localparam logic [6:0] RateStep = 7'd25;

  localparam logic [31:0] WordNs = 32'd32;
  localparam logic [31:0] StartSlackNs = 32'd64;
  localparam logic [30:0] NsPerSecond = 31'd1_000_000_000;
  localparam logic [3:0] MsgTypeNone = 4'h0;
  localparam logic [1:0] ShortGapWords = 2'd2;
  localparam logic [1:0] LongGapWords = 2'd3;

  localparam logic [31:0] WordIdle = {4{CodeIdle}};
  localparam logic [31:0] WordStart = {BytePreamble, BytePreamble, BytePreamble, CodeStart};
  localparam logic [31:0] WordTerminate = {CodeIdle, CodeIdle, CodeIdle, CodeTerminate};
  localparam logic [31:0] WordAbort = {4{CodeError}};

  typedef struct packed {
    edit_t      edit;
    logic [7:0] delim;
  } side_t;

  typedef enum logic [1:0] {
    EncIdle,
    EncPreamble,
    EncData,
    EncTerminate
  } enc_state_e;

  logic soft_reset;
  logic held;
  logic slot;
  logic [5:0] rate_acc;

  logic a_valid;
  logic a_ready;
  gft_word_t a_word;
  side_t a_side;
  side_t in_side;

  enc_state_e state;
  logic [1:0] gap_words;
  logic [1:0] deficit;
  logic discard;
  logic abort_q;
  side_t frame_side;
  logic [3:0] word_index;

  logic [31:0] enc_data;
  logic [3:0] enc_ctrl;
  logic enc_start;
  logic enc_sfd;
  logic enc_last;
  logic pop;

  logic cut;
  logic abort_now;
  logic withdraw;
  logic drop_start;
  logic continuation;
  logic [1:0] frame_next;
  logic [1:0] frame_sent;
  side_t start_side;

  logic sfd_sent;
  gft_ptp_time_t sfd_time;
  logic [15:0] type_outer;
  logic [15:0] type_inner;
  logic [3:0] msg_outer;
  logic [3:0] msg_inner;
  logic [15:0] seq_outer;
  logic [15:0] seq_inner;
  logic [15:0] type_rtag;
  logic [3:0] msg_rtag;
  logic [15:0] seq_rtag;
  logic [15:0] type_both;
  logic [3:0] msg_both;
  logic [15:0] seq_both;

  assign soft_reset = port_cfg.soft_reset;

  // Hold the port in reset once a frame in flight has been ended
  assign held = soft_reset && state == EncIdle;

  assign in_side = '{edit: in_edit, delim: in_delim};

  // An empty last word marks a frame cut short upstream
  assign cut = a_valid && a_word.eof && a_word.keep == 4'b0000;

  // End the frame on the wire at its next word when asked
  assign abort_now = abort && (state == EncPreamble || state == EncData);

  // Drop an express frame at its Start slot, unsent, when asked
  assign withdraw = slot && !discard && state == EncIdle && gap_words == 0 && a_valid &&
      a_word.sof && !soft_reset && withhold && a_side.delim == DelimExpress;

  // Drop an mPacket of an ended preemptable frame before its Start, in any cycle
  assign drop_start = abort && state == EncIdle && !discard && a_valid && a_word.sof &&
      !soft_reset && a_side.delim != DelimExpress;

  // Number the preemptable frames by the SMD-S codes sent, so that a frame
  // withdrawn or cut before its delimiter leaves no gap in the numbers
  always_comb begin
    start_side = a_side;
    if (a_side.delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3}) begin
      start_side.delim = start_code(frame_next);
    end else if (a_side.delim inside {DelimCont0, DelimCont1, DelimCont2, DelimCont3}) begin
      start_side.delim = cont_code(frame_sent);
    end
  end

  // Continuations carry no header, so they are never stamped
  assign continuation = frame_side.delim inside {DelimCont0, DelimCont1, DelimCont2, DelimCont3};

  // Fractional rate generator, restarted from 0 by a soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_acc <= '0;
    end else if (held) begin
      rate_acc <= '0;
    end else begin
      rate_acc <= rate_acc + RateStep[5:0];
    end
  end

  assign slot = !held && (({1'b0, rate_acc} + RateStep) >= 7'd64);

  // Append the FCS or take a stream that already carries it
  if (AppendFcs) begin : g_fcs
    gft_tx_fcs #(
        .CFG   (CFG),
        .side_t(side_t)
    ) u_fcs (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (soft_reset),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in       (in),
        .in_side  (in_side),
        .in_mcrc  (1'b0),
        .out_valid(a_valid),
        .out_ready(a_ready),
        .out      (a_word),
        .out_side (a_side)
    );
  end else begin : g_no_fcs
    assign a_valid  = in_valid && !soft_reset;
    assign in_ready = a_ready && !soft_reset;
    assign a_word   = in;
    assign a_side   = in_side;
  end

  // Encode one word per slot
  always_comb begin
    enc_data = WordIdle;
    enc_ctrl = 4'b1111;
    enc_start = 1'b0;
    enc_sfd = 1'b0;
    enc_last = 1'b0;
    pop = 1'b0;
    if (discard) begin
      pop = a_valid;
    end else if (drop_start) begin
      pop = 1'b1;
    end else if (slot) begin
      unique case (state)
        EncIdle: begin
          if (gap_words == 0 && a_valid && !soft_reset) begin
            if (a_word.sof && !withdraw) begin
              enc_data  = WordStart;
              enc_ctrl  = 4'b0001;
              enc_start = 1'b1;
            end else begin
              pop = 1'b1;
            end
          end
        end
        EncPreamble: begin
          if (soft_reset || abort_q) begin
            enc_data = WordAbort;
          end else begin
            enc_data = {frame_side.delim, BytePreamble, BytePreamble, BytePreamble};
            enc_ctrl = 4'b0000;
            enc_sfd  = 1'b1;
          end
        end
        EncData: begin
          if (soft_reset || !a_valid || abort_q) begin
            enc_data = WordAbort;
          end else if (cut) begin
            enc_data = WordAbort;
            pop = 1'b1;
          end else begin
            pop = 1'b1;
            enc_last = a_word.eof;
            unique case (a_word.eof ? a_word.keep : 4'b1111)
              4'b0001: begin
                enc_data = {CodeIdle, CodeIdle, CodeTerminate, a_word.data[7:0]};
                enc_ctrl = 4'b1110;
              end
              4'b0011: begin
                enc_data = {CodeIdle, CodeTerminate, a_word.data[15:0]};
                enc_ctrl = 4'b1100;
              end
              4'b0111: begin
                enc_data = {CodeTerminate, a_word.data[23:0]};
                enc_ctrl = 4'b1000;
              end
              default: begin
                enc_data = a_word.data;
                enc_ctrl = 4'b0000;
              end
            endcase
          end
        end
        default: begin
          enc_data = soft_reset ? WordAbort : WordTerminate;
        end
      endcase
    end
  end

  assign a_ready = pop;

  // Encoder state, deficit idle count and gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= EncIdle;
      gap_words <= '0;
      deficit <= '0;
      discard <= 1'b0;
      abort_q <= 1'b0;
      frame_side <= '0;
      word_index <= '0;
      frame_next <= '0;
      frame_sent <= '0;
    end else begin
      // Keep an abort until the next word slot of the frame
      if (abort_now) begin
        abort_q <= 1'b1;
      end else if (slot || state == EncIdle) begin
        abort_q <= 1'b0;
      end

      if (discard && (soft_reset || (pop && a_word.eof))) begin
        discard <= 1'b0;
      end
      if (drop_start) begin
        discard <= !a_word.eof;
      end

      // Count an SMD-S once it is on the wire
      if (soft_reset) begin
        frame_next <= '0;
      end else if (slot && state == EncPreamble && !abort_q && frame_side.delim inside {
                       DelimStart0, DelimStart1, DelimStart2, DelimStart3}) begin
        frame_next <= frame_next + 1'b1;
        frame_sent <= frame_next;
      end

      // Restart the deficit count from 0 after a soft reset
      if (held) begin
        gap_words <= '0;
        deficit   <= '0;
      end

      if (slot && !discard) begin
        unique case (state)
          EncIdle: begin
            if (gap_words != 0) begin
              gap_words <= gap_words - 1'b1;
            end else if (enc_start) begin
              state <= EncPreamble;
              frame_side <= start_side;
              word_index <= '0;
            end else if (withdraw) begin
              discard <= !a_word.eof;
            end
          end
          EncPreamble: begin
            if (soft_reset) begin
              state <= EncIdle;
            end else if (abort_q) begin
              // Drop the words of a frame aborted before its data
              state <= EncIdle;
              discard <= 1'b1;
              gap_words <= LongGapWords;
            end else begin
              state <= EncData;
            end
          end
          EncData: begin
            if (soft_reset) begin
              state <= EncIdle;
            end else if (!a_valid || abort_q) begin
              // End an underrun or aborted frame with an Error word and drop the rest of it
              state <= EncIdle;
              discard <= 1'b1;
              gap_words <= LongGapWords;
            end else if (cut) begin
              state <= EncIdle;
              gap_words <= LongGapWords;
            end else begin
              if (word_index != 4'hf) begin
                word_index <= word_index + 1'b1;
              end
              if (enc_last) begin
                if (a_word.keep == 4'b1111) begin
                  state <= EncTerminate;
                end else begin
                  state <= EncIdle;
                  gap_words <= gap_after(deficit, 2'(gft_keep_bytes(a_word.keep)));
                  deficit <= deficit + 2'(gft_keep_bytes(a_word.keep));
                end
              end
            end
          end
          default: begin
            state <= EncIdle;
            gap_words <= ShortGapWords;
          end
        endcase
      end
    end
  end

  // Shorten the gap while the deficit allows, else lengthen it. The deficit
  // moves by the lane of Terminate modulo 4 either way, so it stays in 0 to 3
  // and the gaps average exactly 12 bytes.
  function automatic logic [1:0] gap_after(logic [1:0] deficit_now, logic [1:0] lane);
    return ({1'b0, deficit_now} + {1'b0, lane} <= 3'd3) ? ShortGapWords : LongGapWords;
  endfunction

  function automatic logic [7:0] start_code(logic [1:0] number);
    unique case (number)
      2'd0: return DelimStart0;
      2'd1: return DelimStart1;
      2'd2: return DelimStart2;
      default: return DelimStart3;
    endcase
  endfunction

  function automatic logic [7:0] cont_code(logic [1:0] number);
    unique case (number)
      2'd0: return DelimCont0;
      2'd1: return DelimCont1;
      2'd2: return DelimCont2;
      default: return DelimCont3;
    endcase
  endfunction

  // Register the port word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_data  <= WordIdle;
      tx_ctrl  <= 4'b1111;
      tx_start <= 1'b0;
      tx_withheld <= 1'b0;
      tx_pre_start <= 1'b0;
      sfd_sent <= 1'b0;
    end else begin
      tx_valid <= slot;
      tx_data  <= enc_data;
      tx_ctrl  <= enc_ctrl;
      tx_start <= slot && enc_start && a_side.delim == DelimExpress;
      tx_withheld <= withdraw;
      tx_pre_start <= slot && enc_start &&
          start_side.delim inside {DelimStart0, DelimStart1, DelimStart2, DelimStart3};
      sfd_sent <= slot && enc_sfd;
    end
  end

  // Report the end of each express frame, whole at its Terminate or cut by
  // an Error word, for the reader that keeps its cells. A frame whose last
  // word is full is whole only once its own Terminate word has left,
  // because a soft reset in between puts an Error word in its place.
  always_ff @(posedge clk or negedge rst_n) begin
    logic on_wire;
    logic express;
    if (!rst_n) begin
      exp_end_valid <= 1'b0;
      exp_end_cut   <= 1'b0;
    end else begin
      on_wire = state == EncPreamble || state == EncData || state == EncTerminate;
      express = frame_side.delim == DelimExpress;
      exp_end_valid <= withdraw;
      exp_end_cut   <= withdraw;
      if (slot && !discard && on_wire && express && !soft_reset) begin
        if (state == EncTerminate) begin
          exp_end_valid <= 1'b1;
        end else if (abort_q || (state == EncData && (!a_valid || cut))) begin
          exp_end_valid <= 1'b1;
          exp_end_cut   <= 1'b1;
        end else if (state == EncData && enc_last && a_word.keep != 4'b1111) begin
          exp_end_valid <= 1'b1;
        end
      end
    end
  end

  // Terminate of a frame or mPacket on the wire in this slot
  assign term_sent = slot && !discard && !soft_reset &&
      (state == EncTerminate || (enc_last && a_word.keep != 4'b1111));

  // Count a continuation once its Terminate is on the wire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_sent <= 1'b0;
    end else begin
      cont_sent <= slot && !discard && !soft_reset && continuation &&
          ((enc_last && a_word.keep != 4'b1111) || state == EncTerminate);
    end
  end

  // Capture the SFD time with the transmit latency added
  always_ff @(posedge clk or negedge rst_n) begin
    logic [30:0] ns_sum;
    if (!rst_n) begin
      sfd_time <= '0;
    end else if (sfd_sent) begin
      ns_sum = {1'b0, now.ptp.ns} + {15'h0, port_cfg.tx_latency_ns};
      if (ns_sum >= NsPerSecond) begin
        sfd_time.sec <= now.ptp.sec + 1'b1;
        sfd_time.ns  <= 30'(ns_sum - NsPerSecond);
      end else begin
        sfd_time.sec <= now.ptp.sec;
        sfd_time.ns  <= ns_sum[29:0];
      end
    end
  end

  // Pick out the EtherTypes, messageType and sequenceId
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_outer <= '0;
      type_inner <= '0;
      msg_outer  <= '0;
      msg_inner  <= '0;
      seq_outer  <= '0;
      seq_inner  <= '0;
      type_rtag  <= '0;
      msg_rtag   <= '0;
      seq_rtag   <= '0;
      type_both  <= '0;
      msg_both   <= '0;
      seq_both   <= '0;
    end else if (slot && enc_start) begin
      type_outer <= '0;
      type_inner <= '0;
    end else if (slot && state == EncData && pop) begin
      unique case (word_index)
        4'd3: begin
          type_outer <= {a_word.data[7:0], a_word.data[15:8]};
          msg_outer  <= a_word.data[19:16];
        end
        4'd4: begin
          type_inner <= {a_word.data[7:0], a_word.data[15:8]};
          msg_inner  <= a_word.data[19:16];
          type_rtag  <= {a_word.data[23:16], a_word.data[31:24]};
        end
        4'd5: begin
          msg_rtag  <= a_word.data[3:0];
          type_both <= {a_word.data[23:16], a_word.data[31:24]};
        end
        4'd6: msg_both <= a_word.data[3:0];
        4'd11: seq_outer <= {a_word.data[7:0], a_word.data[15:8]};
        4'd12: begin
          seq_inner <= {a_word.data[7:0], a_word.data[15:8]};
          seq_rtag  <= {a_word.data[23:16], a_word.data[31:24]};
        end
        4'd13: seq_both <= {a_word.data[23:16], a_word.data[31:24]};
        default: ;
      endcase
    end
  end

  // Push the timestamp with the last word
  always_ff @(posedge clk or negedge rst_n) begin
    logic vlan_tagged;
    logic ptp;
    logic [3:0] msg;
    logic [15:0] seq;
    if (!rst_n) begin
      ts_valid <= 1'b0;
      ts <= '0;
    end else begin
      // Find the PTP header behind an optional VLAN tag and an optional R-tag
      vlan_tagged = type_outer == EtypeVlan;
      if (vlan_tagged && type_inner == EtypeRtag) begin
        ptp = type_both == EtypePtp;
        msg = msg_both;
        seq = seq_both;
      end else if (vlan_tagged) begin
        ptp = type_inner == EtypePtp;
        msg = msg_inner;
        seq = seq_inner;
      end else if (type_outer == EtypeRtag) begin
        ptp = type_rtag == EtypePtp;
        msg = msg_rtag;
        seq = seq_rtag;
      end else begin
        ptp = type_outer == EtypePtp;
        msg = msg_outer;
        seq = seq_outer;
      end
      ts_valid <= slot && state == EncData && enc_last && !soft_reset && !continuation &&
          (frame_side.edit.ts_req || (ptp && msg <= 4'd3));
      ts.time_stamp <= sfd_time;
      ts.seq_id <= ptp ? seq : 16'h0;
      ts.msg_type <= ptp ? msg : MsgTypeNone;
    end
  end

  // Tell the scheduler when the next Start can be sent
  always_comb begin
    logic [2:0] words_left;
    words_left = (state == EncTerminate) ? 3'd3 : {1'b0, gap_words};
    tx_free_valid = (state == EncIdle || state == EncTerminate) && !discard;
    tx_free_ns = now.lin[31:0] + StartSlackNs + WordNs * 32'(words_left);
  end

  // The status of a frame ends in its FCS, and the tick is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{now.tick, now.tick_pulse, now.lin[63:32], port_cfg, a_word.bad,
                           a_word.err};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // A frame starts with its first word
  idle_takes_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot && state == EncIdle && gap_words == 0 && a_valid && !discard && !soft_reset
      |-> a_word.sof);

  // A feed that runs dry mid-frame is aborted, which upstream should never cause
  underrun_abort :
  cover property (@(posedge clk) disable iff (!rst_n || soft_reset)
      slot && state == EncData && !discard && !a_valid);

  pacing_step :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |=> !tx_valid);

  quiet_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) held |=> !tx_valid);

  start_in_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_ctrl[0] && tx_data[7:0] == CodeStart |-> tx_ctrl == 4'b0001);

  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      in_valid && !in_ready |=> in_valid && $stable(
      in
  ));
`endif

endmodule
