// Stream identification

module gft_classifier
  import gft_pkg::*;
#(
    parameter gft_cfg_t CFG = GftCfgBuild,
    parameter type tbl_req_t = gft_tbl_req_t,
    parameter type tbl_rsp_t = gft_tbl_rsp_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   lookup_slot,
    input  logic                   lookup_valid,
    input  logic     [       47:0] lookup_dmac,
    input  logic     [   VidW-1:0] lookup_vid,
    input  logic     [        2:0] lookup_pcp,
    input  logic     [  PortW-1:0] lookup_port,
    output logic                   match_valid,
    output logic     [StreamW-1:0] match_stream,
    output logic                   match_class_valid,
    output logic     [ ClassW-1:0] match_class,
    input  logic                   tbl_req_valid,
    output logic                   tbl_req_ready,
    input  tbl_req_t               tbl_req,
    output logic                   tbl_rsp_valid,
    output tbl_rsp_t               tbl_rsp,
    output logic                   init_done
);

  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = 2;
  localparam int unsigned BankRows = CFG.num_streams / 2;
  localparam int unsigned BucketW = $clog2(BankRows);
  localparam int unsigned StashSize = 8;
  localparam int unsigned StashW = 3;
  localparam int unsigned Rules = CFG.stream_rules;
  localparam int unsigned RuleW = (Rules > 1) ? $clog2(Rules) : 1;
  localparam int unsigned EntryW = 1 + 48 + VidW + StreamW + ClassW + 1;
  localparam int unsigned RowW = Ways * EntryW;

  typedef struct packed {
    logic               valid;
    logic               class_valid;
    logic [ClassW-1:0]  class_id;
    logic [StreamW-1:0] stream;
    logic [VidW-1:0]    vid;
    logic [47:0]        mac;
  } entry_t;

  typedef entry_t [Ways-1:0] row_t;

  // Pad a macro RAM to the tile depth, because the wrapper cannot tile a shallower one
  localparam int unsigned RamDepth = (BankRows * RowW <= 4096) ? BankRows :
                                     (BankRows <= 64) ? 64 :
                                     (BankRows <= 256) ? 256 :
                                     (BankRows <= 512) ? 512 :
                                     (BankRows <= 1024) ? 1024 : BankRows;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  typedef struct packed {
    logic               valid;
    logic               class_valid;
    logic [ClassW-1:0]  class_id;
    logic [StreamW-1:0] stream;
    logic               port_match;
    logic [2:0]         pcp_mask;
    logic [VidW-1:0]    vid_mask;
    logic [47:0]        mac_mask;
    logic [PortW-1:0]   port;
    logic [2:0]         pcp;
    logic [VidW-1:0]    vid;
    logic [47:0]        mac;
  } rule_t;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdRead,
    CmdWait,
    CmdCompute,
    CmdWrite,
    CmdReply
  } cmd_state_e;

  // Key hashes of the selected key
  logic [47:0] hash_mac;
  logic [VidW-1:0] hash_vid;
  logic [63:0] hash_key;
  logic [31:0] crc_mid;
  logic [31:0] crc_end;
  // The bucket index takes the low bits of each hash
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] crc16;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BucketW-1:0] hash_bucket[2];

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

  // CRC-16/CCITT-FALSE, most significant bit of the first byte first
  logic [63:0] wire_key;

  assign wire_key = {hash_mac, 4'h0, hash_vid};

  always_comb begin
    logic [15:0] crc;
    crc = 16'hffff;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      if (crc[15] ^ wire_key[bit_index]) begin
        crc = (crc << 1) ^ 16'h1021;
      end else begin
        crc = crc << 1;
      end
    end
    crc16 = crc;
  end

  assign hash_bucket[0] = BucketW'(~crc_end);
  assign hash_bucket[1] = BucketW'(crc16);

  // Bucket RAMs, one per hash
  logic ram_req;
  logic [1:0] ram_we;
  logic [BucketW-1:0] ram_addr[2];
  logic [RamAddrW-1:0] ram_addr_wide[2];
  row_t ram_wdata;
  row_t ram_rdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign ram_addr_wide[bank] = RamAddrW'(ram_addr[bank]);

    gft_ram_1p #(
        .Depth(RamDepth),
        .Width(RowW)
    ) u_ram (
        .clk  (clk),
        .req  (ram_req || ram_we[bank]),
        .we   (ram_we[bank]),
        .addr (ram_addr_wide[bank]),
        .wdata(ram_wdata),
        .rdata(ram_rdata[bank])
    );
  end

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

  // Command registers
  cmd_state_e cmd_state;
  tbl_req_t cmd;
  logic cmd_slot;
  logic cmd_is_rule;
  logic cmd_is_stash;
  logic [RuleW-1:0] cmd_rule;
  logic [StashW-1:0] cmd_stash;
  logic cmd_hashed;
  logic [BucketW-1:0] cmd_bucket;
  logic cmd_bank;
  logic [WayW-1:0] cmd_way;
  logic cmd_slot_ok;
  logic [BucketW-1:0] cmd_addr[2];

  assign tbl_req_ready = init_done && (cmd_state == CmdIdle);
  assign cmd_slot = !lookup_slot;
  assign cmd_is_rule = cmd.index[15];
  assign cmd_is_stash = (cmd.index[15:14] == 2'b01);
  assign cmd_rule = RuleW'(cmd.index);
  assign cmd_stash = StashW'(cmd.index);
  assign cmd_hashed = (cmd.op == TblAdd) || (cmd.op == TblDelete);
  assign cmd_bank = cmd.index[12];
  assign cmd_bucket = BucketW'(cmd.index[11:2]);
  assign cmd_way = cmd.index[1:0];
  assign cmd_slot_ok = (cmd.index[15:13] == 3'b000) && (32'(cmd.index[11:2]) < BankRows);

  // Select the key to hash
  always_comb begin
    if (lookup_slot) begin
      hash_mac = lookup_dmac;
      hash_vid = lookup_vid;
    end else begin
      hash_mac = cmd.data[47:0];
      hash_vid = cmd.data[59:48];
    end
  end

  assign cmd_addr[0] = cmd_hashed ? hash_bucket[0] : cmd_bucket;
  assign cmd_addr[1] = cmd_hashed ? hash_bucket[1] : cmd_bucket;

  // Keep the command's buckets from its read, because the hash takes the key of a lookup in
  // any cycle with one, the compute cycle included
  logic [BucketW-1:0] cmd_addr_q[2];

  always_ff @(posedge clk) begin
    if ((cmd_state == CmdRead) && cmd_slot) begin
      cmd_addr_q[0] <= cmd_addr[0];
      cmd_addr_q[1] <= cmd_addr[1];
    end
  end

  // Write decided by the compute step
  logic w_bank;
  logic [BucketW-1:0] w_addr;
  row_t w_row;
  logic w_ram;

  always_comb begin
    ram_req = 1'b0;
    ram_we = '0;
    ram_addr[0] = hash_bucket[0];
    ram_addr[1] = hash_bucket[1];
    ram_wdata = w_row;
    if (!init_done) begin
      ram_we = 2'b11;
      ram_addr[0] = init_count[BucketW-1:0];
      ram_addr[1] = init_count[BucketW-1:0];
      ram_wdata = '0;
    end else if (lookup_slot) begin
      ram_req = lookup_valid;
    end else if (cmd_state == CmdRead) begin
      ram_req = 1'b1;
      ram_addr[0] = cmd_addr[0];
      ram_addr[1] = cmd_addr[1];
    end else if ((cmd_state == CmdWrite) && w_ram) begin
      ram_we[w_bank] = 1'b1;
      ram_addr[0] = w_addr;
      ram_addr[1] = w_addr;
    end
  end

  // Capture read data straight into flops
  logic read_q;
  row_t rd_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_req;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rd_q[0] <= ram_rdata[0];
      rd_q[1] <= ram_rdata[1];
    end
  end

  // Stash and masked rules
  entry_t stash[StashSize];
  rule_t rules[Rules];

  // The key compare ignores the stream and class fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_matches(entry_t entry, logic [47:0] mac, logic [VidW-1:0] vid);
    return entry.valid && (entry.mac == mac) && (entry.vid == vid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup: stash and rules at the read, the ways two cycles later
  logic [1:0] lk_valid_q;
  logic [47:0] lk_mac_q[2];
  logic [VidW-1:0] lk_vid_q[2];
  entry_t lk_side_q[2];
  logic lk_side_hit_q[2];
  entry_t stash_pick;
  logic stash_hit;
  entry_t rule_pick;
  logic rule_hit;

  always_comb begin
    stash_hit  = 1'b0;
    stash_pick = '0;
    for (int slot = StashSize - 1; slot >= 0; slot--) begin
      if (entry_matches(stash[slot], lookup_dmac, lookup_vid)) begin
        stash_hit  = 1'b1;
        stash_pick = stash[slot];
      end
    end
  end

  always_comb begin
    rule_hit  = 1'b0;
    rule_pick = '0;
    for (int index = Rules - 1; index >= 0; index--) begin
      if (rules[index].valid &&
          (((rules[index].mac ^ lookup_dmac) & rules[index].mac_mask) == '0) &&
          (((rules[index].vid ^ lookup_vid) & rules[index].vid_mask) == '0) &&
          (((rules[index].pcp ^ lookup_pcp) & rules[index].pcp_mask) == '0) &&
          (!rules[index].port_match || (rules[index].port == lookup_port))) begin
        rule_hit = 1'b1;
        rule_pick = '{
            valid: 1'b1,
            class_valid: rules[index].class_valid,
            class_id: rules[index].class_id,
            stream: rules[index].stream,
            vid: '0,
            mac: '0
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= '0;
      lk_side_hit_q[0] <= 1'b0;
      lk_side_hit_q[1] <= 1'b0;
    end else begin
      lk_valid_q <= {lk_valid_q[0], init_done && lookup_slot && lookup_valid};
      lk_side_hit_q[0] <= stash_hit || rule_hit;
      lk_side_hit_q[1] <= lk_side_hit_q[0];
    end
  end

  // Keep the stash hit ahead of the rules
  always_ff @(posedge clk) begin
    lk_mac_q[0]  <= lookup_dmac;
    lk_vid_q[0]  <= lookup_vid;
    lk_side_q[0] <= stash_hit ? stash_pick : rule_pick;
    lk_mac_q[1]  <= lk_mac_q[0];
    lk_vid_q[1]  <= lk_vid_q[0];
    lk_side_q[1] <= lk_side_q[0];
  end

  // Only the stream and class of the matching entry are passed on
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t lk_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   lk_hit;

  always_comb begin
    lk_hit  = lk_side_hit_q[1];
    lk_pick = lk_side_q[1];
    for (int bank = 1; bank >= 0; bank--) begin
      for (int way = Ways - 1; way >= 0; way--) begin
        if (entry_matches(rd_q[bank][way], lk_mac_q[1], lk_vid_q[1])) begin
          lk_hit  = 1'b1;
          lk_pick = rd_q[bank][way];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
      match_stream <= '0;
      match_class_valid <= 1'b0;
      match_class <= '0;
    end else begin
      match_valid <= lk_valid_q[1] && lk_hit;
      match_stream <= lk_pick.stream;
      match_class_valid <= lk_valid_q[1] && lk_hit && lk_pick.class_valid;
      match_class <= lk_pick.class_id;
    end
  end

  // Command compute: find the key, count free ways, choose the place
  entry_t cmd_entry;
  logic [1:0][Ways-1:0] way_match;
  logic [1:0][Ways-1:0] way_free;
  logic [StashSize-1:0] stash_match;
  logic [StashSize-1:0] stash_free;
  logic [1:0][WayW-1:0] match_way;
  logic [1:0][WayW-1:0] free_way;
  logic [StashW-1:0] stash_match_slot;
  logic [StashW-1:0] stash_free_slot;
  logic [1:0][2:0] free_count;

  assign cmd_entry = '{
          valid: 1'b1,
          class_valid: cmd.data[71],
          class_id: cmd.data[70:68],
          stream: cmd.data[67:60],
          vid: cmd.data[59:48],
          mac: cmd.data[47:0]
      };

  always_comb begin
    way_match  = '0;
    way_free   = '0;
    match_way  = '0;
    free_way   = '0;
    free_count = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = Ways - 1; way >= 0; way--) begin
        way_match[bank][way] = entry_matches(rd_q[bank][way], cmd_entry.mac, cmd_entry.vid);
        way_free[bank][way]  = !rd_q[bank][way].valid;
        if (way_match[bank][way]) match_way[bank] = WayW'(way);
        if (way_free[bank][way]) free_way[bank] = WayW'(way);
        free_count[bank] = free_count[bank] + 3'(way_free[bank][way]);
      end
    end
    stash_match = '0;
    stash_free = '0;
    stash_match_slot = '0;
    stash_free_slot = '0;
    for (int slot = StashSize - 1; slot >= 0; slot--) begin
      stash_match[slot] = entry_matches(stash[slot], cmd_entry.mac, cmd_entry.vid);
      stash_free[slot]  = !stash[slot].valid;
      if (stash_match[slot]) stash_match_slot = StashW'(slot);
      if (stash_free[slot]) stash_free_slot = StashW'(slot);
    end
  end

  // Command sequence: read in an odd slot, compute two cycles later, write in the next odd slot
  logic w_stash;
  logic [StashW-1:0] w_stash_slot;
  entry_t w_stash_entry;
  logic cmd_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CmdIdle;
      cmd <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
      w_ram <= 1'b0;
      w_bank <= 1'b0;
      w_addr <= '0;
      w_row <= '0;
      w_stash <= 1'b0;
      w_stash_slot <= '0;
      w_stash_entry <= '0;
      cmd_err <= 1'b0;
      for (int slot = 0; slot < StashSize; slot++) begin
        stash[slot] <= '0;
      end
      for (int index = 0; index < Rules; index++) begin
        rules[index] <= '0;
      end
    end else begin
      tbl_rsp_valid <= 1'b0;
      unique case (cmd_state)
        CmdIdle: begin
          if (tbl_req_valid && tbl_req_ready) begin
            cmd <= tbl_req;
            cmd_state <= CmdRead;
          end
        end

        CmdRead: begin
          tbl_rsp.data <= '0;
          tbl_rsp.err  <= 1'b0;
          if (cmd_is_rule && (32'(cmd_rule) < Rules) && (cmd.index[14:0] < 15'(Rules)) &&
              ((cmd.op == TblRead) || (cmd.op == TblWrite))) begin
            // Masked rules live in flops and answer at once
            if (cmd.op == TblWrite) begin
              rules[cmd_rule] <= rule_t'(cmd.data[$bits(rule_t)-1:0]);
            end else begin
              tbl_rsp.data[$bits(rule_t)-1:0] <= rules[cmd_rule];
            end
            tbl_rsp_valid <= 1'b1;
            cmd_state <= CmdIdle;
          end else if (cmd_is_stash && (cmd.index[13:0] < 14'(StashSize)) &&
                       (cmd.op == TblRead)) begin
            tbl_rsp.data[EntryW-1:0] <= stash[cmd_stash];
            tbl_rsp_valid <= 1'b1;
            cmd_state <= CmdIdle;
          end else if (!cmd_hashed && !((cmd.op == TblRead) && cmd_slot_ok)) begin
            tbl_rsp.err <= 1'b1;
            tbl_rsp_valid <= 1'b1;
            cmd_state <= CmdIdle;
          end else if (cmd_slot) begin
            cmd_state <= CmdWait;
          end
        end

        CmdWait: begin
          cmd_state <= CmdCompute;
        end

        CmdCompute: begin
          w_ram <= 1'b0;
          w_stash <= 1'b0;
          cmd_err <= 1'b0;
          w_stash_entry <= cmd_entry;
          w_stash_slot <= stash_free_slot;
          w_row <= rd_q[0];
          w_bank <= 1'b0;
          w_addr <= cmd_addr_q[0];
          if (cmd.op == TblRead) begin
            tbl_rsp.data[EntryW-1:0] <= rd_q[cmd_bank][cmd_way];
          end else if (cmd.op == TblAdd) begin
            if (|way_match[0]) begin
              w_ram <= 1'b1;
              w_row[match_way[0]] <= cmd_entry;
            end else if (|way_match[1]) begin
              w_ram <= 1'b1;
              w_bank <= 1'b1;
              w_addr <= cmd_addr_q[1];
              w_row <= rd_q[1];
              w_row[match_way[1]] <= cmd_entry;
            end else if (|stash_match) begin
              w_stash <= 1'b1;
              w_stash_slot <= stash_match_slot;
            end else if ((free_count[0] != '0) && (free_count[0] >= free_count[1])) begin
              w_ram <= 1'b1;
              w_row[free_way[0]] <= cmd_entry;
            end else if (free_count[1] != '0) begin
              w_ram <= 1'b1;
              w_bank <= 1'b1;
              w_addr <= cmd_addr_q[1];
              w_row <= rd_q[1];
              w_row[free_way[1]] <= cmd_entry;
            end else if (|stash_free) begin
              w_stash <= 1'b1;
            end else begin
              cmd_err <= 1'b1;
            end
          end else begin
            w_stash_entry <= '0;
            if (|way_match[0]) begin
              w_ram <= 1'b1;
              w_row[match_way[0]] <= '0;
            end else if (|way_match[1]) begin
              w_ram <= 1'b1;
              w_bank <= 1'b1;
              w_addr <= cmd_addr_q[1];
              w_row <= rd_q[1];
              w_row[match_way[1]] <= '0;
            end else if (|stash_match) begin
              w_stash <= 1'b1;
              w_stash_slot <= stash_match_slot;
            end else begin
              cmd_err <= 1'b1;
            end
          end
          cmd_state <= (cmd.op == TblRead) ? CmdReply : CmdWrite;
        end

        CmdWrite: begin
          if (cmd_slot) begin
            if (w_stash) begin
              stash[w_stash_slot] <= w_stash_entry;
            end
            tbl_rsp.err <= cmd_err;
            cmd_state   <= CmdReply;
          end
        end

        default: begin
          tbl_rsp_valid <= 1'b1;
          cmd_state <= CmdIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_slot)
  else $error("gft_classifier: lookup outside its slot");

  compute_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_state == CmdCompute) |-> $past(cmd_state == CmdRead && cmd_slot, 2))
  else $error("gft_classifier: command compute lost its read data");

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_req_valid && !tbl_req_ready) |=> tbl_req_valid && $stable(
      tbl_req
  ));

  key_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_state == CmdCompute && cmd.op == TblAdd) |->
      $countones(
      {way_match, stash_match}
  ) <= 1)
  else $error("gft_classifier: a key is stored twice");
`endif

endmodule
