// Cut-through elastic FIFO and egress mux

module gft_ct_egress
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter int unsigned Port = 0,
    parameter type word_t = gft_word_t,
    parameter type edit_t = gft_edit_t,
    parameter type dec_t = gft_decision_t,
    parameter type ct_frer_t = gft_ct_frer_t,
    parameter type drop_ev_t = gft_drop_ev_t,
    localparam int unsigned NumPorts = CFG.num_ports
) (
    input  logic          clk,
    input  logic          rst_n,
    // Only the soft reset and the queue max SDU are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_port_cfg_t port_cfg,
    input  logic          dec_valid,
    input  dec_t          dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          line_valid [NumPorts],
    input  word_t         line_word  [NumPorts],
    input  logic          line_slot  [NumPorts],
    input  logic          st_valid,
    output logic          st_ready,
    input  word_t         st_word,
    input  edit_t         st_edit,
    input  logic [LenW-1:0] st_len,
    output logic          out_valid,
    input  logic          out_ready,
    output word_t         out,
    output edit_t         out_edit,
    output logic [LenW-1:0] out_len,
    output logic          out_cut,
    output logic          ct_good,
    output logic          ct_stomp,
    output logic          ct_truncated,
    output logic          frer_valid,
    output ct_frer_t      frer,
    input  logic          copy_gone,
    output logic          drops_owed,
    output logic          drop_ev_valid,
    output drop_ev_t      drop_ev
);

  localparam int unsigned LineW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CopyDepth = 2;
  localparam int unsigned ArmDepth = 2;
  localparam int unsigned CountW = LenW + 1;

  typedef enum logic [2:0] {
    CapIdle,
    CapArmed,
    CapCopy,
    CapEnd,
    CapSkip
  } cap_state_e;

  typedef enum logic [1:0] {
    MuxIdle,
    MuxStored,
    MuxCut
  } mux_state_e;

  // One copy as armed by its decision
  typedef struct packed {
    logic [LineW-1:0]   line;
    logic               slot;
    logic [LenW-1:0]    limit;
    logic [3:0]         wait_cycles;
    logic               frer;
    logic [StreamW-1:0] stream;
    edit_t              edit;
  } copy_t;

  typedef struct packed {
    logic  truncated;
    word_t word;
  } entry_t;

  logic soft_reset;
  assign soft_reset = port_cfg.soft_reset;

  // Arm from the decision: the same edits as a stored copy of this port
  copy_t armed;
  logic arm;

  assign arm = dec_valid && dec.ct_mask[Port];

  always_comb begin
    logic [LenW-1:0] limit;
    limit = port_cfg.ct_max_sdu[dec.tc];
    if ((dec.max_sdu != '0) && (dec.max_sdu < limit)) limit = dec.max_sdu;
    armed = '0;
    armed.line = LineW'(dec.ctx);
    armed.slot = dec.slot;
    armed.limit = limit;
    armed.frer = dec.frer_role == FrerAccepted;
    armed.stream = dec.stream;
    armed.edit.push = !dec.untag[Port];
    armed.edit.pop = dec.in_tagged;
    armed.edit.rtag_op = dec.rtag_op;
    armed.edit.tci = {dec.pcp, 1'b0, dec.vid};
    armed.edit.seq = dec.seq;
    armed.edit.src_port = PortW'(dec.ctx);
    armed.edit.tc = dec.tc;
    armed.wait_cycles = gft_ct_wait(armed.edit.pop, armed.edit.push, dec.rtag_op);
  end

  // Capture the copy's words from its delay line
  cap_state_e cap_state;
  copy_t cap;
  logic cap_free;
  logic cap_take;
  copy_t cap_next;
  logic [CountW-1:0] cap_bytes;
  logic line_hit;
  logic line_live;
  logic line_in_slot;
  word_t line_in;
  logic [CountW-1:0] bytes_after;
  logic over_limit;
  logic push;
  entry_t push_entry;
  logic fifo_ready;
  logic copy_push;
  logic copy_ready;
  logic fifo_overrun;
  logic frame_done;

  // Select the copy's line
  always_comb begin
    line_live = 1'b0;
    line_in_slot = 1'b0;
    line_in = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cap.line == LineW'(p)) begin
        line_live = line_valid[p];
        line_in_slot = line_slot[p];
        line_in = line_word[p];
      end
    end
  end

  assign line_hit = line_live && (line_in_slot == cap.slot);
  assign bytes_after = cap_bytes + CountW'(line_in.eof ? gft_keep_bytes(line_in.keep) : 3'd4);
  // The line carries no FCS, so the limit compares with the bytes as they are
  assign over_limit = bytes_after > CountW'(cap.limit);

  always_comb begin
    push = 1'b0;
    push_entry.truncated = 1'b0;
    push_entry.word = line_in;
    copy_push = 1'b0;
    unique case (cap_state)
      CapArmed: begin
        if (line_hit && line_in.sof) begin
          push = 1'b1;
          copy_push = 1'b1;
        end
      end
      CapEnd: begin
        // Close a copy that found its FIFO full with one stomped byte
        push = fifo_ready;
        push_entry.truncated = 1'b0;
        push_entry.word = '0;
        push_entry.word.eof = 1'b1;
        push_entry.word.keep = 4'h1;
        push_entry.word.bad = 1'b1;
        push_entry.word.err = RxCode;
      end
      CapCopy: begin
        if (line_hit && fifo_ready) begin
          push = 1'b1;
          if (over_limit) begin
            // End a copy that passes its limit here, with a stomped FCS
            push_entry.truncated = 1'b1;
            push_entry.word.eof = 1'b1;
            push_entry.word.bad = 1'b1;
            push_entry.word.keep = line_in.eof ? line_in.keep : 4'hf;
            if (!line_in.bad) push_entry.word.err = RxOversize;
          end
        end
      end
      default: ;
    endcase
  end

  assign fifo_overrun = (cap_state == CapCopy) && line_hit && !fifo_ready;

  // Queue the arms that come while a copy is still captured. A decision can come up to
  // CT_DELAY cycles ahead of its copy's first word, so with a long delay the next copy to this
  // port can be armed before the last words of the current one have left their line.
  copy_t armed_queue[ArmDepth];
  logic [$clog2(ArmDepth+1)-1:0] armed_count;
  logic armed_full;
  logic armed_pop;
  logic armed_push;

  assign cap_free = (cap_state == CapIdle) || (cap_state == CapSkip);
  assign cap_take = cap_free && (arm || (armed_count != '0));
  assign cap_next = (armed_count != '0) ? armed_queue[0] : armed;
  assign armed_full = armed_count == ($clog2(ArmDepth+1))'(ArmDepth);
  assign armed_pop = cap_take && (armed_count != '0);
  assign armed_push = arm && !(cap_take && (armed_count == '0)) && (!armed_full || armed_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    logic [$clog2(ArmDepth+1)-1:0] kept;
    if (!rst_n) begin
      armed_count <= '0;
      for (int i = 0; i < ArmDepth; i++) armed_queue[i] <= '0;
    end else if (soft_reset) begin
      armed_count <= '0;
    end else begin
      kept = armed_count - ($clog2(ArmDepth+1))'(armed_pop);
      if (armed_pop) begin
        for (int i = 0; i < ArmDepth - 1; i++) armed_queue[i] <= armed_queue[i+1];
      end
      if (armed_push) begin
        armed_queue[kept[$clog2(ArmDepth)-1:0]] <= armed;
      end
      armed_count <= kept + ($clog2(ArmDepth+1))'(armed_push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state <= CapIdle;
      cap <= '0;
      cap_bytes <= '0;
      frame_done <= 1'b0;
    end else if (soft_reset) begin
      cap_state <= CapIdle;
    end else begin
      unique case (cap_state)
        CapIdle, CapArmed: begin
          if (cap_state == CapArmed && line_hit && line_in.sof) begin
            cap_bytes <= CountW'(line_in.eof ? gft_keep_bytes(line_in.keep) : 3'd4);
            cap_state <= line_in.eof ? CapIdle : CapCopy;
          end
        end
        CapCopy: begin
          if (line_hit && !fifo_ready) begin
            cap_state <= CapEnd;
            frame_done <= line_in.eof;
          end else if (line_hit) begin
            cap_bytes <= bytes_after;
            if (line_in.eof) begin
              cap_state <= CapIdle;
            end else if (over_limit) begin
              cap_state <= CapSkip;
            end
          end
        end
        CapEnd: begin
          if (line_live && line_in.eof) begin
            frame_done <= 1'b1;
          end
          if (fifo_ready) begin
            cap_state <= (frame_done || (line_live && line_in.eof)) ? CapIdle : CapSkip;
          end
        end
        CapSkip: begin
          if (line_live && line_in.eof) begin
            cap_state <= CapIdle;
          end
        end
        default: cap_state <= CapIdle;
      endcase
      // Start the next copy once the capture is free
      if (cap_take) begin
        cap <= cap_next;
        cap_state <= CapArmed;
      end
    end
  end

  // Elastic FIFO of words and the copies waiting in it
  entry_t head;
  logic head_valid;
  logic head_pop;
  // The limit and wait of a copy are used while it is captured
  /* verilator lint_off UNUSEDSIGNAL */
  copy_t head_copy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_copy_valid;
  logic copy_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;
  logic [$clog2(CopyDepth+1)-1:0] copy_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gft_fifo #(
      .T    (entry_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (push && !soft_reset),
      .in_ready (fifo_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (fifo_count)
  );

  gft_fifo #(
      .T    (copy_t),
      .Depth(CopyDepth)
  ) u_copies (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (copy_push && !soft_reset),
      .in_ready (copy_ready),
      .in_data  (cap),
      .out_valid(head_copy_valid),
      .out_ready(copy_pop),
      .out_data (head_copy),
      .count    (copy_count)
  );

  // Hold the first word of a shortened copy for its wait
  logic [3:0] wait_left;
  logic cut_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_left <= '0;
    end else if (soft_reset) begin
      wait_left <= '0;
    end else if (copy_push) begin
      wait_left <= cap.wait_cycles;
    end else if (wait_left != '0) begin
      wait_left <= wait_left - 1'b1;
    end
  end

  assign cut_ready = head_valid && head.word.sof && head_copy_valid && (wait_left == '0);

  // Mux: a frame in progress keeps the output, then cut-through goes first
  mux_state_e mux_state;
  logic sel_cut;
  logic stored_held;
  logic take;

  assign sel_cut = (mux_state == MuxCut) || ((mux_state == MuxIdle) && cut_ready);
  // Start no stored frame while a copy waits out its hold
  assign stored_held = (mux_state == MuxIdle) && head_valid;

  always_comb begin
    if (sel_cut) begin
      out_valid = (mux_state == MuxCut) ? head_valid : cut_ready;
      out = head.word;
      out_edit = head_copy.edit;
      out_len = LenW'(MaxFrameBytes);
      st_ready = 1'b0;
    end else begin
      out_valid = st_valid && !stored_held;
      out = st_word;
      out_edit = st_edit;
      out_len = st_len;
      st_ready = out_ready && !stored_held;
    end
  end

  assign out_cut = sel_cut;
  assign take = out_valid && out_ready;
  assign head_pop = sel_cut && take;
  assign copy_pop = head_pop && head.word.eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_state <= MuxIdle;
    end else if (soft_reset) begin
      mux_state <= MuxIdle;
    end else if (take) begin
      if (out.eof) begin
        mux_state <= MuxIdle;
      end else if (mux_state == MuxIdle) begin
        mux_state <= sel_cut ? MuxCut : MuxStored;
      end
    end
  end

  // Report each copy as it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_good <= 1'b0;
      ct_stomp <= 1'b0;
      ct_truncated <= 1'b0;
      frer_valid <= 1'b0;
      frer <= '0;
    end else begin
      ct_good <= copy_pop && !head.word.bad;
      ct_stomp <= copy_pop && head.word.bad;
      ct_truncated <= copy_pop && head.truncated;
      frer_valid <= copy_pop && !head.word.bad && head_copy.frer;
      if (copy_pop) begin
        frer.ctx <= CtxW'(head_copy.line);
        frer.slot <= head_copy.slot;
        frer.seq <= head_copy.edit.seq;
        frer.stream <= head_copy.stream;
      end
    end
  end

  // Soft reset drops

  // Follow every copy decided for this port until its Start leaves the wire
  // or the MAC withdraws it. A soft reset drops the rest wherever they are,
  // from the arm queue to the MAC, and each counts once as DropSoftReset.
  localparam int unsigned OwedW = 4;
  logic [OwedW-1:0] owed;
  logic [OwedW-1:0] owed_now;
  logic [OwedW-1:0] drops_left;

  assign owed_now = owed + OwedW'(arm) - OwedW'(copy_gone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      drops_left <= '0;
      drop_ev_valid <= 1'b0;
    end else begin
      if (soft_reset) begin
        owed <= '0;
        drops_left <= drops_left + owed_now - OwedW'(drops_left != '0);
      end else begin
        owed <= owed_now;
        drops_left <= drops_left - OwedW'(drops_left != '0);
      end
      drop_ev_valid <= drops_left != '0;
    end
  end

  assign drops_owed = (drops_left != '0) || drop_ev_valid || (soft_reset && owed != '0);
  assign drop_ev.port = PortW'(Port);
  assign drop_ev.reason = DropSoftReset;

`ifndef SYNTHESIS
  copies_followed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(copy_gone && !arm && owed == '0) && !(arm && !copy_gone && (&owed)))
  else $error("gft_ct_egress %0d: copy count out of range", Port);

  // A copy meets a full FIFO only when a stored frame holds the mux against the claim
  overrun_closed :
  cover property (@(posedge clk) disable iff (!rst_n || soft_reset) fifo_overrun);

  overrun_ends_copy :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      fifo_overrun |=> (cap_state == CapEnd));

  copy_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset) copy_push |-> copy_ready)
  else $error("gft_ct_egress %0d: more than %0d copies waiting", Port, CopyDepth);

  arm_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      arm |-> !armed_full || cap_take)
  else $error("gft_ct_egress %0d: more than %0d copies armed behind the capture", Port, ArmDepth);

  arm_waits_for_capture :
  cover property (@(posedge clk) disable iff (!rst_n || soft_reset) arm && !cap_free);

  one_copy_per_word :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      head_valid && head.word.sof |-> head_copy_valid);

  stored_waits_for_cut :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      (mux_state == MuxCut) |-> !st_ready);

  stable_when_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      out_valid && !out_ready && sel_cut |=> out_valid && $stable(out));
`endif

endmodule
