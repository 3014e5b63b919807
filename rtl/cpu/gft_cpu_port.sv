// CPU frame injection and extraction

module gft_cpu_port
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type word_t = gft_word_t,
    parameter type meta_t = gft_cpu_meta_t,
    parameter type edit_t = gft_edit_t,
    parameter type now_t = gft_now_t,
    parameter type port_cfg_t = gft_port_cfg_t,
    parameter type drop_ev_t = gft_drop_ev_t
) (
    input logic clk,
    input logic rst_n,
    // Only the PTP time and the port's enable and soft reset are used
    /* verilator lint_off UNUSEDSIGNAL */
    input now_t now,
    input port_cfg_t port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Injection
    input  logic          [31:0] s_tdata,
    input  logic          [ 3:0] s_tkeep,
    input  logic                 s_tlast,
    input  logic                 s_tvalid,
    output logic                 s_tready,
    output logic                 inj_valid,
    input  logic                 inj_ready,
    output word_t                inj,
    output meta_t                inj_meta,
    output gft_ptp_time_t        inj_stamp,

    // Extraction
    input  logic             xtr_valid,
    output logic             xtr_ready,
    // Extraction uses only the source port, trap reason, class and stamp of the edit
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t            xtr,
    input  edit_t            xtr_edit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [LenW-1:0] xtr_len,
    output logic  [    31:0] m_tdata,
    output logic  [     3:0] m_tkeep,
    output logic             m_tlast,
    output logic             m_tvalid,
    input  logic             m_tready,

    // Frame words that leave on m_*, for the transmit counters
    output logic               sent_valid,
    output word_t              sent,
    output logic  [ClassW-1:0] sent_tc,

    // Frames dropped by a soft reset before they began on m_*
    output logic     drop_ev_valid,
    output drop_ev_t drop_ev
);

  // Injected frames carry no FCS
  localparam int unsigned CountW = 12;
  localparam int unsigned MinBytes = MinFrameBytes - 4;
  localparam int unsigned MaxBytes = MaxFrameBytes - 4;
  localparam int unsigned WordDepth = 2;
  // One entry per frame held or queued, rounded up to keep the FIFO count wider than its depth
  localparam int unsigned FrameDepth = WordDepth + 2;

  typedef enum logic [1:0] {
    InjMeta,
    InjData,
    InjDrop
  } inj_state_e;

  typedef struct packed {
    meta_t         meta;
    gft_ptp_time_t stamp;
  } frame_info_t;

  inj_state_e inj_state;
  meta_t meta;
  logic first;
  logic [CountW-1:0] byte_count;

  // Hold one word until the next beat shows whether it ends the frame
  logic hold_valid;
  logic hold_final;
  word_t hold;

  logic word_in_ready;
  logic info_in_ready;
  logic info_push;
  logic word_push;
  frame_info_t info_in;
  frame_info_t info_out;

  // Classify the beat
  logic beat;
  logic data_beat;
  logic [2:0] beat_bytes;
  logic [CountW-1:0] count_next;
  logic beat_over;
  logic beat_store;
  logic hold_open;

  // Take no beat while the port is in soft reset or disabled
  logic inj_halt;

  assign inj_halt   = port_cfg.soft_reset || !port_cfg.enable;
  assign hold_open  = hold_valid && !hold_final;
  assign beat_bytes = gft_keep_bytes(s_tkeep);
  assign count_next = byte_count + CountW'(beat_bytes);
  assign beat_over  = count_next > CountW'(MaxBytes);

  always_comb begin
    s_tready = 1'b0;
    if (rst_n && !inj_halt) begin
      case (inj_state)
        InjData: s_tready = (!hold_valid || word_in_ready) && (!first || info_in_ready);
        default: s_tready = 1'b1;
      endcase
    end
  end

  assign beat = s_tvalid && s_tready;
  assign data_beat = beat && inj_state == InjData;
  assign beat_store = data_beat && beat_bytes != 0 && !beat_over;
  assign word_push = hold_valid && word_in_ready && (hold_final || beat_store);
  assign info_push = beat_store && first;
  assign info_in = '{meta: meta, stamp: now.ptp};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_state <= InjMeta;
      meta <= '0;
      first <= 1'b0;
      byte_count <= '0;
      hold_valid <= 1'b0;
      hold_final <= 1'b0;
      hold <= '0;
    end else begin
      if (word_push) hold_valid <= 1'b0;

      case (inj_state)
        InjMeta: begin
          if (beat) begin
            meta.directed <= s_tdata[31];
            meta.ts_req <= s_tdata[24];
            meta.tc <= s_tdata[20+:ClassW];
            meta.dest <= s_tdata[MaskW-1:0];
            first <= 1'b1;
            byte_count <= '0;
            // A packet that ends on its metadata carries no frame
            if (!s_tlast) inj_state <= InjData;
          end
        end
        InjData: begin
          if (data_beat) begin
            if (beat_bytes != 0 && beat_over) begin
              // Close at the limit and drop the rest of the packet
              hold_final <= 1'b1;
              hold.eof   <= 1'b1;
              hold.bad   <= 1'b1;
              hold.err   <= RxOversize;
              inj_state  <= s_tlast ? InjMeta : InjDrop;
            end else if (beat_bytes != 0) begin
              hold_valid <= 1'b1;
              hold_final <= s_tlast;
              hold.sof <= first;
              hold.eof <= s_tlast;
              hold.keep <= s_tkeep;
              hold.data <= s_tdata;
              hold.bad <= s_tlast && count_next < CountW'(MinBytes);
              hold.err <= (s_tlast && count_next < CountW'(MinBytes)) ? RxRunt : RxOk;
              byte_count <= count_next;
              first <= 1'b0;
              if (s_tlast) inj_state <= InjMeta;
            end else if (s_tlast) begin
              // An empty last beat closes the held word
              if (hold_open) begin
                hold_final <= 1'b1;
                hold.eof   <= 1'b1;
                hold.bad   <= byte_count < CountW'(MinBytes);
                hold.err   <= (byte_count < CountW'(MinBytes)) ? RxRunt : RxOk;
              end
              inj_state <= InjMeta;
            end
          end
        end
        default: begin
          if (beat && s_tlast) inj_state <= InjMeta;
        end
      endcase

      // End a frame cut by a soft reset as aborted, and drop the rest of its packet
      if (port_cfg.soft_reset) begin
        if (inj_state != InjMeta) inj_state <= InjDrop;
        if (hold_open) begin
          hold_final <= 1'b1;
          hold.eof   <= 1'b1;
          hold.bad   <= 1'b1;
          hold.err   <= RxAbort;
        end
      end
    end
  end

  gft_fifo #(
      .T(word_t),
      .Depth(WordDepth)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (hold),
      .out_valid(inj_valid),
      .out_ready(inj_ready),
      .out_data (inj),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic info_valid;

  gft_fifo #(
      .T(frame_info_t),
      .Depth(FrameDepth)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (info_push),
      .in_ready (info_in_ready),
      .in_data  (info_in),
      .out_valid(info_valid),
      .out_ready(inj_valid && inj_ready && inj.sof),
      .out_data (info_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign inj_meta  = info_out.meta;
  assign inj_stamp = info_out.stamp;

  // Send three metadata words, then the frame
  typedef enum logic [2:0] {
    XtrLength,
    XtrSeconds,
    XtrNanoseconds,
    XtrData,
    XtrDrop
  } xtr_state_e;

  typedef struct packed {
    word_t             word;
    logic              meta;
    logic              first;
    logic [ClassW-1:0] tc;
  } beat_t;

  xtr_state_e xtr_state;
  beat_t beat_in;
  logic beat_in_valid;
  logic beat_in_ready;
  logic head_valid;
  beat_t head;
  logic load;

  // A soft reset ends the packet on m_* with its next word and then drops
  // every frame, until the port leaves reset and the cut frame has passed
  logic xtr_halt;
  logic packet_open;
  logic closed;

  assign xtr_halt = port_cfg.soft_reset;
  assign closed   = xtr_halt && !packet_open;

  always_comb begin
    beat_in = '0;
    beat_in.meta = 1'b1;
    beat_in.word.keep = 4'b1111;
    case (xtr_state)
      XtrLength: begin
        beat_in.first = 1'b1;
        beat_in.word.data[LenW-1:0] = xtr_len;
        beat_in.word.data[16+:PortW] = xtr_edit.src_port;
        beat_in.word.data[25:24] = xtr_edit.trap;
      end
      XtrSeconds: beat_in.word.data = xtr_edit.stamp.sec[31:0];
      XtrNanoseconds: beat_in.word.data = 32'(xtr_edit.stamp.ns);
      default: begin
        beat_in.word = xtr;
        beat_in.meta = 1'b0;
        beat_in.tc   = xtr_edit.tc;
        // Send lanes past the end as zero
        for (int lane = 0; lane < 4; lane++) begin
          beat_in.word.data[8*lane+:8] = xtr.keep[lane] ? xtr.data[8*lane+:8] : 8'h00;
        end
      end
    endcase
  end

  assign beat_in_valid = xtr_valid && !closed && xtr_state != XtrDrop;
  assign xtr_ready = closed || xtr_state == XtrDrop || (xtr_state == XtrData && beat_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xtr_state <= XtrLength;
    end else if (closed) begin
      // Drop every frame, and the rest of one already started
      if (xtr_valid) xtr_state <= xtr.eof ? XtrLength : XtrDrop;
      else if (xtr_state != XtrLength) xtr_state <= XtrDrop;
    end else if (xtr_state == XtrDrop) begin
      if (xtr_valid && xtr.eof) xtr_state <= XtrLength;
    end else if (xtr_valid && beat_in_ready) begin
      case (xtr_state)
        XtrLength: xtr_state <= XtrSeconds;
        XtrSeconds: xtr_state <= XtrNanoseconds;
        XtrNanoseconds: xtr_state <= XtrData;
        default: if (xtr.eof) xtr_state <= XtrLength;
      endcase
    end
  end

  gft_fifo #(
      .T(beat_t),
      .Depth(2)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (closed),
      .in_valid (beat_in_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(head_valid),
      .out_ready(load),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Register m_*, so that a word once offered stays as it was. In soft reset
  // the word after the one on offer is loaded with tlast forced.
  logic  out_valid;
  logic  out_cut;
  /* verilator lint_off UNUSEDSIGNAL */
  // The first-word mark is needed only as the word leaves the beat FIFO
  beat_t out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  out_free;
  logic  head_last;

  assign out_free  = !out_valid || m_tready;
  assign head_last = !head.meta && head.word.eof;
  assign load      = out_free && head_valid && (!xtr_halt || packet_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_cut <= 1'b0;
      out_beat <= '0;
      packet_open <= 1'b0;
    end else begin
      if (out_free) out_valid <= load;
      if (load) begin
        out_beat <= head;
        out_cut <= xtr_halt && !head_last;
        packet_open <= !head_last && !xtr_halt;
      end
    end
  end

  assign m_tvalid = out_valid;
  assign m_tdata = out_beat.word.data;
  assign m_tkeep = out_beat.word.keep;
  assign m_tlast = (!out_beat.meta && out_beat.word.eof) || out_cut;

  // Report frame words, so that a cut frame never reaches its end
  assign sent_valid = out_valid && m_tready && !out_beat.meta;
  assign sent = out_beat.word;
  assign sent_tc = out_beat.tc;

  // Mark the frame on xtr_* once its first metadata word is loaded for m_*.
  // The first word is loaded before the frame's last word can enter the
  // beat FIFO, so a frame that ends on xtr_* unmarked was dropped whole.
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (xtr_valid && xtr_ready && xtr.eof) begin
      started <= 1'b0;
    end else if (load && head.first) begin
      started <= 1'b1;
    end
  end

  // Count each frame dropped whole, and not the cut frame, which has begun
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_ev_valid <= 1'b0;
    end else begin
      drop_ev_valid <= xtr_valid && xtr_ready && xtr.eof && !started;
    end
  end

  assign drop_ev.port   = PortW'(gft_cpu_port(CFG));
  assign drop_ev.reason = DropSoftReset;

`ifndef SYNTHESIS
  // Only the last injected beat may be partial
  tkeep_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && !s_tlast |-> s_tkeep inside {4'b0000, 4'b1111});

  tkeep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid |-> s_tkeep inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  s_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && !s_tready |=> s_tvalid && $stable(
      {s_tdata, s_tkeep, s_tlast}
  ));

  info_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && inj.sof |-> info_valid)
  else $error("gft_cpu_port: first word without its metadata");

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready);

  no_ready_halted :
  assert property (@(posedge clk) disable iff (!rst_n) inj_halt |-> !s_tready);

  quiet_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed && $past(closed) && !$past(m_tvalid) |-> !m_tvalid);

  xtr_starts_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      xtr_valid && xtr_state == XtrLength |-> xtr.sof);

  ended_frame_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_in_valid && beat_in_ready && xtr_state == XtrData && xtr.eof |-> started)
  else $error("gft_cpu_port: a frame ends into the beat FIFO before it began on m_*");

  first_word_once :
  assert property (@(posedge clk) disable iff (!rst_n) load && head.first |-> !started);

  xtr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xtr_valid && !xtr_ready |=> xtr_valid && $stable(
      {xtr, xtr_edit, xtr_len}
  ));

  m_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      {m_tdata, m_tkeep, m_tlast}
  ));
`endif

endmodule
