// Driver calls and table helpers

// Check the mirrored register offsets against the C header
task automatic check_header_mirror();
  int unsigned mirror[] = '{
      GFT_ID, GFT_SCRATCH, GFT_SW_TICK, GFT_SW_FWD, GFT_SW_CELLS, GFT_SW_QUEUE,
      GFT_SW_FREE_CELLS, GFT_TB_INCR_FRAC, GFT_TB_INCR_NS, GFT_TB_STEP_LO, GFT_TB_STEP_HI, GFT_TB_CTRL,
      GFT_TB_STATUS, GFT_TB_TIME_NS, GFT_TB_TIME_SEC_LO, GFT_IRQ_STATUS, GFT_IRQ_ENABLE, GFT_IRQ_SWAP,
      GFT_TBL_CMD, GFT_TBL_STATUS, GFT_TBL_DATA(0), GFT_GCL_SEL, GFT_GCL_INDEX, GFT_GCL_GATES,
      GFT_GCL_INTERVAL, GFT_GCL_WRITE, GFT_GATE_BASE(0), GFT_GCL_LEN, GFT_GCL_BASE_SEC_LO, GFT_GCL_BASE_SEC_HI,
      GFT_GCL_BASE_NS, GFT_GCL_CYCLE, GFT_GCL_EXT, GFT_GCL_COMMIT, GFT_GCL_STATUS, GFT_GCL_SWAP_SEC_LO,
      GFT_GCL_SWAP_SEC_HI, GFT_GCL_SWAP_NS, GFT_GCL_GATE_STATE, GFT_PORT_BASE(0), GFT_PORT_CTRL, GFT_PORT_STATUS,
      GFT_PORT_VLAN, GFT_PORT_PCP_MAP, GFT_PORT_LATENCY, GFT_PORT_PREEMPT, GFT_PORT_CELL_LIMIT, GFT_PORT_CELLS_USED,
      GFT_TS_RX_POP, GFT_TS_TX_POP, GFT_COUNTER_LO(0), GFT_VERSION, GFT_BUILD0, GFT_TB_SLEW,
      GFT_TB_LOAD_NS, GFT_IRQ_DROP, GFT_SW_RESIDENCE, GFT_TB_TIME_SEC_HI, GFT_TS_RX_NS, GFT_TS_TX_NS,
      GFT_SW_SPARE_CELLS
  };
  int bad;
  bad = 0;
  for (int i = 0; i < mirror.size(); i++) if (m_hdr_const(i) != int'(mirror[i])) bad++;
  check(bad == 0 && m_hdr_const(mirror.size()) == -1, "register offsets agree with the C header");
endtask

// Unique id for every built frame
int uid = 1;

function automatic longint mac(input int unsigned hi, input int unsigned lo);
  return (longint'(hi & 16'hffff) << 32) | longint'(lo);
endfunction

function automatic int frame(input longint dmac, input longint smac, input int vlan = -1, input int rtag = -1,
                             input int len = 64, input int etype = 16'h88b5);
  int id;
  id = m_frame_build(dmac, smac, vlan, rtag, etype, len, uid);
  uid++;
  return id;
endfunction

function automatic int vtag(input int pcp, input int vid, input int dei = 0);
  return (pcp << 13) | (dei << 12) | vid;
endfunction

// ------------------------------------------------------------------
// Table commands

// The model checks the ERR bit of the status read after each command
function automatic void tbl_cmd(input int table_sel, input int op, input int index, input int unsigned d0 = 0,
                                input int unsigned d1 = 0, input int unsigned d2 = 0, input int unsigned d3 = 0,
                                input int unsigned d4 = 0, input int unsigned d5 = 0);
  poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
  wr(GFT_TBL_DATA(0), d0);
  wr(GFT_TBL_DATA(1), d1);
  wr(GFT_TBL_DATA(2), d2);
  wr(GFT_TBL_DATA(3), d3);
  wr(GFT_TBL_DATA(4), d4);
  wr(GFT_TBL_DATA(5), d5);
  wr(GFT_TBL_CMD, GFT_TBL_CMD_VALUE(table_sel, op, index));
  poll_clear(GFT_TBL_STATUS, GFT_TBL_STATUS_BUSY);
  rdc(GFT_TBL_STATUS);
endfunction

function automatic void vlan_write(input int vid, input int unsigned member, input int unsigned untagged);
  tbl_cmd(GFT_TBL_VLAN, GFT_OP_WRITE, vid, member | (untagged << 17), untagged >> 15);
endfunction

function automatic void fdb_add(input longint m, input int vid, input int unsigned mask, input bit is_static);
  tbl_cmd(GFT_TBL_FDB, GFT_OP_ADD, 0, int'(m[31:0]), int'(m[47:32]) | (vid << 16) | (mask << 28),
          (mask >> 4) | (int'(is_static) << 13));
endfunction

// ------------------------------------------------------------------
// Driver calls of the requirements

function automatic void gcl_write(input int port, input int idx, input int unsigned gates,
                                  input int unsigned interval_ns, input int op);
  if (idx >= 0) begin
    wr(GFT_GCL_SEL, port);
    wr(GFT_GCL_INDEX, idx);
  end
  wr(GFT_GCL_GATES, gates);
  wr(GFT_GCL_INTERVAL, interval_ns);
  wr(GFT_GCL_WRITE, op);
endfunction

function automatic void gcl_commit(input int port, input int len, input longint base_ns,
                                   input int unsigned cycle_ns, input int unsigned ext_ns);
  int unsigned e;
  longint unsigned sec;
  e = GFT_GATE_BASE(port);
  sec = longint'(base_ns) / 1000000000;
  wr(e + GFT_GCL_LEN, len);
  wr(e + GFT_GCL_BASE_SEC_LO, sec[31:0]);
  wr(e + GFT_GCL_BASE_SEC_HI, sec[47:32]);
  wr(e + GFT_GCL_BASE_NS, base_ns % 1000000000);
  wr(e + GFT_GCL_CYCLE, cycle_ns);
  wr(e + GFT_GCL_EXT, ext_ns);
  wr(e + GFT_GCL_COMMIT, 1);
endfunction

// Wait for SWAPPED, read the swap time and hand it to the model
task automatic gcl_wait_swap(input int port, input int limit = 40000);
  int unsigned e, v, lo, hi, ns;
  bit err;
  e = GFT_GATE_BASE(port);
  for (int i = 0; i < limit; i++) begin
    rd_raw(e + GFT_GCL_STATUS, v, err);
    if (!err && (v & GFT_GCL_STATUS_SWAPPED)) begin
      check((v & GFT_GCL_STATUS_PENDING) == 0 && (v & GFT_GCL_STATUS_ACTIVE) != 0,
            $sformatf("engine %0d status %0h after the swap", port, v));
      rd_raw(e + GFT_GCL_SWAP_SEC_LO, lo, err);
      rd_raw(e + GFT_GCL_SWAP_SEC_HI, hi, err);
      rd_raw(e + GFT_GCL_SWAP_NS, ns, err);
      check(m_gcl_swapped(port, lo, hi, ns) == 0, $sformatf("engine %0d swap time %0d.%09d", port, lo, ns));
      return;
    end
    if (!err) check((v & GFT_GCL_STATUS_PENDING) != 0 || i > 0, $sformatf("engine %0d reads PENDING", port));
  end
  check(1'b0, $sformatf("engine %0d never swapped", port));
endtask

function automatic void stream_add(input int id, input longint dmac, input int vid, input int tc,
                                   input int frer_mode, input int history, input int reset_ticks = 0,
                                   input int unsigned split_mask = 0, input bit keep = 1'b0, input int max_sdu = 0,
                                   input int gate = -1);
  tbl_cmd(GFT_TBL_STREAM, GFT_OP_ADD, 0, int'(dmac[31:0]), int'(dmac[47:32]) | (vid << 16) | ((id & 'hf) << 28),
          (id >> 4) | (tc << 4) | (1 << 7));
  tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, id,
          max_sdu | ((gate >= 0 ? gate : 0) << 11) | (int'(gate >= 0) << 15) | (1 << 16));
  tbl_cmd(GFT_TBL_FRER, GFT_OP_WRITE, id,
          frer_mode | (split_mask << 2) | (history << 19) | ((reset_ticks & 'h3f) << 26),
          (reset_ticks >> 6) | (int'(keep) << 10));
endfunction

// Read the seven FRER counters; the model checks each value
task automatic frer_stats(input int id, output longint counters[7]);
  for (int c = 0; c < 7; c++) begin
    int unsigned lo, hi;
    tbl_cmd(GFT_TBL_FRER, GFT_OP_READ, GFT_FRER_COUNTER(id, c));
    rd(GFT_TBL_DATA(0), lo);
    rd(GFT_TBL_DATA(1), hi);
    counters[c] = {hi, lo};
    $display("tb_top: frer_stats(%0d) counter %0d: %0d, model %0d", id, c, counters[c], m_frer_counter(id, c));
  end
endtask

task automatic psfp_meter(input int id, input int unsigned cir_kbps, input int unsigned cbs, input int max_sdu);
  int unsigned w[6];
  logic [191:0] row;
  tbl_cmd(GFT_TBL_PSFP, GFT_OP_READ, id);
  apb_sync();
  for (int i = 0; i < 6; i++) rd(GFT_TBL_DATA(i), w[i]);
  row = {w[5], w[4], w[3], w[2], w[1], w[0]};
  row[10:0] = max_sdu[10:0];
  row[48:17] = cir_kbps;
  row[72:49] = cbs[23:0];
  row[121] = 1'b1;
  tbl_cmd(GFT_TBL_PSFP, GFT_OP_WRITE, id, row[31:0], row[63:32], row[95:64], row[127:96], row[159:128],
          row[191:160]);
endtask

task automatic ptp_adjust(input int ppb);
  longint incr;
  incr = 64'd53687091200 + longint'($floor(53.6870912 * ppb + 0.5));
  wr(GFT_TB_INCR_FRAC, incr[31:0]);
  wr(GFT_TB_INCR_NS, incr[39:32]);
  apb_sync();
  // the design changes the increment inside the access
  incr_ns   = incr[39:32];
  incr_frac = incr[31:0];
endtask

// Step the time and follow it in the testbench's own time
task automatic ptp_step(input longint delta_ns);
  int unsigned v;
  bit err;
  int waited;
  wr(GFT_IRQ_ENABLE, GFT_IRQ_STEP_DONE);
  wr(GFT_TB_STEP_LO, delta_ns[31:0]);
  wr(GFT_TB_STEP_HI, delta_ns[63:32]);
  wr(GFT_TB_CTRL, GFT_TB_CTRL_STEP);
  apb_sync();
  waited = 0;
  while (irq !== 1'b1 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(irq === 1'b1, "step raises STEP_DONE");
  ptp_ns = longint'(ptp_ns) + delta_ns;
  m_step_applied(cyc, delta_ns);
  rd_raw(GFT_TB_STATUS, v, err);
  check(!err && (v & GFT_TB_STATUS_STEP_BUSY) == 0, "STEP_BUSY clear after the step");
  wr(GFT_IRQ_STATUS, GFT_IRQ_STEP_DONE);
  wr(GFT_IRQ_ENABLE, 0);
endtask

task automatic ts_pop(input int port, input bit tx, output bit valid, output int unsigned seq_msg,
                      output longint stamp_ns);
  int unsigned b, v, lo, hi, ns;
  bit err;
  b = GFT_PORT_BASE(port);
  rd_raw(b + (tx ? GFT_TS_TX_POP : GFT_TS_RX_POP), v, err);
  valid = !err && v[31];
  seq_msg = v;
  stamp_ns = 0;
  if (valid) begin
    rd_raw(b + (tx ? GFT_TS_TX_SEC_LO : GFT_TS_RX_SEC_LO), lo, err);
    rd_raw(b + (tx ? GFT_TS_TX_SEC_HI : GFT_TS_RX_SEC_HI), hi, err);
    rd_raw(b + (tx ? GFT_TS_TX_NS : GFT_TS_RX_NS), ns, err);
    stamp_ns = longint'({hi[15:0], lo}) * 1000000000 + ns;
  end
endtask

function automatic void preempt_cfg(input int port, input int express_tc_mask, input int min_frag);
  int code;
  code = min_frag <= 64 ? 0 : min_frag <= 128 ? 1 : min_frag <= 192 ? 2 : 3;
  wr(GFT_PORT_BASE(port) + GFT_PORT_PREEMPT, express_tc_mask | (1 << 8) | (code << 9));
endfunction

// ------------------------------------------------------------------
// Common set-up

// Wait for the tables to clear, check the build registers and the time
task automatic bring_up();
  int unsigned v;
  bit err;
  // accesses may fail while the bridge leaves reset
  for (int i = 0; i < 64; i++) begin
    rd_raw(GFT_ID, v, err);
    if (!err) break;
  end
  // the tables clear within 5,000 cycles of the release of rst_n
  do rd_raw(GFT_TBL_STATUS, v, err); while ((err || v[0]) && cyc < cyc_rst + 5000 + 200);
  check(!err && !v[0], $sformatf("TBL_STATUS.BUSY clear %0d cycles after rst_n (at most 5,000)", cyc - cyc_rst));
  if (err || v[0]) begin
    $display("tb_top: the tables never cleared, so the test cannot go on");
    finish_run();
  end
  rdc(GFT_ID);
  rdc(GFT_VERSION);
  for (int i = 0; i < 4; i++) rdc(GFT_BUILD0 + 4 * i);
  rdc(GFT_SW_CELLS);
  rdc(GFT_SW_FWD);
  rdc(GFT_PORT_BASE(0) + GFT_PORT_PCP_MAP);
  rdc(GFT_PORT_BASE(0) + GFT_PORT_STATUS);
  apb_sync();
  check_time();
endtask

// The design's time must match the testbench's to within a cycle
task automatic check_time();
  int unsigned v;
  bit err;
  longint t0, t1;
  t0 = longint'(ptp_ns);
  rd_raw(GFT_TB_TIME_NS, v, err);
  t1 = longint'(ptp_ns);
  check(!err && longint'(v) >= (t0 % 1000000000) - 13 && longint'(v) <= (t1 % 1000000000) + 13,
        $sformatf("TB_TIME_NS %0d within the access, %0d to %0d", v, t0, t1));
endtask

// Enable ports 0 to N-1 (and the CPU port) with VLAN 1 untagged everywhere
function automatic void basic_setup(input bit with_cpu = 1'b0);
  int unsigned all;
  all = (1 << NP) - 1;
  vlan_write(1, all | (int'(with_cpu) << NP), all | (int'(with_cpu) << NP));
  for (int p = 0; p < NP; p++) wr(GFT_PORT_BASE(p) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
  wr(GFT_PORT_BASE(CPU) + GFT_PORT_CTRL, GFT_PORT_CTRL_ENABLE);
endfunction

// Open egress pcaps and expected tag lists for the given ports
task automatic capture(input int unsigned ports);
  void'($system($sformatf("mkdir -p %s", out_dir)));
  for (int p = 0; p < NP; p++)
    if (ports[p]) begin
      check(m_pcap_open(p, $sformatf("%s/%s.p%0d.pcap", out_dir, test_name, p)) == 0, "egress pcap opened");
      check(m_tags_open(p, $sformatf("%s/%s.p%0d.tags", out_dir, test_name, p)) == 0, "tag list opened");
    end
endtask

// Dissect the egress pcaps with tshark and compare the tags with the model's list
task automatic dissect(input int unsigned ports);
  m_pcap_close();
  m_tags_close();
  for (int p = 0; p < NP; p++)
    if (ports[p]) begin
      int rc;
      rc = $system($sformatf("python3 dv/scripts/check_tags.py %s/%s.p%0d.pcap %s/%s.p%0d.tags", out_dir, test_name,
                             p, out_dir, test_name, p));
      check(rc == 0, $sformatf("tshark finds the expected VLAN and R-tags on port %0d", p));
    end
endtask

// Idle for a number of core cycles
task automatic idle(input int n);
  repeat (n) @(posedge clk);
endtask

// Wait until the PTP time reaches t
task automatic wait_ptp(input longint t);
  while (longint'(ptp_ns) < t) @(posedge clk);
endtask
