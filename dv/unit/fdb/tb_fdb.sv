// Forwarding database unit test

module tb_fdb;
  import gft_pkg::*;

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int unsigned Ways = CFG.fdb_ways;
  localparam int unsigned Buckets = CFG.fdb_entries / CFG.fdb_ways;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned Window = 120;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (800000) @(posedge clk);
    $fatal(1, "tb_fdb: watchdog expired");
  end

  // Count an unknown result as a failure
  task automatic check(input logic ok, input string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $error("tb_fdb: %s", what);
    end
  endtask

  // Device under test
  gft_now_t now;
  gft_sw_cfg_t sw_cfg;
  logic lookup_slot;
  logic lookup_valid;
  logic [47:0] lookup_mac;
  logic [VidW-1:0] lookup_vid;
  logic lookup_hit;
  logic [MaskW-1:0] lookup_mask;
  logic learn_valid;
  logic [47:0] learn_mac;
  logic [VidW-1:0] learn_vid;
  logic [PortW-1:0] learn_port;
  logic learn_drop;
  logic tbl_req_valid;
  logic tbl_req_ready;
  gft_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  gft_tbl_rsp_t tbl_rsp;
  logic init_done;

  gft_fdb #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .sw_cfg       (sw_cfg),
      .lookup_slot  (lookup_slot),
      .lookup_valid (lookup_valid),
      .lookup_mac   (lookup_mac),
      .lookup_vid   (lookup_vid),
      .lookup_hit   (lookup_hit),
      .lookup_mask  (lookup_mask),
      .learn_valid  (learn_valid),
      .learn_mac    (learn_mac),
      .learn_vid    (learn_vid),
      .learn_port   (learn_port),
      .learn_drop   (learn_drop),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp),
      .init_done    (init_done)
  );

  // Reference hash: zlib CRC-32 of the eight key bytes
  function automatic logic [63:0] key_bytes(logic [47:0] mac, logic [11:0] vid);
    return {mac, 4'h0, vid};
  endfunction

  function automatic int unsigned bucket_of(logic [47:0] mac, logic [11:0] vid);
    logic [63:0] key;
    logic [31:0] crc;
    key = key_bytes(mac, vid);
    crc = 32'hffff_ffff;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      crc = crc ^ 32'(key[63-8*byte_index-:8]);
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    crc = ~crc;
    return crc % Buckets;
  endfunction

  // Reference table
  typedef struct {
    bit valid;
    bit age;
    bit is_static;
    bit [MaskW-1:0] mask;
    bit [11:0] vid;
    bit [47:0] mac;
  } entry_t;

  entry_t table_model[Buckets][Ways];
  int unsigned model_drops = 0;
  int unsigned seen_drops = 0;

  typedef struct {
    longint unsigned time_stamp;
    bit hit;
    bit [MaskW-1:0] mask;
  } seen_t;

  seen_t history[bit [59:0]][$];

  function automatic int find_way(int unsigned bucket, logic [47:0] mac, logic [11:0] vid);
    for (int way = 0; way < Ways; way++) begin
      if (table_model[bucket][way].valid && table_model[bucket][way].mac == mac &&
          table_model[bucket][way].vid == vid)
        return way;
    end
    return -1;
  endfunction

  function automatic int free_way(int unsigned bucket);
    for (int way = 0; way < Ways; way++) begin
      if (!table_model[bucket][way].valid) return way;
    end
    return -1;
  endfunction

  function automatic void record(logic [47:0] mac, logic [11:0] vid);
    int unsigned bucket;
    int way;
    seen_t item;
    bucket = bucket_of(mac, vid);
    way = find_way(bucket, mac, vid);
    item.time_stamp = cycle;
    item.hit = (way >= 0);
    item.mask = (way >= 0) ? table_model[bucket][way].mask : '0;
    history[{vid, mac}].push_back(item);
  endfunction

  function automatic void model_learn(logic [47:0] mac, logic [11:0] vid, int unsigned port);
    int unsigned bucket;
    int way;
    entry_t fresh;
    bucket = bucket_of(mac, vid);
    way = find_way(bucket, mac, vid);
    fresh = '{valid: 1, age: 1, is_static: 0, mask: MaskW'(1) << port, vid: vid, mac: mac};
    if (way >= 0) begin
      if (!table_model[bucket][way].is_static) table_model[bucket][way] = fresh;
    end else begin
      way = free_way(bucket);
      if (way >= 0) table_model[bucket][way] = fresh;
      else model_drops++;
    end
    record(mac, vid);
  endfunction

  function automatic bit model_add(logic [47:0] mac, logic [11:0] vid, logic [MaskW-1:0] mask,
                                   bit is_static);
    int unsigned bucket;
    int way;
    bucket = bucket_of(mac, vid);
    way = find_way(bucket, mac, vid);
    if (way < 0) way = free_way(bucket);
    if (way < 0) return 1'b1;
    table_model[bucket][way] = '{
        valid: 1,
        age: 1,
        is_static: is_static,
        mask: mask,
        vid: vid,
        mac: mac
    };
    record(mac, vid);
    return 1'b0;
  endfunction

  function automatic bit model_delete(logic [47:0] mac, logic [11:0] vid);
    int unsigned bucket;
    int way;
    bucket = bucket_of(mac, vid);
    way = find_way(bucket, mac, vid);
    if (way < 0) return 1'b1;
    table_model[bucket][way] = '{default: 0};
    record(mac, vid);
    return 1'b0;
  endfunction

  function automatic void model_age(int unsigned bucket);
    for (int way = 0; way < Ways; way++) begin
      if (table_model[bucket][way].valid && !table_model[bucket][way].is_static) begin
        if (table_model[bucket][way].age) begin
          table_model[bucket][way].age = 0;
        end else begin
          table_model[bucket][way] = '{default: 0};
        end
      end
    end
  endfunction

  function automatic void model_flush(bit flush_all);
    for (int bucket = 0; bucket < Buckets; bucket++) begin
      for (int way = 0; way < Ways; way++) begin
        if (table_model[bucket][way].valid && (flush_all || !table_model[bucket][way].is_static))
          table_model[bucket][way] = '{default: 0};
      end
    end
  endfunction

  // Key pools
  typedef struct {
    logic [47:0] mac;
    logic [11:0] vid;
  } key_t;

  key_t pool[$];
  key_t cpu_pool[$];

  function automatic key_t random_key();
    key_t key;
    key.mac = {$urandom, $urandom} & 48'hfeff_ffff_ffff;
    key.vid = 12'($urandom_range(1, 4094));
    return key;
  endfunction

  // A key whose bucket no pooled key uses
  function automatic key_t fresh_key();
    key_t key;
    bit   clash;
    do begin
      key   = random_key();
      clash = 0;
      foreach (pool[index]) begin
        if (bucket_of(pool[index].mac, pool[index].vid) == bucket_of(key.mac, key.vid)) clash = 1;
      end
      foreach (cpu_pool[index]) begin
        if (bucket_of(cpu_pool[index].mac, cpu_pool[index].vid) == bucket_of(key.mac, key.vid))
          clash = 1;
      end
    end while (clash);
    return key;
  endfunction

  // Keys that all fall in one bucket
  function automatic void colliding(int unsigned count, ref key_t keys[$]);
    key_t first;
    int unsigned target;
    first  = random_key();
    target = bucket_of(first.mac, first.vid);
    keys.push_back(first);
    while (count > 1) begin
      key_t other;
      other = random_key();
      other.vid = first.vid;
      if (bucket_of(other.mac, other.vid) == target) begin
        keys.push_back(other);
        count--;
      end
    end
  endfunction

  // Traffic driver: lookups in even slots, learns from a queue
  typedef struct {
    key_t key;
    int unsigned port;
  } learn_item_t;

  learn_item_t learn_queue[$];
  int unsigned learn_gap = 4;
  int unsigned since_learn = 100;
  bit lookups_on = 0;
  bit lookup_fixed = 0;
  key_t fixed_key;

  typedef struct {
    longint unsigned time_stamp;
    key_t key;
  } pending_t;

  pending_t pending[$];
  bit fixed_seen_new = 0;
  bit [MaskW-1:0] fixed_new_mask;
  bit fixed_new_hit;
  int unsigned fixed_flips = 0;
  int unsigned lookups_checked = 0;

  // Accept a result that the table held at some time within the window
  function automatic bit result_allowed(key_t key, longint unsigned issued, bit hit,
                                        logic [MaskW-1:0] mask);
    seen_t values[$];
    bit have_base;
    seen_t base;
    have_base = 0;
    if (history.exists({key.vid, key.mac})) values = history[{key.vid, key.mac}];
    foreach (values[index]) begin
      if (values[index].time_stamp + Window < issued) begin
        base = values[index];
        have_base = 1;
      end else if (values[index].time_stamp <= issued) begin
        if (values[index].hit == hit && (!hit || values[index].mask == mask)) return 1;
      end
    end
    if (!have_base) return !hit;
    return base.hit == hit && (!hit || base.mask == mask);
  endfunction

  always @(negedge clk) begin
    if (learn_drop) seen_drops++;

    // Results come three rising edges after the request
    while (pending.size() > 0 && pending[0].time_stamp + 3 == cycle) begin
      pending_t item;
      item = pending.pop_front();
      lookups_checked++;
      check(result_allowed(item.key, item.time_stamp, lookup_hit, lookup_mask), $sformatf(
            "lookup %012h vid %0d at %0d gave hit %0d mask %05h",
            item.key.mac,
            item.key.vid,
            item.time_stamp,
            lookup_hit,
            lookup_mask
            ));
      if (lookup_fixed) begin
        if (lookup_hit == fixed_new_hit && (!lookup_hit || lookup_mask == fixed_new_mask)) begin
          fixed_seen_new = 1;
        end else if (fixed_seen_new) begin
          fixed_flips++;
        end
      end
    end

    lookup_slot  <= !lookup_slot;
    lookup_valid <= 1'b0;
    learn_valid  <= 1'b0;
    if (!lookup_slot && lookups_on && init_done) begin
      key_t key;
      if (lookup_fixed) key = fixed_key;
      else if ($urandom_range(3) == 0) key = random_key();
      else key = pool[$urandom_range(pool.size()-1)];
      lookup_valid <= 1'b1;
      lookup_mac   <= key.mac;
      lookup_vid   <= key.vid;
      pending.push_back('{time_stamp: cycle, key: key});
    end

    since_learn++;
    if (learn_queue.size() > 0 && since_learn >= learn_gap && init_done) begin
      learn_item_t item;
      item = learn_queue.pop_front();
      learn_valid <= 1'b1;
      learn_mac   <= item.key.mac;
      learn_vid   <= item.key.vid;
      learn_port  <= PortW'(item.port);
      since_learn = 0;
      model_learn(item.key.mac, item.key.vid, item.port);
    end
  end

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

  // A command that must be answered within a bound
  task automatic command_bounded(input gft_tbl_op_e op, input logic [15:0] index,
                                 input logic [TblDataW-1:0] data, input int unsigned limit,
                                 output gft_tbl_rsp_t rsp);
    int unsigned waited;
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '{op: op, index: index, data: data};
    waited = 0;
    while (!tbl_req_ready && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(tbl_rsp_valid, $sformatf("command %s answered within %0d cycles", op.name(), limit));
    rsp = tbl_rsp;
  endtask

  function automatic logic [TblDataW-1:0] entry_data(logic [47:0] mac, logic [11:0] vid,
                                                     logic [MaskW-1:0] mask, bit is_static);
    logic [TblDataW-1:0] data;
    data = '0;
    data[47:0] = mac;
    data[59:48] = vid;
    data[76:60] = mask;
    data[77] = is_static;
    return data;
  endfunction

  task automatic cpu_add(key_t key, logic [MaskW-1:0] mask, bit is_static);
    gft_tbl_rsp_t rsp;
    bit err;
    err = model_add(key.mac, key.vid, mask, is_static);
    command(TblAdd, '0, entry_data(key.mac, key.vid, mask, is_static), rsp);
    check(rsp.err == err, $sformatf("add %012h err %0d expected %0d", key.mac, rsp.err, err));
  endtask

  task automatic cpu_delete(key_t key);
    gft_tbl_rsp_t rsp;
    bit err;
    err = model_delete(key.mac, key.vid);
    command(TblDelete, '0, entry_data(key.mac, key.vid, '0, 0), rsp);
    check(rsp.err == err, $sformatf("delete %012h err %0d expected %0d", key.mac, rsp.err, err));
  endtask

  // Compare a whole bucket with the model through the read command
  task automatic check_bucket(int unsigned bucket);
    for (int way = 0; way < Ways; way++) begin
      gft_tbl_rsp_t rsp;
      entry_t want;
      logic [TblDataW-1:0] expect_data;
      command(TblRead, 16'(bucket * Ways + way), '0, rsp);
      want = table_model[bucket][way];
      expect_data = '0;
      if (want.valid) begin
        expect_data = entry_data(want.mac, want.vid, want.mask, want.is_static);
        expect_data[78] = 1'b1;
        expect_data[79] = want.age;
      end
      check(!rsp.err && rsp.data == expect_data, $sformatf(
            "bucket %0d way %0d read %h expected %h", bucket, way, rsp.data[79:0], expect_data[79:0]
            ));
    end
  endtask

  task automatic wait_quiet();
    while (learn_queue.size() > 0) @(negedge clk);
    repeat (Window) @(negedge clk);
  endtask

  task automatic check_keys(ref key_t keys[$]);
    int unsigned done[int unsigned];
    foreach (keys[index]) begin
      int unsigned bucket;
      bucket = bucket_of(keys[index].mac, keys[index].vid);
      if (!done.exists(bucket)) begin
        done[bucket] = 1;
        check_bucket(bucket);
      end
    end
  endtask

  initial begin
    key_t group[$];
    key_t extra[$];
    gft_tbl_rsp_t rsp;
    int unsigned drops_before;

    now = '0;
    sw_cfg = '0;
    sw_cfg.learn_en = 1'b1;
    lookup_slot = 1'b0;
    lookup_valid = 1'b0;
    lookup_mac = '0;
    lookup_vid = '0;
    learn_valid = 1'b0;
    learn_mac = '0;
    learn_vid = '0;
    learn_port = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    for (int bucket = 0; bucket < Buckets; bucket++) begin
      for (int way = 0; way < Ways; way++) table_model[bucket][way] = '{default: 0};
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check(!tbl_req_ready, "commands refused while the table clears");
    wait (init_done);
    $display("tb_fdb: table cleared after %0d cycles", cycle);

    // Collisions: six keys of one bucket, learned one at a time
    $display("tb_fdb: hash collisions and a full bucket");
    colliding(6, group);
    foreach (group[index]) learn_queue.push_back('{key: group[index], port: index % Ports});
    learn_gap = 20;
    wait_quiet();
    check(model_drops == 2, "two learns find the bucket full");
    check(seen_drops == model_drops, $sformatf(
          "learn drops %0d expected %0d", seen_drops, model_drops));
    check_keys(group);
    cpu_add(group[5], 17'h00003, 1);
    cpu_delete(group[5]);
    cpu_add(group[1], 17'h00006, 0);
    check_keys(group);

    // Back-to-back learns of one bucket exercise the write bypass
    $display("tb_fdb: back-to-back learns of one bucket");
    extra.delete();
    colliding(5, extra);
    learn_gap = 2;
    learn_queue.push_back('{key: extra[0], port: 1});
    learn_queue.push_back('{key: extra[0], port: 1});
    learn_queue.push_back('{key: extra[1], port: 2});
    learn_queue.push_back('{key: extra[0], port: 0});
    learn_queue.push_back('{key: extra[2], port: 0});
    learn_queue.push_back('{key: extra[3], port: 1});
    learn_queue.push_back('{key: extra[4], port: 2});
    learn_queue.push_back('{key: extra[1], port: 1});
    wait_quiet();
    check(seen_drops == model_drops, $sformatf(
          "learn drops %0d expected %0d", seen_drops, model_drops));
    check_keys(extra);
    foreach (extra[index]) pool.push_back(extra[index]);
    foreach (group[index]) pool.push_back(group[index]);

    // Learning against lookups of one key in every slot
    $display("tb_fdb: learning against lookups of one key");
    extra.delete();
    for (int round = 0; round < 6; round++) begin
      key_t key;
      int unsigned port;
      if (round < 3) begin
        key = fresh_key();
        extra.push_back(key);
      end else begin
        key = extra[round-3];
      end
      port = round % Ports;
      fixed_key = key;
      fixed_new_hit = 1'b1;
      fixed_new_mask = MaskW'(1) << port;
      fixed_seen_new = 0;
      lookup_fixed = 1;
      lookups_on = 1;
      repeat ($urandom_range(1, 6)) @(negedge clk);
      learn_queue.push_back('{key: key, port: port});
      wait_quiet();
      check(fixed_seen_new, $sformatf("round %0d never saw the learned entry", round));
      lookups_on   = 0;
      lookup_fixed = 0;
      repeat (8) @(negedge clk);
    end
    foreach (extra[index]) pool.push_back(extra[index]);
    check(fixed_flips == 0, $sformatf("%0d lookups went back to the old entry", fixed_flips));

    // Random learning and lookups over colliding groups
    $display("tb_fdb: random learning and lookups");
    for (int index = 0; index < 8; index++) begin
      group.delete();
      colliding(6, group);
      foreach (group[member]) pool.push_back(group[member]);
    end
    for (int index = 0; index < 24; index++) pool.push_back(random_key());
    lookups_on = 1;
    learn_gap  = 4;
    for (int count = 0; count < 1500; count++) begin
      learn_queue.push_back('{key: pool[$urandom_range(pool.size()-1)],
                            port: $urandom_range(Ports - 1)});
      if (learn_queue.size() > 4) @(negedge clk);
      while (learn_queue.size() > 4) @(negedge clk);
    end
    wait_quiet();
    lookups_on = 0;
    check(seen_drops == model_drops, $sformatf(
          "learn drops %0d expected %0d", seen_drops, model_drops));
    check_keys(pool);

    // A full learn queue drops the request and counts it
    $display("tb_fdb: learn queue overflow");
    extra.delete();
    for (int index = 0; index < 60; index++) extra.push_back(fresh_key());
    drops_before = seen_drops;
    begin
      int unsigned model_before;
      model_before = model_drops;
      learn_gap = 2;
      foreach (extra[index]) learn_queue.push_back('{key: extra[index], port: 1});
      while (learn_queue.size() > 0) @(negedge clk);
      repeat (Window) @(negedge clk);
      // Entries that made it in, against drops counted
      begin
        int unsigned present;
        int unsigned bucket_full;
        present = 0;
        foreach (extra[index]) begin
          lookup_probe(extra[index], present);
        end
        bucket_full = model_drops - model_before;
        check(present + (seen_drops - drops_before) == extra.size(), $sformatf(
              "overflow: %0d present and %0d drops for %0d learns",
              present,
              seen_drops - drops_before,
              extra.size()
              ));
        check(seen_drops - drops_before > bucket_full, "overflow produced queue drops");
      end
    end
    // Bring the model back in line with what was kept
    foreach (extra[index]) begin
      void'(model_delete(extra[index].mac, extra[index].vid));
      command(TblDelete, '0, entry_data(extra[index].mac, extra[index].vid, '0, 0), rsp);
    end
    model_drops = seen_drops;
    learn_gap   = 8;

    // Commands meeting traffic on other buckets
    $display("tb_fdb: commands meeting traffic");
    for (int index = 0; index < 40; index++) cpu_pool.push_back(fresh_key());
    lookups_on = 1;
    fork
      begin
        for (int count = 0; count < 600; count++) begin
          key_t key;
          key = pool[$urandom_range(pool.size()-1)];
          learn_queue.push_back('{key: key, port: $urandom_range(Ports - 1)});
          while (learn_queue.size() > 3) @(negedge clk);
        end
      end
      begin
        for (int count = 0; count < 150; count++) begin
          key_t key;
          key = cpu_pool[$urandom_range(cpu_pool.size()-1)];
          case ($urandom_range(
              3
          ))
            0, 1:
            cpu_add(key, MaskW'($urandom) & MaskW'((1 << (Ports + 1)) - 1), $urandom_range(1));
            2: cpu_delete(key);
            default: begin
              int unsigned bucket;
              bucket = bucket_of(key.mac, key.vid);
              check_bucket(bucket);
            end
          endcase
        end
      end
    join
    wait_quiet();
    lookups_on = 0;
    check(seen_drops == model_drops, $sformatf(
          "learn drops %0d expected %0d", seen_drops, model_drops));
    check_keys(cpu_pool);
    check_keys(pool);

    // A static add and a learn of one key, in either order, leave the static entry
    $display("tb_fdb: static add racing a learn");
    for (int round = 0; round < 8; round++) begin
      key_t key;
      int unsigned bucket;
      int way;
      key = fresh_key();
      learn_queue.push_back('{key: key, port: 2});
      repeat (round) @(negedge clk);
      command(TblAdd, '0, entry_data(key.mac, key.vid, 17'h00005, 1), rsp);
      check(!rsp.err, "static add accepted");
      wait_quiet();
      bucket = bucket_of(key.mac, key.vid);
      void'(model_add(key.mac, key.vid, 17'h00005, 1));
      way = find_way(bucket, key.mac, key.vid);
      check(way >= 0, "static entry present");
      check_bucket(bucket);
    end

    // Aging: two sweeps of the whole table
    $display("tb_fdb: aging");
    sw_cfg.age_period = 16'd2;
    for (int sweep = 0; sweep < 2; sweep++) begin
      if (sweep == 1) begin
        // Refresh a few keys between the sweeps
        for (int index = 0; index < 8; index++) begin
          key_t key;
          key = pool[index];
          learn_queue.push_back('{key: key, port: 3 % Ports});
        end
        wait_quiet();
      end
      // Two ticks 18 cycles apart keep each visit beyond the 32-cycle floor
      for (int bucket = 0; bucket < Buckets; bucket++) begin
        repeat (2) begin
          @(negedge clk);
          now.tick_pulse = 1'b1;
          @(negedge clk);
          now.tick_pulse = 1'b0;
          repeat (16) @(negedge clk);
        end
        model_age(bucket);
      end
      repeat (20) @(negedge clk);
      check_keys(pool);
      check_keys(cpu_pool);
    end
    sw_cfg.age_period = '0;

    // The fastest setting is held to one visit per 32 cycles, so a sweep of
    // the whole table takes 32 cycles a bucket whatever the ticks
    $display("tb_fdb: aging at the fastest setting");
    begin
      longint unsigned start;
      key_t fresh[$];
      int unsigned removed;
      int unsigned kept;
      for (int index = 0; index < 24; index++) begin
        key_t key;
        key = fresh_key();
        fresh.push_back(key);
        learn_queue.push_back('{key: key, port: index % Ports});
      end
      wait_quiet();
      check_keys(fresh);
      sw_cfg.age_period = 16'd1;
      now.tick_pulse = 1'b1;
      start = cycle;

      // Just short of one sweep every entry has been visited at most once
      while (cycle < start + Buckets * 32 - 40) @(negedge clk);
      kept = 0;
      foreach (fresh[index]) begin
        int unsigned bucket;
        bucket = bucket_of(fresh[index].mac, fresh[index].vid);
        for (int way = 0; way < Ways; way++) begin
          if (table_model[bucket][way].valid && table_model[bucket][way].mac == fresh[index].mac
              && table_model[bucket][way].vid == fresh[index].vid) begin
            command_bounded(TblRead, 16'(bucket * Ways + way), '0, 64, rsp);
            check(!rsp.err && rsp.data[78], $sformatf(
                  "entry in bucket %0d way %0d kept for one sweep", bucket, way));
            kept++;
          end
        end
      end

      // Two sweeps and the service time after the start every one is gone
      while (cycle < start + 2 * Buckets * 32 + 64) @(negedge clk);
      now.tick_pulse = 1'b0;
      sw_cfg.age_period = '0;
      repeat (20) @(negedge clk);
      for (int bucket = 0; bucket < Buckets; bucket++) begin
        model_age(bucket);
        model_age(bucket);
      end
      removed = 0;
      foreach (fresh[index]) begin
        int unsigned bucket;
        bucket = bucket_of(fresh[index].mac, fresh[index].vid);
        check_bucket(bucket);
        if (find_way(bucket, fresh[index].mac, fresh[index].vid) < 0) removed++;
      end
      $display("tb_fdb: %0d learned entries kept for one sweep, %0d gone after two", kept,
               removed);
      check(removed == fresh.size(), "every learned entry gone after two sweeps");
      check(kept != 0, "learned entries seen before the first sweep ends");
    end

    // Flush: dynamic entries, then everything
    $display("tb_fdb: flush");
    for (int index = 0; index < 16; index++) begin
      learn_queue.push_back('{key: pool[index], port: 1});
    end
    wait_quiet();
    command(TblFlush, '0, '0, rsp);
    check(!rsp.err, "flush of dynamic entries");
    model_flush(0);
    check_keys(pool);
    check_keys(cpu_pool);
    command(TblFlush, '0, 1, rsp);
    model_flush(1);
    check_keys(cpu_pool);

    // Commands while aging wants every slot: a tick every cycle and a bucket every tick
    $display("tb_fdb: commands under the fastest aging");
    sw_cfg.age_period = 16'd1;
    now.tick_pulse = 1'b1;
    for (int index = 0; index < 6; index++) begin
      key_t key;
      bit err;
      longint unsigned start;
      key   = fresh_key();
      err   = model_add(key.mac, key.vid, 17'h00003, 1);
      start = cycle;
      command_bounded(TblAdd, '0, entry_data(key.mac, key.vid, 17'h00003, 1), 64, rsp);
      check(rsp.err == err, $sformatf("add under aging err %0d expected %0d", rsp.err, err));
      $display("tb_fdb: add under aging answered after %0d cycles", cycle - start);
      cpu_pool.push_back(key);
    end
    for (int index = 0; index < 4; index++) begin
      int unsigned bucket;
      bucket =
          bucket_of(cpu_pool[cpu_pool.size()-1-index].mac, cpu_pool[cpu_pool.size()-1-index].vid);
      for (int way = 0; way < Ways; way++) begin
        command_bounded(TblRead, 16'(bucket * Ways + way), '0, 64, rsp);
        check(!rsp.err && rsp.data[78] == table_model[bucket][way].valid, $sformatf(
              "read under aging of bucket %0d way %0d", bucket, way));
      end
    end
    now.tick_pulse = 1'b0;
    sw_cfg.age_period = '0;
    repeat (20) @(negedge clk);
    check_keys(cpu_pool);

    // Refused commands
    $display("tb_fdb: refused commands");
    command(TblWrite, '0, '0, rsp);
    check(rsp.err, "write is not an FDB operation");
    command(TblRead, 16'(Buckets * Ways), '0, rsp);
    check(rsp.err, "read past the table");

    check(lookups_checked > 1000, $sformatf("only %0d lookups checked", lookups_checked));
    $display("tb_fdb: %0d lookups checked", lookups_checked);
    $display("tb_fdb: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_fdb: failed");
    $finish;
  end

  // Read one key back to see whether it is present
  task automatic lookup_probe(key_t key, ref int unsigned present);
    int unsigned bucket;
    bucket = bucket_of(key.mac, key.vid);
    for (int way = 0; way < Ways; way++) begin
      gft_tbl_rsp_t rsp;
      command(TblRead, 16'(bucket * Ways + way), '0, rsp);
      if (rsp.data[78] && rsp.data[47:0] == key.mac && rsp.data[59:48] == key.vid) begin
        present++;
        check(rsp.data[76:60] == 17'h2, "learned entry has its port");
      end
    end
  endtask

endmodule
