// Stream filter and meter tests

import "DPI-C" function int m_vb_meter_count(input int stream, input int color);

task automatic run_test_meters(input string name, output bit found);
  found = 1'b1;
  case (name)
    "meter_rate": t_meter_rate();
    "meter_burst": t_meter_burst();
    "meter_max_sdu": t_meter_max_sdu();
    "meter_full_load": t_meter_full_load();
    default: found = 1'b0;
  endcase
endtask

// ------------------------------------------------------------------
// Meters

localparam int MeterStream = 43;

longint meter_dmac = 0;

// A metered stream from port 0 to port Eg
task automatic meter_setup(input int stream, input int unsigned cir_kbps, input int unsigned cbs,
                           input int max_sdu, input int src = 0, input int dst = Eg);
  meter_dmac = mac('h0200, 'h0000_4300 + stream);
  fdb_add(meter_dmac, 1, 1 << dst, 1'b1);
  stream_add(stream, meter_dmac, 1, 3, GFT_FRER_MODE_OFF, 2, 0, 0, 1'b0, max_sdu);
  psfp_meter(stream, cir_kbps, cbs, max_sdu);
  apb_sync();
endtask

function automatic int meter_frame(input int stream, input int len);
  return frame(mac('h0200, 'h0000_4300 + stream), mac('h0200, 'h0000_4400 + stream), -1, -1, len);
endfunction

task automatic meter_counts(input int stream, input int src);
  $display("tb_top: meter %0d: %0d green, %0d yellow, %0d red in the model", stream, m_vb_meter_count(stream, 0),
           m_vb_meter_count(stream, 1), m_vb_meter_count(stream, 2));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_METER)));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_HI(GFT_CNT_DROP(GFT_DROP_METER)));
  rdc(GFT_PORT_BASE(src) + GFT_COUNTER_LO(GFT_CNT_DROP(GFT_DROP_MAX_SDU)));
  apb_sync();
endtask

// 1,004-byte frames every 20 us against 100 Mb/s. The first frame finds the bucket full and so loses
// 8 us of fill, and after it the levels stay 125 bytes away from 0 at every header, so the model
// knows every color.
task automatic t_meter_rate();
  longint t0;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 100000, 4225, 1600);
  t0 = cyc + 100;
  for (int i = 0; i < 40; i++) send(0, meter_frame(MeterStream, 1004), 0, t0 + 1600 * i);
  drain(200000);
  check(m_vb_meter_count(MeterStream, 0) >= 10 && m_vb_meter_count(MeterStream, 2) >= 10,
        "the stimulus makes green and red frames in the model");
  check(tx_frames[Eg] == m_vb_meter_count(MeterStream, 0), $sformatf(
        "%0d frames delivered, %0d green in the model", tx_frames[Eg], m_vb_meter_count(MeterStream, 0)));
  meter_counts(MeterStream, 0);
endtask

// A burst after a long idle time finds the bucket full at CBS, never above it. At 20 Mb/s the
// 2 ms between bursts would refill 5,000 bytes without the limit.
task automatic t_meter_burst();
  longint t0;
  max_cycles = 700000;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 20000, 3000, 1600);
  for (int burst = 0; burst < 3; burst++) begin
    int greens;
    greens = m_vb_meter_count(MeterStream, 0);
    apb_sync();
    t0 = cyc + 100;
    for (int i = 0; i < 10; i++) send(0, meter_frame(MeterStream, 604), 0, t0 + 800 * i);
    drain(30000);
    $display("tb_top: meter burst %0d: %0d green in the model", burst, m_vb_meter_count(MeterStream, 0) - greens);
    check(m_vb_meter_count(MeterStream, 0) - greens == 6, "6 green frames in each burst in the model");
    idle(160000);
  end
  meter_counts(MeterStream, 0);
endtask

// A frame over max SDU is green at its header, charged at its end and dropped
task automatic t_meter_max_sdu();
  longint t0;
  bring_up();
  basic_setup();
  meter_setup(MeterStream, 10000, 1000, 500);
  t0 = cyc + 100;
  send(0, meter_frame(MeterStream, 704), 0, t0);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 1000);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 2000);
  send(0, meter_frame(MeterStream, 304), 0, t0 + 3000);
  drain(30000);
  check(m_counter(0, GFT_CNT_DROP(GFT_DROP_MAX_SDU)) == 1 && m_vb_meter_count(MeterStream, 2) >= 1,
        "the model drops one frame at max SDU and one or more as red");
  meter_counts(MeterStream, 0);
endtask

// Every port sends at line rate, alternating a frame of its own metered stream and a 1,000-byte
// frame of other traffic, each to the next port. Each meter fills half a metered frame per pair,
// and its CBS is set so that the levels at the headers are half of that fill away from 0, so the
// colors alternate and the model knows every one.
task automatic t_meter_full_load();
  longint t0;
  bring_up();
  basic_setup();
  for (int p = 0; p < NP; p++) begin
    longint len, period_ns, fill, cir, cbs;
    len = 600 + 16 * p;
    period_ns = (len + 4 + 20 + 1000 + 20) * 8;
    fill = len / 2;
    cir = (fill * 8 * 1000000 + period_ns / 2) / period_ns;
    cbs = len + fill / 2 - fill * (period_ns - (len + 4) * 8) / period_ns;
    fdb_add(mac('h0200, 'h0000_4500 + p), 1, 1 << ((p + 1) % NP), 1'b1);
    meter_setup(MeterStream + p, int'(cir), int'(cbs), 1600, p, (p + 1) % NP);
  end
  apb_sync();
  t0 = cyc + 100;
  for (int i = 0; i < 30; i++)
    for (int p = 0; p < NP; p++) begin
      send(p, meter_frame(MeterStream + p, 600 + 16 * p + 4), 0, t0);
      send(p, frame(mac('h0200, 'h0000_4500 + p), mac('h0200, 'h0000_4600 + p), -1, -1, 1000), 0, t0);
    end
  drain(300000);
  for (int p = 0; p < NP; p++) begin
    check(m_vb_meter_count(MeterStream + p, 0) >= 10 && m_vb_meter_count(MeterStream + p, 2) >= 10, $sformatf(
          "meter %0d has green and red frames in the model", MeterStream + p));
    meter_counts(MeterStream + p, p);
  end
endtask
