// Header parser for one ingress context

module gft_parser
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Ctx = 0,
    parameter type word_t = gft_word_t,
    parameter type meta_t = gft_cpu_meta_t,
    parameter type hdr_t = gft_hdr_t,
    parameter type ts_entry_t = gft_ts_entry_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    // The frame status is for the writer, not the header
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t         in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gft_ptp_time_t in_stamp,
    input  meta_t         in_meta,
    output logic          hdr_valid,
    input  logic          hdr_ready,
    output hdr_t          hdr,
    // With the last word: the frame ended bad before its header was taken, so it has none
    output logic          hdr_shed,
    output logic          ts_valid,
    output ts_entry_t     ts
);

  localparam int unsigned IndexW = 4;
  localparam int unsigned HdrDepth = 2;
  localparam bit IsCpu = Ctx == gft_cpu_ctx(CFG);
  localparam logic [PortW-1:0] Port = PortW'(gft_ctx_port(CFG, Ctx));

  // Word positions, four bytes each, from the destination address on
  localparam int unsigned WordType = 3;
  localparam int unsigned WordInner = 4;
  localparam int unsigned WordTaggedSeq = 5;
  localparam int unsigned WordTaggedType = 6;
  localparam int unsigned WordPtpSeq = 11;
  localparam int unsigned WordTaggedPtpSeq = 12;
  localparam int unsigned WordRtagPtpSeq = 12;
  localparam int unsigned WordTaggedRtagPtpSeq = 13;

  // Bytes of the frame seen so far
  typedef struct packed {
    logic [47:0] dmac;
    logic [47:0] smac;
    logic        outer_seen;
    logic [15:0] outer_type;
    logic [15:0] tci;
    logic        inner_seen;
    logic [15:0] inner_type;
    logic        inner_next_seen;
    logic [15:0] inner_next;
    logic [15:0] tagged_seq;
    logic        tagged_next_seen;
    logic [15:0] tagged_next;
    logic [7:0]  word6_first;
  } fields_t;

  fields_t fields;
  fields_t fields_next;
  logic [IndexW-1:0] count;
  logic [IndexW-1:0] index;
  logic in_frame;
  logic done;
  logic rtag_wait;
  logic slot;
  logic frame_slot;
  gft_ptp_time_t stamp;
  meta_t meta;

  // Mask the lanes that are not kept
  logic [3:0][7:0] lane;

  always_comb begin
    for (int i = 0; i < 4; i++) lane[i] = in.keep[i] ? in.data[8*i+:8] : 8'h00;
  end

  assign index = in.sof ? '0 : count;

  // Fold this word into the fields
  always_comb begin
    fields_next = in.sof ? '0 : fields;
    case (32'(index))
      0: fields_next.dmac[47:16] = {lane[0], lane[1], lane[2], lane[3]};
      1: begin
        fields_next.dmac[15:0]  = {lane[0], lane[1]};
        fields_next.smac[47:32] = {lane[2], lane[3]};
      end
      2: fields_next.smac[31:0] = {lane[0], lane[1], lane[2], lane[3]};
      WordType: begin
        fields_next.outer_seen = in.keep[1];
        fields_next.outer_type = {lane[0], lane[1]};
        fields_next.tci = {lane[2], lane[3]};
      end
      WordInner: begin
        fields_next.inner_seen = in.keep[1];
        fields_next.inner_type = {lane[0], lane[1]};
        fields_next.inner_next_seen = in.keep[3];
        fields_next.inner_next = {lane[2], lane[3]};
      end
      WordTaggedSeq: begin
        fields_next.tagged_seq = {lane[0], lane[1]};
        fields_next.tagged_next_seen = in.keep[3];
        fields_next.tagged_next = {lane[2], lane[3]};
      end
      WordTaggedType: fields_next.word6_first = lane[0];
      default: ;
    endcase
  end

  // Decode the tag, the EtherType and the R-tag
  logic vlan_tag;
  logic type_seen;
  logic [15:0] ethertype;
  logic rtag;
  logic after_seen;
  logic [15:0] after_type;
  logic [15:0] frame_type;
  logic ptp;
  logic [3:0] ptp_type;

  assign vlan_tag = fields_next.outer_seen && fields_next.outer_type == EtypeVlan;
  assign type_seen = vlan_tag ? fields_next.inner_seen : fields_next.outer_seen;
  assign ethertype = vlan_tag ? fields_next.inner_type : fields_next.outer_type;
  assign rtag = type_seen && ethertype == EtypeRtag;

  // Look through an R-tag for the EtherType and the gPTP header behind it
  assign after_seen = vlan_tag ? fields_next.tagged_next_seen : fields_next.inner_next_seen;
  assign after_type = vlan_tag ? fields_next.tagged_next : fields_next.inner_next;
  assign frame_type = (rtag && after_seen) ? after_type : ethertype;
  assign ptp = type_seen && frame_type == EtypePtp;

  always_comb begin
    if (rtag) begin
      ptp_type = vlan_tag ? fields_next.word6_first[3:0] : fields_next.tagged_seq[11:8];
    end else begin
      ptp_type = vlan_tag ? fields_next.inner_next[11:8] : fields_next.tci[11:8];
    end
  end

  // Decide when the header event leaves
  logic at_byte17;
  logic at_byte21;
  logic push;
  logic push_short;

  assign at_byte17 = 32'(index) == WordInner && in.keep[1];
  assign at_byte21 = 32'(index) == WordTaggedSeq && in.keep[1];
  assign push_short = in.eof && !(at_byte17 && !(vlan_tag && rtag)) && !(at_byte21 && rtag_wait);
  assign push = in_valid && (in.sof || !done) &&
      ((at_byte17 && !(vlan_tag && rtag)) || (at_byte21 && rtag_wait) || in.eof);

  // Assemble the event
  hdr_t hdr_next;
  logic hdr_in_ready;

  always_comb begin
    hdr_next = '0;
    hdr_next.ctx = CtxW'(Ctx);
    hdr_next.slot = in.sof ? slot : frame_slot;
    hdr_next.port = Port;
    hdr_next.short_frame = push_short;
    hdr_next.dmac = fields_next.dmac;
    hdr_next.smac = fields_next.smac;
    hdr_next.vlan_tagged = vlan_tag;
    if (vlan_tag) begin
      hdr_next.pcp = fields_next.tci[15:13];
      hdr_next.dei = fields_next.tci[12];
      hdr_next.vid = fields_next.tci[VidW-1:0];
    end
    hdr_next.ethertype = frame_type;
    hdr_next.rtag = rtag;
    if (rtag) hdr_next.seq = vlan_tag ? fields_next.tagged_seq : fields_next.inner_type;
    if (IsCpu) hdr_next.cpu = in.sof ? in_meta : meta;
  end

  // Hold the open frame's header on its own, so that it can be shed when the frame ends bad
  // before the header is taken. Headers of frames that ended otherwise wait in the queue, and
  // the oldest is offered first.
  logic open_valid;
  hdr_t open_hdr;
  logic open_take;
  logic fifo_valid;
  hdr_t fifo_hdr;
  logic fifo_push;
  hdr_t fifo_in;
  logic word_bad;
  logic last_good;

  assign word_bad = in.bad || (in.err != RxOk);
  assign last_good = in_valid && in.eof && !word_bad;
  assign open_take = open_valid && !fifo_valid && hdr_ready;
  assign hdr_shed = in_valid && in.eof && word_bad && (push || (open_valid && !open_take));

  // Queue the header of a frame that ended good, the open one or one made with the last word
  assign fifo_push = last_good && (push || (open_valid && !open_take));
  assign fifo_in = push ? hdr_next : open_hdr;

  gft_fifo #(
      .T(hdr_t),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (fifo_push),
      .in_ready (hdr_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(hdr_ready && fifo_valid),
      .out_data (fifo_hdr),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign hdr_valid = fifo_valid || open_valid;
  assign hdr = fifo_valid ? fifo_hdr : open_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_hdr <= '0;
    end else begin
      if (open_take || (in_valid && in.eof)) begin
        open_valid <= 1'b0;
      end
      if (push && !(in_valid && in.eof)) begin
        open_valid <= 1'b1;
        open_hdr <= hdr_next;
      end
    end
  end

  // Track the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields <= '0;
      count <= '0;
      in_frame <= 1'b0;
      done <= 1'b0;
      rtag_wait <= 1'b0;
      slot <= 1'b0;
      frame_slot <= 1'b0;
      stamp <= '0;
      meta <= '0;
    end else if (in_valid) begin
      fields <= fields_next;
      if (index != '1) count <= index + 1'b1;
      in_frame <= !in.eof;
      if (in.sof) begin
        stamp <= in_stamp;
        meta  <= in_meta;
      end
      if (in.sof) begin
        frame_slot <= slot;
        slot <= !slot;
      end
      if (push) begin
        done <= 1'b1;
      end else if (in.sof) begin
        done <= 1'b0;
      end
      rtag_wait <= at_byte17 && vlan_tag && rtag;
    end
  end

  // Take gPTP event timestamps once the sequenceId is in
  logic ts_take;
  logic ts_held;
  ts_entry_t ts_entry;

  // The sequenceId sits two bytes later in its word behind an R-tag
  logic [IndexW-1:0] seq_word;

  always_comb begin
    if (rtag) begin
      seq_word = IndexW'(vlan_tag ? WordTaggedRtagPtpSeq : WordRtagPtpSeq);
    end else begin
      seq_word = IndexW'(vlan_tag ? WordTaggedPtpSeq : WordPtpSeq);
    end
  end

  assign ts_take = in_valid && ptp && ptp_type < 4'd4 && (rtag ? in.keep[3] : in.keep[1])
      && index == seq_word;

  always_comb begin
    ts_entry = '0;
    ts_entry.time_stamp = stamp;
    ts_entry.seq_id = rtag ? {lane[2], lane[3]} : {lane[0], lane[1]};
    ts_entry.msg_type = ptp_type;
  end

  // Push the entry at the frame's end, only when the frame ends good
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
      ts_held <= 1'b0;
      ts <= '0;
    end else begin
      ts_valid <= 1'b0;
      if (ts_take) begin
        ts <= ts_entry;
        ts_held <= 1'b1;
      end
      if (in_valid && in.eof) begin
        ts_valid <= (ts_take || ts_held) && !in.bad;
        ts_held  <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  hdr_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> hdr_in_ready)
  else $error("gft_parser: header arrived with the buffer full");

  open_header_taken_or_ended :
  assert property (@(posedge clk) disable iff (!rst_n) push && !in.eof |-> !open_valid || open_take)
  else $error("gft_parser: header of the open frame still waiting at the next header");

  sof_after_eof :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in.sof |-> !in_frame)
  else $error("gft_parser: frame started inside a frame");

  word_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in.sof |-> in_frame)
  else $error("gft_parser: word outside a frame");

  one_event_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in.eof |-> push || (done && !in.sof));
`endif

endmodule
