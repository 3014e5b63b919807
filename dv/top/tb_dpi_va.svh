// Merge sublayer imports

import "DPI-C" function int mm_smd_kind(input int b, output int f);
import "DPI-C" function int mm_smd_s(input int f);
import "DPI-C" function int mm_smd_c(input int f);
import "DPI-C" function void mm_reset_all();
import "DPI-C" function void mm_set_min_frag(input int p, input int bytes);
import "DPI-C" function void mm_port_restart(input int p);
import "DPI-C" function int mm_errors();
import "DPI-C" function longint mm_count(input int p, input int k);
import "DPI-C" function void mm_tx_start(input int p, input int smd, input longint t_start, input longint t_sfd);
import "DPI-C" function void mm_tx_word(input int p, input int w, input int n);
import "DPI-C" function int mm_tx_end(input int p, input longint t_end);
import "DPI-C" function int mm_out_len(input int p);
import "DPI-C" function int mm_out_word(input int p, input int i);
import "DPI-C" function longint mm_out_start(input int p);
import "DPI-C" function longint mm_out_sfd(input int p);
import "DPI-C" function int mm_out_frags(input int p);
import "DPI-C" function int mm_open(input int p);
import "DPI-C" function int mm_open_len(input int p);
import "DPI-C" function int mm_pkt_frame(input int p);
import "DPI-C" function int mm_out_frame(input int p);
import "DPI-C" function int mm_build(input int id, input int frag, input int off, input int n, input int final_pkt,
                                     input int bad_check);
import "DPI-C" function int mm_log_count(input int p);
import "DPI-C" function longint mm_log_start(input int p, input int i);
import "DPI-C" function longint mm_log_end(input int p, input int i);
