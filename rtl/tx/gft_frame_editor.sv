// Egress frame editor

module gft_frame_editor
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Port = 0,
    parameter type edit_t = gft_edit_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  gft_port_cfg_t            port_cfg,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  gft_word_t                in,
    input  edit_t                    in_edit,
    input  logic          [LenW-1:0] in_len,
    input  logic                     in_cut,
    output logic                     out_valid,
    input  logic                     out_ready,
    output gft_word_t                out,
    output edit_t                    out_edit,
    output logic          [LenW-1:0] out_len
);

  // Frames shorter than this are padded only, so that every edit position
  // and the R-tag EtherType lie inside the frame
  localparam int unsigned MinEditBytes = 22;
  localparam int unsigned MinOutBytes = MinFrameBytes - 4;
  localparam int unsigned DataDepth = 8;
  localparam int unsigned DecisionDepth = 4;
  localparam bit IsCpu = (Port == CFG.num_ports);

  typedef struct packed {
    edit_t           edit;
    logic [LenW-1:0] len;
    logic [15:0]     tci;
    logic            push;
    logic            insert;
    logic            after_tag;
    logic            pop;
    logic            strip;
  } decision_t;

  typedef enum logic [1:0] {
    GenPrefix,
    GenInsert,
    GenDrop,
    GenBody
  } gen_phase_e;

  logic flush;

  // Input side
  logic in_accept;
  logic [2:0] in_index_q;
  logic [2:0] in_index;
  logic [15:0] type12_q;
  edit_t edit_q;
  logic [LenW-1:0] len_q;
  logic cut_q;
  logic cut;
  logic decide;
  decision_t decision;

  logic data_in_ready;
  logic data_valid;
  logic data_pop;
  gft_word_t data_word;
  logic dec_in_ready;
  logic dec_valid;
  logic dec_pop;
  decision_t dec_head;

  // Chunk generator
  gen_phase_e phase;
  logic [1:0] gen_index;
  logic [1:0] drop_left;
  logic drop_half;
  decision_t cur;
  decision_t frame_dec;
  logic gen_go;
  logic chunk_valid;
  logic chunk_first;
  logic chunk_last;
  logic [31:0] chunk_data;
  logic [2:0] chunk_count;
  logic chunk_bad;
  gft_rx_err_e chunk_err;
  logic [1:0] ins_last;
  logic [1:0] prefix_last;
  logic [1:0] drop_words;
  logic insert_wait;

  // Packer
  logic advance;
  logic res_two;
  logic [15:0] res_data;
  logic tail_mode;
  logic [15:0] tail_data;
  logic [LenW-1:0] tail_left;
  logic tail_bad;
  gft_rx_err_e tail_err;
  logic [LenW-1:0] out_count;

  assign flush = port_cfg.soft_reset && !IsCpu;

  // Track the input word index and snoop bytes 12 and 13
  assign in_index = in.sof ? 3'd0 : in_index_q;
  assign in_ready = data_in_ready && dec_in_ready && !flush;
  assign in_accept = in_valid && in_ready;
  assign cut = in.sof ? in_cut : cut_q;

  // A cut-through copy is decided at its first word, because its decision
  // already says which tags it carries, and its words arrive at line rate
  assign decide = in_accept &&
      (cut ? in.sof : (in_index == 3'd4 || (in.eof && in_index < 3'd4)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index_q <= '0;
      type12_q <= '0;
      edit_q <= '0;
      len_q <= '0;
      cut_q <= 1'b0;
    end else if (flush) begin
      in_index_q <= '0;
    end else if (in_accept) begin
      in_index_q <= in.eof ? 3'd0 : (in_index == 3'd5 ? 3'd5 : in_index + 3'd1);
      if (in.sof) begin
        edit_q <= in_edit;
        len_q  <= in_len;
        cut_q  <= in_cut;
      end
      if (in_index == 3'd3) begin
        type12_q <= {in.data[7:0], in.data[15:8]};
      end
    end
  end

  // Decide the edits once bytes 16 and 17 are in
  always_comb begin
    edit_t edit;
    logic [LenW-1:0] len;
    logic [15:0] type16;
    logic enable;
    logic vlan_tagged;
    logic strip_at16;
    logic [LenW+1:0] edited;
    edit = in.sof ? in_edit : edit_q;
    len = in.sof ? in_len : len_q;
    type16 = {in.data[7:0], in.data[15:8]};
    enable = (cut || in_index == 3'd4) && 32'(len) >= MinEditBytes;
    vlan_tagged = type12_q == EtypeVlan;
    // A copy's pop says that it arrived tagged, and its strip that it has an R-tag
    if (cut) begin
      vlan_tagged = edit.pop;
    end
    strip_at16 = edit.pop || (!edit.push && vlan_tagged);
    decision.edit = edit;
    decision.tci = edit.tci;
    decision.push = enable && edit.push;
    decision.pop = enable && edit.pop;
    decision.insert = enable && edit.rtag_op == RtagInsert;
    decision.strip = enable && edit.rtag_op == RtagStrip &&
        (cut || (strip_at16 ? type16 : type12_q) == EtypeRtag);
    decision.after_tag = enable && !edit.push && !edit.pop && vlan_tagged;
    edited = (LenW + 2)'(len) + (decision.push ? (LenW + 2)'(4) : '0) +
        (decision.insert ? (LenW + 2)'(6) : '0) - (decision.pop ? (LenW + 2)'(4) : '0) -
        (decision.strip ? (LenW + 2)'(6) : '0);
    decision.len = (edited < (LenW + 2)'(MinOutBytes)) ? LenW'(MinOutBytes) : LenW'(edited);
  end

  // Hold the words until their frame is decided
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DataDepth+1)-1:0] data_count;
  logic [$clog2(DecisionDepth+1)-1:0] dec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gft_fifo #(
      .T    (gft_word_t),
      .Depth(DataDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (in_accept),
      .in_ready (data_in_ready),
      .in_data  (in),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_word),
      .count    (data_count)
  );

  gft_fifo #(
      .T    (decision_t),
      .Depth(DecisionDepth)
  ) u_decision (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (decide),
      .in_ready (dec_in_ready),
      .in_data  (decision),
      .out_valid(dec_valid),
      .out_ready(dec_pop),
      .out_data (dec_head),
      .count    (dec_count)
  );

  // Cut the frame into chunks: prefix words, inserted bytes, dropped
  // bytes and the body
  assign gen_go = advance && !tail_mode && !flush;
  assign frame_dec = (phase == GenPrefix && gen_index == 2'd0) ? dec_head : cur;
  assign prefix_last = frame_dec.after_tag ? 2'd3 : 2'd2;
  assign drop_words = {1'b0, frame_dec.pop} + {1'b0, frame_dec.strip};
  assign ins_last = frame_dec.push ? (frame_dec.insert ? 2'd2 : 2'd0) : 2'd1;

  // A rewritten tag waits for the old one, which a cut-through copy may not have yet
  assign insert_wait = phase == GenInsert && frame_dec.push && frame_dec.pop && gen_index == 2'd0 &&
      !data_valid;

  always_comb begin
    chunk_valid = 1'b0;
    chunk_first = 1'b0;
    chunk_last = data_word.eof;
    chunk_data = data_word.data;
    chunk_count = data_word.eof ? gft_keep_bytes(data_word.keep) : 3'd4;
    chunk_bad = data_word.bad || frame_dec.edit.stomp;
    chunk_err = data_word.err;
    data_pop = 1'b0;
    dec_pop = 1'b0;
    unique case (phase)
      GenPrefix: begin
        if (data_valid && (gen_index != 2'd0 || dec_valid)) begin
          chunk_valid = 1'b1;
          chunk_first = gen_index == 2'd0;
          data_pop = gen_go;
          dec_pop = gen_go && gen_index == 2'd0;
        end
      end
      GenInsert: begin
        chunk_valid = !insert_wait;
        chunk_last  = 1'b0;
        chunk_count = 3'd4;
        if (frame_dec.push && gen_index == 2'd0) begin
          chunk_data = {frame_dec.tci[7:0], frame_dec.tci[15:8], EtypeVlan[7:0], EtypeVlan[15:8]};
          // Keep the received DEI when a tag is rewritten, from the old tag at the head
          if (frame_dec.pop) begin
            chunk_data[20] = data_word.data[20];
          end
        end else if (gen_index == ins_last) begin
          chunk_data  = {16'h0, frame_dec.edit.seq[7:0], frame_dec.edit.seq[15:8]};
          chunk_count = 3'd2;
        end else begin
          chunk_data = {16'h0, EtypeRtag[7:0], EtypeRtag[15:8]};
        end
      end
      GenDrop: begin
        if (data_valid) begin
          data_pop = gen_go;
          if (drop_left != 2'd0) begin
            // A whole dropped word yields nothing unless it ends the frame
            chunk_valid = data_word.eof;
            chunk_count = 3'd0;
          end else begin
            chunk_valid = 1'b1;
            chunk_data  = {16'h0, data_word.data[31:16]};
            chunk_count = data_word.eof ? gft_keep_bytes({2'b00, data_word.keep[3:2]}) : 3'd2;
          end
        end
      end
      default: begin
        if (data_valid) begin
          chunk_valid = 1'b1;
          data_pop = gen_go;
        end
      end
    endcase
  end

  // Step the generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= GenPrefix;
      gen_index <= '0;
      drop_left <= '0;
      drop_half <= 1'b0;
      cur <= '0;
    end else if (flush) begin
      phase <= GenPrefix;
      gen_index <= '0;
    end else if (gen_go) begin
      unique case (phase)
        GenPrefix: begin
          if (data_pop) begin
            if (gen_index == 2'd0) begin
              cur <= dec_head;
            end
            if (data_word.eof) begin
              gen_index <= '0;
            end else if (gen_index == prefix_last) begin
              gen_index <= '0;
              drop_left <= drop_words;
              drop_half <= frame_dec.strip;
              if (frame_dec.push || frame_dec.insert) begin
                phase <= GenInsert;
              end else if (drop_words != 2'd0) begin
                phase <= GenDrop;
              end else begin
                phase <= GenBody;
              end
            end else begin
              gen_index <= gen_index + 2'd1;
            end
          end
        end
        GenInsert: begin
          if (insert_wait) begin
            gen_index <= gen_index;
          end else if (gen_index == ins_last) begin
            gen_index <= '0;
            phase <= (drop_left != 2'd0) ? GenDrop : GenBody;
          end else begin
            gen_index <= gen_index + 2'd1;
          end
        end
        GenDrop: begin
          if (data_pop) begin
            if (data_word.eof) begin
              phase <= GenPrefix;
            end else if (drop_left != 2'd0) begin
              drop_left <= drop_left - 2'd1;
              if (drop_left == 2'd1 && !drop_half) begin
                phase <= GenBody;
              end
            end else begin
              phase <= GenBody;
            end
          end
        end
        default: begin
          if (data_pop && data_word.eof) begin
            phase <= GenPrefix;
          end
        end
      endcase
    end
  end

  // Pack chunks into words and pad short frames
  assign advance = !out_valid || out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [47:0] joined;
    logic [31:0] masked;
    logic [2:0] total;
    logic [LenW-1:0] pad_need;
    logic [LenW-1:0] remaining;
    if (!rst_n) begin
      out_valid <= 1'b0;
      out <= '0;
      out_edit <= '0;
      out_len <= '0;
      res_two <= 1'b0;
      res_data <= '0;
      tail_mode <= 1'b0;
      tail_data <= '0;
      tail_left <= '0;
      tail_bad <= 1'b0;
      tail_err <= RxOk;
      out_count <= '0;
    end else if (flush) begin
      out_valid <= 1'b0;
      res_two   <= 1'b0;
      tail_mode <= 1'b0;
      out_count <= '0;
    end else if (advance) begin
      masked = chunk_data & byte_mask(chunk_count);
      joined = res_two ? {masked, res_data} : {16'h0, masked};
      total = chunk_count + (res_two ? 3'd2 : 3'd0);
      pad_need = (out_count < LenW'(MinOutBytes)) ? LenW'(MinOutBytes) - out_count : '0;
      remaining = (LenW'(total) > pad_need) ? LenW'(total) : pad_need;
      if (remaining == '0) begin
        remaining = LenW'(1);
      end
      out_valid <= 1'b0;
      if (tail_mode) begin
        out_valid <= 1'b1;
        out.sof   <= 1'b0;
        out.data  <= {16'h0, tail_data};
        tail_data <= '0;
        if (tail_left <= LenW'(4)) begin
          out.eof   <= 1'b1;
          out.keep  <= keep_mask(tail_left[2:0]);
          out.bad   <= tail_bad;
          out.err   <= tail_err;
          tail_mode <= 1'b0;
          out_count <= '0;
        end else begin
          out.eof   <= 1'b0;
          out.keep  <= 4'b1111;
          out.bad   <= 1'b0;
          out.err   <= RxOk;
          tail_left <= tail_left - LenW'(4);
          out_count <= out_count + LenW'(4);
        end
      end else if (chunk_valid) begin
        if (chunk_first) begin
          out_edit <= frame_dec.edit;
          out_len  <= frame_dec.len;
        end
        out.sof  <= chunk_first;
        out.data <= joined[31:0];
        out.bad  <= 1'b0;
        out.err  <= RxOk;
        out.eof  <= 1'b0;
        out.keep <= 4'b1111;
        if (chunk_last) begin
          out_valid <= 1'b1;
          res_two   <= 1'b0;
          if (remaining <= LenW'(4)) begin
            out.eof   <= 1'b1;
            out.keep  <= keep_mask(remaining[2:0]);
            out.bad   <= chunk_bad;
            out.err   <= chunk_err;
            out_count <= '0;
          end else begin
            tail_mode <= 1'b1;
            tail_data <= joined[47:32];
            tail_left <= remaining - LenW'(4);
            tail_bad  <= chunk_bad;
            tail_err  <= chunk_err;
            out_count <= out_count + LenW'(4);
          end
        end else if (total >= 3'd4) begin
          out_valid <= 1'b1;
          res_two   <= total == 3'd6;
          res_data  <= joined[47:32];
          out_count <= out_count + LenW'(4);
        end else begin
          res_two  <= 1'b1;
          res_data <= joined[15:0];
        end
      end
    end
  end

  // Keep the low bytes of a word
  function automatic logic [31:0] byte_mask(logic [2:0] count);
    unique case (count)
      3'd0: return 32'h0000_0000;
      3'd1: return 32'h0000_00ff;
      3'd2: return 32'h0000_ffff;
      3'd3: return 32'h00ff_ffff;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  function automatic logic [3:0] keep_mask(logic [2:0] count);
    unique case (count)
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // Only the soft reset is taken from the port configuration
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the generator's own phase marks a frame start
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_sof;
  assign unused_sof = data_word.sof;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && !in_ready |=> in_valid && $stable(
      in
  ));

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ) && $stable(
      out_edit
  ) && $stable(
      out_len
  ));

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in.eof |-> in.keep == 4'b1111);

  // The first output word of a frame always comes with its decision
  first_has_decision :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      data_pop && phase == GenPrefix && gen_index == 2'd0 |-> dec_pop);

  decision_kept :
  assert property (@(posedge clk) disable iff (!rst_n || flush) decide |-> dec_in_ready);
`endif

endmodule
