// Reference model imports

import "DPI-C" function void m_init(input int ports, input int classes, input int history, input int streams,
                                    input int depth, input int merge, input int ct_delay, input int verb);
import "DPI-C" function void m_reset_core(input longint cyc);
import "DPI-C" function int m_errors();
import "DPI-C" function int m_frame_build(input longint dmac, input longint smac, input int vlan, input int rtag,
                                          input int etype, input int len, input int uid);
import "DPI-C" function int m_frame_copy(input int id);
import "DPI-C" function void m_frame_set_byte(input int id, input int i, input int v);
import "DPI-C" function void m_frame_set_len(input int id, input int len);
import "DPI-C" function void m_frame_refcs(input int id);
import "DPI-C" function void m_frame_bad_fcs(input int id);
import "DPI-C" function int m_frame_len(input int id);
import "DPI-C" function int m_frame_byte(input int id, input int i);
import "DPI-C" function int m_frame_word(input int id, input int i);
import "DPI-C" function int m_pcap_load(input string path, output int count);
import "DPI-C" function int m_pcap_open(input int p, input string path);
import "DPI-C" function void m_pcap_close();
import "DPI-C" function int m_tags_open(input int p, input string path);
import "DPI-C" function void m_tags_close();
import "DPI-C" function void m_advance(input longint c, input longint ptp);
import "DPI-C" function void m_rx_frame(input int p, input int id, input int flags, input longint sfd_cyc,
                                        input longint sfd_ptp);
import "DPI-C" function void m_rx_code_at(input int p, input int byte_index);
import "DPI-C" function void m_inject(input int id, input int meta, input longint cyc, input longint ptp);
import "DPI-C" function void m_port_optional(input int p);
import "DPI-C" function void m_inflight_optional();
import "DPI-C" function void m_abort_on_reset(input int on);
import "DPI-C" function void m_obs_clear(input int p);
import "DPI-C" function void m_obs_word(input int p, input int w, input int n);
import "DPI-C" function int m_tx_frame(input int p, input longint t_start, input longint t_end, input longint c_start,
                                       input longint c_end, input longint t_sfd);
import "DPI-C" function void m_obs_time(input int p, input longint t, input int n);
import "DPI-C" function void m_strict_gates(input int on);
import "DPI-C" function void m_admission(input int on);
import "DPI-C" function int m_cells_used(input int p);
import "DPI-C" function int m_free_cells();
import "DPI-C" function void m_ts_depth(input int depth);
import "DPI-C" function void m_ts_pop(input int p, input int dir, output int valid, output int ovf, output int seq,
                                      output int msg, output longint stamp);
import "DPI-C" function int m_ts_count(input int p, input int dir);
import "DPI-C" function void m_inject_end(input longint cyc, input longint ptp);
import "DPI-C" function int m_cpu_frame(input int meta0, input int meta1, input int meta2, input int words,
                                         input longint first_cyc, input longint cyc);
import "DPI-C" function int m_final();
import "DPI-C" function int m_expected_count(input int p);
import "DPI-C" function int m_outstanding(input int p);
import "DPI-C" function longint m_counter(input int p, input int k);
import "DPI-C" function longint m_frer_counter(input int s, input int c);
import "DPI-C" function int m_frer_delivered(input int s, input int seq);
import "DPI-C" function int m_gcl_swapped(input int e, input int sec_lo, input int sec_hi, input int ns);
import "DPI-C" function int m_gcl_pending(input int e);
import "DPI-C" function void m_step_applied(input longint cyc, input longint delta);
import "DPI-C" function int m_gate_now(input int e, input longint t);
import "DPI-C" function longint m_gate_margin_min();
import "DPI-C" function int m_apb_write(input int addr, input int data, input int strb, input int err,
                                        input longint t0, input longint t1, input longint cyc);
import "DPI-C" function int m_apb_read(input int addr, input int data, input int err, input longint cyc);
import "DPI-C" function int m_hdr_const(input int i);
import "DPI-C" function void m_expect_raw(input int p, input int id, input longint cyc);
import "DPI-C" function void m_apb_push(input int kind, input int addr, input int data, input int strb,
                                        input int limit);
import "DPI-C" function int m_apb_count();
import "DPI-C" function int m_apb_writes();
import "DPI-C" function void m_apb_peek(output int kind, output int addr, output int data, output int strb,
                                        output int limit);
import "DPI-C" function void m_apb_pop();
import "DPI-C" function void m_set_latency_bound(input longint ns);
import "DPI-C" function void m_work_conserving(input int on);
import "DPI-C" function longint m_work_judged();
import "DPI-C" function longint m_work_idle_max();
