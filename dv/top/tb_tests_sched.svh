// Scheduler and merge sublayer tests

task automatic run_test_sched(input string name, output bit found);
  found = 1'b1;
  case (name)
    "pe_rate_fast": t_pe_rate_close(1000);
    "pe_rate_slow": t_pe_rate_close(-1000);
    default: found = 1'b0;
  endcase
endtask

// With the time base rate_ppm off its nominal rate, at 1,000 ppm either way, a late swap closes
// class 0 shortly before or after the last byte of a 1,522-byte preemptable frame that is on the
// wire of PeTx as one mPacket. Each run makes one rate change from the nominal rate, because the
// testbench follows a change of the increment a few cycles after the design. The close is placed from the mPacket's delimiter and its wire time at that rate,
// and the swap is committed about 5 us ahead of it. No byte may be on the wire after the close,
// an mPacket that ends 40 ns or more before the close must leave whole, and one whose last byte
// would pass the close must be ended early.
task automatic t_pe_rate_close(input int rate_ppm);
  localparam int Margins[8] = '{-30, -5, 3, 8, 15, 25, 40, 80};
  localparam int Bytes = 1518;
  longint to_tx, to_far;
  int cut, whole;
  pe_setup(64, to_tx, to_far);
  cut   = 0;
  whole = 0;
  ptp_adjust(rate_ppm * 1000);
  begin
    foreach (Margins[m]) begin
      longint t_before, t_sfd, end_ns, close, last_end;
      int aborts0;

      // old list: every gate open
      gcl_write(PeTx, 0, 'hff, 50000, OpSet);
      apb_sync();
      gcl_commit(PeTx, 1, longint'(ptp_ns) + 8000, 50000, 0);
      gcl_wait_swap(PeTx);

      // new list: class 0 closed for 20 us, then every gate open for 20 us
      gcl_write(PeTx, 0, 'hfe, 20000, OpSet);
      gcl_write(PeTx, -1, 'hff, 20000, OpSet);
      apb_sync();
      aborts0  = tx_aborts[PeTx];
      t_before = longint'(ptp_ns);
      send(0, frame(to_tx, mac('h0200, 'h0000_fb00 + m), vtag(0, 2), -1, 1522));
      wait_on_wire(PeTx);
      idle(12);
      t_sfd = tx_sfd_ptp[PeTx];
      check(t_sfd > t_before, "the delimiter of the mPacket was seen");

      // place the close from the wire time at this rate, the delimiter word included
      end_ns = t_sfd + (longint'(8 * (4 + Bytes)) * (1000000 + rate_ppm)) / 1000000;
      close  = end_ns + Margins[m];
      while (longint'(ptp_ns) < close - 5000) @(posedge clk);
      gcl_commit(PeTx, 2, close, 40000, 0);

      // follow the wire up to 2 us past the close
      last_end = 0;
      while (longint'(ptp_ns) < close + 2000) begin
        logic [31:0] d;
        logic [ 3:0] c;
        @(negedge clk);
        if (tx_valid[PeTx] !== 1'b1) continue;
        d = tx_data[PeTx];
        c = tx_ctrl[PeTx];
        if ((c == 4'hf && d == 32'hfefe_fefe) || (c[0] && d[7:0] == 8'hfb)) begin
          last_end = longint'(ptp_ns) + 32;
        end else begin
          for (int k = 0; k < 4; k++) if (!c[k]) last_end = longint'(ptp_ns) + 8 * (k + 1);
        end
      end
      $display("tb_top: pe_rate_close: %0d ppm, close %0d ns after the expected end, last byte %0d ns from it, %s",
               rate_ppm, Margins[m], last_end - close, tx_aborts[PeTx] != aborts0 ? "ended early" : "whole");
      check(last_end <= close, $sformatf("%0d ppm, close %0d ns after the end: a byte until %0d ns after the close",
                                         rate_ppm, Margins[m], last_end - close));
      if (Margins[m] >= 40) begin
        check(tx_aborts[PeTx] == aborts0, $sformatf(
              "%0d ppm: an mPacket ending %0d ns before the close was ended early", rate_ppm, Margins[m]));
      end
      if (Margins[m] < 0) begin
        check(tx_aborts[PeTx] != aborts0, $sformatf(
              "%0d ppm: an mPacket ending %0d ns after the close was not ended early", rate_ppm, -Margins[m]));
      end
      if (tx_aborts[PeTx] != aborts0) cut++;
      else whole++;
      gcl_wait_swap(PeTx);
      drain(80000);
    end
  end
  $display("tb_top: pe_rate_close: %0d mPackets ended early, %0d whole", cut, whole);
  check(mm_errors() == 0, "mPacket checks");
endtask
