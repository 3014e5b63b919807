// Greenfield-TSN top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import gft_pkg::*;

  `include "gft_regs.svh"
  `include "tb_dpi.svh"
  `include "tb_dpi_merge.svh"

  localparam gft_cfg_t CFG = GftCfgBuild;
  localparam int NP = CFG.num_ports;
  localparam int NC = CFG.num_classes;
  localparam int CPU = NP;
  localparam real ClkHalf = 6.25;
  localparam real PclkHalf = 10.0;

  // Receive flags shared with the model
  localparam int RxfCode = 1;
  localparam int RxfOptional = 2;
  localparam int RxfLost = 4;
  localparam int RxfPreemptable = 8;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  // The tests reset_power_on and reset_from_zero hold both resets low from time zero
  function automatic bit reset_low_at_start();
    string name;
    return $value$plusargs("test=%s", name) &&
        (name == "reset_power_on" || name == "reset_from_zero");
  endfunction

  // Both resets start high so that asserting them is an edge for the asynchronous resets
  logic rst_n = !reset_low_at_start();
  logic presetn = !reset_low_at_start();

  always #(ClkHalf) clk = ~clk;

  initial begin
    #(7.3);
    forever #(PclkHalf) pclk = ~pclk;
  end

  // Design ports
  logic [NP-1:0][31:0] rx_data;
  logic [NP-1:0][3:0] rx_ctrl;
  logic [NP-1:0] rx_valid;
  logic [NP-1:0][31:0] tx_data;
  logic [NP-1:0][3:0] tx_ctrl;
  logic [NP-1:0] tx_valid;
  logic [31:0] s_tdata;
  logic [3:0] s_tkeep;
  logic s_tlast;
  logic s_tvalid;
  logic s_tready;
  logic [31:0] m_tdata;
  logic [3:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready;
  logic irq;
  logic pps;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

`ifdef TB_LOOPBACK
  // Drivers looped into the monitors, for checking the testbench alone
  always_ff @(posedge clk) begin
    tx_data  <= rx_data;
    tx_ctrl  <= rx_ctrl;
    tx_valid <= rst_n ? rx_valid : '0;
  end
  assign s_tready = 1'b0;
  assign m_tvalid = 1'b0;
  assign m_tdata = '0;
  assign m_tkeep = '0;
  assign m_tlast = 1'b0;
  assign irq = 1'b0;
  assign pps = 1'b0;
  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b1;
`else
  gft_switch #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_data(rx_data),
      .rx_ctrl(rx_ctrl),
      .rx_valid(rx_valid),
      .tx_data(tx_data),
      .tx_ctrl(tx_ctrl),
      .tx_valid(tx_valid),
      .s_tdata(s_tdata),
      .s_tkeep(s_tkeep),
      .s_tlast(s_tlast),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .m_tdata(m_tdata),
      .m_tkeep(m_tkeep),
      .m_tlast(m_tlast),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .irq(irq),
      .pps(pps),
      .pclk(pclk),
      .presetn(presetn),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
`endif

  // Results
  int n_pass = 0;
  int n_fail = 0;
  string test_name = "acceptance";
  string out_dir = "build/verif/out";

  function automatic void check(input bit ok, input string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      $display("tb_top: FAIL %s at %0t", what, $time);
    end
  endfunction

  // Cycle count and the PTP time that the design should show
  longint cyc = 0;
  longint cyc_rst = 0;
  longint unsigned ptp_ns = 0;
  int unsigned ptp_frac = 0;
  longint unsigned incr_ns = 12;
  int unsigned incr_frac = 32'h8000_0000;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      ptp_ns   <= 0;
      ptp_frac <= 0;
      cyc_rst  <= cyc + 1;
    end else begin
      {ptp_ns, ptp_frac} <= {ptp_ns, ptp_frac} + {incr_ns, incr_frac};
    end
  end

  // Model events due by now, every cycle
  always @(posedge clk) if (rst_n) m_advance(cyc, longint'(ptp_ns));

  // Cycle watchdog
  longint max_cycles = 400000;
  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("tb_top: watchdog at cycle %0d in test %s", cyc, test_name);
      $display("tb_top: %0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "tb_top: cycle watchdog expired");
    end
  end

  // ------------------------------------------------------------------
  // Receive side: PCS and link model per port

  typedef struct {
    int id;
    int flags;
    longint start_cyc;
    int err_word;
    // mPacket delimiter (0xD5 for a whole frame), and the frame that a final mPacket completes
    int smd;
    int whole;
    // Lane of the Error code in word err_word, and the byte that the model learns the code is in
    int err_lane;
    int code_byte;
    // Preamble byte 1 to 6 replaced by a value or a control code (-1: none)
    int pre_byte;
    int pre_value;
    bit pre_ctrl;
    // Frame handed to the model in place of the one on the wire (-1: the same)
    int model_id;
  } rx_req_t;

  // Seed of the run
  function automatic int run_seed();
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  // Start of a draw counter for the run's seed. Seed 1 leaves each counter at its fixed start,
  // which gives the stimulus of make test and continuous integration. The stride is the 32-bit
  // golden ratio, which keeps the counters of nearby seeds far apart.
  function automatic int seed_start(input int start);
    return start + (run_seed() - 1) * 32'h9e37_79b9;
  endfunction

  rx_req_t rx_queue[NP][$];
  bit rx_busy[NP];
  // Holds every receive model between frames
  bit rx_hold = 1'b0;
  // Lets frames start while APB writes are queued, for writes that no frame depends on
  bit rx_past_writes = 1'b0;
  bit rx_jitter[NP];
  // Idle words after each frame of a port in place of the deficit rule (-1: the rule). One word
  // is the shortest gap that the tests use, 8 bytes after a Terminate in lane 0.
  int rx_gap_words[NP] = '{default: -1};
  // Receive words of a port taken from another port's transmit (-1: the port's own model)
  int rx_loop[NP] = '{default: -1};
  // Cycle in which the port takes the first word after the delimiter word of its latest frame
  longint rx_data_cyc[NP];
  longint rx_bytes[NP];
  longint rx_first_ptp[NP];
  longint rx_last_ptp[NP];
  longint rx_end_ptp[NP];
  int rx_frames[NP];

  task automatic send(input int p, input int id, input int flags = 0, input longint start_cyc = 0,
                      input int err_word = -1, input int smd = 'hd5, input int whole = -1);
    rx_req_t r;
    r.smd = smd;
    r.whole = whole;
    r.id = id;
    r.flags = flags;
    r.start_cyc = start_cyc;
    r.err_word = err_word;
    r.err_lane = 0;
    r.code_byte = -1;
    r.pre_byte = -1;
    r.pre_value = 0;
    r.pre_ctrl = 1'b0;
    r.model_id = -1;
    rx_queue[p].push_back(r);
  endtask

  // Send a frame with an Error code at byte err_byte (-1: none), a preamble byte changed, or the
  // model told of another frame
  task automatic send_marred(input int p, input int id, input int flags, input int err_byte, input int pre_byte = -1,
                             input int pre_value = 0, input bit pre_ctrl = 1'b0, input int model_id = -1,
                             input longint start_cyc = 0);
    send(p, id, flags, start_cyc, err_byte < 0 ? -1 : err_byte / 4);
    rx_queue[p][$].err_lane = err_byte < 0 ? 0 : err_byte % 4;
    rx_queue[p][$].code_byte = err_byte;
    rx_queue[p][$].pre_byte = pre_byte;
    rx_queue[p][$].pre_value = pre_value;
    rx_queue[p][$].pre_ctrl = pre_ctrl;
    rx_queue[p][$].model_id = model_id;
  endtask

  for (genvar gp = 0; gp < NP; gp++) begin : g_rx
    logic [31:0] words[$];
    logic [3:0] ctrls[$];
    int index = 0;
    int gap = 0;
    int deficit = 0;
    int acc = 0;
    rx_req_t cur;
    int seed = 0;

    initial begin
      acc = (gp * 23) % 64;
      seed = seed_start(1000 + gp);
      rx_valid[gp] = 1'b0;
      rx_data[gp] = 32'h0707_0707;
      rx_ctrl[gp] = 4'hf;
    end

    always @(posedge clk) begin
      bit go;
      acc = acc + 25;
      go  = 1'b0;
      if (acc >= 64) begin
        if (!rx_jitter[gp] || acc >= 89 || ($urandom(seed) & 1)) begin
          go  = 1'b1;
          acc = acc - 64;
        end
        seed = seed + 1;
      end
      rx_valid[gp] <= go;
      if (go) begin
        if (index < words.size()) begin
          rx_data[gp] <= words[index];
          rx_ctrl[gp] <= ctrls[index];
          if (index == 1 && cur.smd != 'hd5 && cur.whole >= 0) begin
            // date the frame back so that its end falls at the end of its last mPacket
            m_rx_frame(gp, cur.whole, cur.flags | RxfPreemptable,
                       cyc + 1 - (m_frame_len(cur.whole) - m_frame_len(cur.id)) * 64 / 100,
                       longint'(ptp_ns) + 12);
          end
          if (index == 2) rx_data_cyc[gp] = cyc + 1;
          if (index == 1 && cur.smd == 'hd5) begin
            if (cur.code_byte >= 0) m_rx_code_at(gp, cur.code_byte);
            m_rx_frame(gp, cur.model_id >= 0 ? cur.model_id : cur.id, cur.flags, cyc + 1, longint'(ptp_ns) + 12);
            rx_last_ptp[gp] = longint'(ptp_ns) + 12;
          end
          index++;
          if (index == words.size()) begin
            int len;
            int r;
            len = m_frame_len(cur.id);
            r   = len % 4;
            if (r == 0) gap = 2;
            else if (deficit + r <= 3) begin
              gap = 2;
              deficit = deficit + r;
            end else begin
              gap = 3;
              deficit = deficit + r - 4;
            end
            if (rx_gap_words[gp] >= 0) gap = rx_gap_words[gp];
            rx_bytes[gp] += len;
            rx_end_ptp[gp] = longint'(ptp_ns);
          end
        end else if (gap > 0) begin
          rx_data[gp] <= 32'h0707_0707;
          rx_ctrl[gp] <= 4'hf;
          gap--;
        end else if (rx_queue[gp].size() > 0 && rx_queue[gp][0].start_cyc <= cyc &&
                     (m_apb_writes() == 0 || rx_past_writes) &&
                     !rx_hold) begin
          int len;
          cur = rx_queue[gp].pop_front();
          len = m_frame_len(cur.id);
          words.delete();
          ctrls.delete();
          words.push_back(32'h5555_55fb);
          ctrls.push_back(4'h1);
          words.push_back({cur.smd[7:0], 24'h55_5555});
          ctrls.push_back(4'h0);
          for (int i = 0; i < len; i += 4) begin
            logic [31:0] w;
            logic [ 3:0] c;
            w = m_frame_word(cur.id, i);
            c = 4'h0;
            for (int k = 0; k < 4; k++) begin
              if (i + k == len) begin
                w[8*k+:8] = 8'hfd;
                c[k] = 1'b1;
              end else if (i + k > len) begin
                w[8*k+:8] = 8'h07;
                c[k] = 1'b1;
              end
            end
            if (cur.err_word == i / 4) begin
              w[8*cur.err_lane+:8] = 8'hfe;
              c[cur.err_lane] = 1'b1;
            end
            words.push_back(w);
            ctrls.push_back(c);
          end
          if (len % 4 == 0) begin
            words.push_back(32'h0707_07fd);
            ctrls.push_back(4'hf);
          end
          if (cur.pre_byte >= 1 && cur.pre_byte <= 6) begin
            words[cur.pre_byte/4][8*(cur.pre_byte%4)+:8] = cur.pre_value[7:0];
            ctrls[cur.pre_byte/4][cur.pre_byte%4] = cur.pre_ctrl;
          end
          if (rx_frames[gp] == 0) rx_first_ptp[gp] = longint'(ptp_ns);
          rx_frames[gp]++;
          rx_data[gp] <= words[0];
          rx_ctrl[gp] <= ctrls[0];
          index = 1;
        end else begin
          rx_data[gp] <= 32'h0707_0707;
          rx_ctrl[gp] <= 4'hf;
        end
      end
      rx_busy[gp] = index < words.size() || gap > 0 || rx_queue[gp].size() > 0;
      if (rx_loop[gp] >= 0) begin
        rx_valid[gp] <= tx_valid[rx_loop[gp]];
        rx_data[gp]  <= tx_data[rx_loop[gp]];
        rx_ctrl[gp]  <= tx_ctrl[rx_loop[gp]];
      end
    end
  end

  // ------------------------------------------------------------------
  // Transmit side: monitor per port

  bit tx_reset_window[NP];
  longint tx_bytes[NP];
  longint tx_wire_bytes[NP];
  longint tx_first_ptp[NP];
  longint tx_sfd_ptp[NP];
  longint tx_sfd_cyc[NP];
  longint tx_last_ptp[NP];
  int tx_frames[NP];
  int tx_backtoback[NP];
  // Gap of every frame beyond the minimum, in bytes (-1 after a reset)
  int tx_gap_extra[NP][$];
  int tx_pacing_errors[NP];
  int tx_frame_errors[NP];
  int tx_aborts[NP];
  bit tx_in_frame[NP];
  // Delimiter of the mPacket on the wire, and the cycle of the open frame's first mPacket
  logic [7:0] tx_smd[NP];
  longint mm_c_start[NP];
  // Delimiter time and length of every frame sent, in order of their ends
  longint tx_log_sfd[NP][$];
  int tx_log_len[NP][$];

  for (genvar gp = 0; gp < NP; gp++) begin : g_tx
    int state = 0;
    logic [63:0] phases;
    bit locked = 1'b0;
    bit restart = 1'b1;
    int quiet = 0;
    int deficit = 0;
    int gap_bytes = 0;
    int need_gap = 0;
    int bytes = 0;
    bit seen_frame = 1'b0;
    longint t_start, c_start, t_end, c_end;
    int smd_f;

    task automatic frame_error(input string what);
      tx_frame_errors[gp]++;
      if (tx_frame_errors[gp] <= 5) check(1'b0, $sformatf("port %0d transmit: %s", gp, what));
      state = 0;
    endtask

    always @(posedge clk) begin
      logic v;
      logic [31:0] d;
      logic [3:0] c;
      v = tx_valid[gp];
      d = tx_data[gp];
      c = tx_ctrl[gp];

      // check pacing: 25 valid words in every 64 cycles
      if (!rst_n) begin
        locked  = 1'b0;
        restart = 1'b1;
        quiet   = 0;
        state   = 0;
        if (v === 1'b1) begin
          tx_pacing_errors[gp]++;
          if (tx_pacing_errors[gp] <= 3)
            check(1'b0, $sformatf("port %0d tx_valid high during rst_n", gp));
        end
      end else begin
        if ($isunknown(v)) begin
          tx_pacing_errors[gp]++;
          if (tx_pacing_errors[gp] <= 3) check(1'b0, $sformatf("port %0d tx_valid unknown", gp));
        end else if (!locked) begin
          if (v) begin
            // every phase that gives a valid word now
            locked = 1'b1;
            phases = '0;
            for (int a = 0; a < 64; a++) if (a + 25 >= 64) phases[(a+25)%64] = 1'b1;
            if (restart) begin
              deficit = 0;
              state = 0;
              seen_frame = 1'b0;
              restart = 1'b0;
            end
          end
        end else begin
          logic [63:0] next;
          next = '0;
          for (int a = 0; a < 64; a++)
          if (phases[a] && ((a + 25 >= 64) == v)) next[(a+25)%64] = 1'b1;
          if (!v) quiet++;
          else quiet = 0;
          if (quiet > 8) begin
            // the port went into reset
            locked  = 1'b0;
            restart = 1'b1;
            if (state != 0 && !tx_reset_window[gp]) frame_error("frame cut off by a pause");
            state = 0;
          end else if (next == '0 && tx_reset_window[gp] && !v) begin
            // the port is going into soft reset
            locked  = 1'b0;
            restart = 1'b1;
            state   = 0;
          end else if (next == '0) begin
            tx_pacing_errors[gp]++;
            if (tx_pacing_errors[gp] <= 3)
              check(1'b0, $sformatf("port %0d pacing: tx_valid %0b breaks 25 in 64", gp, v));
            locked = 1'b0;
          end
          phases = next;
        end
      end

      // decode words
      if (rst_n && v === 1'b1) begin
        case (state)
          0: begin
            if (c == 4'h1 && d == 32'h5555_55fb) begin
              if (seen_frame && gap_bytes < need_gap)
                frame_error($sformatf("gap of %0d bytes, need %0d", gap_bytes, need_gap));
              if (seen_frame && gap_bytes == need_gap) tx_backtoback[gp]++;
              tx_gap_extra[gp].push_back(seen_frame ? gap_bytes - need_gap : -1);
              state   = 1;
              t_start = longint'(ptp_ns);
              c_start = cyc;
              m_obs_clear(gp);
              bytes = 0;
            end else if (c == 4'hf && d == 32'h0707_0707) begin
              gap_bytes += 4;
            end else begin
              frame_error($sformatf("word %08h ctrl %01h outside a frame", d, c));
            end
          end
          1: begin
            if (c == 4'h0 && d[23:0] == 24'h55_5555 && (d[31:24] == 8'hd5 || (CFG.merge_mask[gp] && mm_smd_kind(
                d[31:24], smd_f) != 0))) begin
              state = 2;
              tx_sfd_ptp[gp] = longint'(ptp_ns);
              tx_sfd_cyc[gp] = cyc;
              tx_smd[gp] = d[31:24];
              mm_tx_start(gp, d[31:24], t_start, tx_sfd_ptp[gp]);
              ends_start(gp, t_start);
              if (d[31:24] != 8'hd5 && mm_smd_kind(d[31:24], smd_f) == 2) mm_c_start[gp] = c_start;
            end else if (c == 4'hf && d == 32'hfefe_fefe) begin
              // Error words in place of the delimiter end an mPacket or frame with no byte sent
              tx_aborts[gp]++;
              if (!tx_reset_window[gp]) early_end_at_delimiter(gp, t_start);
              if (!tx_reset_window[gp]) ends_cut(gp, t_start, 1);
              state = 0;
              gap_bytes = 0;
              seen_frame = 1'b0;
            end else frame_error($sformatf("preamble word %08h ctrl %01h", d, c));
          end
          2: begin
            int n;
            bit term;
            bit bad;
            n = 0;
            term = 1'b0;
            bad = 1'b0;
            if (c == 4'hf && d == 32'hfefe_fefe) begin
              tx_aborts[gp]++;
              if (!tx_reset_window[gp]) early_end(gp, t_start);
              if (!tx_reset_window[gp]) ends_cut(gp, t_start, tx_smd[gp] == 8'hd5 ? 0 : 2);
              state = 0;
              gap_bytes = 0;
              seen_frame = 1'b0;
            end else begin
              for (int k = 0; k < 4; k++) begin
                if (term) begin
                  if (!(c[k] && d[8*k+:8] == 8'h07)) bad = 1'b1;
                end else if (!c[k]) begin
                  n++;
                end else if (d[8*k+:8] == 8'hfd) begin
                  term = 1'b1;
                end else begin
                  bad = 1'b1;
                end
              end
              if (bad) frame_error($sformatf("control code in frame word %08h ctrl %01h", d, c));
              else begin
                if (n > 0) begin
                  mm_tx_word(gp, d, n);
                  if (tx_smd[gp] == 8'hd5) m_obs_word(gp, d, n);
                  if (tx_smd[gp] == 8'hd5) m_obs_time(gp, longint'(ptp_ns), n);
                  bytes += n;
                  t_end = longint'(ptp_ns) + 8 * n;
                  c_end = cyc;
                end
                if (term) begin
                  int r;
                  r = bytes % 4;
                  if (r == 0) need_gap = 12;
                  else if (deficit + r <= 3) begin
                    need_gap = 12 - r;
                    deficit  = deficit + r;
                  end else begin
                    need_gap = 16 - r;
                    deficit  = deficit + r - 4;
                  end
                  gap_bytes = 4 - r;
                  seen_frame = 1'b1;
                  state = 0;
                  if (tx_smd[gp] != 8'hd5) begin
                    tx_wire_bytes[gp] += bytes + 20;
                    mpacket_end(gp, t_start, t_end, c_end);
                  end else begin
                  if (tx_frames[gp] == 0) tx_first_ptp[gp] = t_start;
                  tx_frames[gp]++;
                  tx_bytes[gp] += bytes;
                  tx_wire_bytes[gp] += bytes + 20;
                  tx_last_ptp[gp] = t_end;
                  check(m_tx_frame(gp, t_start, t_end, c_start, c_end, tx_sfd_ptp[gp]) == 0, $sformatf(
                        "port %0d frame of %0d bytes matches the model", gp, bytes));
                  tx_log_sfd[gp].push_back(tx_sfd_ptp[gp]);
                  tx_log_len[gp].push_back(bytes);
                  loop_frame(gp, 1'b0, c_start, tx_sfd_ptp[gp]);
                  end
                end
              end
            end
          end
          default: state = 0;
        endcase
      end
      tx_in_frame[gp] = state != 0;
    end
  end

  // ------------------------------------------------------------------
  // CPU port: AXI-Stream injection and extraction

  int axi_seed = seed_start(77);
  int inject_gap_pct = 0;
  // Long tvalid pauses: every so many words, and before the first and the last data word
  int inject_pause_cycles = 0;
  int inject_pause_every = 0;
  int extract_ready_pct = 100;
  int cpu_frames = 0;

  initial begin
    s_tvalid = 1'b0;
    s_tdata  = '0;
    s_tkeep  = '0;
    s_tlast  = 1'b0;
    m_tready = 1'b0;
  end

  task automatic cpu_inject(input int id, input int unsigned meta);
    int len;
    int n;
    len = m_frame_len(id) - 4;
    n   = 0;
    for (int i = -4; i < len; i += 4) begin
      logic [31:0] w;
      logic [ 3:0] keep;
      if (i < 0) begin
        w = meta;
        keep = 4'hf;
      end else begin
        w = m_frame_word(id, i);
        keep = 4'hf;
        if (i + 4 > len) begin
          keep = 4'hf >> (4 - (len - i));
          for (int k = len - i; k < 4; k++) w[8*k+:8] = 8'h00;
        end
      end
      // Drive at the falling edge, where s_tready already holds the value that the next rising
      // edge sees, so the handshake does not depend on the order of processes at that edge.
      @(negedge clk);
      if (inject_pause_every > 0 && i >= 0 &&
          (i == 0 || i + 4 >= len || (i / 4) % inject_pause_every == inject_pause_every - 1)) begin
        s_tvalid = 1'b0;
        repeat (inject_pause_cycles) @(negedge clk);
      end
      while (inject_gap_pct > 0 && ($urandom(
          axi_seed++
      ) % 100) < inject_gap_pct) begin
        s_tvalid = 1'b0;
        @(negedge clk);
      end
      s_tvalid = 1'b1;
      s_tdata  = w;
      s_tkeep  = keep;
      s_tlast  = i + 4 >= len;
      while (s_tready !== 1'b1) @(negedge clk);
      @(posedge clk);
      if (i < 0) m_inject(id, meta, cyc, longint'(ptp_ns));
      if (i + 4 >= len) m_inject_end(cyc, longint'(ptp_ns));
    end
    @(negedge clk);
    s_tvalid = 1'b0;
    s_tlast  = 1'b0;
  endtask

  // Extraction monitor with random backpressure
  int ext_words = 0;
  int unsigned ext_meta[3];
  longint ext_first_cyc = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      ext_words = 0;
      ext_first_cyc = -1;
      m_tready <= 1'b0;
    end else begin
      // note the cycle the packet first offers a word, so the model can tell a packet cut by a soft reset
      if (m_tvalid === 1'b1 && ext_words == 0 && ext_first_cyc < 0) ext_first_cyc = cyc;
      if (m_tvalid === 1'b1 && m_tready === 1'b1) begin
        if (ext_words == 0) m_obs_clear(CPU);
        if (ext_words < 3) ext_meta[ext_words] = m_tdata;
        else begin
          int n;
          n = m_tkeep[3] ? 4 : m_tkeep[2] ? 3 : m_tkeep[1] ? 2 : 1;
          m_obs_word(CPU, m_tdata, m_tlast ? n : 4);
        end
        ext_words++;
        if (m_tlast) begin
          cpu_frames++;
          check(m_cpu_frame(ext_meta[0], ext_meta[1], ext_meta[2], ext_words, ext_first_cyc, cyc) == 0,
                "extracted frame matches the model");
          ext_words = 0;
          ext_first_cyc = -1;
        end
      end
      m_tready <= ($urandom(axi_seed++) % 100) < extract_ready_pct;
    end
  end

  // ------------------------------------------------------------------
  // APB driver

  // Operations, queued in the model: 0 write, 1 read checked by the model, 2 read for the caller,
  // 3 poll until bits clear
  typedef struct {
    int kind;
    int unsigned addr;
    int unsigned data;
    logic [3:0] strb;
    int limit;
  } apb_op_t;

  apb_op_t apb_cur;
  int apb_state = 0;
  int apb_waits = 0;
  int apb_polls = 0;
  longint apb_t0, apb_t1;
  longint apb_c0, apb_c1;
  int unsigned apb_rdata;
  bit apb_err;
  int apb_errors_seen = 0;
  bit apb_trace = 1'b0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  end

  // Bus master: runs the queued operations one access at a time
  always @(posedge pclk) begin
    case (apb_state)
      0: begin
        if (m_apb_count() > 0) begin
          int kind, addr, data, strb, limit;
          m_apb_peek(kind, addr, data, strb, limit);
          apb_cur.kind = kind;
          apb_cur.addr = addr;
          apb_cur.data = data;
          apb_cur.strb = strb[3:0];
          apb_cur.limit = limit;
          apb_t0 = longint'(ptp_ns);
          apb_c0 = cyc;
          psel      <= 1'b1;
          penable   <= 1'b0;
          pwrite    <= apb_cur.kind == 0;
          paddr     <= apb_cur.addr[15:0];
          pwdata    <= apb_cur.data;
          pstrb     <= apb_cur.kind == 0 ? apb_cur.strb : 4'h0;
          apb_state <= 1;
        end
      end
      1: begin
        penable   <= 1'b1;
        apb_waits <= 0;
        apb_state <= 2;
      end
      default: begin
        apb_waits <= apb_waits + 1;
        if (pready === 1'b1 || apb_waits > 64 + 2200) begin
          bit again;
          again = 1'b0;
          if (pready !== 1'b1)
            check(1'b0, $sformatf("APB access to %04h held over the limit", apb_cur.addr));
          apb_rdata = prdata;
          apb_err   = pslverr;
          apb_t1    = longint'(ptp_ns);
          apb_c1    = cyc;
          psel    <= 1'b0;
          penable <= 1'b0;
          if (apb_trace)
            $display(
                "tb_top: apb %0d %04h %08h -> %08h err %0b at cycle %0d",
                apb_cur.kind,
                apb_cur.addr,
                apb_cur.data,
                apb_rdata,
                apb_err,
                cyc
            );
          case (apb_cur.kind)
            0: begin
              check(m_apb_write(
                    apb_cur.addr, apb_cur.data, apb_cur.strb, apb_err, apb_t0, apb_t1, cyc) == 0,
                    $sformatf("APB write %04h = %08h", apb_cur.addr, apb_cur.data));
              if (apb_err) apb_errors_seen++;
            end
            1:
            check(m_apb_read(apb_cur.addr, apb_rdata, apb_err, cyc) == 0, $sformatf(
                  "APB read %04h", apb_cur.addr));
            3: begin
              if (apb_err || (apb_rdata & apb_cur.data) != 0) begin
                apb_polls++;
                again = apb_polls < apb_cur.limit;
                if (!again)
                  check(1'b0, $sformatf(
                        "poll of %04h for bits %08h clear timed out", apb_cur.addr, apb_cur.data));
              end
            end
            default: ;
          endcase
          if (!again) begin
            m_apb_pop();
            apb_polls = 0;
          end
          apb_state <= 0;
        end
      end
    endcase
  end

  function automatic void apb_push(input int kind, input int unsigned addr, input int unsigned data,
                                   input logic [3:0] strb, input int limit);
    m_apb_push(kind, addr, data, int'(strb), limit);
  endfunction

  // Write through the model, which predicts the error response
  function automatic void wr(input int unsigned addr, input int unsigned data,
                             input logic [3:0] strb = 4'hf);
    m_apb_push(0, addr, data, int'(strb), 0);
  endfunction

  // Read checked against the model
  function automatic void rdc(input int unsigned addr);
    m_apb_push(1, addr, 0, 0, 0);
  endfunction

  function automatic void poll_clear(input int unsigned addr, input int unsigned bits,
                                     input int limit = 20000);
    m_apb_push(3, addr, bits, 0, limit);
  endfunction

  // Wait until every queued access has completed
  task automatic apb_sync();
    while (m_apb_count() != 0 || apb_state != 0) @(posedge pclk);
  endtask

  // Read checked against the model, returning the value
  task automatic rd(input int unsigned addr, output int unsigned data);
    m_apb_push(1, addr, 0, 0, 0);
    apb_sync();
    data = apb_rdata;
  endtask

  // Read without comparing, for status polls
  task automatic rd_raw(input int unsigned addr, output int unsigned data, output bit err);
    m_apb_push(2, addr, 0, 0, 0);
    apb_sync();
    data = apb_rdata;
    err  = apb_err;
  endtask

  `include "tb_drivers.svh"

  // ------------------------------------------------------------------
  // Tests

  localparam int unsigned OpSet = GFT_GCL_OP_SET;
  localparam int unsigned OpHold = GFT_GCL_OP_SET_AND_HOLD;
  localparam int unsigned OpRelease = GFT_GCL_OP_SET_AND_RELEASE;

  // Egress port of the gate and FRER tests
  localparam int Eg = NP > 6 ? 6 : NP - 1;
  localparam int PathA = 1;
  localparam int PathB = NP > 3 ? 2 : 0;

  int seed = seed_start(1);

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom(seed++) % (hi - lo + 1));
  endfunction

  // Include every file before the files that use its constants
  `include "tb_tests_traffic.svh"
  `include "tb_tests_forwarding.svh"
  `include "tb_tests_preemption.svh"
  `include "tb_tests_cut_through.svh"
  `include "tb_tests_frer.svh"
  `include "tb_tests_gates.svh"
  `include "tb_tests_guard_band.svh"
  `include "tb_tests_resets.svh"
  `include "tb_tests_shaper.svh"
  `include "tb_tests_meters.svh"
  `include "tb_tests_counters.svh"
  `include "tb_tests_cpu.svh"
  `include "tb_tests_timestamps.svh"
  `include "tb_tests_coverage.svh"
  `include "tb_tests_frer_load.svh"
  `include "tb_tests_buffer.svh"
  `include "tb_tests_egress_ends.svh"
  `include "tb_tests_class_order.svh"
  `include "tb_tests_frer_tags.svh"
  `include "tb_tests_late_start.svh"
  `include "tb_tests_frer_timing.svh"

  // Offer the name to each file's dispatch in turn
  task automatic run_test(input string name);
    bit found;
    // The test reset_from_zero releases the resets itself
    if (!$test$plusargs("test=reset_from_zero")) do_reset();
    run_test_traffic(name, found);
    if (!found) run_test_forwarding(name, found);
    if (!found) run_test_preemption(name, found);
    if (!found) run_test_cut_through(name, found);
    if (!found) run_test_frer(name, found);
    if (!found) run_test_gates(name, found);
    if (!found) run_test_guard_band(name, found);
    if (!found) run_test_resets(name, found);
    if (!found) run_test_buffer(name, found);
    if (!found) run_test_shaper(name, found);
    if (!found) run_test_meters(name, found);
    if (!found) run_test_counters(name, found);
    if (!found) run_test_cpu(name, found);
    if (!found) run_test_timestamps(name, found);
    if (!found) run_test_coverage(name, found);
    if (!found) run_test_frer_load(name, found);
    if (!found) run_test_egress_ends(name, found);
    if (!found) run_test_class_order(name, found);
    if (!found) run_test_frer_tags(name, found);
    if (!found) run_test_late_start(name, found);
    if (!found) run_test_frer_timing(name, found);
    check(found, $sformatf("unknown test %s", name));
  endtask

  `include "tb_cover.svh"
  `include "tb_bounds.svh"

  // ------------------------------------------------------------------
  // Sequence

  task automatic do_reset();
    #1;
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (10) @(posedge clk);
    @(posedge pclk);
    presetn = 1'b1;
    @(posedge clk);
    rst_n = 1'b1;
    m_reset_core(cyc);
    repeat (20) @(posedge clk);
  endtask

  task automatic finish_run();
    int missing;
    // settle, then look for frames that never left
    drain(40000);
    missing = m_final();
    check(missing == 0, $sformatf("%0d expected frames missing", missing));
    check(m_errors() == 0, $sformatf("model reported %0d errors", m_errors()));
    for (int p = 0; p < NP; p++) begin
      check(tx_pacing_errors[p] == 0, $sformatf("port %0d pacing errors %0d", p, tx_pacing_errors[p]
            ));
      check(tx_frame_errors[p] == 0, $sformatf(
            "port %0d transmit format errors %0d", p, tx_frame_errors[p]));
    end
    m_pcap_close();
    m_tags_close();
    $display("tb_top: test %s ended at cycle %0d", test_name, cyc);
    $display("tb_top: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "tb_top: test %s failed", test_name);
    $finish;
  endtask

  // Wait until every driver is idle and the model expects nothing more
  task automatic drain(input int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit; i++) begin
      bit busy;
      busy = 1'b0;
      for (int p = 0; p < NP; p++) busy |= rx_busy[p];
      for (int p = 0; p <= NP; p++) busy |= m_outstanding(p) > 0;
      if (busy) quiet = 0;
      else quiet++;
      if (quiet > 400) break;
      @(posedge clk);
    end
  endtask

  initial begin
    int verb;
    logic [31:0] jitter_mask;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("outdir=%s", out_dir));
    if (!$value$plusargs("verbose=%d", verb)) verb = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    apb_trace = $test$plusargs("apb_trace");
    if ($value$plusargs("rx_jitter=%h", jitter_mask))
      for (int p = 0; p < NP; p++) rx_jitter[p] = jitter_mask[p];
    m_init(NP, NC, CFG.frer_history, CFG.num_streams, CFG.gcl_depth, int'(CFG.merge_mask), int'(CFG.ct_delay), verb);
    m_ts_depth(CFG.ts_fifo_depth);
    $display("tb_top: test %s, %0d ports, %0d classes, seed %0d", test_name, NP, NC, run_seed());
    check_header_mirror();
    run_test(test_name);
    finish_run();
  end

endmodule
