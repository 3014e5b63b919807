// Merge sublayer and admission bounds

`ifndef TB_LOOPBACK
  localparam int StartBoundCycles = 17;
  localparam int WheelSlots = gft_wheel_slots(CFG);
  localparam int CloseBoundCycles = 2 * WheelSlots + 3 * (2 * NP + 1) + 4;
  localparam int EnqueueBoundCycles = CloseBoundCycles;

  int start_most[NP];
  int enqueue_most[2 * NP];
  int frer_enqueue_most[2 * NP];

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

      always @(negedge clk) begin
        longint age;
        int dnum;
        bit frer;

        if (!rst_n) begin
          last_word.delete();
          last_frer = -1;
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
    start_all = 0;
    enqueue_all = 0;
    frer_all = 0;
    for (int p = 0; p < NP; p++) if (start_most[p] > start_all) start_all = start_most[p];
    for (int c = 0; c < 2 * NP; c++) begin
      if (enqueue_most[c] > enqueue_all) enqueue_all = enqueue_most[c];
      if (frer_enqueue_most[c] > frer_all) frer_all = frer_enqueue_most[c];
    end
    $display("tb_bounds: most cycles from begin to Start %0d (bound %0d)", start_all,
             StartBoundCycles);
    $display("tb_bounds: most cycles from last word to enqueue %0d (bound %0d)", enqueue_all,
             EnqueueBoundCycles);
    $display("tb_bounds: most cycles from last word to enqueue behind a FRER message %0d", frer_all);
  end
`endif
