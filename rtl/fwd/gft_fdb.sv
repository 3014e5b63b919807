// Forwarding database

module gft_fdb
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Only the tick pulse and the aging period are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_now_t                now,
    input  gft_sw_cfg_t             sw_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    lookup_slot,
    input  logic                    lookup_valid,
    input  logic        [     47:0] lookup_mac,
    input  logic        [ VidW-1:0] lookup_vid,
    output logic                    lookup_hit,
    output logic        [MaskW-1:0] lookup_mask,
    input  logic                    learn_valid,
    input  logic        [     47:0] learn_mac,
    input  logic        [ VidW-1:0] learn_vid,
    input  logic        [PortW-1:0] learn_port,
    output logic                    learn_drop,
    input  logic                    tbl_req_valid,
    output logic                    tbl_req_ready,
    input  tbl_req_t                tbl_req,
    output logic                    tbl_rsp_valid,
    output tbl_rsp_t                tbl_rsp,
    output logic                    init_done
);

  localparam int unsigned Ways = CFG.fdb_ways;
  localparam int unsigned Buckets = CFG.fdb_entries / CFG.fdb_ways;
  localparam int unsigned BucketW = $clog2(Buckets);
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned EntryW = 3 + MaskW + VidW + 48;
  localparam int unsigned RowW = Ways * EntryW;
  localparam int unsigned LearnDepth = CFG.learn_queue_depth;

  typedef struct packed {
    logic             valid;
    logic             age;
    logic             is_static;
    logic [MaskW-1:0] mask;
    logic [VidW-1:0]  vid;
    logic [47:0]      mac;
  } entry_t;

  typedef entry_t [Ways-1:0] row_t;

  typedef enum logic [2:0] {
    OpLearn,
    OpAge,
    OpAdd,
    OpDelete,
    OpRead,
    OpFlush
  } op_e;

  typedef struct packed {
    op_e                kind;
    logic [BucketW-1:0] bucket;
    logic [47:0]        mac;
    logic [VidW-1:0]    vid;
    logic [MaskW-1:0]   mask;
    logic               is_static;
    logic [WayW-1:0]    way;
    logic               flush_all;
    logic               last;
  } op_t;

  typedef struct packed {
    logic [47:0]      mac;
    logic [VidW-1:0]  vid;
    logic [PortW-1:0] port;
  } learn_t;

  // Bucket hash
  logic [47:0] hash_mac;
  logic [VidW-1:0] hash_vid;
  logic [31:0] crc_mid;
  logic [31:0] crc_end;
  logic [63:0] hash_key;
  logic [BucketW-1:0] hash_bucket;

  assign hash_key = {4'h0, hash_vid, hash_mac};

  gft_crc32 u_crc_low (
      .crc_in (32'hffff_ffff),
      .data   ({hash_key[23:16], hash_key[31:24], hash_key[39:32], hash_key[47:40]}),
      .keep   (4'hf),
      .crc_out(crc_mid)
  );

  gft_crc32 u_crc_high (
      .crc_in (crc_mid),
      .data   ({hash_key[55:48], hash_key[63:56], hash_key[7:0], hash_key[15:8]}),
      .keep   (4'hf),
      .crc_out(crc_end)
  );

  assign hash_bucket = BucketW'(~crc_end);

  // Bucket RAM
  logic ram_req;
  logic ram_we;
  logic [BucketW-1:0] ram_addr;
  row_t ram_wdata;
  row_t ram_rdata;

  gft_ram_1p #(
      .Depth(Buckets),
      .Width(RowW)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Clear every bucket after reset
  logic [BucketW:0] init_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_done = init_count[BucketW];

  // Learn queue, which drops a request when full
  logic learn_in_ready;
  logic learn_push;
  logic learn_out_valid;
  logic learn_pop;
  learn_t learn_head;
  logic [$clog2(LearnDepth+1)-1:0] learn_count;

  assign learn_push = learn_valid && init_done && learn_in_ready;

  gft_fifo #(
      .T    (learn_t),
      .Depth(LearnDepth)
  ) u_learn_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (learn_push),
      .in_ready (learn_in_ready),
      .in_data  ('{mac: learn_mac, vid: learn_vid, port: learn_port}),
      .out_valid(learn_out_valid),
      .out_ready(learn_pop),
      .out_data (learn_head),
      .count    (learn_count)
  );

  // Aging timer. A visit is never due sooner than AgeMinCycles after the
  // previous one: an odd-slot operation takes at most four cycles and aging
  // waits for at most three others, so each visit is issued before the next
  // one is due and a sweep keeps its length.
  localparam int unsigned AgeMinCycles = 32;
  localparam int unsigned AgeGapW = $clog2(AgeMinCycles + 1);

  logic [15:0] age_count;
  logic age_elapsed;
  logic [AgeGapW-1:0] age_gap;
  logic age_gap_done;
  logic age_due;
  logic age_pending;
  logic [BucketW-1:0] age_bucket;
  logic age_issue;

  assign age_gap_done = (32'(age_gap) >= AgeMinCycles);
  assign age_due = age_elapsed && age_gap_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count   <= '0;
      age_elapsed <= 1'b0;
      age_gap     <= AgeGapW'(AgeMinCycles);
      age_pending <= 1'b0;
      age_bucket  <= '0;
    end else begin
      if (age_issue) begin
        age_pending <= 1'b0;
        age_bucket  <= age_bucket + 1'b1;
      end
      if (!age_gap_done) begin
        age_gap <= age_gap + 1'b1;
      end

      // Count the period, then hold it until the gap has passed
      if (sw_cfg.age_period == '0) begin
        age_count   <= '0;
        age_elapsed <= 1'b0;
      end else if (age_due) begin
        // The due cycle is the first of the next period, so its tick counts
        age_elapsed <= now.tick_pulse && (sw_cfg.age_period == 16'd1);
        age_count   <= '0;
        if (now.tick_pulse && (sw_cfg.age_period != 16'd1)) age_count <= 16'd1;
        age_gap     <= AgeGapW'(1);
        age_pending <= 1'b1;
      end else if (now.tick_pulse && !age_elapsed) begin
        if (age_count + 16'd1 >= sw_cfg.age_period) begin
          age_count   <= '0;
          age_elapsed <= 1'b1;
        end else begin
          age_count <= age_count + 16'd1;
        end
      end
    end
  end

  // Command register
  logic cmd_busy;
  tbl_req_t cmd;
  logic cmd_issued;
  logic [BucketW-1:0] flush_bucket;
  logic cmd_waiting;
  logic cmd_issue;
  logic cmd_done;
  logic cmd_read_range;

  assign tbl_req_ready = init_done && !cmd_busy;
  assign cmd_read_range = (32'(cmd.index) < Buckets * Ways);
  assign cmd_waiting = cmd_busy && !cmd_issued &&
      ((cmd.op == TblAdd) || (cmd.op == TblDelete) || (cmd.op == TblFlush) ||
       ((cmd.op == TblRead) && cmd_read_range));

  // Scheduler of the cycles without a lookup
  logic free_slot;
  logic comp_valid;
  op_t comp_op;
  logic comp_now;
  logic issue_valid;
  op_t issue_op;
  logic learn_turn_q;
  logic learn_pick;
  logic other_waiting;
  logic cmd_turn_q;
  logic age_pick;

  logic w_valid;
  logic [BucketW-1:0] w_addr;
  row_t w_row;

  assign free_slot = init_done && !lookup_slot;
  assign other_waiting = age_pending || cmd_waiting;
  assign learn_pick = learn_out_valid && !(learn_turn_q && other_waiting);

  // A command passed over by one aging visit goes ahead of the next one, so
  // that an aging period of a slot or two cannot starve the command
  assign age_pick = age_pending && !(cmd_turn_q && cmd_waiting);

  // Pick learning first, then aging, then the command
  logic pick_learn;
  logic pick_age;
  logic pick_cmd;

  always_comb begin
    pick_learn = 1'b0;
    pick_age   = 1'b0;
    pick_cmd   = 1'b0;
    if (free_slot && !w_valid && (!comp_valid || comp_now)) begin
      if (learn_pick) begin
        pick_learn = 1'b1;
      end else if (age_pick) begin
        pick_age = 1'b1;
      end else if (cmd_waiting) begin
        pick_cmd = 1'b1;
      end
    end
  end

  assign issue_valid = pick_learn || pick_age || pick_cmd;
  assign learn_pop   = pick_learn;
  assign age_issue   = pick_age;
  assign cmd_issue   = pick_cmd;

  // Select the key to hash
  always_comb begin
    if (pick_learn) begin
      hash_mac = learn_head.mac;
      hash_vid = learn_head.vid;
    end else if (pick_cmd) begin
      hash_mac = cmd.data[47:0];
      hash_vid = cmd.data[59:48];
    end else begin
      hash_mac = lookup_mac;
      hash_vid = lookup_vid;
    end
  end

  // Build the issued operation
  always_comb begin
    issue_op = '0;
    issue_op.bucket = hash_bucket;
    if (pick_learn) begin
      issue_op.kind = OpLearn;
      issue_op.mac  = learn_head.mac;
      issue_op.vid  = learn_head.vid;
      issue_op.mask = MaskW'(1) << learn_head.port;
    end else if (pick_age) begin
      issue_op.kind   = OpAge;
      issue_op.bucket = age_bucket;
    end else begin
      issue_op.mac = cmd.data[47:0];
      issue_op.vid = cmd.data[59:48];
      issue_op.mask = cmd.data[76:60];
      issue_op.is_static = cmd.data[77];
      issue_op.flush_all = cmd.data[0];
      issue_op.last = 1'b1;
      unique case (cmd.op)
        TblAdd: issue_op.kind = OpAdd;
        TblDelete: issue_op.kind = OpDelete;
        TblRead: begin
          issue_op.kind   = OpRead;
          issue_op.bucket = BucketW'(cmd.index >> WayW);
          issue_op.way    = WayW'(cmd.index);
        end
        default: begin
          issue_op.kind   = OpFlush;
          issue_op.bucket = flush_bucket;
          issue_op.last   = (flush_bucket == BucketW'(Buckets - 1));
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_turn_q <= 1'b0;
      cmd_turn_q   <= 1'b0;
    end else if (issue_valid) begin
      learn_turn_q <= learn_pop;
      if (pick_age || pick_cmd) begin
        cmd_turn_q <= pick_age;
      end
    end
  end

  // RAM port: lookups first, then writes before reads
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = hash_bucket;
    ram_wdata = w_row;
    if (!init_done) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_count[BucketW-1:0];
      ram_wdata = '0;
    end else if (lookup_slot) begin
      ram_req = lookup_valid;
    end else if (w_valid) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = w_addr;
    end else if (issue_valid) begin
      ram_req  = 1'b1;
      ram_addr = issue_op.bucket;
    end
  end

  // Capture read data straight into a flop
  logic read_q;
  row_t rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_req && !ram_we;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rd_q <= ram_rdata;
    end
  end

  // Lookup pipeline. A lookup sees the bucket as it was when read, and a
  // write in the slot between its read and its compare comes after it.
  logic [1:0] lk_valid_q;
  logic [47:0] lk_mac_q[2];
  logic [VidW-1:0] lk_vid_q[2];
  row_t lk_row;
  logic lk_hit;
  logic [MaskW-1:0] lk_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q  <= '0;
      lookup_hit  <= 1'b0;
      lookup_mask <= '0;
    end else begin
      lk_valid_q  <= {lk_valid_q[0], lookup_slot && lookup_valid && init_done};
      lookup_hit  <= lk_valid_q[1] && lk_hit;
      lookup_mask <= lk_valid_q[1] ? lk_mask : '0;
    end
  end

  always_ff @(posedge clk) begin
    lk_mac_q[0] <= lookup_mac;
    lk_vid_q[0] <= lookup_vid;
    lk_mac_q[1] <= lk_mac_q[0];
    lk_vid_q[1] <= lk_vid_q[0];
  end

  always_comb begin
    lk_row  = rd_q;
    lk_hit  = 1'b0;
    lk_mask = '0;
    for (int way = 0; way < Ways; way++) begin
      if (lk_row[way].valid && (lk_row[way].mac == lk_mac_q[1]) &&
          (lk_row[way].vid == lk_vid_q[1])) begin
        lk_hit  = 1'b1;
        lk_mask = lk_row[way].mask;
      end
    end
  end

  // Operation awaiting its read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_valid <= 1'b0;
      comp_op    <= '0;
    end else if (issue_valid) begin
      comp_valid <= 1'b1;
      comp_op    <= issue_op;
    end else if (comp_now) begin
      comp_valid <= 1'b0;
    end
  end

  // Keep the operation's own read, because lookups can read the bucket RAM in any cycle
  // between its read and its compute
  logic op_read_q;
  logic comp_ready;
  row_t op_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q  <= 1'b0;
      comp_ready <= 1'b0;
    end else begin
      op_read_q <= issue_valid;
      if (issue_valid) begin
        comp_ready <= 1'b0;
      end else if (op_read_q) begin
        comp_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_read_q) begin
      op_rd_q <= ram_rdata;
    end
  end

  // A write of the operation before it can land after its read; keep that row for the compute
  logic fix_valid;
  row_t fix_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid <= 1'b0;
    end else if (issue_valid) begin
      fix_valid <= 1'b0;
    end else if (free_slot && w_valid && comp_valid && !comp_now &&
                 (w_addr == comp_op.bucket)) begin
      fix_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (free_slot && w_valid) begin
      fix_row <= w_row;
    end
  end

  // Read-modify-write of one bucket
  row_t comp_row;
  row_t comp_new;
  logic comp_write;
  logic comp_err;
  logic comp_learn_drop;
  entry_t comp_entry;
  logic [Ways-1:0] match;
  logic [Ways-1:0] free;
  logic [WayW-1:0] match_way;
  logic [WayW-1:0] free_way;
  entry_t fresh;

  // Compute once the read is in, and not while the last write still waits for its cycle
  assign comp_now = comp_valid && comp_ready && (!w_valid || free_slot);

  always_comb begin
    if (w_valid && (w_addr == comp_op.bucket)) begin
      comp_row = w_row;
    end else if (fix_valid) begin
      comp_row = fix_row;
    end else begin
      comp_row = op_rd_q;
    end
    match = '0;
    free = '0;
    match_way = '0;
    free_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      match[way] = comp_row[way].valid && (comp_row[way].mac == comp_op.mac) &&
          (comp_row[way].vid == comp_op.vid);
      free[way] = !comp_row[way].valid;
      if (match[way]) match_way = WayW'(way);
      if (free[way]) free_way = WayW'(way);
    end
    comp_entry = comp_row[comp_op.way];

    fresh = '{
        valid: 1'b1,
        age: 1'b1,
        is_static: comp_op.is_static,
        mask: comp_op.mask,
        vid: comp_op.vid,
        mac: comp_op.mac
    };

    comp_new = comp_row;
    comp_write = 1'b0;
    comp_err = 1'b0;
    comp_learn_drop = 1'b0;
    unique case (comp_op.kind)
      OpLearn: begin
        if (|match) begin
          if (!comp_row[match_way].is_static &&
              (!comp_row[match_way].age || (comp_row[match_way].mask != comp_op.mask))) begin
            comp_new[match_way] = fresh;
            comp_write = 1'b1;
          end
        end else if (|free) begin
          comp_new[free_way] = fresh;
          comp_write = 1'b1;
        end else begin
          comp_learn_drop = 1'b1;
        end
      end
      OpAge: begin
        for (int way = 0; way < Ways; way++) begin
          if (comp_row[way].valid && !comp_row[way].is_static) begin
            if (comp_row[way].age) begin
              comp_new[way].age = 1'b0;
            end else begin
              comp_new[way] = '0;
            end
            comp_write = 1'b1;
          end
        end
      end
      OpAdd: begin
        if (|match) begin
          comp_new[match_way] = fresh;
          comp_write = 1'b1;
        end else if (|free) begin
          comp_new[free_way] = fresh;
          comp_write = 1'b1;
        end else begin
          comp_err = 1'b1;
        end
      end
      OpDelete: begin
        if (|match) begin
          comp_new[match_way] = '0;
          comp_write = 1'b1;
        end else begin
          comp_err = 1'b1;
        end
      end
      OpFlush: begin
        for (int way = 0; way < Ways; way++) begin
          if (comp_row[way].valid && (comp_op.flush_all || !comp_row[way].is_static)) begin
            comp_new[way] = '0;
            comp_write = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // Write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_addr  <= '0;
      w_row   <= '0;
    end else if (comp_now) begin
      w_valid <= comp_write;
      w_addr  <= comp_op.bucket;
      w_row   <= comp_new;
    end else if (free_slot) begin
      w_valid <= 1'b0;
    end
  end

  assign cmd_done = comp_now && (comp_op.kind inside {OpAdd, OpDelete, OpRead, OpFlush}) &&
      comp_op.last;

  // Command control and response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy      <= 1'b0;
      cmd           <= '0;
      cmd_issued    <= 1'b0;
      flush_bucket  <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= 1'b0;
      if (tbl_req_valid && tbl_req_ready) begin
        cmd_busy     <= 1'b1;
        cmd          <= tbl_req;
        cmd_issued   <= 1'b0;
        flush_bucket <= '0;
      end else if (cmd_busy && !cmd_waiting && !cmd_issued) begin
        // Unknown operation or read index out of range
        cmd_busy <= 1'b0;
        tbl_rsp_valid <= 1'b1;
        tbl_rsp <= '{err: 1'b1, data: '0};
      end
      if (cmd_issue) begin
        if (cmd.op == TblFlush) begin
          flush_bucket <= flush_bucket + 1'b1;
          cmd_issued   <= (flush_bucket == BucketW'(Buckets - 1));
        end else begin
          cmd_issued <= 1'b1;
        end
      end
      if (cmd_done) begin
        cmd_busy <= 1'b0;
        tbl_rsp_valid <= 1'b1;
        tbl_rsp.err <= comp_err;
        tbl_rsp.data <= '0;
        if (comp_op.kind == OpRead) begin
          tbl_rsp.data[47:0] <= comp_entry.mac;
          tbl_rsp.data[59:48] <= comp_entry.vid;
          tbl_rsp.data[76:60] <= comp_entry.mask;
          tbl_rsp.data[77] <= comp_entry.is_static;
          tbl_rsp.data[78] <= comp_entry.valid;
          tbl_rsp.data[79] <= comp_entry.age;
        end
      end
    end
  end

  // Learn drops, queued so that two in one cycle both count
  logic [2:0] drop_pending;
  logic queue_drop;
  logic bucket_drop;

  assign queue_drop  = learn_valid && init_done && !learn_in_ready;
  assign bucket_drop = comp_now && comp_learn_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending <= '0;
    end else begin
      drop_pending <= drop_pending + 3'(queue_drop) + 3'(bucket_drop) - 3'(learn_drop);
    end
  end

  assign learn_drop = (drop_pending != '0);

`ifndef SYNTHESIS
  age_served_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) age_due |-> !age_pending || age_issue)
  else $error("gft_fdb: aging visit due while the previous one waits");

  lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_slot)
  else $error("gft_fdb: lookup outside its slot");

  drop_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pending != 3'd7);

  write_in_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (w_valid && free_slot) |-> ram_req && ram_we)
  else $error("gft_fdb: pending write not taken");

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_req_valid && !tbl_req_ready) |=> tbl_req_valid && $stable(
      tbl_req
  ));

  // A waiting command gets a slot within four issues, each followed by at most one write,
  // and a burst of lookups from every context
  command_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_waiting |-> ##[0:24+2*gft_num_ctx(CFG)] (cmd_issue || !cmd_waiting))
  else $error("gft_fdb: table command starved");

  one_response :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> !cmd_busy);

  learn_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(learn_count) <= LearnDepth);
`endif

endmodule
