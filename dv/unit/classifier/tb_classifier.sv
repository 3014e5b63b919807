// Stream identification unit test

module tb_classifier;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Streams = CFG.num_streams;
  localparam int unsigned BankRows = Streams / 2;
  localparam int unsigned Ways = 4;
  localparam int unsigned StashSize = 8;
  localparam int unsigned Rules = CFG.stream_rules;
  localparam int unsigned Rounds = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_classifier: watchdog expired");
  end

  // Count an unknown result as a failure
  task automatic check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $error("tb_classifier: %s", what);
    end
  endtask

  // Device under test
  logic lookup_slot;
  logic lookup_valid;
  logic [47:0] lookup_dmac;
  logic [VidW-1:0] lookup_vid;
  logic [2:0] lookup_pcp;
  logic [PortW-1:0] lookup_port;
  logic match_valid;
  logic [StreamW-1:0] match_stream;
  logic match_class_valid;
  logic [ClassW-1:0] match_class;
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;
  logic init_done;

  gft_classifier #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_slot      (lookup_slot),
      .lookup_valid     (lookup_valid),
      .lookup_dmac      (lookup_dmac),
      .lookup_vid       (lookup_vid),
      .lookup_pcp       (lookup_pcp),
      .lookup_port      (lookup_port),
      .match_valid      (match_valid),
      .match_stream     (match_stream),
      .match_class_valid(match_class_valid),
      .match_class      (match_class),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_ready    (tbl_req_ready),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .init_done        (init_done)
  );

  // Reference hashes over the eight key bytes
  function automatic logic [63:0] key_bytes(logic [47:0] mac, logic [11:0] vid);
    return {mac, 4'h0, vid};
  endfunction

  function automatic int unsigned hash0(logic [47:0] mac, logic [11:0] vid);
    logic [63:0] key;
    logic [31:0] crc;
    key = key_bytes(mac, vid);
    crc = 32'hffff_ffff;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      crc = crc ^ 32'(key[63-8*byte_index-:8]);
      for (int step = 0; step < 8; step++) crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
    end
    return (~crc) % BankRows;
  endfunction

  function automatic int unsigned hash1(logic [47:0] mac, logic [11:0] vid);
    logic [63:0] key;
    logic [15:0] crc;
    key = key_bytes(mac, vid);
    crc = 16'hffff;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      crc = crc ^ {key[63-8*byte_index-:8], 8'h00};
      for (int step = 0; step < 8; step++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc % BankRows;
  endfunction

  // Reference table
  typedef struct {
    bit valid;
    bit [47:0] mac;
    bit [11:0] vid;
    bit [7:0] stream;
    bit [2:0] class_id;
    bit class_valid;
  } entry_t;

  typedef struct {
    bit valid;
    bit [47:0] mac;
    bit [11:0] vid;
    bit [2:0] pcp;
    bit [4:0] port;
    bit [47:0] mac_mask;
    bit [11:0] vid_mask;
    bit [2:0] pcp_mask;
    bit port_match;
    bit [7:0] stream;
    bit [2:0] class_id;
    bit class_valid;
  } rule_t;

  entry_t banks[2][BankRows][Ways];
  entry_t stash[StashSize];
  rule_t rules[Rules];

  function automatic void model_clear();
    for (int bank = 0; bank < 2; bank++)
    for (int row = 0; row < BankRows; row++)
    for (int way = 0; way < Ways; way++) banks[bank][row][way] = '{default: 0};
    foreach (stash[slot]) stash[slot] = '{default: 0};
  endfunction

  function automatic logic [TblDataW-1:0] entry_data(entry_t entry);
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = entry.mac;
    data[59:48] = entry.vid;
    data[67:60] = entry.stream;
    data[70:68] = entry.class_id;
    data[71] = entry.class_valid;
    data[72] = entry.valid;
    return data;
  endfunction

  function automatic logic [TblDataW-1:0] rule_data(rule_t rule);
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = rule.mac;
    data[59:48] = rule.vid;
    data[62:60] = rule.pcp;
    data[67:63] = rule.port;
    data[115:68] = rule.mac_mask;
    data[127:116] = rule.vid_mask;
    data[130:128] = rule.pcp_mask;
    data[131] = rule.port_match;
    data[139:132] = rule.stream;
    data[142:140] = rule.class_id;
    data[143] = rule.class_valid;
    data[144] = rule.valid;
    return data;
  endfunction

  function automatic bit same_key(entry_t entry, logic [47:0] mac, logic [11:0] vid);
    return entry.valid && entry.mac == mac && entry.vid == vid;
  endfunction

  // Add: replace the key where it is, else the emptier bucket, then the stash
  function automatic bit model_add(entry_t entry);
    int unsigned bucket[2];
    int free_count[2];
    int free_way[2];
    bucket[0] = hash0(entry.mac, entry.vid);
    bucket[1] = hash1(entry.mac, entry.vid);
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < Ways; way++) begin
        if (same_key(banks[bank][bucket[bank]][way], entry.mac, entry.vid)) begin
          banks[bank][bucket[bank]][way] = entry;
          return 0;
        end
      end
    end
    foreach (stash[slot]) begin
      if (same_key(stash[slot], entry.mac, entry.vid)) begin
        stash[slot] = entry;
        return 0;
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      free_count[bank] = 0;
      free_way[bank]   = -1;
      for (int way = Ways - 1; way >= 0; way--) begin
        if (!banks[bank][bucket[bank]][way].valid) begin
          free_count[bank]++;
          free_way[bank] = way;
        end
      end
    end
    if (free_count[0] > 0 && free_count[0] >= free_count[1]) begin
      banks[0][bucket[0]][free_way[0]] = entry;
      return 0;
    end
    if (free_count[1] > 0) begin
      banks[1][bucket[1]][free_way[1]] = entry;
      return 0;
    end
    foreach (stash[slot]) begin
      if (!stash[slot].valid) begin
        stash[slot] = entry;
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit model_delete(logic [47:0] mac, logic [11:0] vid);
    int unsigned bucket[2];
    bucket[0] = hash0(mac, vid);
    bucket[1] = hash1(mac, vid);
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < Ways; way++) begin
        if (same_key(banks[bank][bucket[bank]][way], mac, vid)) begin
          banks[bank][bucket[bank]][way] = '{default: 0};
          return 0;
        end
      end
    end
    foreach (stash[slot]) begin
      if (same_key(stash[slot], mac, vid)) begin
        stash[slot] = '{default: 0};
        return 0;
      end
    end
    return 1;
  endfunction

  typedef struct {
    bit hit;
    bit [7:0] stream;
    bit class_valid;
    bit [2:0] class_id;
  } result_t;

  function automatic result_t model_lookup(logic [47:0] mac, logic [11:0] vid, logic [2:0] pcp,
                                           logic [4:0] port);
    result_t result;
    int unsigned bucket[2];
    result = '{default: 0};
    bucket[0] = hash0(mac, vid);
    bucket[1] = hash1(mac, vid);
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < Ways; way++) begin
        entry_t entry;
        entry = banks[bank][bucket[bank]][way];
        if (same_key(entry, mac, vid)) begin
          return
          '{
              hit: 1,
              stream: entry.stream,
              class_valid: entry.class_valid,
              class_id: entry.class_id
          }
          ;
        end
      end
    end
    foreach (stash[slot]) begin
      if (same_key(stash[slot], mac, vid)) begin
        return
        '{
            hit: 1,
            stream: stash[slot].stream,
            class_valid: stash[slot].class_valid,
            class_id: stash[slot].class_id
        }
        ;
      end
    end
    for (int index = 0; index < Rules; index++) begin
      rule_t rule;
      rule = rules[index];
      if (rule.valid && ((rule.mac ^ mac) & rule.mac_mask) == 0 &&
          ((rule.vid ^ vid) & rule.vid_mask) == 0 && ((rule.pcp ^ pcp) & rule.pcp_mask) == 0 &&
          (!rule.port_match || rule.port == port)) begin
        return
        '{hit: 1, stream: rule.stream, class_valid: rule.class_valid, class_id: rule.class_id}
        ;
      end
    end
    return result;
  endfunction

  // Lookups in even slots, results three rising edges later
  typedef struct {
    logic [47:0] mac;
    logic [11:0] vid;
    logic [2:0]  pcp;
    logic [4:0]  port;
  } probe_t;

  typedef struct {
    longint unsigned time_stamp;
    result_t want;
    probe_t probe;
  } pending_t;

  probe_t probes[$];
  pending_t pending[$];
  int unsigned lookups_checked = 0;
  // Even slot of the phase, and lookups taken in odd slots too, as for cut-through headers
  logic phase = 1'b0;
  bit any_slot = 0;
  int unsigned odd_lookups = 0;

  always @(negedge clk) begin
    while (pending.size() > 0 && pending[0].time_stamp + 3 == cycle) begin
      pending_t item;
      item = pending.pop_front();
      lookups_checked++;
      check(
          match_valid == item.want.hit &&
            (!item.want.hit || (match_stream == item.want.stream &&
                                match_class_valid == item.want.class_valid &&
                                (!item.want.class_valid || match_class == item.want.class_id))),
          $sformatf(
          "lookup %012h vid %0d pcp %0d port %0d: hit %0d stream %0d, expected %0d stream %0d",
          item.probe.mac,
          item.probe.vid,
          item.probe.pcp,
          item.probe.port,
          match_valid,
          match_stream,
          item.want.hit,
          item.want.stream
          ));
    end
    phase <= !phase;
    lookup_slot <= !phase;
    lookup_valid <= 1'b0;
    if ((!phase || any_slot) && probes.size() > 0 && init_done) begin
      probe_t probe;
      probe = probes.pop_front();
      if (phase) odd_lookups++;
      lookup_slot  <= 1'b1;
      lookup_valid <= 1'b1;
      lookup_dmac  <= probe.mac;
      lookup_vid   <= probe.vid;
      lookup_pcp   <= probe.pcp;
      lookup_port  <= probe.port;
      pending.push_back('{time_stamp: cycle,
                        want: model_lookup(probe.mac, probe.vid, probe.pcp, probe.port),
                        probe: probe});
    end
  end

  task automatic drain();
    while (probes.size() > 0 || pending.size() > 0) @(negedge clk);
  endtask

  // Table commands
  task automatic command(input gft_tbl_op_e op, input logic [15:0] index,
                         input logic [TblDataW-1:0] data, output gft_tbl_rsp_t rsp);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '{op: op, index: index, data: data};
    while (!tbl_req_ready) @(negedge clk);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid) @(negedge clk);
    rsp = tbl_rsp;
  endtask

  function automatic entry_t random_entry();
    entry_t entry;
    entry.valid = 1;
    entry.mac = {$urandom, $urandom};
    entry.vid = 12'($urandom_range(1, 4094));
    entry.stream = 8'($urandom_range(Streams - 1));
    entry.class_id = 3'($urandom);
    entry.class_valid = 1'($urandom);
    return entry;
  endfunction

  int unsigned add_failures = 0;

  task automatic add(entry_t entry, output bit err);
    gft_tbl_rsp_t rsp;
    bit want;
    want = model_add(entry);
    command(TblAdd, '0, entry_data(entry), rsp);
    err = rsp.err;
    check(rsp.err == want, $sformatf(
          "add %012h vid %0d err %0d expected %0d", entry.mac, entry.vid, rsp.err, want));
  endtask

  // Compare every slot with the model
  task automatic check_slots();
    gft_tbl_rsp_t rsp;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < BankRows; row++) begin
        for (int way = 0; way < Ways; way++) begin
          logic [TblDataW-1:0] want;
          command(TblRead, 16'(bank * 4096 + row * 4 + way), '0, rsp);
          want = banks[bank][row][way].valid ? entry_data(banks[bank][row][way]) : '0;
          check(!rsp.err && rsp.data == want, $sformatf(
                "slot bank %0d row %0d way %0d read %h expected %h",
                bank,
                row,
                way,
                rsp.data[72:0],
                want[72:0]
                ));
        end
      end
    end
    foreach (stash[slot]) begin
      logic [TblDataW-1:0] want;
      command(TblRead, 16'h4000 + 16'(slot), '0, rsp);
      want = stash[slot].valid ? entry_data(stash[slot]) : '0;
      check(!rsp.err && rsp.data == want, $sformatf(
            "stash %0d read %h expected %h", slot, rsp.data[72:0], want[72:0]));
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check(!tbl_req_ready, "commands refused while the table clears");
    wait (init_done);
    model_clear();
  endtask

  initial begin
    entry_t keys[$];
    gft_tbl_rsp_t rsp;
    bit err;

    lookup_slot = 1'b0;
    lookup_valid = 1'b0;
    lookup_dmac = '0;
    lookup_vid = '0;
    lookup_pcp = '0;
    lookup_port = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    foreach (rules[index]) rules[index] = '{default: 0};
    model_clear();

    // Full stream count of random keys, round after round
    $display("tb_classifier: %0d rounds of %0d random streams", Rounds, Streams);
    for (int round = 0; round < Rounds; round++) begin
      reset_dut();
      keys.delete();
      for (int index = 0; index < Streams; index++) begin
        entry_t entry;
        entry = random_entry();
        entry.stream = 8'(index);
        keys.push_back(entry);
        add(entry, err);
        if (err) add_failures++;
      end
      if (round < 2) check_slots();
      foreach (keys[index]) begin
        probes.push_back('{mac: keys[index].mac, vid: keys[index].vid, pcp: 3'($urandom),
                         port: 5'($urandom)});
        if (index % 4 == 0) begin
          entry_t other;
          other = random_entry();
          probes.push_back('{mac: other.mac, vid: other.vid, pcp: 0, port: 0});
        end
      end
      drain();
      if (round % 8 == 0) $display("tb_classifier: round %0d done", round);
    end
    check(add_failures == 0, $sformatf("%0d adds failed", add_failures));
    $display("tb_classifier: %0d adds failed", add_failures);

    // Replace and delete against lookups
    $display("tb_classifier: replace and delete");
    for (int index = 0; index < Streams / 2; index++) begin
      entry_t entry;
      entry = keys[index];
      if (index % 2 == 0) begin
        entry.stream = 8'(Streams - 1 - index);
        entry.class_valid = 1;
        entry.class_id = 3'(index);
        keys[index] = entry;
        add(entry, err);
      end else begin
        bit want;
        want = model_delete(entry.mac, entry.vid);
        command(TblDelete, '0, entry_data(entry), rsp);
        check(rsp.err == want, "delete of a present key");
        command(TblDelete, '0, entry_data(entry), rsp);
        check(rsp.err, "second delete is refused");
      end
      probes.push_back('{mac: entry.mac, vid: entry.vid, pcp: 0, port: 0});
    end
    drain();
    check_slots();

    // Stash: keys sharing both buckets spill over, then the table refuses
    $display("tb_classifier: stash");
    reset_dut();
    begin
      entry_t first;
      int unsigned target[2];
      int unsigned found;
      first = random_entry();
      target[0] = hash0(first.mac, first.vid);
      target[1] = hash1(first.mac, first.vid);
      keys.delete();
      keys.push_back(first);
      found = 1;
      while (found < 2 * Ways + StashSize + 2) begin
        entry_t other;
        other = random_entry();
        other.vid = first.vid;
        if (hash0(
                other.mac, other.vid
            ) == target[0] && hash1(
                other.mac, other.vid
            ) == target[1]) begin
          keys.push_back(other);
          found++;
        end
      end
      foreach (keys[index]) begin
        keys[index].stream = 8'(index);
        add(keys[index], err);
        check(err == (index >= 2 * Ways + StashSize), $sformatf(
              "key %0d of one bucket pair err %0d", index, err));
      end
      check_slots();
      foreach (keys[index])
      probes.push_back('{mac: keys[index].mac, vid: keys[index].vid, pcp: 0, port: 0});
      drain();
      // A freed stash entry takes the next add
      void'(model_delete(keys[2*Ways+1].mac, keys[2*Ways+1].vid));
      command(TblDelete, '0, entry_data(keys[2*Ways+1]), rsp);
      check(!rsp.err, "delete from the stash");
      add(keys[2*Ways+StashSize], err);
      check(!err, "add into the freed stash entry");
      check_slots();
    end

    // Masked rules: the lowest matching rule wins, a hash hit beats them all
    $display("tb_classifier: masked rules");
    for (int index = 0; index < Rules; index++) begin
      rule_t rule;
      rule.valid = (index != 3);
      rule.mac = {$urandom, $urandom};
      rule.vid = 12'($urandom);
      rule.pcp = 3'($urandom);
      rule.port = 5'($urandom_range(CFG.num_ports));
      rule.mac_mask = (index < 8) ? 48'hffff_ff00_0000 : 48'h0000_0000_00ff;
      rule.vid_mask = (index % 3 == 0) ? 12'hfff : 12'h000;
      rule.pcp_mask = (index % 4 == 1) ? 3'b111 : 3'b000;
      rule.port_match = (index % 5 == 2);
      rule.stream = 8'(Streams - 1 - index);
      rule.class_id = 3'(index);
      rule.class_valid = (index % 2 == 0);
      if (index >= 1 && index < 8) begin
        rule.mac = rules[0].mac ^ 48'(index);
      end
      rules[index] = rule;
      command(TblWrite, 16'h8000 + 16'(index), rule_data(rule), rsp);
      check(!rsp.err, "rule write");
    end
    for (int index = 0; index < Rules; index++) begin
      command(TblRead, 16'h8000 + 16'(index), '0, rsp);
      check(!rsp.err && rsp.data == rule_data(rules[index]), $sformatf("rule %0d read back", index
            ));
    end
    for (int count = 0; count < 3000; count++) begin
      probe_t probe;
      rule_t  rule;
      rule = rules[$urandom_range(Rules-1)];
      probe.mac = (rule.mac & rule.mac_mask) | ({$urandom, $urandom} & ~rule.mac_mask);
      probe.vid = ($urandom_range(3) != 0) ? rule.vid : 12'($urandom);
      probe.pcp = ($urandom_range(3) != 0) ? rule.pcp : 3'($urandom);
      probe.port = ($urandom_range(3) != 0) ? rule.port : 5'($urandom_range(CFG.num_ports));
      if (count % 10 == 0) begin
        probe.mac = keys[count%(2*Ways)].mac;
        probe.vid = keys[count%(2*Ways)].vid;
      end
      probes.push_back(probe);
      if (probes.size() > 8) drain();
    end
    drain();

    // Refused commands
    // Adds, deletes and reads whose read and compute meet lookups in odd slots
    $display("tb_classifier: commands against lookups in every slot");
    begin
      entry_t fresh[$];
      int unsigned odd_before;
      reset_dut();
      keys.delete();
      for (int index = 0; index < Streams / 2; index++) begin
        entry_t entry;
        entry = random_entry();
        keys.push_back(entry);
        add(entry, err);
      end
      odd_before = odd_lookups;
      any_slot = 1;
      fork
        begin
          // Lookups of the stored keys in short bursts at any phase, with gaps for commands
          for (int pass = 0; pass < 24; pass++) begin
            foreach (keys[index]) begin
              probes.push_back('{mac: keys[index].mac, vid: keys[index].vid, pcp: 0, port: 0});
              if ($urandom_range(3) == 0) begin
                while (probes.size() > 0) @(negedge clk);
                repeat ($urandom_range(1, 4)) @(negedge clk);
              end
            end
          end
        end
        begin
          for (int index = 0; index < Streams / 4; index++) begin
            entry_t entry;
            entry = random_entry();
            fresh.push_back(entry);
            add(entry, err);
          end
          for (int index = 0; index < Streams / 8; index++) begin
            bit want;
            want = model_delete(fresh[index].mac, fresh[index].vid);
            command(TblDelete, '0, entry_data(fresh[index]), rsp);
            check(rsp.err == want, "delete between lookups");
          end
        end
      join
      drain();
      check(odd_lookups > odd_before, "lookups were taken in odd slots");
      foreach (fresh[index]) begin
        probes.push_back('{mac: fresh[index].mac, vid: fresh[index].vid, pcp: 0, port: 0});
      end
      drain();
      check_slots();
      any_slot = 0;
      $display("tb_classifier: %0d lookups in odd slots", odd_lookups - odd_before);
    end

    $display("tb_classifier: refused commands");
    command(TblRead, 16'h8000 + 16'(Rules), '0, rsp);
    check(rsp.err, "rule index past the end");
    command(TblRead, 16'h4000 + 16'(StashSize), '0, rsp);
    check(rsp.err, "stash index past the end");
    command(TblRead, 16'(BankRows * 4), '0, rsp);
    check(rsp.err, "bucket index past the end");
    command(TblFlush, '0, '0, rsp);
    check(rsp.err, "flush is not a stream table operation");
    command(TblWrite, 16'h0000, '0, rsp);
    check(rsp.err, "hash slots are not written directly");

    $display("tb_classifier: %0d lookups checked", lookups_checked);
    $display("tb_classifier: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_classifier: failed");
    $finish;
  end

endmodule
