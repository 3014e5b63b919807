// Test plan cover points

  localparam int CoverGateWindowNs = 2000;
  localparam int CoverScanCycles = 1024;
  localparam int unsigned ClassMask = (1 << NC) - 1;

  // Ends of a frame or mPacket seen at a port
  localparam int EndGood = 0;
  localparam int EndBadCheck = 1;
  localparam int EndError = 2;
  localparam int EndContinues = 3;

  // Delimiter kinds
  localparam int SmdExpress = 0;
  localparam int SmdStart = 1;
  localparam int SmdContinue = 2;

  // Reset kinds
  localparam int ResetCore = 0;
  localparam int ResetApb = 1;
  localparam int ResetPort = 2;

  covergroup cg_frame with function sample(bit tx, int len, int pcp, bit rtag, int ending);
    cp_dir: coverpoint tx {
      bins receive = {1'b0};
      bins transmit = {1'b1};
    }
    cp_len: coverpoint len {
      bins runt = {[1 : 63]};
      bins minimum = {64};
      bins band_65_127 = {[65 : 127]};
      bins band_128_255 = {[128 : 255]};
      bins band_256_511 = {[256 : 511]};
      bins band_512_1023 = {[512 : 1023]};
      bins band_1024_1518 = {[1024 : 1518]};
      bins band_1519_1999 = {[1519 : 1999]};
      bins maximum = {2000};
      bins oversize = {[2001 : $]};
    }
    cp_pcp: coverpoint pcp {
      bins pcp_0 = {0};
      bins pcp_1 = {1};
      bins pcp_2 = {2};
      bins pcp_3 = {3};
      bins pcp_4 = {4};
      bins pcp_5 = {5};
      bins pcp_6 = {6};
      bins pcp_7 = {7};
      bins untagged = {8};
    }
    cp_rtag: coverpoint rtag;
    cp_end: coverpoint ending {
      bins good = {EndGood};
      bins bad_fcs = {EndBadCheck};
      bins error_code = {EndError};
    }
    x_dir_len: cross cp_dir, cp_len;
    x_dir_pcp: cross cp_dir, cp_pcp;
    x_dir_end: cross cp_dir, cp_end;
  endgroup

  covergroup cg_cut_through with function sample(bit taken, int ending);
    cp_taken: coverpoint taken {
      bins stored = {1'b0};
      bins cut = {1'b1};
    }
    cp_end: coverpoint ending {
      bins good = {EndGood};
      bins stomped = {EndBadCheck};
      bins ended_early = {EndError};
    }
    x_taken_end: cross cp_taken, cp_end;
  endgroup

  covergroup cg_mpacket with function sample(bit tx, int kind, int ending, int frag);
    cp_dir: coverpoint tx {
      bins receive = {1'b0};
      bins transmit = {1'b1};
    }
    cp_kind: coverpoint kind {
      bins express = {SmdExpress};
      bins start = {SmdStart};
      bins continuation = {SmdContinue};
    }
    cp_end: coverpoint ending {
      bins final_check = {EndGood};
      bins bad_check = {EndBadCheck};
      bins error_code = {EndError};
      bins preempted = {EndContinues};
    }
    cp_frag: coverpoint frag {
      bins count_0 = {0};
      bins count_1 = {1};
      bins count_2 = {2};
      bins count_3 = {3};
    }
    x_kind_end: cross cp_dir, cp_kind, cp_end;
  endgroup

  covergroup cg_preemption with function sample(bit tx, int event_kind);
    cp_dir: coverpoint tx {
      bins receive = {1'b0};
      bins transmit = {1'b1};
    }
    cp_event: coverpoint event_kind {
      bins express_between_fragments = {0};
      bins resume = {1};
      bins resume_after_two_preemptions = {2};
      bins abandoned = {3};
    }
    x_dir_event: cross cp_dir, cp_event;
  endgroup

  covergroup cg_drop with function sample(int reason, bit cpu_port);
    cp_reason: coverpoint reason {
      bins rx_error = {1};
      bins vlan = {2};
      bins no_dest = {3};
      bins stream_gate = {4};
      bins max_sdu = {5};
      bins meter = {6};
      bins frer_duplicate = {7};
      bins frer_rogue = {8};
      bins port_cells = {9};
      bins class_cells = {10};
      bins queue_full = {11};
      bins residence = {12};
      bins truncated = {13};
      bins soft_reset = {14};
      bins short_injection = {15};
    }
    cp_port: coverpoint cpu_port;
  endgroup

  covergroup cg_frer with function sample(int counter);
    cp_outcome: coverpoint counter {
      bins passed = {0};
      bins discarded = {1};
      bins out_of_order = {2};
      bins rogue = {3};
      bins lost = {4};
      bins timer_reset = {5};
      bins latent_error = {6};
    }
  endgroup

  covergroup cg_gate with function sample(bit opened_before, bit closed_after, bit closed_at_start);
    cp_opened_before: coverpoint opened_before;
    cp_closed_after: coverpoint closed_after;
    cp_closed_at_start: coverpoint closed_at_start;
  endgroup

  covergroup cg_reset with function sample(int kind, bit rx_busy, bit tx_busy);
    cp_kind: coverpoint kind {
      bins core = {ResetCore};
      bins apb = {ResetApb};
      bins port = {ResetPort};
    }
    cp_rx: coverpoint rx_busy;
    cp_tx: coverpoint tx_busy;
    x_kind_traffic: cross cp_kind, cp_rx, cp_tx;
  endgroup

  covergroup cg_cpu with function sample(bit inject, bit stalled);
    cp_dir: coverpoint inject {
      bins extract = {1'b0};
      bins inject = {1'b1};
    }
    cp_stalled: coverpoint stalled;
    x_dir_stalled: cross cp_dir, cp_stalled;
  endgroup

  cg_frame cov_frame = new();
  cg_cut_through cov_cut = new();
  cg_mpacket cov_mpacket = new();
  cg_preemption cov_preempt = new();
  cg_drop cov_drop = new();
  cg_frer cov_frer = new();
  cg_gate cov_gate = new();
  cg_reset cov_reset = new();
  cg_cpu cov_cpu = new();

  // One CRC-32 step over a byte, reflected, as for the FCS
  function automatic logic [31:0] cover_crc_byte(input logic [31:0] crc, input logic [7:0] b);
    logic [31:0] c;
    c = crc ^ {24'h0, b};
    for (int i = 0; i < 8; i++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
    return c;
  endfunction

  // Delimiter kind and frame or fragment number, from the table of mPackets
  function automatic int cover_smd_kind(input logic [7:0] smd, output int number);
    logic [7:0] starts[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    logic [7:0] conts[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    number = 0;
    if (smd == 8'hD5) return SmdExpress;
    for (int i = 0; i < 4; i++) begin
      number = i;
      if (smd == starts[i]) return SmdStart;
      if (smd == conts[i]) return SmdContinue;
    end
    return -1;
  endfunction

  function automatic int cover_frag_number(input logic [7:0] b);
    if (b == 8'hE6) return 0;
    if (b == 8'h4C) return 1;
    if (b == 8'h7F) return 2;
    if (b == 8'hB3) return 3;
    return -1;
  endfunction

  // Decoder state of every port in both directions, index 0 receive and 1 transmit
  bit cover_in_frame[2][NP];
  int cover_len[2][NP];
  logic [7:0] cover_head[2][NP][18];
  bit cover_cut[NP];
  // Preemptable frame open on the port, its preemptions and whether an express frame followed
  bit cover_pe_open[2][NP];
  int cover_pe_breaks[2][NP];
  bit cover_pe_express[2][NP];

  // True when receive port q is taking a frame that starts with the same addresses
  function automatic bit cover_cut_match(input int p);
    for (int q = 0; q < NP; q++) begin
      bit same;
      if (rx_loop[q] == p || !cover_in_frame[0][q] || cover_len[0][q] < 12) continue;
      same = 1'b1;
      for (int i = 0; i < 12; i++) if (cover_head[0][q][i] != cover_head[1][p][i]) same = 1'b0;
      if (same) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sample a gate pattern around a frame sent on port p
  function automatic void cover_gate_frame(input int p, input longint t_start, input longint t_end);
    int unsigned ahead, at_start, at_end, later;
    ahead = m_gate_now(p, t_start - CoverGateWindowNs);
    at_start = m_gate_now(p, t_start);
    at_end = m_gate_now(p, t_end);
    later = m_gate_now(p, t_end + CoverGateWindowNs);
    cov_gate.sample((~ahead & at_start & ClassMask) != 0, (at_end & ~later & ClassMask) != 0,
                    (at_start & ClassMask) != ClassMask);
  endfunction

  for (genvar gd = 0; gd < 2; gd++) begin : g_cover_dir
    for (genvar gp = 0; gp < NP; gp++) begin : g_cover_port
      int state = 0;
      int kind = SmdExpress;
      int number = 0;
      int frag = -1;
      logic [31:0] crc;
      logic [7:0] tail[4];
      longint t_start;

      // Decode the port's words into frames and mPackets
      always @(posedge clk) begin
        logic v;
        logic [31:0] d;
        logic [3:0] c;
        v = gd == 0 ? rx_valid[gp] : tx_valid[gp];
        d = gd == 0 ? rx_data[gp] : tx_data[gp];
        c = gd == 0 ? rx_ctrl[gp] : tx_ctrl[gp];
        if (!rst_n) begin
          state = 0;
          cover_pe_open[gd][gp] = 1'b0;
        end else if (v === 1'b1) begin
          if (c[0] && d[7:0] == 8'hFB) begin
            if (state == 2) cover_frame_end(EndError);
            state = 1;
            t_start = longint'(ptp_ns);
          end else if (state == 1) begin
            kind  = cover_smd_kind(d[31:24], number);
            state = (c == 4'h0 && kind >= 0) ? 2 : 0;
            if (state == 2) begin
              cover_in_frame[gd][gp] = kind == SmdExpress;
              cover_len[gd][gp] = 0;
              cover_cut[gp] = 1'b0;
              crc = 32'hFFFF_FFFF;
              frag = -1;
              cover_mpacket_start();
            end
          end else if (state == 2) begin
            for (int k = 0; k < 4 && state == 2; k++) begin
              if (!c[k]) cover_byte(d[8*k+:8]);
              else if (d[8*k+:8] == 8'hFD) cover_frame_end(EndGood);
              else cover_frame_end(EndError);
            end
          end
        end
      end

      // Take one byte after the delimiter, keeping the last four out of the check
      function automatic void cover_byte(input logic [7:0] b);
        int n;
        n = cover_len[gd][gp];
        if (kind == SmdContinue && n == 0 && frag < 0) begin
          frag = cover_frag_number(b);
          crc  = cover_crc_byte(crc, b);
          return;
        end
        if (n >= 4) crc = cover_crc_byte(crc, tail[0]);
        tail[0] = tail[1];
        tail[1] = tail[2];
        tail[2] = tail[3];
        tail[3] = b;
        if (n < 18) cover_head[gd][gp][n] = b;
        cover_len[gd][gp] = n + 1;
        if (gd == 1 && kind == SmdExpress && n + 1 == 12) cover_cut[gp] = cover_cut_match(gp);
      endfunction

      function automatic void cover_frame_end(input int ending);
        int len;
        int pcp;
        bit rtag;
        int check_end;
        int frame_end;
        logic [31:0] sent;
        len = cover_len[gd][gp];
        if (kind == SmdContinue) len++;
        sent = {tail[3], tail[2], tail[1], tail[0]};
        check_end = ending;
        if (ending == EndGood) begin
          if (cover_len[gd][gp] < 4) check_end = EndBadCheck;
          else if (sent == ~crc) check_end = EndGood;
          else if (sent == (~crc ^ 32'h0000_FFFF)) check_end = EndContinues;
          else check_end = EndBadCheck;
        end
        state = 0;
        cover_in_frame[gd][gp] = 1'b0;
        if (kind == SmdExpress) begin
          pcp  = 8;
          rtag = 1'b0;
          if (len >= 16 && {cover_head[gd][gp][12], cover_head[gd][gp][13]} == 16'h8100) begin
            pcp  = cover_head[gd][gp][14][7:5];
            rtag = len >= 18 && {cover_head[gd][gp][16], cover_head[gd][gp][17]} == 16'hF1C1;
          end
          rtag = rtag || (len >= 14 && {cover_head[gd][gp][12], cover_head[gd][gp][13]} == 16'hF1C1);
          // Count an express frame with the check value of a non-final mPacket as a bad FCS here
          frame_end = check_end == EndContinues ? EndBadCheck : check_end;
          cov_frame.sample(gd == 1, len, pcp, rtag, frame_end);
          if (gd == 1) begin
            cov_cut.sample(cover_cut[gp], frame_end);
            cover_gate_frame(gp, t_start, longint'(ptp_ns));
          end
        end
        if (CFG.merge_mask[gp]) cover_mpacket_end(check_end);
      endfunction

      // Note the start of an mPacket against the preemptable frame open on the port
      function automatic void cover_mpacket_start();
        if (!CFG.merge_mask[gp]) return;
        if (kind == SmdExpress && cover_pe_open[gd][gp]) cover_pe_express[gd][gp] = 1'b1;
        if (kind == SmdStart && cover_pe_open[gd][gp]) begin
          cov_preempt.sample(gd == 1, 3);
          cover_pe_open[gd][gp] = 1'b0;
        end
        if (kind == SmdContinue && cover_pe_open[gd][gp])
          cov_preempt.sample(gd == 1, cover_pe_breaks[gd][gp] >= 2 ? 2 : 1);
      endfunction

      // Follow a preemptable frame through its mPackets
      function automatic void cover_mpacket_end(input int ending);
        cov_mpacket.sample(gd == 1, kind, ending, frag < 0 ? 0 : frag);
        if (kind == SmdExpress) return;
        if (ending == EndContinues) begin
          if (kind == SmdStart) begin
            cover_pe_breaks[gd][gp] = 0;
            cover_pe_express[gd][gp] = 1'b0;
          end
          cover_pe_open[gd][gp] = 1'b1;
          cover_pe_breaks[gd][gp]++;
        end else begin
          if (cover_pe_open[gd][gp] && cover_pe_express[gd][gp]) cov_preempt.sample(gd == 1, 0);
          cover_pe_open[gd][gp] = 1'b0;
        end
      endfunction
    end
  end

  // Sample every reset against the traffic of the ports it touches
  function automatic bit cover_any_busy(input int dir);
    for (int p = 0; p < NP; p++) if (cover_in_frame[dir][p]) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge rst_n) if (cyc > 0) cov_reset.sample(ResetCore, cover_any_busy(0), cover_any_busy(1));
  always @(negedge presetn) if (cyc > 0) cov_reset.sample(ResetApb, cover_any_busy(0), cover_any_busy(1));

  // Sample a port's soft reset in the setup phase of its write, because the port ends the frames
  // on its wire before the access completes
  always @(posedge pclk) begin
    if (psel && !penable && pwrite && paddr >= 16'h1000 &&
        paddr < 16'h1000 + 16'h200 * (NP + 1) && paddr[8:0] == 9'(GFT_PORT_CTRL) &&
        (pwdata & GFT_PORT_CTRL_SOFT_RESET) != 0) begin
      int p;
      p = (int'(paddr) - 'h1000) / 'h200;
      if (p < NP) cov_reset.sample(ResetPort, cover_in_frame[0][p], cover_in_frame[1][p]);
      else cov_reset.sample(ResetPort, s_tvalid === 1'b1, m_tvalid === 1'b1);
    end
  end

  // Sample each CPU packet and whether it was held up on the way
  bit cover_inject_stall = 1'b0;
  bit cover_extract_stall = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_tvalid === 1'b1 && s_tready !== 1'b1) cover_inject_stall = 1'b1;
      if (m_tvalid === 1'b1 && m_tready !== 1'b1) cover_extract_stall = 1'b1;
      if (s_tvalid === 1'b1 && s_tready === 1'b1 && s_tlast === 1'b1) begin
        cov_cpu.sample(1'b1, cover_inject_stall);
        cover_inject_stall = 1'b0;
      end
      if (m_tvalid === 1'b1 && m_tready === 1'b1 && m_tlast === 1'b1) begin
        cov_cpu.sample(1'b0, cover_extract_stall);
        cover_extract_stall = 1'b0;
      end
    end
  end

  // Sample drop reasons and FRER outcomes as the reference model counts them
  longint cover_drops[NP+1][16];
  longint cover_frer_counts[CFG.num_streams][7];

  function automatic void cover_scan_counts();
    for (int p = 0; p <= NP; p++) begin
      for (int r = 1; r < 16; r++) begin
        longint n;
        n = m_counter(p, 16 + r);
        if (n > cover_drops[p][r]) cov_drop.sample(r, p == NP);
        cover_drops[p][r] = n;
      end
    end
    for (int s = 0; s < CFG.num_streams; s++) begin
      for (int k = 0; k < 7; k++) begin
        longint n;
        n = m_frer_counter(s, k);
        if (n > cover_frer_counts[s][k]) cov_frer.sample(k);
        cover_frer_counts[s][k] = n;
      end
    end
  endfunction

  always @(posedge clk) if (cyc % CoverScanCycles == 0) cover_scan_counts();

  final cover_scan_counts();
