// Merge sublayer and admission bounds

`ifndef TB_LOOPBACK
  localparam int StartBoundCycles = 17;
  localparam int WheelSlots = gft_wheel_slots(CFG);
  localparam int CloseBoundCycles = 2 * WheelSlots + 3 * (2 * NP + 1) + 4;
  localparam int EnqueueBoundCycles = CloseBoundCycles;
  localparam int RowBoundCycles = 2 * NP + 1;
  localparam int VerdictCycles = 4;

  int start_most[NP];
  int enqueue_most[2 * NP];
  int frer_enqueue_most[2 * NP];
  int begin_most[2 * NP];
  int row_most[2 * NP];
  int grant_most[2 * NP];
  int frer_end_most[2 * NP];

  // Time each begun mPacket to its Start on the wire
  for (genvar p = 0; p < NP; p++) begin : g_start_bound
    if (CFG.merge_mask[p]) begin : g_merge
      longint begun[$];

      always @(negedge clk) begin
        longint age;
        bit begins;
        bit starts;
        bit dropped;

        begins = dut.g_port[p].u_slice.g_merge_tx.u_mms_tx.pre_valid &&
            dut.g_port[p].u_slice.g_merge_tx.u_mms_tx.pre_ready &&
            (dut.g_port[p].u_slice.g_merge_tx.u_mms_tx.pre.sof ||
             (dut.g_port[p].u_slice.g_merge_tx.u_mms_tx.frag_active &&
              !dut.g_port[p].u_slice.g_merge_tx.u_mms_tx.frag_in_packet));
        starts = dut.g_port[p].u_slice.u_mac_tx.slot && dut.g_port[p].u_slice.u_mac_tx.enc_start &&
            dut.g_port[p].u_slice.u_mac_tx.a_side.delim != DelimExpress;
        dropped = dut.g_port[p].u_slice.u_mac_tx.drop_start;

        // Forget begun mPackets in reset
        if (!rst_n || dut.g_port[p].u_slice.u_mac_tx.soft_reset) begin
          begun.delete();
        end else begin
          // Close the oldest at its Start slot or its drop
          if ((starts || dropped) && begun.size() > 0) begin
            age = cyc + 1 - begun.pop_front();
            if (starts && age > start_most[p]) start_most[p] = int'(age);
            start_within_bound :
            assert (!starts || age <= StartBoundCycles)
            else
              check(1'b0, $sformatf("port %0d mPacket Start %0d cycles after its begin, bound %0d",
                                    p, age, StartBoundCycles));
          end

          // Flag one that waits past the bound
          if (begun.size() > 0 && cyc + 1 - begun[0] == StartBoundCycles + 1) begin
            start_not_late :
            assert (0)
            else
              check(1'b0, $sformatf("port %0d mPacket begun at cycle %0d has no Start after %0d cycles",
                                    p, begun[0], StartBoundCycles));
          end

          if (begins) begun.push_back(cyc);
        end
      end
    end
  end

  // Time each frame from its last word to the admission step of its enqueue
  for (genvar c = 0; c < 2 * NP; c++) begin : g_enqueue_bound
    if (gft_ctx_exists(CFG, c)) begin : g_on
      longint last_word[int];
      longint last_frer;
      int row_wait;
      int grant_wait;
      int end_wait;
      int verdict_wait;

      always @(negedge clk) begin
        longint age;
        int dnum;
        bit frer;

        if (!rst_n) begin
          last_word.delete();
          last_frer = -1;
          row_wait = 0;
          grant_wait = 0;
          end_wait = 0;
          verdict_wait = 0;
        end else begin
          // Note the cycles in which the end stage serves a frame with a FRER role
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.has_role &&
              int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.state) != 0) begin
            last_frer = cyc;
          end

          // Stamp the last word by decision number
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.take &&
              dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.in.eof &&
              !dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.in_shed) begin
            last_word[int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.rx_dnum)] = cyc;
          end

          // Time the end stage's start from the last word
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.start &&
              dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ef.decided) begin
            dnum = int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ef.dnum);
            if (last_word.exists(dnum) && cyc - last_word[dnum] > begin_most[c])
              begin_most[c] = int'(cyc - last_word[dnum]);
          end

          // Count the cycles of the row write, granted round robin
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ft_valid) begin
            row_wait++;
            if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ft_ready) begin
              if (row_wait > row_most[c]) row_most[c] = row_wait;
              row_write_bound :
              assert (row_wait <= RowBoundCycles)
              else
                check(1'b0, $sformatf("context %0d row write took %0d cycles, bound %0d", c,
                                      row_wait, RowBoundCycles));
              row_wait = 0;
            end
          end

          // Count the cycles of a FRER end message
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.end_valid) begin
            end_wait++;
            if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.end_ready) begin
              if (end_wait > frer_end_most[c]) frer_end_most[c] = end_wait;
              end_wait = 0;
            end
          end

          // Hold the verdict of a good end to the lane's pipeline
          if (int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.state) == 4 &&
              dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.good) begin
            verdict_wait++;
            if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.verdict_valid &&
                int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.verdict.ctx) == c &&
                dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.verdict.slot ==
                dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ef.slot) begin
              verdict_after_end :
              assert (verdict_wait <= VerdictCycles)
              else
                check(1'b0, $sformatf("context %0d verdict %0d cycles after its end, bound %0d",
                                      c, verdict_wait, VerdictCycles));
              verdict_wait = 0;
            end
          end else begin
            verdict_wait = 0;
          end

          // Count the cycles of the enqueue request
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.enq_valid) begin
            grant_wait++;
            if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.enq_ready) begin
              if (grant_wait > grant_most[c]) grant_most[c] = grant_wait;
              grant_wait = 0;
            end
          end

          // Time the admission step, two cycles after the grant
          if (dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.enq_valid &&
              dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.enq_ready) begin
            dnum = int'(dut.g_port[c % NP].u_slice.g_ctx[c / NP].g_on.u_writer.ef.dnum);
            if (last_word.exists(dnum)) begin
              age = cyc + 2 - last_word[dnum];
              frer = last_frer >= last_word[dnum];
              if (frer && age > frer_enqueue_most[c]) frer_enqueue_most[c] = int'(age);
              if (!frer && age > enqueue_most[c]) enqueue_most[c] = int'(age);

              // Hold only frames whose end stage met no FRER message to the bound
              enqueue_within_bound :
              assert (frer || age <= EnqueueBoundCycles)
              else
                check(1'b0, $sformatf(
                      "context %0d frame enqueued %0d cycles after its last word, bound %0d",
                      c, age, EnqueueBoundCycles));
            end else begin
              check(1'b0, $sformatf("context %0d enqueue of a frame with no last word", c));
            end
          end
        end
      end
    end
  end

  // Report the most cycles seen
  final begin
    int start_all;
    int enqueue_all;
    int frer_all;
    int begin_all;
    int row_all;
    int grant_all;
    int frer_end_all;
    start_all = 0;
    frer_end_all = 0;
    begin_all = 0;
    row_all = 0;
    grant_all = 0;
    enqueue_all = 0;
    frer_all = 0;
    for (int p = 0; p < NP; p++) if (start_most[p] > start_all) start_all = start_most[p];
    for (int c = 0; c < 2 * NP; c++) begin
      if (enqueue_most[c] > enqueue_all) enqueue_all = enqueue_most[c];
      if (frer_enqueue_most[c] > frer_all) frer_all = frer_enqueue_most[c];
      if (begin_most[c] > begin_all) begin_all = begin_most[c];
      if (row_most[c] > row_all) row_all = row_most[c];
      if (grant_most[c] > grant_all) grant_all = grant_most[c];
      if (frer_end_most[c] > frer_end_all) frer_end_all = frer_end_most[c];
    end
    $display("tb_bounds: most cycles from begin to Start %0d (bound %0d)", start_all,
             StartBoundCycles);
    $display("tb_bounds: most cycles from last word to enqueue %0d (bound %0d)", enqueue_all,
             EnqueueBoundCycles);
    $display("tb_bounds: most cycles from last word to enqueue behind a FRER message %0d", frer_all);
    $display("tb_bounds: most cycles from last word to end stage %0d", begin_all);
    $display("tb_bounds: most cycles of a row write %0d (bound %0d)", row_all, RowBoundCycles);
    $display("tb_bounds: most cycles of an enqueue request %0d", grant_all);
    $display("tb_bounds: most cycles of a FRER end message %0d", frer_end_all);
  end
`endif
