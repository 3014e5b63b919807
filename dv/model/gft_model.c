/* Greenfield-TSN transaction-level reference model */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "../../include/gft_regs.h"
#include "gft_model_stats.h"

#ifdef __cplusplus
#define DPI extern "C"
#else
#define DPI
#endif

#define MAX_PORTS 17
#define MAX_FRAME 2100
#define MAX_ENGINES 17
#define MAX_GCL 1024
#define MAX_LISTS 64
#define MAX_STREAMS 256
#define FDB_BUCKETS 1024
#define FDB_WAYS 4
#define INF_NS (INT64_C(1) << 62)
#define ORDER_TOL_CYC 48
#define LONGEST_FRAME_NS 16200
/* store-and-forward allowance from the end of reception to the queue */
#define READY_NS 5000

/* Build */
static int np = 8, ncls = 8, nhist = 32, nstreams = 128, gcl_depth = 256;
/* reset value of SW_FWD.CT_DELAY, which the build sets */
static int ct_delay_reset = 48;
static uint32_t merge_mask = 0x3f;
static int verbose = 0;
static int errors = 0;

static void fail(const char *fmt, ...) {
  va_list ap;
  errors++;
  printf("model: ERROR ");
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

static void note(const char *fmt, ...) {
  va_list ap;
  if (!verbose) return;
  printf("model: ");
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
}

/* Expected FCS from zlib's crc32 */
static uint32_t zcrc(const uint8_t *b, int n) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), b, (uInt)n);
}

static uint16_t crc_hqx(const uint8_t *b, int n) {
  uint16_t c = 0xFFFF;
  for (int i = 0; i < n; i++) {
    c ^= (uint16_t)(b[i] << 8);
    for (int k = 0; k < 8; k++) c = (c & 0x8000) ? (uint16_t)((c << 1) ^ 0x1021) : (uint16_t)(c << 1);
  }
  return c;
}

static void put_fcs(uint8_t *b, int n) {
  uint32_t f = zcrc(b, n);
  b[n] = f & 0xff;
  b[n + 1] = (f >> 8) & 0xff;
  b[n + 2] = (f >> 16) & 0xff;
  b[n + 3] = (f >> 24) & 0xff;
}

static int fcs_ok(const uint8_t *b, int len) {
  if (len < 4) return 0;
  uint32_t f = zcrc(b, len - 4);
  uint32_t g = b[len - 4] | (b[len - 3] << 8) | (b[len - 2] << 16) | ((uint32_t)b[len - 1] << 24);
  return f == g;
}

static int fcs_stomped(const uint8_t *b, int len) {
  if (len < 4) return 0;
  uint32_t f = zcrc(b, len - 4);
  uint32_t g = b[len - 4] | (b[len - 3] << 8) | (b[len - 2] << 16) | ((uint32_t)b[len - 1] << 24);
  return (f ^ 0xFFFFFFFFu) == g;
}

/* Frames built for the testbench */
typedef struct {
  uint8_t b[MAX_FRAME];
  int len;
} frame_t;

static frame_t **frames;
static int nframes, cap_frames;

static int frame_alloc(void) {
  if (nframes == cap_frames) {
    cap_frames = cap_frames ? 2 * cap_frames : 1024;
    frames = (frame_t **)realloc(frames, sizeof(frame_t *) * cap_frames);
  }
  frames[nframes] = (frame_t *)calloc(1, sizeof(frame_t));
  return nframes++;
}

/* Registers mirrored by the model */
typedef struct {
  uint32_t ctrl, vlan, pcp_map, latency, preempt, cell_limit;
  uint32_t max_sdu[4];
  uint64_t cnt[32];
  int64_t reset_cyc;
} port_t;

static port_t port[MAX_PORTS];
static uint32_t sw_tick, sw_res, sw_cells, sw_queue, sw_fwd, scratch;
static uint32_t tb_frac, tb_ns, tb_step_lo, tb_step_hi, tb_load_lo, tb_load_hi, tb_load_ns, tb_slew;
/* Set by a rate change: the testbench then follows the time to within 1 ns only */
static int rate_changed;
static uint32_t irq_en, irq_swap_en, irq_ts_en, irq_drop_en;
static uint32_t tbl_cmd, tbl_data[6], tbl_answer[6];
static int tbl_answer_known, tbl_err;
static uint32_t gcl_sel, gcl_index, gcl_gates, gcl_interval, gcl_write;
static int last_cnt_port = -1, last_cnt_k = -1;
static uint32_t latched_hi;
static int learn_drops;

/* Gate engines */
typedef struct {
  int n;
  uint32_t gates[MAX_GCL];
  uint32_t iv[MAX_GCL];
  int64_t s0, cycle, ext;
  int64_t commit_end_ns;
} glist_t;

typedef struct {
  uint32_t adm_gates[MAX_GCL], adm_iv[MAX_GCL];
  uint8_t adm_op[MAX_GCL], oper_op[MAX_GCL];
  uint32_t len, base_lo, base_hi, base_ns, cycle, ext;
  int pending, resolved;
  int64_t commit_t0, commit_t1, commit_cyc;
  uint32_t pend_len, pend_base_lo, pend_base_hi, pend_base_ns, pend_cycle, pend_ext;
  glist_t *hist[MAX_LISTS];
  int nlists;
} engine_t;

static engine_t eng[MAX_ENGINES];

/* Lists installed at their commit when its change time is exact, switched on by a test */
static int swap_at_commit;

/* Copies held behind a head that fits no window, and the deepest class queue of each port */
static int64_t held_copies;
static int queue_depth_max[MAX_PORTS];
static int64_t step_cyc[64];
static int64_t step_ptp[64];
/* time on the new timeline when the testbench saw each step done */
static int64_t step_new[64];
static int nsteps;

/* Forwarding tables */
typedef struct {
  int valid, stat, age;
  uint64_t mac;
  int vid;
  uint32_t mask;
  int64_t refresh_cyc;
} fdb_t;

static fdb_t fdb[FDB_BUCKETS][FDB_WAYS];
static uint32_t vlan_member[4096], vlan_untag[4096];

typedef struct {
  int valid;
  uint64_t mac;
  int vid, stream, cls, cls_valid;
} sentry_t;

static int sbuckets;
static sentry_t stab[2][128][4];
static sentry_t stash[8];

typedef struct {
  uint32_t w[6];
} rule_t;

static rule_t rules[16];

typedef struct {
  uint32_t w[4];
} psfp_t;

static psfp_t psfp[MAX_STREAMS];

typedef struct {
  int pending_seq;
  int acc;
  int ingress;
  int frame;
} rec_t;

typedef struct {
  uint32_t w0, w1, w2;
  int mode, hist_len, keep, rogue_ahead;
  uint32_t split_mask;
  int gen;
  int take_any;
  int rseq;
  uint64_t hbits;
  uint64_t cnt[7];
  uint8_t delivered[65536];
} frer_t;

static frer_t *frer[MAX_STREAMS];
/* Row writes of each stream, since a written row starts a new stream */
static int frer_epoch[MAX_STREAMS];

/* Records of copies awaiting their outcome: seq -> up to two */
typedef struct {
  int stream, seq, frame, used;
  /* row writes of the stream before the record was made */
  int epoch;
  int passed_waiting;
  /* the number was counted lost while this copy was pending */
  int lost;
} frec_t;

#define MAX_RECS 256
static frec_t recs[MAX_RECS];

/*
 * Numbers passed by old records, by stream and row write. A parked partner of
 * an old copy that passed is discarded, because the old copy commits nothing.
 */
#define OLD_PASSED 64
static struct {
  int stream, epoch, seq;
} old_passed[OLD_PASSED];
static int old_passed_next;

/* Expected egress */
typedef struct exp_s {
  int port, cls, len, optional, done, stream, seq, ingress, trap;
  /* Row writes of the stream before the copy was expected */
  int stream_epoch;
  int capture, crec, held;
  /* optional as expected, apart from a hold */
  int optional_given;
  int ct_stomp;
  /* A stomped copy of an RxCode end: its length, and the bytes of the frame it carries (0: any) */
  int stomp_len, stomp_keep;
  /* A stomped copy truncated at a max SDU: the bytes known to lead it (0: the whole copy) */
  int stomp_prefix;
  int64_t enq_cyc, ready_ptp, sfd_ptp;
  /* header cycle of a copy that may have cut through, which takes its place in the class then (0: none) */
  int64_t ct_cyc;
  uint8_t b[MAX_FRAME + 16];
} exp_t;

static exp_t **expq[MAX_PORTS];
static int nexp[MAX_PORTS], cap_exp[MAX_PORTS];

/* Ingress frames in flight in the model */
typedef struct {
  int id, port, flags;
  int64_t sfd_cyc, hdr_cyc, end_cyc, sfd_ptp;
  int hdr_done;
  /* header results */
  int drop, drop_reason, trap, cls, pcp, dei, vid, tagged, has_rtag, seq, stream;
  int frer_role; /* 0 none, 1 accepted, 2 parked */
  uint32_t mask;
  uint32_t mask_sr;
  int split_seq;
  int rec;
  int capture;
  int64_t sfd_raw;
  /* buffer admission */
  int adm_tracked, adm_fail, cells, charged, crec;
  /* a parked copy whose end waits for the accepted copy of its number */
  int waiting, wait_id, wait_port;
  /* a waiting parked copy given up because a second frame of its context started behind it */
  int given_up;
  /* first cycle its end can be taken, after the ends ahead of it in its context */
  int64_t ready_cyc;
  /* cut-through: copies that must or may cut through, and those that left stomped */
  uint32_t ct_sure, ct_maybe, ct_gone, ct_stomp_pushed;
  /* cut-through copies that leave good, as judged at the frame's end */
  uint32_t ct_good_sure, ct_good_maybe;
  /* good cut-through copies seen on the wire before the frame's end was taken */
  uint32_t ct_early;
  /* meter color, and whether the end still owes the meter its charge */
  int meter_color, meter_live;
  /* FRER counter of a discard at the header (-1 none), counted only if the frame ends good */
  int frer_count;
  /* byte of the frame that holds the code of an RxCode end, when the testbench gives it (-1 none) */
  int code_at;
} inflight_t;

#define MAX_INFLIGHT 4096
static inflight_t infl[MAX_INFLIGHT];
static int ninfl;

/* Byte that holds the code of the next frame's RxCode end on port p (-1 none) */
static int rx_code_next[MAX_PORTS];

static int64_t now_cyc, now_ptp;

/* Copies and the frame of the last injection, completed at its last word */
static exp_t *inj_copies[MAX_PORTS];
static int n_inj_copies;
static int inj_pending = -1;

static void adm_reset(void);
static void ts_reset(void);
static void ends_reset(void);
static void ends_mark(int p, exp_t *e);
static void ends_commit(int e, int64_t t0, int64_t t1);

/* Flags from the testbench */
#define RXF_CODE 1
#define RXF_OPTIONAL 2
#define RXF_LOST 4
#define RXF_PREEMPTABLE 8
/* a preempted frame whose reassembly the receiver discarded */
#define RXF_REASSEMBLY 16
/* model only: received while its port was put in soft reset, so it ends with RxAbort */
#define RXF_ABORT 32

/* ---------------------------------------------------------------- */
/* Frame builder */

static uint32_t prng(uint32_t *s) {
  *s ^= *s << 13;
  *s ^= *s >> 17;
  *s ^= *s << 5;
  return *s;
}

DPI int m_frame_build(long long dmac, long long smac, int vlan, int rtag, int etype, int len, int uid) {
  int id = frame_alloc();
  frame_t *f = frames[id];
  uint8_t *b = f->b;
  int n = 0;
  for (int i = 5; i >= 0; i--) b[n++] = (uint8_t)(dmac >> (8 * i));
  for (int i = 5; i >= 0; i--) b[n++] = (uint8_t)(smac >> (8 * i));
  if (vlan >= 0) {
    b[n++] = 0x81;
    b[n++] = 0x00;
    b[n++] = (uint8_t)(vlan >> 8);
    b[n++] = (uint8_t)vlan;
  }
  if (rtag >= 0) {
    b[n++] = 0xF1;
    b[n++] = 0xC1;
    b[n++] = 0;
    b[n++] = 0;
    b[n++] = (uint8_t)(rtag >> 8);
    b[n++] = (uint8_t)rtag;
  }
  b[n++] = (uint8_t)(etype >> 8);
  b[n++] = (uint8_t)etype;
  if (len > MAX_FRAME - 4) len = MAX_FRAME - 4;
  uint32_t s = (uint32_t)uid * 2654435761u + 12345u;
  if (!s) s = 1;
  /* unique tag first, then pseudo-random bytes */
  int body = len - 4;
  for (int k = 0; k < 4 && n < body; k++) b[n++] = (uint8_t)(uid >> (24 - 8 * k));
  while (n < body) b[n++] = (uint8_t)prng(&s);
  if (body < n) n = body < 0 ? 0 : n;
  put_fcs(b, body);
  f->len = len;
  return id;
}

/* Copy of a frame with a change, for error injection */
DPI int m_frame_copy(int id) {
  int c = frame_alloc();
  memcpy(frames[c], frames[id], sizeof(frame_t));
  return c;
}

DPI void m_frame_set_byte(int id, int i, int v) {
  if (i < MAX_FRAME) frames[id]->b[i] = (uint8_t)v;
}

DPI void m_frame_set_len(int id, int len) { frames[id]->len = len; }

DPI void m_frame_refcs(int id) {
  frame_t *f = frames[id];
  put_fcs(f->b, f->len - 4);
}

DPI void m_frame_bad_fcs(int id) {
  frame_t *f = frames[id];
  f->b[f->len - 1] ^= 0x5a;
}

DPI int m_frame_len(int id) { return frames[id]->len; }

DPI int m_frame_byte(int id, int i) { return frames[id]->b[i]; }

/* Four bytes from i, lane 0 first; lanes past the end read zero */
DPI int m_frame_word(int id, int i) {
  frame_t *f = frames[id];
  uint32_t w = 0;
  for (int k = 0; k < 4; k++)
    if (i + k < f->len) w |= (uint32_t)f->b[i + k] << (8 * k);
  return (int)w;
}

/* Load frames from a classic pcap file; returns the first id and the count */
DPI int m_pcap_load(const char *path, int *count) {
  FILE *fp = fopen(path, "rb");
  uint8_t gh[24], rh[16];
  int first = -1;
  *count = 0;
  if (!fp) {
    fail("cannot open pcap %s", path);
    return -1;
  }
  if (fread(gh, 1, 24, fp) != 24 || gh[0] != 0xd4 || gh[1] != 0xc3) {
    fail("pcap %s has no little-endian microsecond header", path);
    fclose(fp);
    return -1;
  }
  while (fread(rh, 1, 16, fp) == 16) {
    uint32_t incl = rh[8] | (rh[9] << 8) | (rh[10] << 16) | ((uint32_t)rh[11] << 24);
    int id = frame_alloc();
    if (first < 0) first = id;
    if (incl > MAX_FRAME) {
      fail("pcap record too long");
      break;
    }
    if (fread(frames[id]->b, 1, incl, fp) != incl) {
      fail("pcap %s truncated", path);
      break;
    }
    frames[id]->len = (int)incl;
    (*count)++;
  }
  fclose(fp);
  return first;
}

/* pcap writer for egress captures */
static FILE *pcap_out[MAX_PORTS + 1];

DPI int m_pcap_open(int p, const char *path) {
  uint8_t gh[24] = {0xd4, 0xc3, 0xb2, 0xa1, 2, 0, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0xff, 0xff, 0, 0, 1, 0, 0, 0};
  if (p < 0 || p > MAX_PORTS) return 1;
  pcap_out[p] = fopen(path, "wb");
  if (!pcap_out[p]) return 1;
  fwrite(gh, 1, 24, pcap_out[p]);
  return 0;
}

static void pcap_write(int p, const uint8_t *b, int len, int64_t t_ns) {
  uint8_t rh[16];
  uint32_t sec = (uint32_t)(t_ns / 1000000000), usec = (uint32_t)((t_ns % 1000000000) / 1000);
  uint32_t l = (uint32_t)len;
  if (!pcap_out[p]) return;
  for (int k = 0; k < 4; k++) {
    rh[k] = (uint8_t)(sec >> (8 * k));
    rh[4 + k] = (uint8_t)(usec >> (8 * k));
    rh[8 + k] = (uint8_t)(l >> (8 * k));
    rh[12 + k] = (uint8_t)(l >> (8 * k));
  }
  fwrite(rh, 1, 16, pcap_out[p]);
  fwrite(b, 1, len, pcap_out[p]);
}

DPI void m_pcap_close(void) {
  for (int p = 0; p <= MAX_PORTS; p++)
    if (pcap_out[p]) {
      fclose(pcap_out[p]);
      pcap_out[p] = 0;
    }
}

/* Expected tags of the frames sent on a port, one line each */
static FILE *tags_out[MAX_PORTS + 1];

DPI int m_tags_open(int p, const char *path) {
  tags_out[p] = fopen(path, "w");
  return tags_out[p] ? 0 : 1;
}

static void tags_write(int p, const uint8_t *b, int len) {
  int vid = -1, pcp = -1, seq = -1, o = 12;
  if (!tags_out[p] || len < 18) return;
  if (b[o] == 0x81 && b[o + 1] == 0x00) {
    pcp = b[o + 2] >> 5;
    vid = ((b[o + 2] & 0xf) << 8) | b[o + 3];
    o += 4;
  }
  if (b[o] == 0xF1 && b[o + 1] == 0xC1) seq = (b[o + 4] << 8) | b[o + 5];
  fprintf(tags_out[p], "%d %d %d\n", vid, pcp, seq);
}

DPI void m_tags_close(void) {
  for (int p = 0; p <= MAX_PORTS; p++)
    if (tags_out[p]) {
      fclose(tags_out[p]);
      tags_out[p] = 0;
    }
}

/* ---------------------------------------------------------------- */
/* Reset and build */

static uint32_t pcp_map_reset(void) {
  uint32_t m = 0;
  for (int i = 0; i < 8; i++) m |= (uint32_t)((i * ncls) / 8) << (3 * i);
  return m;
}

static uint32_t sw_cells_reset(void) {
  int cells = 1024;
  return 32u | ((uint32_t)(cells - 32 * ncls) << 16);
}

static void free_lists(void) {
  for (int e = 0; e < MAX_ENGINES; e++) {
    for (int i = 0; i < eng[e].nlists; i++) free(eng[e].hist[i]);
    memset(&eng[e], 0, sizeof(engine_t));
  }
}

static void clear_expected(void) {
  for (int p = 0; p < MAX_PORTS; p++) {
    for (int i = 0; i < nexp[p]; i++) free(expq[p][i]);
    nexp[p] = 0;
  }
}

DPI void m_reset_core(long long cyc) {
  vb_reset(cyc);
  for (int p = 0; p < MAX_PORTS; p++) {
    memset(&port[p], 0, sizeof(port_t));
    port[p].vlan = 1;
    port[p].pcp_map = pcp_map_reset();
    port[p].preempt = 0xff;
    for (int k = 0; k < 4; k++) port[p].max_sdu[k] = 0x05EE05EEu;
    port[p].cell_limit = 0x400;
    rx_code_next[p] = -1;
  }
  sw_tick = 0x50;
  sw_res = 0;
  sw_cells = sw_cells_reset();
  sw_queue = 0x40;
  sw_fwd = (uint32_t)(ct_delay_reset << 8) | (1u << 16);
  scratch = 0;
  tb_frac = 0x80000000u;
  tb_ns = 12;
  rate_changed = 0;
  tb_step_lo = tb_step_hi = tb_load_lo = tb_load_hi = tb_load_ns = tb_slew = 0;
  irq_en = irq_swap_en = irq_ts_en = irq_drop_en = 0;
  tbl_cmd = 0;
  memset(tbl_data, 0, sizeof(tbl_data));
  memset(tbl_answer, 0, sizeof(tbl_answer));
  tbl_answer_known = 0;
  tbl_err = 0;
  gcl_sel = gcl_index = gcl_gates = gcl_interval = gcl_write = 0;
  last_cnt_port = -1;
  learn_drops = 0;
  free_lists();
  nsteps = 0;
  held_copies = 0;
  memset(queue_depth_max, 0, sizeof(queue_depth_max));
  memset(fdb, 0, sizeof(fdb));
  memset(vlan_member, 0, sizeof(vlan_member));
  memset(vlan_untag, 0, sizeof(vlan_untag));
  memset(stab, 0, sizeof(stab));
  memset(stash, 0, sizeof(stash));
  memset(rules, 0, sizeof(rules));
  memset(psfp, 0, sizeof(psfp));
  for (int s = 0; s < MAX_STREAMS; s++) {
    free(frer[s]);
    frer[s] = 0;
  }
  memset(recs, 0, sizeof(recs));
  for (int i = 0; i < OLD_PASSED; i++) old_passed[i].stream = -1;
  ninfl = 0;
  clear_expected();
  adm_reset();
  ts_reset();
  ends_reset();
  n_inj_copies = 0;
  inj_pending = -1;
  now_cyc = cyc;
}

DPI void m_init(int ports, int classes, int history, int streams, int depth, int merge, int ct_delay, int verb) {
  np = ports;
  ct_delay_reset = ct_delay;
  ncls = classes;
  nhist = history;
  nstreams = streams;
  gcl_depth = depth;
  merge_mask = (uint32_t)merge;
  verbose = verb;
  sbuckets = nstreams / 2;
  vb_init(np, ncls, nstreams, fail, note);
  m_reset_core(0);

  /* check the CRC against the standard check value */
  if (zcrc((const uint8_t *)"123456789", 9) != 0xCBF43926u) fail("CRC-32 of \"123456789\" is not CBF43926");
}

DPI int m_errors(void) { return errors; }

/* ---------------------------------------------------------------- */
/* Gate timeline */

static int list_state(const glist_t *L, int64_t sk, int64_t t, uint32_t *gates, int64_t *next) {
  int64_t o = t - sk, cum = 0;
  int last = -1;
  for (int i = 0; i < L->n; i++) {
    if (cum >= L->cycle) break;
    last = i;
    int64_t end = cum + L->iv[i];
    if (i == L->n - 1 || end >= L->cycle) end = L->cycle;
    if (o < end) {
      *gates = L->gates[i];
      *next = sk + end;
      return i;
    }
    cum += L->iv[i];
  }
  *gates = last >= 0 ? L->gates[last] : 0xffff;
  *next = sk + L->cycle;
  return last;
}

static uint32_t end_state(const glist_t *L) {
  int64_t cum = 0;
  int last = 0;
  for (int i = 0; i < L->n; i++) {
    if (cum >= L->cycle) break;
    last = i;
    cum += L->iv[i];
  }
  return L->gates[last];
}

static int64_t floordiv(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

/* Gate bits of engine e at PTP time t, and the time of the next possible change */
static uint32_t gate_at(int e, int64_t t, int64_t *next) {
  engine_t *E = &eng[e];
  int i = E->nlists - 1;
  while (i >= 0 && E->hist[i]->s0 > t) i--;
  if (i < 0) {
    *next = E->nlists ? E->hist[0]->s0 : INF_NS;
    return 0xffff;
  }
  const glist_t *L = E->hist[i];
  int64_t s0n = i + 1 < E->nlists ? E->hist[i + 1]->s0 : INF_NS;
  int64_t ext = i + 1 < E->nlists ? E->hist[i + 1]->ext : 0;
  int64_t k = floordiv(t - L->s0, L->cycle);
  int64_t sk = L->s0 + k * L->cycle;
  uint32_t g;
  int64_t nx;
  if (s0n != INF_NS && k >= 1 && s0n > sk && s0n < sk + L->cycle && s0n - sk < ext) {
    *next = s0n;
    return end_state(L);
  }
  list_state(L, sk, t, &g, &nx);
  if (nx > s0n) nx = s0n;
  *next = nx;
  return g;
}

/* First time in [t0, t1] where gate bit c of engine e is closed, or INF */
static int64_t first_closed(int e, int c, int64_t t0, int64_t t1) {
  int64_t t = t0, nx;
  for (int guard = 0; guard < 100000 && t <= t1; guard++) {
    uint32_t g = gate_at(e, t, &nx);
    if (!((g >> c) & 1)) return t;
    if (nx <= t) nx = t + 1;
    t = nx;
  }
  return INF_NS;
}

/* Earliest t >= from at which a frame of wire time w fits with its first byte at t + lead */
static int64_t earliest_fit(int e, int c, int64_t from, int64_t w, int64_t lead) {
  int64_t t = from, nx;
  for (int guard = 0; guard < 100000; guard++) {
    uint32_t g = gate_at(e, t, &nx);
    if ((g >> c) & 1) {
      int64_t close = first_closed(e, c, t, t + lead + w + 25);
      if (close == INF_NS) return t;
      t = close;
    } else {
      if (nx <= t) nx = t + 1;
      t = nx;
    }
    if (t > from + INT64_C(10000000000)) break;
  }
  return INF_NS;
}

DPI int m_gate_now(int e, long long t) {
  int64_t nx;
  return (int)gate_at(e, t, &nx);
}

/* ---------------------------------------------------------------- */
/* Forwarding helpers */

static uint64_t get_mac(const uint8_t *b) {
  uint64_t m = 0;
  for (int i = 0; i < 6; i++) m = (m << 8) | b[i];
  return m;
}

static void hash_key(uint64_t mac, int vid, uint8_t *k) {
  for (int i = 0; i < 6; i++) k[i] = (uint8_t)(mac >> (40 - 8 * i));
  k[6] = (uint8_t)((vid >> 8) & 0xf);
  k[7] = (uint8_t)vid;
}

static int fdb_bucket(uint64_t mac, int vid) {
  uint8_t k[8];
  hash_key(mac, vid, k);
  return (int)(zcrc(k, 8) & (FDB_BUCKETS - 1));
}

/* A bucket visit is never due sooner than 32 cycles after the previous one */
/*
 * Cycles of one sweep: a visit every AGE_PERIOD ticks but never sooner than
 * 32 cycles after the previous one. When the floor holds a visit back, the
 * ticks of the next period count from a cycle between ticks, so that visit
 * can come up to one tick less a cycle later.
 */
#define AGE_VISIT_MIN 32
static int64_t sweep_cycles(int latest) {
  int64_t div = sw_tick & 0xffff;
  int64_t age = sw_tick >> 16;
  if (div < 1) div = 1;
  if (!age) return 0;
  int64_t visit = age * div < AGE_VISIT_MIN ? AGE_VISIT_MIN : age * div;
  int64_t slack = latest && age * div < AGE_VISIT_MIN ? div - 1 : 0;
  return (visit + slack) * FDB_BUCKETS;
}

/* Aging: an entry not refreshed goes between one and two sweeps after its refresh */
static void fdb_age_check(int b, int w) {
  fdb_t *f = &fdb[b][w];
  int64_t sw = sweep_cycles(0), sw_late = sweep_cycles(1);
  if (!f->valid || f->stat || sw == 0) return;
  int64_t age = now_cyc - f->refresh_cyc;
  if (age > 2 * sw_late + 64) {
    note("aged out %012llx vid %d", (unsigned long long)f->mac, f->vid);
    f->valid = 0;
  } else if (age > sw - 64) {
    fail("FDB entry %012llx vid %d looked up %lld cycles after its refresh, inside the aging band of "
         "one to two sweeps (%lld cycles): the test cannot know the outcome",
         (unsigned long long)f->mac, f->vid, (long long)age, (long long)sw);
  }
}

static fdb_t *fdb_find(uint64_t mac, int vid) {
  int b = fdb_bucket(mac, vid);
  for (int w = 0; w < FDB_WAYS; w++) {
    fdb_age_check(b, w);
    if (fdb[b][w].valid && fdb[b][w].mac == mac && fdb[b][w].vid == vid) return &fdb[b][w];
  }
  return 0;
}

static int fdb_insert(uint64_t mac, int vid, uint32_t mask, int stat) {
  int b = fdb_bucket(mac, vid);
  for (int w = 0; w < FDB_WAYS; w++) fdb_age_check(b, w);
  for (int w = 0; w < FDB_WAYS; w++)
    if (fdb[b][w].valid && fdb[b][w].mac == mac && fdb[b][w].vid == vid) {
      fdb[b][w].mask = mask;
      fdb[b][w].stat = stat;
      fdb[b][w].age = 1;
      fdb[b][w].refresh_cyc = now_cyc;
      return 0;
    }
  for (int w = 0; w < FDB_WAYS; w++)
    if (!fdb[b][w].valid) {
      fdb[b][w].valid = 1;
      fdb[b][w].mac = mac;
      fdb[b][w].vid = vid;
      fdb[b][w].mask = mask;
      fdb[b][w].stat = stat;
      fdb[b][w].age = 1;
      fdb[b][w].refresh_cyc = now_cyc;
      return 0;
    }
  return 1;
}

static void learn(uint64_t smac, int vid, int p) {
  fdb_t *f = fdb_find(smac, vid);
  if (f) {
    if (f->stat) return;
    f->mask = 1u << p;
    f->age = 1;
    f->refresh_cyc = now_cyc;
    return;
  }
  if (fdb_insert(smac, vid, 1u << p, 0)) learn_drops++;
}

static uint32_t port_up_mask(void) {
  uint32_t m = 0;
  for (int p = 0; p <= np; p++)
    if ((port[p].ctrl & 1) && !(port[p].ctrl & 2)) m |= 1u << p;
  return m;
}

static uint32_t port_enabled_mask(void) {
  uint32_t m = 0;
  for (int p = 0; p <= np; p++)
    if (port[p].ctrl & 1) m |= 1u << p;
  return m;
}

static int stream_lookup(uint64_t dmac, int vid, int pcp, int p, int *cls, int *cls_valid) {
  uint8_t k[8];
  hash_key(dmac, vid, k);
  int b0 = (int)(zcrc(k, 8) % (uint32_t)sbuckets), b1 = (int)(crc_hqx(k, 8) % (uint32_t)sbuckets);
  for (int w = 0; w < 4; w++) {
    sentry_t *s = &stab[0][b0][w];
    if (s->valid && s->mac == dmac && s->vid == vid) {
      *cls = s->cls;
      *cls_valid = s->cls_valid;
      return s->stream;
    }
    s = &stab[1][b1][w];
    if (s->valid && s->mac == dmac && s->vid == vid) {
      *cls = s->cls;
      *cls_valid = s->cls_valid;
      return s->stream;
    }
  }
  for (int i = 0; i < 8; i++)
    if (stash[i].valid && stash[i].mac == dmac && stash[i].vid == vid) {
      *cls = stash[i].cls;
      *cls_valid = stash[i].cls_valid;
      return stash[i].stream;
    }
  for (int r = 0; r < 16; r++) {
    uint32_t *w = rules[r].w;
    uint64_t rmac = w[0] | ((uint64_t)(w[1] & 0xffff) << 32);
    int rvid = (w[1] >> 16) & 0xfff, rpcp = (w[1] >> 28) & 7, rport = ((w[1] >> 31) | (w[2] << 1)) & 0x1f;
    uint64_t mmask = ((uint64_t)(w[2] >> 4)) | ((uint64_t)(w[3] & 0xfffff) << 28);
    int vmask = (w[3] >> 20) & 0xfff, pmask = w[4] & 7, match_port = (w[4] >> 3) & 1;
    int stream = (w[4] >> 4) & 0xff, rcls = (w[4] >> 12) & 7, rcv = (w[4] >> 15) & 1, valid = (w[4] >> 16) & 1;
    mmask &= 0xffffffffffffULL;
    if (!valid) continue;
    if ((dmac & mmask) != (rmac & mmask)) continue;
    if ((vid & vmask) != (rvid & vmask)) continue;
    if ((pcp & pmask) != (rpcp & pmask)) continue;
    if (match_port && rport != p) continue;
    *cls = rcls;
    *cls_valid = rcv;
    return stream;
  }
  return -1;
}

static int stream_add(uint64_t mac, int vid, int stream, int cls, int cv) {
  uint8_t k[8];
  hash_key(mac, vid, k);
  int b[2];
  b[0] = (int)(zcrc(k, 8) % (uint32_t)sbuckets);
  b[1] = (int)(crc_hqx(k, 8) % (uint32_t)sbuckets);
  sentry_t ne;
  ne.valid = 1;
  ne.mac = mac;
  ne.vid = vid;
  ne.stream = stream;
  ne.cls = cls;
  ne.cls_valid = cv;
  for (int bank = 0; bank < 2; bank++)
    for (int w = 0; w < 4; w++) {
      sentry_t *s = &stab[bank][b[bank]][w];
      if (s->valid && s->mac == mac && s->vid == vid) {
        *s = ne;
        return 0;
      }
    }
  for (int i = 0; i < 8; i++)
    if (stash[i].valid && stash[i].mac == mac && stash[i].vid == vid) {
      stash[i] = ne;
      return 0;
    }
  int fill[2] = {0, 0};
  for (int bank = 0; bank < 2; bank++)
    for (int w = 0; w < 4; w++) fill[bank] += stab[bank][b[bank]][w].valid;
  int bank = fill[1] < fill[0] ? 1 : 0;
  if (fill[bank] < 4) {
    for (int w = 0; w < 4; w++)
      if (!stab[bank][b[bank]][w].valid) {
        stab[bank][b[bank]][w] = ne;
        return 0;
      }
  }
  for (int i = 0; i < 8; i++)
    if (!stash[i].valid) {
      stash[i] = ne;
      return 0;
    }
  return 1;
}

static int stream_del(uint64_t mac, int vid) {
  uint8_t k[8];
  hash_key(mac, vid, k);
  int b[2];
  b[0] = (int)(zcrc(k, 8) % (uint32_t)sbuckets);
  b[1] = (int)(crc_hqx(k, 8) % (uint32_t)sbuckets);
  for (int bank = 0; bank < 2; bank++)
    for (int w = 0; w < 4; w++) {
      sentry_t *s = &stab[bank][b[bank]][w];
      if (s->valid && s->mac == mac && s->vid == vid) {
        s->valid = 0;
        return 0;
      }
    }
  for (int i = 0; i < 8; i++)
    if (stash[i].valid && stash[i].mac == mac && stash[i].vid == vid) {
      stash[i].valid = 0;
      return 0;
    }
  return 1;
}

/* ---------------------------------------------------------------- */
/* Counters */

static void count(int p, int k, uint64_t v) {
  if (p >= 0 && p <= np && k < 32) port[p].cnt[k] += v;
}

static void count_drop(int p, int r) { count(p, GFT_CNT_DROP(r), 1); }

/* Drops whose count a test derives itself where the model does not follow their cause */
DPI void m_drop_add(int p, int r, int n) { count(p, GFT_CNT_DROP(r), (uint64_t)n); }

/* ---------------------------------------------------------------- */
/* Buffer admission, maximum residence and timestamp FIFOs */

#define TOTAL_CELLS 1024
#define MAX_CREC 4096
#define CELL_BYTES 128
#define CYCLE_NS 12.5

/* Cells of one stored frame, released when its last admitted copy has left */
typedef struct {
  int used, port, cls, cells, charged, copies;
} crec_t;

static crec_t crecs[MAX_CREC];
static int adm_on;
static int cells_port[MAX_PORTS], cells_cls[8], cells_free = TOTAL_CELLS;
static int qcount[MAX_PORTS][8];
static int64_t res_busy[MAX_PORTS];

static void adm_reset(void) {
  memset(crecs, 0, sizeof(crecs));
  memset(cells_port, 0, sizeof(cells_port));
  memset(cells_cls, 0, sizeof(cells_cls));
  memset(qcount, 0, sizeof(qcount));
  memset(res_busy, 0, sizeof(res_busy));
  cells_free = TOTAL_CELLS;
}

/*
 * The admission model grants a frame's first cell and its class charge at its
 * header and its later cells at its end, so it is exact only while no two
 * tracked frames are received at the same time. It fails when they overlap.
 */
DPI void m_admission(int on) { adm_on = on; }

DPI int m_cells_used(int p) { return cells_port[p]; }

DPI int m_free_cells(void) { return cells_free; }

static int cell_reserve(void) { return (int)(sw_cells & 0x7ff); }

static int shared_limit(void) { return (int)((sw_cells >> 16) & 0x7ff); }

static int queue_limit(void) {
  int q = (int)(sw_queue & 0xff);
  return q > 64 ? 64 : q;
}

static int shared_pool(void) {
  int s = 0, r = cell_reserve();
  for (int c = 0; c < ncls; c++)
    if (cells_cls[c] > r) s += cells_cls[c] - r;
  return s;
}

static int class_grants(int c) { return cells_cls[c] < cell_reserve() || shared_pool() < shared_limit(); }

/* Frames are stored without their FCS */
static int frame_cells(int len) { return (len - 4 + CELL_BYTES - 1) / CELL_BYTES; }

static void adm_header(inflight_t *fi) {
  int p = fi->port, lim = (int)(port[p].cell_limit & 0x7ff);
  for (int i = 0; i < ninfl; i++)
    if (&infl[i] != fi && infl[i].adm_tracked)
      fail("admission: frames from port %d and port %d are received at the same time, so the order of their cell "
           "grants is not known",
           infl[i].port, p);
  fi->adm_tracked = 1;
  fi->crec = -1;
  if (cells_free == 0) {
    fi->adm_fail = GFT_DROP_CLASS_CELLS;
    return;
  }
  if (cells_port[p] >= lim) {
    fi->adm_fail = GFT_DROP_PORT_CELLS;
    return;
  }
  cells_port[p]++;
  cells_free--;
  fi->cells = 1;
  if (cells_port[p] >= lim || cells_free == 0)
    fail("admission: port %d reaches its cell limit with the first cell of a frame, where the rules for the class "
         "charge at the decision leave the outcome open",
         p);
  if (!class_grants(fi->cls)) {
    fi->adm_fail = GFT_DROP_CLASS_CELLS;
    return;
  }
  cells_cls[fi->cls] += fi->cells;
  fi->charged = 1;
  note("admission: port %d class %d first cell, port holds %d, class %d, pool %d", p, fi->cls, cells_port[p],
       cells_cls[fi->cls], shared_pool());
}

/* The later cells at the frame's end: returns the drop reason or 0 */
static int adm_end(inflight_t *fi) {
  const frame_t *f = frames[fi->id];
  int p = fi->port, lim = (int)(port[p].cell_limit & 0x7ff);
  if (fi->adm_fail) return fi->adm_fail;
  int need = frame_cells(f->len);
  while (fi->cells < need) {
    if (cells_free == 0 || cells_port[p] >= lim || !class_grants(fi->cls)) {
      note("admission: port %d frame refused cell %d of %d", p, fi->cells + 1, need);
      return GFT_DROP_TRUNCATED;
    }
    cells_port[p]++;
    cells_cls[fi->cls]++;
    cells_free--;
    fi->cells++;
  }
  for (int i = 0; i < MAX_CREC; i++)
    if (!crecs[i].used) {
      crecs[i].used = 1;
      crecs[i].port = p;
      crecs[i].cls = fi->cls;
      crecs[i].cells = fi->cells;
      crecs[i].charged = fi->charged;
      crecs[i].copies = 0;
      fi->crec = i;
      return 0;
    }
  fail("admission: model ran out of cell records");
  return 0;
}

static void cells_release(int p, int cls, int cells, int charged) {
  cells_port[p] -= cells;
  cells_free += cells;
  if (charged) cells_cls[cls] -= cells;
}

/* After the frame's end: free its cells when no copy was admitted */
static void adm_finish(inflight_t *fi) {
  if (!fi->adm_tracked) return;
  if (fi->crec >= 0 && crecs[fi->crec].copies > 0) return;
  cells_release(fi->port, fi->cls, fi->cells, fi->charged);
  if (fi->crec >= 0) crecs[fi->crec].used = 0;
  fi->crec = -1;
}

/* A copy left or was dropped at dequeue */
static void adm_copy_gone(exp_t *e) {
  if (e->crec < 0) return;
  crec_t *r = &crecs[e->crec];
  if (qcount[e->port][e->cls] > 0) qcount[e->port][e->cls]--;
  e->crec = -1;
  if (--r->copies == 0) {
    cells_release(r->port, r->cls, r->cells, r->charged);
    r->used = 0;
  }
}

/* Queue check of one copy: 0 admitted, else 1 (dropped and counted) */
static int adm_queue(const inflight_t *fi, int d, exp_t *e) {
  e->crec = -1;
  if (!adm_on || !fi->adm_tracked || fi->crec < 0) return 0;
  if (qcount[d][fi->cls] >= queue_limit()) {
    count_drop(d, GFT_DROP_QUEUE_FULL);
    note("admission: port %d class %d queue full", d, fi->cls);
    return 1;
  }
  qcount[d][fi->cls]++;
  crecs[fi->crec].copies++;
  e->crec = fi->crec;
  return 0;
}

static int64_t first_open(int e, int c, int64_t t) {
  int64_t nx;
  for (int guard = 0; guard < 1000000; guard++) {
    uint32_t g = gate_at(e, t, &nx);
    if ((g >> c) & 1) return t;
    if (nx <= t) nx = t + 1;
    t = nx;
  }
  return INF_NS;
}

/* Whether a frame of wire time w fits anywhere between from and until */
static int fits_within(int e, int c, int64_t from, int64_t until, int64_t w) {
  int64_t t = from, nx;
  for (int guard = 0; guard < 1000000 && t <= until; guard++) {
    uint32_t g = gate_at(e, t, &nx);
    if ((g >> c) & 1) {
      int64_t close = first_closed(e, c, t, t + 400 + w + 25);
      if (close == INF_NS) return 1;
      t = close;
    } else {
      if (nx <= t) nx = t + 1;
      t = nx;
    }
  }
  return 0;
}

/*
 * Maximum residence: bound the dequeue of a copy from its gate timeline and
 * the copies queued ahead of it on the port, and turn both ends into ticks.
 * Returns 1 when the copy is old at its earliest dequeue, 0 when it is young
 * at its latest, and fails when the bounds straddle the limit.
 */
static int residence_expired(const inflight_t *fi, int d, int len) {
  int64_t lim = sw_res & 0xffff;
  int64_t div = sw_tick & 0xffff;
  if (!lim || d >= np) return 0;
  if (div < 1) div = 1;
  int64_t ready = fi->sfd_raw + (int64_t)frames[fi->id]->len * 8;
  int64_t w = (int64_t)(8 + len) * 8;
  int64_t lo = first_open(d, fi->cls, ready);
  int64_t from = ready + READY_NS > res_busy[d] ? ready + READY_NS : res_busy[d];
  int64_t fit = earliest_fit(d, fi->cls, from, w, 400);
  if (lo == INF_NS || fit == INF_NS) return 0;
  int64_t hi = fit + 400 + 1000;
  int64_t age_lo = (int64_t)((double)(lo - fi->sfd_raw) / CYCLE_NS) / div - 1;
  int64_t age_hi = (int64_t)((double)(hi - fi->sfd_raw) / CYCLE_NS) / div + 2;
  if (age_lo > lim) {
    note("residence: copy for port %d aged at least %lld ticks at dequeue, limit %lld", d, (long long)age_lo,
         (long long)lim);
    res_busy[d] = (lo > res_busy[d] ? lo : res_busy[d]) + 200;
    return 1;
  }
  if (age_hi > lim)
    fail("residence: copy for port %d from port %d is %lld to %lld ticks old at its dequeue, around the limit of %lld, "
         "so the test cannot know its outcome",
         d, fi->port, (long long)age_lo, (long long)age_hi, (long long)lim);
  res_busy[d] = hi + w + 200;
  return 0;
}

/* Timestamp FIFOs: index 0 receive, 1 transmit */
#define TS_MAX 16
typedef struct {
  int64_t stamp;
  int seq, msg;
} tsent_t;

static tsent_t tsq[2][MAX_PORTS][TS_MAX];
static int tsn[2][MAX_PORTS], tsovf[2][MAX_PORTS];
static int ts_depth = 4;

DPI void m_ts_depth(int depth) { ts_depth = depth > TS_MAX ? TS_MAX : depth; }

static void ts_reset(void) {
  memset(tsn, 0, sizeof(tsn));
  memset(tsovf, 0, sizeof(tsovf));
}

static void ts_push(int dir, int p, int64_t stamp, int seq, int msg) {
  if (tsn[dir][p] >= ts_depth) {
    tsovf[dir][p] = 1;
    note("%s timestamp FIFO of port %d full, entry lost", dir ? "transmit" : "receive", p);
    return;
  }
  tsent_t *t = &tsq[dir][p][tsn[dir][p]++];
  t->stamp = stamp;
  t->seq = seq;
  t->msg = msg;
  note("%s timestamp of port %d: %lld ns seq %d type %d", dir ? "transmit" : "receive", p, (long long)stamp, seq, msg);
}

/* PTP fields of a frame: returns 1 for a PTP message, with its type and sequenceId */
static int ptp_fields(const uint8_t *b, int len, int *msg, int *seq) {
  int o = 12;
  if (len >= 18 && b[12] == 0x81 && b[13] == 0x00) o = 16;
  if (len >= o + 8 && b[o] == 0xF1 && b[o + 1] == 0xC1) o += 6;
  if (len < o + 2 + 32 || b[o] != 0x88 || b[o + 1] != 0xF7) return 0;
  *msg = b[o + 2] & 0xf;
  *seq = (b[o + 2 + 30] << 8) | b[o + 2 + 31];
  return 1;
}

/* The model's pop: valid, overflow, entry */
DPI void m_ts_pop(int p, int dir, int *valid, int *ovf, int *seq, int *msg, long long *stamp) {
  *valid = tsn[dir][p] > 0;
  *ovf = tsovf[dir][p] && *valid;
  *seq = *msg = 0;
  *stamp = 0;
  if (!*valid) return;
  tsovf[dir][p] = 0;
  *seq = tsq[dir][p][0].seq;
  *msg = tsq[dir][p][0].msg;
  *stamp = tsq[dir][p][0].stamp;
  memmove(&tsq[dir][p][0], &tsq[dir][p][1], sizeof(tsent_t) * (size_t)(TS_MAX - 1));
  tsn[dir][p]--;
}

DPI int m_ts_count(int p, int dir) { return tsn[dir][p]; }

static uint32_t irq_ts_value(void) {
  uint32_t v = 0;
  for (int p = 0; p < np; p++) {
    if (tsn[0][p]) v |= 1u << p;
    if (tsn[1][p]) v |= 1u << (16 + p);
  }
  return v;
}

/* ---------------------------------------------------------------- */
/* Expected egress */

static void push_expected(int p, exp_t *e) {
  if (nexp[p] == cap_exp[p]) {
    cap_exp[p] = cap_exp[p] ? 2 * cap_exp[p] : 256;
    expq[p] = (exp_t **)realloc(expq[p], sizeof(exp_t *) * cap_exp[p]);
  }
  expq[p][nexp[p]++] = e;
}

static int64_t wire_ns(int len);

/* Build the edited copy of frame f for port d */
static int edit_copy(const inflight_t *fi, int d, uint8_t *out, int rtag_op, int rseq) {
  const frame_t *f = frames[fi->id];
  const uint8_t *b = f->b;
  int body = f->len - 4, n = 0, o = 12;
  memcpy(out, b, 12);
  n = 12;
  if (fi->tagged) o += 4;
  int had_rtag = (o + 6 <= body && b[o] == 0xF1 && b[o + 1] == 0xC1);
  int untag = (vlan_untag[fi->vid] >> d) & 1;
  if (!untag) {
    out[n++] = 0x81;
    out[n++] = 0x00;
    out[n++] = (uint8_t)((fi->pcp << 5) | (fi->dei << 4) | ((fi->vid >> 8) & 0xf));
    out[n++] = (uint8_t)fi->vid;
  }
  /* rtag_op: 0 keep as received, 1 insert, 2 remove */
  if (rtag_op == 1) {
    out[n++] = 0xF1;
    out[n++] = 0xC1;
    out[n++] = 0;
    out[n++] = 0;
    out[n++] = (uint8_t)(rseq >> 8);
    out[n++] = (uint8_t)rseq;
    if (had_rtag) o += 6;
  } else if (rtag_op == 2 && had_rtag) {
    o += 6;
  }
  memcpy(out + n, b + o, body - o);
  n += body - o;
  while (n < 60) out[n++] = 0;
  put_fcs(out, n);
  return n + 4;
}

/* Whether an earlier copy of class c on port d waits as a held head */
static int held_ahead(int d, int c) {
  for (int i = 0; i < nexp[d]; i++)
    if (!expq[d][i]->done && expq[d][i]->held && expq[d][i]->cls == c) return 1;
  return 0;
}

/*
 * A head that cannot fit in two cycles of its port's list from `from` stays
 * queued, and the later copies of its class wait behind it. Returns 1 when held.
 */
static int hold_if_unfit(exp_t *e, int64_t from) {
  int d = e->port;
  if (d >= np || eng[d].nlists == 0) return 0;
  const glist_t *L = eng[d].hist[eng[d].nlists - 1];
  if (fits_within(d, e->cls, from, from + 2 * L->cycle + LONGEST_FRAME_NS, wire_ns(e->len))) return 0;
  e->optional = 1;
  e->held = 1;
  held_copies++;
  note("port %d class %d: copy of %d bytes never fits its gate and stays queued", d, e->cls, e->len);
  return 1;
}

/* Deepest queue of class c on port d so far, counting copies still on the wire */
static void queue_depth_note(int d, int c) {
  int n = 0;
  for (int i = 0; i < nexp[d]; i++)
    if (!expq[d][i]->done && expq[d][i]->cls == c) n++;
  if (n > queue_depth_max[d]) queue_depth_max[d] = n;
}

/*
 * A held head left at t: the copies behind it are heads in turn, each
 * released when it fits a window from t, until one that fits none holds
 * the rest
 */
static void release_held(int p, int c, int64_t t) {
  for (int i = 0; i < nexp[p]; i++) {
    exp_t *o = expq[p][i];
    if (o->done || o->cls != c || !o->held) continue;
    o->held = 0;
    o->optional = o->optional_given;
    if (hold_if_unfit(o, t)) return;
    note("port %d class %d: copy of %d bytes from port %d released by its head", p, c, o->len, o->ingress);
  }
}

DPI long long m_held_copies(void) { return held_copies; }

DPI int m_queue_depth_max(int p) { return queue_depth_max[p]; }

static void expect_copy(const inflight_t *fi, int d, int rtag_op, int rseq, int optional) {
  exp_t *e = (exp_t *)calloc(1, sizeof(exp_t));
  e->port = d;
  e->cls = fi->cls;
  e->len = edit_copy(fi, d, e->b, rtag_op, rseq);
  e->optional = optional;
  e->stream = fi->stream;
  e->stream_epoch = fi->stream >= 0 ? frer_epoch[fi->stream] : 0;
  /* a copy from before a row write belongs to the old stream */
  if (fi->rec >= 0) e->stream_epoch = recs[fi->rec].epoch;
  e->seq = fi->has_rtag ? fi->seq : (rtag_op == 1 ? rseq : -1);
  e->ingress = fi->port;
  e->enq_cyc = fi->end_cyc;
  if (d < np && (((fi->ct_good_sure | fi->ct_good_maybe | fi->ct_sure | fi->ct_maybe) >> d) & 1))
    e->ct_cyc = fi->hdr_cyc;
  e->ready_ptp = fi->sfd_ptp + (int64_t)(frames[fi->id]->len) * 8;
  e->sfd_ptp = fi->sfd_ptp;
  e->trap = 0;
  e->capture = fi->capture;
  e->optional_given = optional;
  if (adm_queue(fi, d, e)) {
    free(e);
    return;
  }

  /* wait behind a held head of the class */
  if (d < np && held_ahead(d, e->cls)) {
    e->optional = 1;
    e->held = 1;
    held_copies++;
    note("port %d class %d: copy of %d bytes waits behind a head that fits no window", d, e->cls, e->len);
  }
  if (!e->optional && residence_expired(fi, d, e->len)) {
    adm_copy_gone(e);
    count_drop(d, GFT_DROP_RESIDENCE);
    free(e);
    return;
  }
  if (!e->held) hold_if_unfit(e, e->ready_ptp);
  push_expected(d, e);
  if (d < np) queue_depth_note(d, e->cls);
  note("expect port %d class %d len %d from port %d%s", d, e->cls, e->len, fi->port, optional ? " (optional)" : "");
}

/* Extraction to the CPU: the frame without FCS, edited unless trapped */
static void expect_cpu(const inflight_t *fi, int trap, int optional) {
  exp_t *e = (exp_t *)calloc(1, sizeof(exp_t));
  const frame_t *f = frames[fi->id];
  e->port = np;
  e->cls = fi->cls;
  if (trap) {
    memcpy(e->b, f->b, f->len - 4);
    e->len = f->len - 4;
  } else {
    e->len = edit_copy(fi, np, e->b, 0, 0) - 4;
  }
  e->trap = trap;
  e->optional = optional;
  e->stream = -1;
  e->seq = -1;
  e->ingress = fi->port;
  e->enq_cyc = fi->end_cyc;
  e->sfd_ptp = fi->sfd_ptp;
  if (adm_queue(fi, np, e)) {
    free(e);
    return;
  }
  push_expected(np, e);
}

/* ---------------------------------------------------------------- */
/* FRER */

/*
 * 0 new, 1 duplicate, 2 rogue. A number behind the window is rogue. Ahead of it, a number L or
 * more ahead is rogue under the rule of IEEE 802.1CB (ROGUE_AHEAD set), and under the restart
 * rule only from 32,768 - L on, where a late copy of the old window would lie ahead of a restart.
 */
static int frer_class(frer_t *F, int s) {
  int L = F->hist_len;
  if (F->take_any) return 0;
  int d = (int16_t)(uint16_t)(s - F->rseq);
  if (d <= -L) return 2;
  if (d >= (F->rogue_ahead ? L : 32768 - L)) return 2;
  if (d <= 0) return ((F->hbits >> (-d)) & 1) ? 1 : 0;
  return 0;
}

/*
 * Flag the records of numbers that a commit moving R from r to s counts
 * lost: numbers now L or more behind s that were inside the window with
 * their bit clear, or ahead of it.
 */
static void frer_mark_lost(const frer_t *F, int r, int s) {
  int L = F->hist_len;
  for (int i = 0; i < MAX_RECS; i++) {
    if (!recs[i].used || !frer[recs[i].stream] || frer[recs[i].stream] != F) continue;
    int before = (int16_t)(uint16_t)(recs[i].seq - r);
    int after = (int16_t)(uint16_t)(recs[i].seq - s);
    if (after > -L || before <= -L) continue;
    if (before <= 0 && ((F->hbits >> (-before)) & 1)) continue;
    recs[i].lost = 1;
  }
}

/* Commit s for the copy of record rec (-1 for none) */
static void frer_commit(frer_t *F, int s, int rec) {
  int L = F->hist_len;
  int d = (int16_t)(uint16_t)(s - F->rseq);
  uint64_t lmask = L >= 64 ? ~0ULL : ((1ULL << L) - 1);
  F->cnt[0]++;
  if (F->take_any) {
    F->rseq = s;
    F->hbits = 1;
    F->take_any = 0;
    return;
  }
  if (d != 1) F->cnt[2]++;
  if (d > 0) {
    frer_mark_lost(F, F->rseq, s);
    for (int i = 0; i < d && i < L; i++) {
      int pos = L - 1 - i;
      if (!((F->hbits >> pos) & 1)) F->cnt[4]++;
    }
    if (d > L) F->cnt[4] += (uint64_t)(d - L);
    F->hbits = d >= 64 ? 0 : (F->hbits << d);
    F->hbits = (F->hbits | 1) & lmask;
    F->rseq = s;
  } else if (d > -L) {
    F->hbits |= 1ULL << (-d);
  } else if (rec >= 0 && recs[rec].lost && F->cnt[4]) {
    /* counted lost while this copy was pending; a number left behind by take-any was never counted */
    F->cnt[4]--;
  }
}

/* Counter access for the latent error test */
static uint64_t frer_get(int s, int c) { return frer[s] ? frer[s]->cnt[c] : 0; }

static void frer_add(int s, int c) {
  if (frer[s]) frer[s]->cnt[c]++;
}

/* ---------------------------------------------------------------- */
/* FRER reset timer */

/*
 * The timer runs whole TICK_DIV periods from the latest pass or row write, not from tick edges,
 * so it can fire up to one tick away from the design. A test reads counter 5 away from that edge.
 */
static int64_t frer_timer_mark[MAX_STREAMS];
static uint64_t frer_timer_passed[MAX_STREAMS];

static void frer_timer_arm(int s, int64_t cyc) {
  frer_timer_mark[s] = cyc;
  frer_timer_passed[s] = frer[s] ? frer[s]->cnt[0] : 0;
}

static void frer_timer_poll(int64_t cyc) {
  int64_t div = sw_tick & 0xffff;
  if (div < 1) div = 1;
  for (int s = 0; s < nstreams; s++) {
    frer_t *F = frer[s];
    if (!F || F->mode != 3) continue;
    int64_t ticks = (int64_t)((F->w0 >> 26) & 0x3f) | ((int64_t)(F->w1 & 0x3ff) << 6);
    if (!ticks) continue;
    if (F->cnt[0] != frer_timer_passed[s]) {
      frer_timer_arm(s, cyc);
    } else if (cyc - frer_timer_mark[s] >= ticks * div) {
      F->take_any = 1;
      F->cnt[5]++;
      frer_timer_arm(s, cyc);
    }
  }
}

static int rec_count(int stream, int seq) {
  int n = 0;
  for (int i = 0; i < MAX_RECS; i++)
    if (recs[i].used && recs[i].stream == stream && recs[i].seq == seq && recs[i].epoch == frer_epoch[stream]) n++;
  return n;
}

/* A record made before the latest write of its stream's row */
static int rec_old(int rec) { return rec >= 0 && recs[rec].epoch != frer_epoch[recs[rec].stream]; }

/* A record two or more row writes old partners no record, so a parked one loses its number */
static int rec_orphan(int rec) { return rec >= 0 && frer_epoch[recs[rec].stream] - recs[rec].epoch >= 2; }

static void old_passed_add(int rec) {
  old_passed[old_passed_next].stream = recs[rec].stream;
  old_passed[old_passed_next].epoch = recs[rec].epoch;
  old_passed[old_passed_next].seq = recs[rec].seq;
  old_passed_next = (old_passed_next + 1) % OLD_PASSED;
}

static int old_partner_passed(int rec) {
  for (int i = 0; i < OLD_PASSED; i++)
    if (old_passed[i].stream == recs[rec].stream && old_passed[i].epoch == recs[rec].epoch &&
        old_passed[i].seq == recs[rec].seq)
      return 1;
  return 0;
}

static int rec_new(int stream, int seq, int frame) {
  for (int i = 0; i < MAX_RECS; i++)
    if (!recs[i].used) {
      recs[i].used = 1;
      recs[i].stream = stream;
      recs[i].seq = seq;
      recs[i].frame = frame;
      recs[i].epoch = frer_epoch[stream];
      recs[i].lost = 0;
      return i;
    }
  fail("model ran out of FRER records");
  return -1;
}

/* ---------------------------------------------------------------- */
/* Ingress processing */

static void rx_header(inflight_t *fi) {
  const frame_t *f = frames[fi->id];
  const uint8_t *b = f->b;
  int p = fi->port, len = f->len, o = 12;
  fi->hdr_done = 1;
  fi->stream = -1;
  fi->frer_role = 0;
  fi->rec = -1;
  fi->split_seq = -1;
  fi->frer_count = -1;
  if (len < 18) {
    fi->drop = 1;
    return;
  }
  uint64_t dmac = get_mac(b), smac = get_mac(b + 6);
  fi->tagged = b[12] == 0x81 && b[13] == 0x00;
  if (fi->tagged) {
    fi->pcp = b[14] >> 5;
    fi->dei = (b[14] >> 4) & 1;
    fi->vid = ((b[14] & 0xf) << 8) | b[15];
    if (fi->vid == 0) fi->vid = port[p].vlan & 0xfff;
    o = 16;
  } else {
    fi->pcp = (port[p].vlan >> 12) & 7;
    fi->dei = 0;
    fi->vid = port[p].vlan & 0xfff;
  }
  fi->has_rtag = len >= o + 10 && b[o] == 0xF1 && b[o + 1] == 0xC1;
  int etype_o = fi->has_rtag ? o + 6 : o;
  int etype = (b[etype_o] << 8) | b[etype_o + 1];
  int etype_after_tag = (b[o] << 8) | b[o + 1];
  if (fi->has_rtag) fi->seq = (b[o + 4] << 8) | b[o + 5];
  fi->cls = (int)((port[p].pcp_map >> (3 * fi->pcp)) & 7) % ncls;

  /* trap, also behind an R-tag */
  if (p < np && (etype_after_tag == 0x88F7 || (fi->has_rtag && etype == 0x88F7))) {
    fi->trap = GFT_TRAP_PTP;
    return;
  }
  if (p < np && (dmac >> 4) == (0x0180C2000000ULL >> 4)) {
    fi->trap = GFT_TRAP_LINK_LOCAL;
    return;
  }

  /* VLAN checks */
  if ((fi->tagged && (((b[14] & 0xf) << 8) | b[15]) == 0xfff) ||
      ((port[p].ctrl & GFT_PORT_CTRL_INGRESS_FILTER) && !((vlan_member[fi->vid] >> p) & 1))) {
    fi->drop = 1;
    fi->drop_reason = GFT_DROP_VLAN;
    return;
  }

  /* stream */
  int scls = 0, scv = 0;
  fi->stream = stream_lookup(dmac, fi->vid, fi->pcp, p, &scls, &scv);
  if (fi->stream >= 0 && scv) fi->cls = scls % ncls;

  /* learning */
  if ((sw_fwd & GFT_SW_FWD_LEARN_EN) && !((smac >> 40) & 1)) learn(smac, fi->vid, p);

  /* destination */
  uint32_t mask;
  fdb_t *hit = fdb_find(dmac, fi->vid);
  if (hit)
    mask = hit->mask;
  else
    mask = vlan_member[fi->vid];
  fi->mask_sr = mask & vlan_member[fi->vid] & port_enabled_mask() & ~(1u << p);
  mask &= vlan_member[fi->vid] & port_up_mask() & ~(1u << p);
  if (p == np) {
    mask &= ~(1u << np);
    fi->mask_sr &= ~(1u << np);
  }
  fi->mask = mask;

  /* stream filter at the header */
  if (fi->stream >= 0) {
    psfp_t *r = &psfp[fi->stream];
    int valid = (r->w[0] >> 16) & 1, gate_used = (r->w[0] >> 15) & 1, gate = (r->w[0] >> 11) & 0xf;
    if (valid && gate_used) {
      int64_t nx;
      uint32_t g = gate_at(np, fi->sfd_raw + 300, &nx);
      uint32_t g0 = gate_at(np, fi->sfd_raw - 50, &nx), g1 = gate_at(np, fi->sfd_raw + 1500, &nx);
      if (((g0 ^ g1) >> gate) & 1)
        fail("port %d: stream gate %d changes while the header of a frame at %lld ns is classified, so the test "
             "cannot know the outcome",
             p, gate, (long long)fi->sfd_raw);
      if (!((g >> gate) & 1)) {
        fi->drop = 1;
        fi->drop_reason = GFT_DROP_STREAM_GATE;
        return;
      }
    }
  }

  /* meter, for a frame that passed its stream gate and has a destination */
  if (fi->stream >= 0 && ((psfp[fi->stream].w[0] >> 16) & 1) && (fi->mask || fi->mask_sr)) {
    int color = vb_meter_color(fi->stream, psfp[fi->stream].w, fi->sfd_cyc);
    if (color == 2) {
      fi->drop = 1;
      fi->drop_reason = GFT_DROP_METER;
      return;
    }
    if (color >= 0) {
      fi->meter_color = color;
      fi->meter_live = 1;
    }
  }

  /* FRER at the header */
  if (fi->stream >= 0 && frer[fi->stream]) {
    frer_t *F = frer[fi->stream];
    if (F->mode == 2) {
      fi->mask = F->split_mask & port_up_mask() & ~(1u << p);
      if (!fi->has_rtag) {
        fi->split_seq = F->gen;
        F->gen = (F->gen + 1) & 0xffff;
      }
    } else if (F->mode == 3 && fi->has_rtag) {
      int c = frer_class(F, fi->seq);
      /* Recovery of IEEE 802.1CB never sees a bad frame, so the count of a discard waits for a good end */
      if (c == 2) {
        fi->drop = 1;
        fi->drop_reason = GFT_DROP_FRER_ROGUE;
        fi->frer_count = 3;
        return;
      }
      if (c == 1) {
        fi->drop = 1;
        fi->drop_reason = GFT_DROP_FRER_DUPLICATE;
        fi->frer_count = 1;
        return;
      }
      int n = rec_count(fi->stream, fi->seq);
      if (n >= 2) {
        fi->drop = 1;
        fi->drop_reason = GFT_DROP_FRER_DUPLICATE;
        fi->frer_count = 1;
        return;
      }
      fi->frer_role = n == 0 ? 1 : 2;
      fi->rec = rec_new(fi->stream, fi->seq, fi->id);
    }
  }
  /* a port in soft reset may still take an optional copy, so an empty mask is judged at the end */
  if (!fi->mask && !fi->mask_sr) {
    fi->drop = 1;
    fi->drop_reason = GFT_DROP_NO_DEST;
    if (fi->rec >= 0) {
      recs[fi->rec].used = 0;
      fi->rec = -1;
    }
  }
  if (adm_on && !fi->drop) adm_header(fi);
}

static void ct_refused(inflight_t *fi, frer_t *F, int first_cell);

static int rx_error(const inflight_t *fi) {
  const frame_t *f = frames[fi->id];
  if (fi->flags & RXF_ABORT) return GFT_CNT_RX_ABORT;
  if (fi->flags & RXF_REASSEMBLY) return GFT_CNT_RX_FRAGMENT;
  if (fi->flags & RXF_CODE) return GFT_CNT_RX_CODE;
  if (f->len > 2000) return GFT_CNT_RX_OVERSIZE;
  if (f->len < 64) return GFT_CNT_RX_RUNT;
  if (!fcs_ok(f->b, f->len)) return GFT_CNT_RX_FCS;
  return 0;
}

/*
 * The accepted copy in flight of a parked copy's number, if any. Headers that
 * arrive close together can be classified in either order, so the parked copy
 * only waits when the accepted header came clearly first.
 */
#define HDR_ORDER_CYC 32
static inflight_t *accepted_in_flight(const inflight_t *fi) {
  for (int i = 0; i < ninfl; i++) {
    inflight_t *o = &infl[i];
    if (o != fi && o->hdr_done && o->rec >= 0 && o->frer_role == 1 && o->stream == fi->stream && o->seq == fi->seq &&
        recs[o->rec].epoch == recs[fi->rec].epoch && o->hdr_cyc + HDR_ORDER_CYC < fi->hdr_cyc)
      return o;
  }
  return 0;
}

static int rx_end_body(inflight_t *fi) {
  const frame_t *f = frames[fi->id];
  int p = fi->port, opt = (fi->flags & RXF_OPTIONAL) != 0;
  int err = rx_error(fi);
  inflight_t *acc = fi->rec >= 0 && fi->frer_role == 2 && !err && !fi->given_up && !rec_orphan(fi->rec)
                        ? accepted_in_flight(fi) : 0;
  if (acc) {
    note("port %d parked copy of stream %d seq %d waits for the copy from port %d", p, fi->stream, fi->seq, acc->port);
    fi->waiting = 1;
    fi->wait_id = acc->id;
    fi->wait_port = acc->port;
    return 1;
  }
  fi->waiting = 0;
  if (fi->meter_live) {
    vb_meter_charge(fi->stream, fi->drop ? -1 : fi->meter_color, f->len - 4, fi->end_cyc);
    fi->meter_live = 0;
  }
  vb_stats_rx(p, f->b, f->len, err, fcs_ok(f->b, f->len));
  int body = f->len - 4;
  frer_t *F = fi->stream >= 0 ? frer[fi->stream] : 0;
  int release = 0, passed = 1;

  if (err) {
    count(p, err, 1);
    count_drop(p, err == GFT_CNT_RX_ABORT ? GFT_DROP_SOFT_RESET : GFT_DROP_RX_ERROR);
    /* Release the record at once. Every cut-through copy of a bad frame is
       stomped and commits nothing, so its record never waits aside. */
    if (fi->rec >= 0) recs[fi->rec].used = 0;
    note("port %d frame %d ends bad (counter %d)", p, fi->id, err);
    return 0;
  }
  count(p, GFT_CNT_RX_FRAMES, 1);
  /* an injected frame has no FCS */
  count(p, GFT_CNT_RX_OCTETS, (uint64_t)(p == np ? body : f->len));
  if (p < np) {
    int msg, seq;
    if (ptp_fields(f->b, f->len, &msg, &seq) && msg <= 3) ts_push(0, p, fi->sfd_ptp, seq, msg);
  }
  if (fi->trap) {
    if ((port[np].ctrl & 1) && !(port[np].ctrl & 2)) expect_cpu(fi, fi->trap, opt);
    return 0;
  }
  if (fi->drop) {
    count_drop(p, fi->drop_reason);
    if (fi->frer_count >= 0 && F) F->cnt[fi->frer_count]++;
    return 0;
  }
  if (!fi->mask && !opt) {
    /* a frame whose copies all cut through stomped is still refused its first or later cells */
    if (fi->ct_gone && !adm_on && (port[p].cell_limit & 0x7ff) == 0)
      count_drop(p, GFT_DROP_PORT_CELLS);
    else if (fi->ct_gone && !adm_on && frame_cells(f->len) > (int)(port[p].cell_limit & 0x7ff))
      count_drop(p, GFT_DROP_TRUNCATED);
    if (!fi->ct_gone) count_drop(p, GFT_DROP_NO_DEST);
    if (fi->rec >= 0) recs[fi->rec].used = 0;
    return 0;
  }

  /* admission of the later cells */
  if (fi->adm_tracked) {
    int r = adm_end(fi);
    if (r) {
      count_drop(p, r);
      if (fi->rec >= 0) recs[fi->rec].used = 0;
      return 0;
    }
  }

  /* max SDU */
  if (fi->stream >= 0) {
    psfp_t *r = &psfp[fi->stream];
    int valid = (r->w[0] >> 16) & 1, sdu = r->w[0] & 0x7ff;
    if (valid && sdu && body > sdu) {
      count_drop(p, GFT_DROP_MAX_SDU);
      if (fi->rec >= 0) recs[fi->rec].used = 0;
      return 0;
    }
  }

  /* admission: a port cell limit of 0 refuses every frame at its first cell */
  if (!adm_on && (port[p].cell_limit & 0x7ff) == 0) {
    count_drop(p, GFT_DROP_PORT_CELLS);
    ct_refused(fi, F, 1);
    if (fi->rec >= 0) recs[fi->rec].used = 0;
    return 0;
  }

  /* admission: a frame longer than its port's cell limit is truncated at a later cell */
  if (!adm_on && frame_cells(f->len) > (int)(port[p].cell_limit & 0x7ff)) {
    count_drop(p, GFT_DROP_TRUNCATED);
    ct_refused(fi, F, 0);
    if (fi->rec >= 0) recs[fi->rec].used = 0;
    return 0;
  }

  /* recovery at the end */
  if (fi->rec >= 0 && F) {
    int c = fi->given_up ? 1 : frer_class(F, fi->seq);
    if (c == 0 && rec_old(fi->rec) && old_partner_passed(fi->rec)) c = 1;
    if (c == 0 && fi->frer_role == 2 && rec_orphan(fi->rec)) c = 1;
    if (c == 1) {
      F->cnt[1]++;
      count_drop(p, GFT_DROP_FRER_DUPLICATE);
      passed = 0;
    } else if (c == 2) {
      F->cnt[3]++;
      count_drop(p, GFT_DROP_FRER_ROGUE);
      passed = 0;
    }
    release = 1;
  }
  if (passed) {
    int rtag_op = 0, rseq = 0;
    if (F && F->mode == 2 && fi->split_seq >= 0) {
      rtag_op = 1;
      rseq = fi->split_seq;
    } else if (F && F->mode == 3 && fi->has_rtag && !F->keep) {
      rtag_op = 2;
    }
    uint32_t send_mask = (opt ? (fi->mask | fi->mask_sr) : fi->mask) & ~fi->ct_early;
    for (int d = 0; d <= np; d++) {
      if (!((send_mask >> d) & 1)) continue;
      if (d == np)
        expect_cpu(fi, 0, opt);
      else
        expect_copy(fi, d, rtag_op, rseq, opt);
    }
    if (fi->rec >= 0 && F && rec_old(fi->rec)) {
      note("stream %d seq %d passes from before the row write and commits nothing", fi->stream, fi->seq);
      old_passed_add(fi->rec);
    } else if (fi->rec >= 0 && F) {
      frer_commit(F, fi->seq, fi->rec);
      F->delivered[fi->seq]++;
    }
  }
  if (release && fi->rec >= 0) recs[fi->rec].used = 0;
  return 0;
}

static void ct_header(inflight_t *fi);
static void ct_end(inflight_t *fi);

static int rx_end(inflight_t *fi) {
  ct_end(fi);
  if (rx_end_body(fi)) return 1;
  adm_finish(fi);
  return 0;
}

/* Express and preemptable frames of a port are received in contexts of their own */
static int same_context(const inflight_t *a, const inflight_t *b) {
  return a->port == b->port && ((a->flags ^ b->flags) & RXF_PREEMPTABLE) == 0;
}

/* The frame of the same context received just ahead of this one, if still in flight */
static const inflight_t *frame_ahead(const inflight_t *fi) {
  const inflight_t *ahead = 0;
  for (int i = 0; i < ninfl; i++) {
    const inflight_t *o = &infl[i];
    if (o == fi || !same_context(o, fi) || !o->hdr_done || o->sfd_cyc >= fi->sfd_cyc) continue;
    if (!ahead || o->sfd_cyc > ahead->sfd_cyc) ahead = o;
  }
  return ahead;
}

/*
 * Cycle of a frame's next event. A waiting end follows the end of the copy it
 * waits for, and the ends of one context are taken in the order of its frames.
 */
static int64_t next_event(const inflight_t *fi) {
  if (!fi->hdr_done) return fi->hdr_cyc;
  int64_t t = fi->end_cyc > fi->ready_cyc ? fi->end_cyc : fi->ready_cyc;
  if (fi->waiting) {
    for (int i = 0; i < ninfl; i++)
      if (&infl[i] != fi && infl[i].id == fi->wait_id && infl[i].port == fi->wait_port) {
        int64_t w = next_event(&infl[i]) + 1;
        if (w > t) t = w;
        break;
      }
  }
  const inflight_t *ahead = frame_ahead(fi);
  if (ahead) {
    int64_t w = next_event(ahead) + 1;
    if (w > t) t = w;
  }
  return t;
}

/* Hold the ends that waited on this one to the cycle after it */
static void end_taken(const inflight_t *fi, int64_t c) {
  for (int i = 0; i < ninfl; i++) {
    inflight_t *o = &infl[i];
    if (o == fi || !o->hdr_done) continue;
    int behind = same_context(o, fi) && o->sfd_cyc > fi->sfd_cyc;
    int parked = o->waiting && o->wait_id == fi->id && o->wait_port == fi->port;
    if ((behind || parked) && o->ready_cyc < c + 1) o->ready_cyc = c + 1;
  }
}

static void gb_cycle(int64_t c, int64_t ptp);

/* Process every header and end event up to cycle c, in time order */
DPI void m_advance(long long c, long long ptp) {
  now_ptp = ptp;
  gb_cycle(c, ptp);
  for (;;) {
    int best = -1, kind = 0;
    int64_t bt = INT64_MAX;
    for (int i = 0; i < ninfl; i++) {
      inflight_t *fi = &infl[i];
      int64_t t = next_event(fi);
      if (t < bt) {
        bt = t;
        best = i;
        kind = fi->hdr_done;
      }
    }
    if (best < 0 || bt > c) break;
    now_cyc = bt;
    if (!kind) {
      rx_header(&infl[best]);
      ct_header(&infl[best]);
    } else if (!rx_end(&infl[best])) {
      end_taken(&infl[best], bt);
      infl[best] = infl[--ninfl];
    }
  }
  now_cyc = c;
  vb_latent_poll(c);
  frer_timer_poll(c);
}

/*
 * A context holds a waiting parked copy and one frame behind it. When a
 * second frame starts behind it, the parked copy is given up: its end is
 * taken at once and discarded as a duplicate.
 */
static void frer_give_up(const inflight_t *nf) {
  for (int i = 0; i < ninfl; i++) {
    inflight_t *w = &infl[i];
    if (w == nf || !w->waiting || w->given_up || !same_context(w, nf)) continue;
    int behind = 0;
    for (int k = 0; k < ninfl; k++)
      if (&infl[k] != w && same_context(&infl[k], w) && infl[k].sfd_cyc > w->sfd_cyc) behind++;
    if (behind < 2) continue;
    note("port %d parked copy of stream %d seq %d given up", w->port, w->stream, w->seq);
    w->given_up = 1;
    w->waiting = 0;
  }
}

DPI void m_rx_code_at(int p, int byte_index) { rx_code_next[p] = byte_index; }

/* A frame whose delimiter word is sent now on port p */
DPI void m_rx_frame(int p, int id, int flags, long long sfd_cyc, long long sfd_ptp) {
  const frame_t *f = frames[id];
  int code_at = rx_code_next[p];
  rx_code_next[p] = -1;
  if (flags & RXF_LOST) return;
  if (!(port[p].ctrl & 1) || (port[p].ctrl & 2)) {
    note("port %d disabled, frame %d ignored", p, id);
    return;
  }
  if (ninfl >= MAX_INFLIGHT) {
    fail("model ran out of in-flight frames");
    return;
  }
  inflight_t *fi = &infl[ninfl++];
  memset(fi, 0, sizeof(*fi));
  fi->id = id;
  fi->port = p;
  fi->flags = flags;
  fi->sfd_cyc = sfd_cyc;
  fi->sfd_ptp = sfd_ptp - (p < np ? (port[p].latency & 0xffff) : 0);
  fi->sfd_raw = sfd_ptp;
  fi->code_at = code_at;
  /* words arrive 25 in 64 cycles on average */
  fi->hdr_cyc = sfd_cyc + (int64_t)((22 / 4 + 1) * 64) / 25;
  fi->end_cyc = sfd_cyc + (int64_t)((f->len / 4 + 1) * 64) / 25 + 1;
  if (fi->end_cyc <= fi->hdr_cyc) fi->end_cyc = fi->hdr_cyc + 1;
  frer_give_up(fi);
}

/* An injected frame (without FCS) whose first data word is taken now */
DPI void m_inject(int id, int meta, long long cyc, long long ptp) {
  frame_t *f = frames[id];
  int body = f->len - 4;
  if (ninfl >= MAX_INFLIGHT) return;
  if (!(port[np].ctrl & 1) || (port[np].ctrl & 2)) return;
  if (body < 60) {
    count_drop(np, GFT_DROP_SHORT);
    return;
  }
  if (body > 1996) {
    count(np, GFT_CNT_RX_OVERSIZE, 1);
    count_drop(np, GFT_DROP_RX_ERROR);
    return;
  }
  if ((uint32_t)meta & GFT_INJ_DIRECTED) {
    inflight_t fi;
    memset(&fi, 0, sizeof(fi));
    fi.id = id;
    fi.port = np;
    fi.cls = ((meta >> 20) & 7) % ncls;
    fi.end_cyc = cyc + body;
    fi.sfd_ptp = ptp;
    fi.sfd_raw = ptp;
    fi.stream = -1;
    fi.capture = ((uint32_t)meta & GFT_INJ_TS_REQ) != 0;
    n_inj_copies = 0;
    count(np, GFT_CNT_RX_FRAMES, 1);
    count(np, GFT_CNT_RX_OCTETS, (uint64_t)body);
    vb_stats_rx(np, f->b, f->len, 0, 1);
    uint32_t mask = (uint32_t)meta & ((1u << np) - 1);
    for (int d = 0; d < np; d++) {
      if (!((mask >> d) & 1)) continue;
      exp_t *e = (exp_t *)calloc(1, sizeof(exp_t));
      e->port = d;
      e->cls = fi.cls;
      memcpy(e->b, f->b, body);
      int n = body;
      while (n < 60) e->b[n++] = 0;
      put_fcs(e->b, n);
      e->len = n + 4;
      e->stream = -1;
      e->seq = -1;
      e->ingress = np;
      e->enq_cyc = cyc + body;
      e->ready_ptp = ptp + body * 8;
      e->capture = fi.capture;
      e->crec = -1;
      inj_copies[n_inj_copies++] = e;
      push_expected(d, e);
    }
    return;
  }
  inflight_t *fi = &infl[ninfl++];
  memset(fi, 0, sizeof(*fi));
  fi->id = id;
  fi->port = np;
  fi->sfd_cyc = cyc;
  fi->sfd_ptp = ptp;
  fi->sfd_raw = ptp;
  fi->capture = ((uint32_t)meta & GFT_INJ_TS_REQ) != 0;
  fi->hdr_cyc = cyc + 8;
  /* the end is given by m_inject_end, because tvalid can pause inside the frame */
  fi->end_cyc = INT64_MAX / 4;
  inj_pending = id;
  n_inj_copies = 0;
}

/* The last word of the injected frame is taken now */
DPI void m_inject_end(long long cyc, long long ptp) {
  for (int i = 0; i < n_inj_copies; i++) {
    inj_copies[i]->enq_cyc = cyc;
    inj_copies[i]->ready_ptp = ptp;
  }
  n_inj_copies = 0;
  if (inj_pending >= 0)
    for (int i = 0; i < ninfl; i++)
      if (infl[i].port == np && infl[i].id == inj_pending && infl[i].end_cyc == INT64_MAX / 4) {
        infl[i].end_cyc = cyc + 1 > infl[i].hdr_cyc ? cyc + 1 : infl[i].hdr_cyc + 1;
      }
  inj_pending = -1;
}

/* Mark every expected copy for port p optional (soft reset, reset) */
DPI void m_port_optional(int p) {
  for (int i = 0; i < nexp[p]; i++) {
    expq[p][i]->optional = 1;
    expq[p][i]->held = 0;
  }
}

/* Frames received across a soft reset write of their port end aborted, when a test asks for it */
static int abort_on_reset;
DPI void m_abort_on_reset(int on) { abort_on_reset = on; }

/* Frames in flight become optional too */
DPI void m_inflight_optional(void) {
  for (int i = 0; i < ninfl; i++) infl[i].flags |= RXF_OPTIONAL;
}

/* ---------------------------------------------------------------- */
/* Egress checks */

static int64_t wire_ns(int len) { return (int64_t)(8 + len) * 8; }

static int step_near(int64_t c0, int64_t c1) {
  for (int i = 0; i < nsteps; i++)
    if (step_cyc[i] >= c0 - 4 && step_cyc[i] <= c1 + 4) return 1;
  return 0;
}

static int swap_near(int e, int64_t t_close) {
  engine_t *E = &eng[e];
  for (int i = 0; i < E->nlists; i++) {
    glist_t *L = E->hist[i];
    if (t_close >= L->s0 && L->s0 - L->commit_end_ns < LONGEST_FRAME_NS + 1000) return 1;
  }
  return 0;
}

static int64_t gate_margin_min = INF_NS;
static int64_t latency_bound = 0;

/* Every frame must end within this time of the end of its reception (0 for no bound) */
DPI void m_set_latency_bound(long long ns) { latency_bound = ns; }

DPI long long m_gate_margin_min(void) { return gate_margin_min; }

/*
 * A frame seen on port p: bytes from the destination address to the FCS,
 * the PTP time and cycle of its Start word and of its last word.
 * Returns 0 when it is expected, else 1.
 */
static uint8_t obs_buf[MAX_PORTS][MAX_FRAME + 64];
static int obs_count[MAX_PORTS];

#define MAX_WORDS (MAX_FRAME / 4 + 32)
static int64_t obs_t[MAX_PORTS][MAX_WORDS];
static int obs_n[MAX_PORTS][MAX_WORDS];
static int obs_nw[MAX_PORTS];
static int strict_gates;

/*
 * Strict gates: every data word is checked against the gate at the PTP time it
 * was sent, with no exemption for a step or a near swap, and a frame cut short
 * with a stomped FCS before a close is taken as an attempt of a queued copy.
 */
DPI void m_strict_gates(int on) { strict_gates = on; }

DPI void m_obs_clear(int p) {
  obs_count[p] = 0;
  obs_nw[p] = 0;
}

DPI void m_obs_time(int p, long long t, int n) {
  if (obs_nw[p] >= MAX_WORDS) return;
  obs_t[p][obs_nw[p]] = t;
  obs_n[p][obs_nw[p]++] = n;
}

/* First data word sent while gate c is closed: its time, else INF */
static int64_t words_closed(int p, int c) {
  for (int i = 0; i < obs_nw[p]; i++) {
    int64_t a = obs_t[p][i] + 13, b = obs_t[p][i] + 8 * obs_n[p][i] - 13;
    if (b < a) b = a;
    if (first_closed(p, c, a, b) != INF_NS) return obs_t[p][i];
  }
  return INF_NS;
}

DPI void m_obs_word(int p, int w, int n) {
  for (int k = 0; k < n && obs_count[p] < MAX_FRAME + 64; k++) obs_buf[p][obs_count[p]++] = (uint8_t)(w >> (8 * k));
}

static int64_t last_end_ptp[MAX_PORTS];

/* Cycles of the last soft reset write of the CPU port, with slack for the crossing */
static int64_t cpu_reset_from_cyc = -1, cpu_reset_to_cyc = -1;

#include "gft_model_ct.inc"
#include "gft_model_guard_band.inc"
#include "gft_model_ends.inc"

DPI int m_tx_frame(int p, long long t_start, long long t_end, long long c_start, long long c_end, long long t_sfd) {
  int found = -1;
  const uint8_t *obs = obs_buf[p];
  int obs_len = obs_count[p];
  int stomped = fcs_stomped(obs, obs_len);
  if (!stomped && !fcs_ok(obs, obs_len)) {
    fail("port %d: frame of %d bytes at %lld ns has a wrong FCS", p, obs_len, t_start);
    return 1;
  }
  m_advance(c_start, t_start);
  /* a copy cut short with a stomped FCS stays queued and is sent again whole */
  if (strict_gates && stomped && p < np) {
    for (int i = 0; i < nexp[p]; i++) {
      exp_t *e = expq[p][i];
      if (e->done || e->len <= obs_len - 4 || memcmp(e->b, obs, obs_len - 4)) continue;
      int64_t bad = words_closed(p, e->cls);
      printf("model: port %d class %d copy of %d bytes cut at %d bytes with a stomped FCS at %lld ns\n", p, e->cls,
             e->len, obs_len, t_start);
      if (bad != INF_NS) {
        fail("port %d class %d: cut frame on the wire at %lld ns while the gate is closed", p, e->cls, (long long)bad);
        return 1;
      }
      return 0;
    }
  }
  pcap_write(p, obs, obs_len > 4 ? obs_len - 4 : obs_len, t_start);
  tags_write(p, obs, obs_len);
  for (int i = 0; i < nexp[p]; i++) {
    exp_t *e = expq[p][i];
    if (e->done) continue;
    if (e->ct_stomp ? !ct_stomp_match(e, obs, obs_len, stomped) : e->len != obs_len || memcmp(e->b, obs, obs_len))
      continue;
    found = i;
    break;
  }
  if (found < 0 && !stomped) found = ct_early_expect(p, obs, obs_len);
  if (found < 0) {
    int dup = 0;
    if (stomped) {
      int opt = 0;
      for (int i = 0; i < nexp[p]; i++) opt |= expq[p][i]->optional;
      if (opt) {
        note("port %d stomped frame of %d bytes in a reset window", p, obs_len);
        return 0;
      }
    }
    for (int i = 0; i < nexp[p]; i++)
      if (expq[p][i]->done == 1 && expq[p][i]->len == obs_len && !memcmp(expq[p][i]->b, obs, obs_len)) dup = 1;
    fail("port %d: %s frame of %d bytes at %lld ns: %02x%02x%02x%02x%02x%02x <- %02x%02x%02x%02x%02x%02x type "
         "%02x%02x %02x%02x %02x%02x%02x%02x %s",
         p, dup ? "duplicate" : "unexpected", obs_len, t_start, obs[0], obs[1], obs[2], obs[3], obs[4], obs[5], obs[6],
         obs[7], obs[8], obs[9], obs[10], obs[11], obs[12], obs[13], obs[14], obs[15], obs[16], obs[17], obs[18],
         obs[19], fcs_ok(obs, obs_len) ? "FCS good" : "FCS bad");
    return 1;
  }
  exp_t *e = expq[p][found];
  int rc = 0;
  e->done = 1;
  adm_copy_gone(e);
  ends_left_whole(p, e);
  if (e->held && p < np) release_held(p, e->cls, t_end);
  if (e->capture && p < np) {
    int msg = 0, seq = 0;
    if (!ptp_fields(obs, obs_len, &msg, &seq)) msg = seq = 0;
    ts_push(1, p, t_sfd + (int64_t)((port[p].latency >> 16) & 0xffff), seq, msg);
  }

  /* order within the class, a held head included */
  for (int i = 0; i < found; i++) {
    exp_t *o = expq[p][i];
    if (o->done || o->cls != e->cls || (o->optional && !o->held)) continue;
    if (o->enq_cyc + ORDER_TOL_CYC < (e->ct_cyc && e->ct_cyc < e->enq_cyc ? e->ct_cyc : e->enq_cyc)) {
      fail("port %d class %d: frame from port %d enqueued at cycle %lld left before one from port %d enqueued at "
           "cycle %lld",
           p, e->cls, e->ingress, (long long)e->enq_cyc, o->ingress, (long long)o->enq_cyc);
      rc = 1;
      break;
    }
  }

  /* gate window, word by word in strict mode */
  if (p < np && strict_gates) {
    int64_t bad = words_closed(p, e->cls);
    if (bad != INF_NS) {
      fail("port %d class %d: frame sent from %lld ns has a word on the wire at %lld ns while the gate is closed", p,
           e->cls, t_start, (long long)bad);
      rc = 1;
    }
  }

  /* gate window, with one cycle for the transition */
  if (p < np && !strict_gates) {
    int64_t close = first_closed(p, e->cls, t_start + 13, t_end - 13);
    int64_t nx;
    int64_t margin;
    (void)nx;
    margin = first_closed(p, e->cls, t_start, t_end + 1000000) - t_end;
    if (margin < gate_margin_min) gate_margin_min = margin;
    if (close != INF_NS) {
      if (step_near(c_start, c_end))
        note("port %d: frame crosses a step, gate check exempt", p);
      else if (swap_near(p, close))
        printf("model: port %d class %d frame on the wire across a near swap at %lld ns (known issue of the "
               "specification, not counted)\n",
               p, e->cls, (long long)close);
      else {
        fail("port %d class %d: frame on the wire from %lld to %lld ns while the gate is closed at %lld ns", p, e->cls,
             t_start, t_end, (long long)close);
        rc = 1;
      }
    }
  }
  if (stomped && !e->ct_stomp) {
    fail("port %d: expected frame sent with a stomped FCS", p);
    rc = 1;
  }

  /* a lone frame on an idle port starts within 400 ns of the time it fits */
  if (p < np && !rc) {
    int others = 0;
    for (int i = 0; i < nexp[p]; i++)
      if (!expq[p][i]->done && !expq[p][i]->optional) others++;
    if (!others && !e->held && last_end_ptp[p] + 200 < e->ready_ptp) rc = gb_lone_check(p, e, t_start, c_start);
    else if (gb_head_check(p, e, t_start, c_start)) rc = 1;
    if (gb_order_check(p, e, t_start, c_start)) rc = 1;
    if (wc_check(p, e, t_start, last_end_ptp[p])) rc = 1;
  }
  if (e->stream >= 0 && e->seq >= 0 && frer[e->stream] && frer[e->stream]->mode == 3) {
    /* recovery: each number at most once per stream and port */
    int dupn = 0;
    for (int i = 0; i < nexp[p]; i++) {
      exp_t *o = expq[p][i];
      if (o != e && o->done && o->stream == e->stream && o->stream_epoch == e->stream_epoch && o->seq == e->seq)
        dupn++;
    }
    if (dupn) {
      fail("port %d stream %d: sequence number %d delivered twice", p, e->stream, e->seq);
      rc = 1;
    }
  }
  if (latency_bound && t_end - e->ready_ptp > latency_bound) {
    fail("port %d: frame of %d bytes from port %d ended %lld ns after its reception ended, bound %lld ns", p,
         obs_len, e->ingress, (long long)(t_end - e->ready_ptp), (long long)latency_bound);
    rc = 1;
  }
  if (!stomped) {
    count(p, GFT_CNT_TX_FRAMES, 1);
    count(p, GFT_CNT_TX_OCTETS, (uint64_t)obs_len);
    vb_stats_tx(p, obs, obs_len, e->cls);
  }
  vb_tx_log(p, e->cls, obs_len, t_start);
  last_end_ptp[p] = t_end;
  return rc;
}

/*
 * A packet of the CPU port cut by its soft reset: it was offered at first_cyc
 * at the latest as the write completed, and it ended no earlier than the
 * write began. Every word but the last went out unchanged, so the metadata
 * words and data bytes before it must match a copy that the reset or the
 * test made optional.
 */
typedef struct {
  int meta[3], words;
  long long first_cyc, cyc;
  uint8_t b[MAX_FRAME];
} cpu_cut_t;
static cpu_cut_t cpu_pending;
static int cpu_npending;

static int cpu_cut(const cpu_cut_t *k) {
  int p = np;
  int data = k->words > 4 ? 4 * (k->words - 4) : 0;
  if (k->first_cyc > cpu_reset_to_cyc || k->cyc < cpu_reset_from_cyc) return 1;
  for (int i = 0; i < nexp[p]; i++) {
    exp_t *e = expq[p][i];
    if (e->done || !e->optional || data >= e->len || memcmp(e->b, k->b, data)) continue;
    if (k->words > 1 && ((k->meta[0] & GFT_EXT_LEN_MASK) != e->len || ((k->meta[0] >> 16) & 0x1f) != e->ingress ||
                         ((k->meta[0] >> 24) & 3) != e->trap))
      continue;
    if (k->words > 3 && e->ingress < np) {
      int64_t stamp = (int64_t)(uint32_t)k->meta[1] * 1000000000 + (uint32_t)k->meta[2];
      if (stamp < e->sfd_ptp - 40 || stamp > e->sfd_ptp + 40) continue;
    }
    note("CPU port: extraction of a %d-byte frame cut after %d words by the soft reset", e->len, k->words);
    e->done = 1;
    adm_copy_gone(e);
    return 0;
  }
  return 1;
}

static void cpu_cut_fail(const cpu_cut_t *k) {
  fail("CPU port: extracted packet of %d words (meta %08x), offered at cycle %lld and ended at cycle %lld, matches "
       "no expected copy whole and was not cut by a soft reset of the port (last written from cycle %lld to %lld)",
       k->words, k->meta[0], k->first_cyc, k->cyc, (long long)cpu_reset_from_cyc, (long long)cpu_reset_to_cyc);
}

/*
 * The core takes a soft reset write some cycles before the access completes,
 * so a packet that ends before the model sees the write is judged when the
 * write completes, or fails at the end of the test.
 */
static void cpu_cut_judge_pending(void) {
  if (!cpu_npending) return;
  cpu_npending = 0;
  if (cpu_cut(&cpu_pending)) cpu_cut_fail(&cpu_pending);
}

/* Extraction: metadata words and the frame without FCS, words in all, offered first at first_cyc */
DPI int m_cpu_frame(int meta0, int meta1, int meta2, int words, long long first_cyc, long long cyc) {
  int p = np, found = -1;
  const uint8_t *obs = obs_buf[np];
  int obs_len = obs_count[np];
  for (int i = 0; words > 3 && i < nexp[p]; i++) {
    exp_t *e = expq[p][i];
    if (e->done || e->len != obs_len || memcmp(e->b, obs, obs_len)) continue;
    found = i;
    break;
  }
  if (found < 0) {
    cpu_cut_t k = {{meta0, meta1, meta2}, words, first_cyc, cyc, {0}};
    memcpy(k.b, obs, obs_len < MAX_FRAME ? obs_len : MAX_FRAME);
    if (!cpu_cut(&k)) return 0;
    if (cyc > cpu_reset_to_cyc) {
      cpu_cut_judge_pending();
      cpu_pending = k;
      cpu_npending = 1;
      note("CPU port: packet of %d words at cycle %lld waits for a soft reset write of the port", words, cyc);
      return 0;
    }
    cpu_cut_fail(&k);
    return 1;
  }
  exp_t *e = expq[p][found];
  e->done = 1;
  adm_copy_gone(e);
  int rc = 0;
  int mlen = meta0 & GFT_EXT_LEN_MASK, msrc = (meta0 >> 16) & 0x1f, mtrap = (meta0 >> 24) & 3;
  if (mlen != obs_len || msrc != e->ingress || mtrap != e->trap) {
    fail("CPU port: metadata %08x, expected length %d, source %d, trap %d", meta0, obs_len, e->ingress, e->trap);
    rc = 1;
  }
  int64_t stamp = (int64_t)(uint32_t)meta1 * 1000000000 + (uint32_t)meta2;
  if (e->ingress < np && (stamp < e->sfd_ptp - 40 || stamp > e->sfd_ptp + 40)) {
    fail("CPU port: receive stamp %lld ns, expected %lld ns within 40 ns", (long long)stamp, (long long)e->sfd_ptp);
    rc = 1;
  }
  count(p, GFT_CNT_TX_FRAMES, 1);
  count(p, GFT_CNT_TX_OCTETS, (uint64_t)obs_len);
  vb_stats_tx(p, obs, obs_len + 4, e->cls);
  return rc;
}

/* Expected frames not seen; returns the number missing */
DPI int m_final(void) {
  int missing = 0;
  m_advance(INT64_MAX / 2, now_ptp);
  cpu_cut_judge_pending();
  for (int p = 0; p <= np; p++)
    for (int i = 0; i < nexp[p]; i++) {
      exp_t *e = expq[p][i];
      if (e->done || e->optional) continue;
      if (missing < 20)
        fail("port %d: expected frame of %d bytes from port %d (class %d, stream %d, seq %d) never left", p, e->len,
             e->ingress, e->cls, e->stream, e->seq);
      missing++;
    }
  if (missing >= 20) fail("%d expected frames missing in all", missing);
  return missing;
}

DPI int m_expected_count(int p) {
  int n = 0;
  for (int i = 0; i < nexp[p]; i++)
    if (!expq[p][i]->optional) n++;
  return n;
}

/* Wire bytes of the copies expected on port p, each with its preamble and a 12-byte gap */
DPI long long m_expected_wire_bytes(int p) {
  long long n = 0;
  for (int i = 0; i < nexp[p]; i++)
    if (!expq[p][i]->optional) n += expq[p][i]->len + 20;
  return n;
}

DPI int m_outstanding(int p) {
  int n = 0;
  for (int i = 0; i < nexp[p]; i++)
    if (!expq[p][i]->done && !expq[p][i]->optional) n++;
  return n;
}

DPI long long m_counter(int p, int k) { return (long long)port[p].cnt[k]; }

DPI long long m_frer_counter(int s, int c) { return frer[s] ? (long long)frer[s]->cnt[c] : 0; }

DPI int m_frer_delivered(int s, int seq) { return frer[s] ? frer[s]->delivered[seq & 0xffff] : 0; }

/* ---------------------------------------------------------------- */
/* Gate lists: commit and swap */

static int64_t ptp_of(uint32_t sec_lo, uint32_t sec_hi, uint32_t ns) {
  return ((int64_t)(((uint64_t)(sec_hi & 0xffff) << 32) | sec_lo)) * 1000000000 + ns;
}

/* Slack between a step's cycle and the testbench seeing STEP_DONE */
#define STEP_SWAP_NS 250

/* The pending list of engine e with change time s0 */
static glist_t *gcl_pending_list(int e, int64_t s0) {
  engine_t *E = &eng[e];
  glist_t *L = (glist_t *)calloc(1, sizeof(glist_t));
  L->n = (int)E->pend_len;
  memcpy(L->gates, E->adm_gates, sizeof(L->gates));
  memcpy(L->iv, E->adm_iv, sizeof(L->iv));
  L->s0 = s0;
  L->cycle = E->pend_cycle;
  L->ext = E->pend_ext;
  L->commit_end_ns = E->commit_t1;
  return L;
}

/*
 * A base at or after the end of the commit access plus 1 us is the change
 * time as it stands, so the list runs from it before the testbench reads the
 * swap. Other bases wait for the swap time read back.
 */
static void gcl_resolve_at_commit(int e) {
  engine_t *E = &eng[e];
  int64_t base = ptp_of(E->pend_base_lo, E->pend_base_hi, E->pend_base_ns);
  E->resolved = 0;
  if (!swap_at_commit || base < E->commit_t1 + 1000) return;
  if (E->nlists == MAX_LISTS) {
    fail("engine %d: too many lists", e);
    return;
  }
  E->hist[E->nlists++] = gcl_pending_list(e, base);
  E->resolved = 1;
  note("engine %d change time %lld ns resolved at the commit", e, (long long)base);
}

DPI void m_swap_at_commit(int on) { swap_at_commit = on; }

DPI int m_gcl_resolved(int e) { return eng[e].resolved; }

/* The swap time read back: check it against the rules, then run the list from it */
DPI int m_gcl_swapped(int e, int sec_lo, int sec_hi, int ns) {
  engine_t *E = &eng[e];
  int64_t s0 = ptp_of((uint32_t)sec_lo, (uint32_t)sec_hi, (uint32_t)ns);
  int rc = 0;
  if (!E->pending) {
    fail("engine %d: swap reported with no commit pending", e);
    return 1;
  }
  int64_t base = ptp_of(E->pend_base_lo, E->pend_base_hi, E->pend_base_ns);
  int64_t T = E->pend_cycle;
  /*
   * A forward step past a change time still ahead swaps the lists in the step's cycle, so the swap
   * time is that cycle's time on the new timeline, and the new list runs from the change time.
   * The step applies a few cycles before the testbench sees STEP_DONE.
   */
  int stepped = 0;
  for (int k = 0; k < nsteps && !stepped; k++) {
    if (step_cyc[k] <= E->commit_cyc || step_ptp[k] <= 0) continue;
    if (base <= step_new[k] - step_ptp[k] || base > step_new[k]) continue;
    stepped = 1;
    if (s0 < step_new[k] - STEP_SWAP_NS || s0 > step_new[k] + 13) {
      fail("engine %d: change time %lld ns passed by a step to %lld ns, swap time reads %lld ns", e, (long long)base,
           (long long)step_new[k], (long long)s0);
      rc = 1;
    }
  }
  /*
   * The register holds the time of the first cycle at or after the change
   * time. Take the change time, the base plus whole cycles, that lies less
   * than a cycle before the value read, and check that the value is that
   * cycle's time.
   */
  int64_t s0_read = s0;
  if (!stepped) {
    if (T > 0 && s0 >= base) s0 = base + floordiv(s0 - base, T) * T;
    if (s0_read - s0 >= 13) s0 = s0_read;
    int64_t first = gb_first_cycle_at(s0);
    /*
     * The testbench takes a new increment after its access has ended and the
     * design inside it, so after a rate change the two times can differ by 1 ns.
     */
    if (first != INF_NS && rate_changed && (first - s0_read <= 1 && s0_read - first <= 1)) first = s0_read;
    if (first != INF_NS && first != s0_read) {
      fail("engine %d: swap time reads %lld ns, the first cycle at or after the change time %lld ns is at %lld ns", e,
           (long long)s0_read, (long long)s0, (long long)first);
      rc = 1;
    }
    if (base >= E->commit_t1 + 1000) {
      if (s0 != base) {
        fail("engine %d: base %lld ns ahead of the commit, swap at %lld ns", e, (long long)base, (long long)s0_read);
        rc = 1;
      }
    } else if (base < E->commit_t0) {
      if (s0 < E->commit_t0 + 2000 || s0 >= E->commit_t1 + 3000 + T || (s0 - base) % T != 0) {
        fail("engine %d: passed base %lld ns, commit access %lld to %lld ns, cycle %lld: swap at %lld ns outside the "
             "rule",
             e, (long long)base, (long long)E->commit_t0, (long long)E->commit_t1, (long long)T, (long long)s0_read);
        rc = 1;
      }
    } else {
      if (s0 != base && ((s0 - base) % T != 0 || s0 < base)) {
        fail("engine %d: base %lld ns near the commit, swap at %lld ns", e, (long long)base, (long long)s0_read);
        rc = 1;
      }
    }
  }
  if (stepped) s0 = base;

  /* a list resolved at its commit already runs from the base, which the checks above hold the read to */
  glist_t *L = NULL;
  if (E->resolved) {
    E->nlists--;
    L = E->hist[E->nlists];
    E->resolved = 0;
  } else {
    if (E->nlists == MAX_LISTS) {
      fail("engine %d: too many lists", e);
      return 1;
    }
    L = gcl_pending_list(e, s0);
  }
  /* the admin bank then holds the old operational list */
  {
    uint8_t ops[MAX_GCL];
    memcpy(ops, E->oper_op, sizeof(ops));
    memcpy(E->oper_op, E->adm_op, sizeof(ops));
    memcpy(E->adm_op, ops, sizeof(ops));
  }
  if (E->nlists > 0) {
    glist_t *O = E->hist[E->nlists - 1];
    memcpy(E->adm_gates, O->gates, sizeof(E->adm_gates));
    memcpy(E->adm_iv, O->iv, sizeof(E->adm_iv));
  } else {
    memset(E->adm_gates, 0, sizeof(E->adm_gates));
    memset(E->adm_iv, 0, sizeof(E->adm_iv));
  }
  E->hist[E->nlists++] = L;
  E->pending = 0;
  note("engine %d swapped at %lld ns", e, (long long)s0);
  return rc;
}

DPI int m_gcl_pending(int e) { return eng[e].pending; }

DPI void m_step_applied(long long cyc, long long delta) {
  if (nsteps < 64) {
    step_cyc[nsteps] = cyc;
    step_ptp[nsteps] = delta;
    step_new[nsteps] = now_ptp + delta;
    nsteps++;
  }
}

/* ---------------------------------------------------------------- */
/* Register writes and reads */

static int mapped_port_reg(int p, uint32_t off) {
  uint32_t *cbs_reg, cbs_mask;
  if (off >= 0x100 && off < 0x200) return 1;
  if (vb_cbs_reg(p, off, &cbs_reg, &cbs_mask)) return 1;
  switch (off) {
    case GFT_PORT_CTRL:
    case GFT_PORT_STATUS:
    case GFT_PORT_VLAN:
    case GFT_PORT_PCP_MAP:
    case GFT_PORT_CELL_LIMIT:
    case GFT_PORT_CELLS_USED:
      return 1;
    case GFT_PORT_LATENCY:
    case GFT_PORT_PREEMPT:
    case GFT_PORT_MAX_SDU(0):
    case GFT_PORT_MAX_SDU(1):
    case GFT_PORT_MAX_SDU(2):
    case GFT_PORT_MAX_SDU(3):
    case GFT_TS_RX_POP:
    case GFT_TS_RX_SEC_LO:
    case GFT_TS_RX_SEC_HI:
    case GFT_TS_RX_NS:
    case GFT_TS_TX_POP:
    case GFT_TS_TX_SEC_LO:
    case GFT_TS_TX_SEC_HI:
    case GFT_TS_TX_NS:
      return p < np;
  }
  return 0;
}

/* 0 unmapped, 1 RW, 2 RO, 3 WO, 4 RC */
static int reg_kind(uint32_t a) {
  if (a >= 0x8000) return vb_stats_kind(a);
  if (a >= 0x1000 && a < 0x1000 + 0x200u * (np + 1)) {
    int p = (a - 0x1000) / 0x200;
    uint32_t off = (a - 0x1000) % 0x200;
    uint32_t *cbs_reg, cbs_mask;
    if (!mapped_port_reg(p, off)) return 0;
    if (off >= 0x100) return (off & 4) ? 2 : 4;
    if (vb_cbs_reg(p, off, &cbs_reg, &cbs_mask)) return 1;
    if (off == GFT_PORT_STATUS || off == GFT_PORT_CELLS_USED) return 2;
    if (off == GFT_TS_RX_POP || off == GFT_TS_TX_POP) return 4;
    if (off >= GFT_PORT_MAX_SDU(0) && off <= GFT_PORT_MAX_SDU(3)) return 1;
    if (off > GFT_TS_RX_POP) return 2;
    return 1;
  }
  if (a >= 0x400 && a < 0x400 + 0x40u * (np + 1)) {
    uint32_t off = (a - 0x400) % 0x40;
    if (off <= GFT_GCL_EXT) return 1;
    if (off == GFT_GCL_COMMIT) return 3;
    if (off <= GFT_GCL_GATE_STATE) return 2;
    return 0;
  }
  switch (a) {
    case GFT_ID:
    case GFT_VERSION:
    case GFT_BUILD0:
    case GFT_BUILD1:
    case GFT_BUILD2:
    case GFT_BUILD3:
      return 2;
    case GFT_SCRATCH:
    case GFT_SW_TICK:
    case GFT_SW_RESIDENCE:
    case GFT_SW_CELLS:
    case GFT_SW_QUEUE:
    case GFT_SW_FWD:
      return 1;
    case GFT_SW_FREE_CELLS:
    case GFT_SW_LEARN_DROPS:
    case GFT_SW_SPARE_CELLS:
      return 2;
    case GFT_TB_INCR_FRAC:
    case GFT_TB_INCR_NS:
    case GFT_TB_STEP_LO:
    case GFT_TB_STEP_HI:
    case GFT_TB_LOAD_SEC_LO:
    case GFT_TB_LOAD_SEC_HI:
    case GFT_TB_LOAD_NS:
    case GFT_TB_SLEW:
      return 1;
    case GFT_TB_CTRL:
      return 3;
    case GFT_TB_STATUS:
      return 2;
    case GFT_TB_TIME_NS:
      return 4;
    case GFT_TB_TIME_SEC_LO:
    case GFT_TB_TIME_SEC_HI:
      return 2;
    case GFT_IRQ_STATUS:
    case GFT_IRQ_ENABLE:
    case GFT_IRQ_SWAP:
    case GFT_IRQ_SWAP_ENABLE:
    case GFT_IRQ_TS_ENABLE:
    case GFT_IRQ_DROP:
    case GFT_IRQ_DROP_ENABLE:
      return 1;
    case GFT_IRQ_TS:
      return 2;
    case GFT_TBL_CMD:
      return 1;
    case GFT_TBL_STATUS:
      return 2;
    case GFT_GCL_SEL:
    case GFT_GCL_INDEX:
    case GFT_GCL_GATES:
    case GFT_GCL_INTERVAL:
    case GFT_GCL_WRITE:
      return 1;
    case 0x0214:
      return 3;
  }
  if (a >= GFT_TBL_DATA(0) && a <= GFT_TBL_DATA(5)) return 1;
  return 0;
}

static uint32_t merge_bits(uint32_t old, uint32_t v, int strb, uint32_t mask) {
  uint32_t bm = 0;
  for (int k = 0; k < 4; k++)
    if ((strb >> k) & 1) bm |= 0xffu << (8 * k);
  return ((old & ~bm) | (v & bm)) & mask;
}

static void tbl_execute(void) {
  int op = tbl_cmd & 7, table = (tbl_cmd >> 4) & 7, index = (int)(tbl_cmd >> 16);
  uint32_t *d = tbl_data;
  tbl_err = 0;
  tbl_answer_known = 0;
  memcpy(tbl_answer, tbl_data, sizeof(tbl_answer));
  switch (table) {
    case GFT_TBL_FDB: {
      uint64_t mac = d[0] | ((uint64_t)(d[1] & 0xffff) << 32);
      int vid = (d[1] >> 16) & 0xfff;
      if (op == GFT_OP_ADD) {
        uint32_t mask = ((d[1] >> 28) | (d[2] << 4)) & 0x1ffff;
        int stat = (d[2] >> 13) & 1;
        tbl_err = fdb_insert(mac, vid, mask, stat);
        tbl_answer_known = 1;
      } else if (op == GFT_OP_DELETE) {
        fdb_t *f = fdb_find(mac, vid);
        if (f) f->valid = 0;
        tbl_err = !f;
        tbl_answer_known = 1;
      } else if (op == GFT_OP_FLUSH) {
        for (int b = 0; b < FDB_BUCKETS; b++)
          for (int w = 0; w < FDB_WAYS; w++)
            if (fdb[b][w].valid && (!fdb[b][w].stat || (d[0] & 1))) fdb[b][w].valid = 0;
        tbl_answer_known = 1;
      } else if (op == GFT_OP_READ) {
        tbl_answer_known = 0;
      }
      break;
    }
    case GFT_TBL_VLAN:
      if (index >= 4096) {
        tbl_err = 1;
        tbl_answer_known = 1;
        break;
      }
      if (op == GFT_OP_WRITE) {
        vlan_member[index] = d[0] & 0x1ffff;
        vlan_untag[index] = ((d[0] >> 17) | (d[1] << 15)) & 0x1ffff;
      } else {
        memset(tbl_answer, 0, sizeof(tbl_answer));
        tbl_answer[0] = vlan_member[index] | (vlan_untag[index] << 17);
        tbl_answer[1] = vlan_untag[index] >> 15;
      }
      tbl_answer_known = 1;
      break;
    case GFT_TBL_STREAM: {
      uint64_t mac = d[0] | ((uint64_t)(d[1] & 0xffff) << 32);
      int vid = (d[1] >> 16) & 0xfff;
      if (op == GFT_OP_ADD) {
        int stream = ((d[1] >> 28) | (d[2] << 4)) & 0xff, cls = (d[2] >> 4) & 7, cv = (d[2] >> 7) & 1;
        tbl_err = stream_add(mac, vid, stream, cls, cv);
        tbl_answer_known = 1;
      } else if (op == GFT_OP_DELETE) {
        tbl_err = stream_del(mac, vid);
        tbl_answer_known = 1;
      } else if (op == GFT_OP_WRITE) {
        if (index >= 0x8000 && index < 0x8000 + 16) {
          memcpy(rules[index - 0x8000].w, d, sizeof(rules[0].w));
          rules[index - 0x8000].w[4] &= 0x1ffff;
          rules[index - 0x8000].w[5] = 0;
        } else {
          tbl_err = 1;
        }
        tbl_answer_known = 1;
      } else if (op == GFT_OP_READ && index >= 0x8000 && index < 0x8000 + 16) {
        memcpy(tbl_answer, rules[index - 0x8000].w, sizeof(tbl_answer));
        tbl_answer_known = 1;
      }
      break;
    }
    case GFT_TBL_PSFP:
      if (index >= nstreams) {
        tbl_err = 1;
        tbl_answer_known = 1;
        break;
      }
      if (op == GFT_OP_WRITE) {
        memcpy(psfp[index].w, d, sizeof(psfp[0].w));
        psfp[index].w[3] &= 0x03ffffff;
        vb_meter_row(index, psfp[index].w, now_cyc);
      } else {
        memset(tbl_answer, 0, sizeof(tbl_answer));
        memcpy(tbl_answer, psfp[index].w, sizeof(psfp[0].w));
      }
      tbl_answer_known = 1;
      break;
    case GFT_TBL_FRER:
      tbl_answer_known = 1;
      if (index >= 0x8000) {
        int s = (index - 0x8000) / 8, c = (index - 0x8000) % 8;
        if (s >= nstreams || c > 6) {
          tbl_err = 1;
          break;
        }
        if (op == GFT_OP_WRITE) {
          if (frer[s]) frer[s]->cnt[c] = 0;
        } else {
          uint64_t v = frer[s] ? frer[s]->cnt[c] : 0;
          memset(tbl_answer, 0, sizeof(tbl_answer));
          tbl_answer[0] = (uint32_t)v;
          tbl_answer[1] = (uint32_t)(v >> 32);
        }
        break;
      }
      if (index >= nstreams) {
        tbl_err = 1;
        break;
      }
      if (op == GFT_OP_WRITE) {
        int mode = d[0] & 3, hl = (d[0] >> 19) & 0x7f;
        int latent_paths = (d[1] >> 12) & 7;
        if (hl < 2 || hl > nhist || (((d[1] >> 11) & 1) && (latent_paths < 2 || latent_paths > 7))) {
          tbl_err = 1;
          break;
        }
        if (!frer[index]) frer[index] = (frer_t *)calloc(1, sizeof(frer_t));
        frer_t *F = frer[index];
        frer_epoch[index]++;
        uint64_t keepc[7];
        memcpy(keepc, F->cnt, sizeof(keepc));
        memset(F, 0, sizeof(*F));
        memcpy(F->cnt, keepc, sizeof(keepc));
        F->w0 = d[0];
        F->w1 = d[1];
        F->w2 = d[2];
        F->mode = mode;
        F->hist_len = hl;
        F->split_mask = (d[0] >> 2) & 0x1ffff;
        F->keep = (d[1] >> 10) & 1;
        F->rogue_ahead = (d[2] >> 31) & 1;
        F->take_any = 1;
        F->gen = 0;
        vb_latent_row(index, d, now_cyc, frer_get, frer_add);
        frer_timer_arm(index, now_cyc);
      } else {
        memset(tbl_answer, 0, sizeof(tbl_answer));
        if (frer[index]) {
          tbl_answer[0] = frer[index]->w0;
          tbl_answer[1] = frer[index]->w1;
          tbl_answer[2] = frer[index]->w2;
        }
      }
      break;
    default:
      tbl_err = 1;
  }
}

static int tbl_supported(int table, int op) {
  switch (table) {
    case 0:
      return op == 0 || op == 2 || op == 3 || op == 4;
    case 1:
      return op == 0 || op == 1;
    case 2:
      return op == 0 || op == 1 || op == 2 || op == 3;
    case 3:
    case 4:
      return op == 0 || op == 1;
  }
  return 0;
}

/*
 * A completed APB write: returns 0 when the error response is the expected one
 * (or the model cannot know it), else 1. The effect is applied when err is 0.
 */
DPI int m_apb_write(int addr, int data, int strb, int err, long long t0, long long t1, long long cyc) {
  uint32_t a = (uint32_t)addr, v = (uint32_t)data;
  int kind = reg_kind(a);
  int expect = 0;
  now_cyc = cyc;
  if (a & 3) kind = 0;
  if (kind == 0 || kind == 2 || kind == 4)
    expect = 1;
  else if ((kind == 3 || a == GFT_TBL_CMD || a == GFT_TB_INCR_NS || a == GFT_GCL_WRITE) && strb != 0xf)
    expect = 1;
  else if (a == GFT_GCL_SEL && (int)(v & 0xffff & ((strb & 1) ? 0xff : 0)) > np)
    expect = 1;
  else if (a == GFT_GCL_INDEX && (int)(merge_bits(gcl_index, v, strb, 0xffffffff)) >= gcl_depth)
    expect = -1;
  else if (a == GFT_GCL_WRITE && ((v & 3) == 3 || eng[gcl_sel].pending))
    expect = 1;
  else if (a == GFT_TB_LOAD_NS && merge_bits(tb_load_ns, v, strb, 0xffffffff) >= 1000000000u)
    expect = 1;
  else if (a == GFT_TB_CTRL && ((v & 7) & ((v & 7) - 1)))
    expect = 1;
  else if (a == GFT_TB_CTRL && (v & 3))
    expect = -1;
  else if (a == GFT_TBL_CMD && !tbl_supported((v >> 4) & 7, v & 7))
    expect = 1;
  else if (a == GFT_TBL_CMD || (a >= GFT_TBL_DATA(0) && a <= GFT_TBL_DATA(5)))
    expect = err ? -1 : 0;
  if (a >= 0x400 && a < 0x400 + 0x40u * (np + 1) && kind) {
    int e = (a - 0x400) / 0x40;
    uint32_t off = (a - 0x400) % 0x40;
    engine_t *E = &eng[e];
    if (off == GFT_GCL_BASE_NS && merge_bits(E->base_ns, v, strb, 0xffffffff) >= 1000000000u) expect = 1;
    if (off == GFT_GCL_COMMIT && (v & 1) &&
        (E->pending || E->len == 0 || (int)E->len > gcl_depth || E->cycle == 0 || E->ext >= E->cycle))
      expect = 1;
  }
  if (a >= 0x1000 && kind == 1) {
    int p = (a - 0x1000) / 0x200;
    uint32_t off = (a - 0x1000) % 0x200;
    if (off == GFT_PORT_PREEMPT && (merge_bits(port[p].preempt, v, strb, 0x7ff) & GFT_PORT_PREEMPT_EN) &&
        !((merge_mask >> p) & 1))
      expect = 1;
    uint32_t *cbs_reg, cbs_mask;
    if (vb_cbs_reg(p, off, &cbs_reg, &cbs_mask) &&
        vb_cbs_write_error(off, merge_bits(*cbs_reg, v, strb, 0xffffffff)))
      expect = 1;
  }
  int rc = 0;
  if (expect >= 0 && expect != (err != 0)) {
    fail("APB write %04x = %08x (strobes %x): PSLVERR %d, expected %d", a, v, strb, err, expect);
    rc = 1;
  }
  if (err) return rc;

  /* apply */
  if (a >= 0x1000) {
    int p = (a - 0x1000) / 0x200;
    uint32_t off = (a - 0x1000) % 0x200;
    port_t *P = &port[p];
    switch (off) {
      case GFT_PORT_CTRL: {
        uint32_t old = P->ctrl;
        P->ctrl = merge_bits(P->ctrl, v, strb, 7);
        if ((P->ctrl & 2) && !(old & 2)) {
          m_port_optional(p);
          for (int i = 0; i < ninfl; i++)
            if (infl[i].port == p || ((infl[i].mask >> p) & 1)) infl[i].flags |= RXF_OPTIONAL;
          /* End a frame of p whose reception clearly spans the write as aborted
             there, so a parked copy of its number never waits for its whole length */
          for (int i = 0; i < ninfl; i++)
            if (abort_on_reset && infl[i].port == p && infl[i].sfd_cyc + 16 < cyc && infl[i].end_cyc > cyc + 16) {
              infl[i].flags |= RXF_ABORT;
              infl[i].end_cyc = cyc + 16;
            }
          ct_ingress_reset(p);
          P->reset_cyc = cyc;
          if (p == np) {
            cpu_reset_from_cyc = cyc - ((t1 - t0) * 2 + 24) / 25 - 4;
            cpu_reset_to_cyc = cyc + 16;
            cpu_cut_judge_pending();
          }
          /* empty the port's timestamp FIFOs, which are held in reset */
          if (p < np) {
            tsn[0][p] = tsn[1][p] = 0;
            tsovf[0][p] = tsovf[1][p] = 0;
          }
        }
        break;
      }
      case GFT_PORT_VLAN:
        P->vlan = merge_bits(P->vlan, v, strb, 0x7fff);
        break;
      case GFT_PORT_PCP_MAP:
        P->pcp_map = merge_bits(P->pcp_map, v, strb, 0xffffff);
        break;
      case GFT_PORT_LATENCY:
        P->latency = merge_bits(P->latency, v, strb, 0xffffffff);
        break;
      case GFT_PORT_PREEMPT:
        P->preempt = merge_bits(P->preempt, v, strb, 0x7ff);
        break;
      case GFT_PORT_MAX_SDU(0):
      case GFT_PORT_MAX_SDU(1):
      case GFT_PORT_MAX_SDU(2):
      case GFT_PORT_MAX_SDU(3):
        P->max_sdu[(off - GFT_PORT_MAX_SDU(0)) / 4] =
            merge_bits(P->max_sdu[(off - GFT_PORT_MAX_SDU(0)) / 4], v, strb, 0x07FF07FFu);
        break;
      case GFT_PORT_CELL_LIMIT:
        P->cell_limit = merge_bits(P->cell_limit, v, strb, 0x7ff);
        break;
      default: {
        uint32_t *cbs_reg, cbs_mask;
        if (vb_cbs_reg(p, off, &cbs_reg, &cbs_mask)) *cbs_reg = merge_bits(*cbs_reg, v, strb, cbs_mask);
      }
    }
    return rc;
  }
  if (a >= 0x400 && a < 0x1000) {
    int e = (a - 0x400) / 0x40;
    uint32_t off = (a - 0x400) % 0x40;
    engine_t *E = &eng[e];
    switch (off) {
      case GFT_GCL_LEN:
        E->len = merge_bits(E->len, v, strb, 0x7ff);
        break;
      case GFT_GCL_BASE_SEC_LO:
        E->base_lo = merge_bits(E->base_lo, v, strb, 0xffffffff);
        break;
      case GFT_GCL_BASE_SEC_HI:
        E->base_hi = merge_bits(E->base_hi, v, strb, 0xffff);
        break;
      case GFT_GCL_BASE_NS:
        E->base_ns = merge_bits(E->base_ns, v, strb, 0x3fffffff);
        break;
      case GFT_GCL_CYCLE:
        E->cycle = merge_bits(E->cycle, v, strb, 0xffffffff);
        break;
      case GFT_GCL_EXT:
        E->ext = merge_bits(E->ext, v, strb, 0xffffffff);
        break;
      case GFT_GCL_COMMIT:
        if (v & 1) {
          E->pending = 1;
          E->commit_t0 = t0;
          E->commit_t1 = t1;
          E->commit_cyc = cyc;
          ends_commit(e, t0, t1);
          E->pend_len = E->len;
          E->pend_base_lo = E->base_lo;
          E->pend_base_hi = E->base_hi;
          E->pend_base_ns = E->base_ns;
          E->pend_cycle = E->cycle;
          E->pend_ext = E->ext;
          gcl_resolve_at_commit(e);
        }
        break;
    }
    return rc;
  }
  switch (a) {
    case GFT_SCRATCH:
      scratch = merge_bits(scratch, v, strb, 0xffffffff);
      break;
    case GFT_SW_TICK: {
      uint32_t was = sw_tick;
      sw_tick = merge_bits(sw_tick, v, strb, 0xffffffff);
      vb_set_tick(sw_tick);
      /* aging switched on: the first visit of each bucket is within one sweep from now */
      if (!(was >> 16) && (sw_tick >> 16))
        for (int b = 0; b < FDB_BUCKETS; b++)
          for (int w = 0; w < FDB_WAYS; w++)
            if (fdb[b][w].valid && fdb[b][w].refresh_cyc < now_cyc) fdb[b][w].refresh_cyc = now_cyc;
      break;
    }
    case GFT_SW_RESIDENCE:
      sw_res = merge_bits(sw_res, v, strb, 0xffff);
      break;
    case GFT_SW_CELLS:
      sw_cells = merge_bits(sw_cells, v, strb, 0x07ff07ff);
      break;
    case GFT_SW_QUEUE:
      sw_queue = merge_bits(sw_queue, v, strb, 0xff);
      break;
    case GFT_SW_FWD:
      sw_fwd = merge_bits(sw_fwd, v, strb, 0x1ffff);
      break;
    case GFT_TB_INCR_FRAC:
      tb_frac = merge_bits(tb_frac, v, strb, 0xffffffff);
      break;
    case GFT_TB_INCR_NS:
      tb_ns = v & 0xff;
      if (tb_ns != 12 || tb_frac != 0x80000000u) rate_changed = 1;
      break;
    case GFT_TB_STEP_LO:
      tb_step_lo = merge_bits(tb_step_lo, v, strb, 0xffffffff);
      break;
    case GFT_TB_STEP_HI:
      tb_step_hi = merge_bits(tb_step_hi, v, strb, 0xffffffff);
      break;
    case GFT_TB_LOAD_SEC_LO:
      tb_load_lo = merge_bits(tb_load_lo, v, strb, 0xffffffff);
      break;
    case GFT_TB_LOAD_SEC_HI:
      tb_load_hi = merge_bits(tb_load_hi, v, strb, 0xffff);
      break;
    case GFT_TB_LOAD_NS:
      tb_load_ns = merge_bits(tb_load_ns, v, strb, 0x3fffffff);
      break;
    case GFT_IRQ_ENABLE:
      irq_en = merge_bits(irq_en, v, strb, 3);
      break;
    case GFT_IRQ_SWAP_ENABLE:
      irq_swap_en = merge_bits(irq_swap_en, v, strb, (2u << np) - 1);
      break;
    case GFT_IRQ_TS_ENABLE:
      irq_ts_en = merge_bits(irq_ts_en, v, strb, (((1u << np) - 1) << 16) | ((1u << np) - 1));
      break;
    case GFT_IRQ_DROP_ENABLE:
      irq_drop_en = merge_bits(irq_drop_en, v, strb, (2u << np) - 1);
      break;
    case GFT_TBL_CMD:
      tbl_cmd = v;
      tbl_execute();
      break;
    case GFT_GCL_SEL:
      gcl_sel = merge_bits(gcl_sel, v, strb, 0x1f);
      break;
    case GFT_GCL_INDEX:
      gcl_index = merge_bits(gcl_index, v, strb, 0x3ff);
      break;
    case GFT_GCL_GATES:
      gcl_gates = merge_bits(gcl_gates, v, strb, 0xffff);
      break;
    case GFT_GCL_INTERVAL:
      gcl_interval = merge_bits(gcl_interval, v, strb, 0xffffffff);
      break;
    case GFT_GCL_WRITE:
      gcl_write = v & 3;
      if (gcl_sel <= (uint32_t)np && (int)gcl_index < gcl_depth) {
        eng[gcl_sel].adm_gates[gcl_index] = gcl_gates;
        eng[gcl_sel].adm_iv[gcl_index] = gcl_interval;
        eng[gcl_sel].adm_op[gcl_index] = (uint8_t)(v & 3);
      }
      gcl_index = (gcl_index + 1) % (uint32_t)gcl_depth;
      break;
    case 0x0214:
      /* read an admin entry back into the window */
      if ((v & 1) && gcl_sel <= (uint32_t)np && (int)gcl_index < gcl_depth) {
        gcl_gates = eng[gcl_sel].adm_gates[gcl_index];
        gcl_interval = eng[gcl_sel].adm_iv[gcl_index];
        gcl_write = eng[gcl_sel].adm_op[gcl_index];
        gcl_index = (gcl_index + 1) % (uint32_t)gcl_depth;
      }
      break;
    default:
      if (a >= GFT_TBL_DATA(0) && a <= GFT_TBL_DATA(5)) {
        int i = (a - GFT_TBL_DATA(0)) / 4;
        tbl_data[i] = merge_bits(tbl_data[i], v, strb, 0xffffffff);
      }
  }
  return rc;
}

static uint32_t build_reg(int i) {
  uint32_t cells = 1024;
  switch (i) {
    case 0:
      return (uint32_t)np | ((uint32_t)ncls << 8) | ((uint32_t)nhist << 16);
    case 1:
      return (uint32_t)gcl_depth | ((uint32_t)nstreams << 16);
    case 2:
      return merge_mask | (cells << 16);
    default:
      return 4096u | (4u << 16) | (16u << 24);
  }
}

/*
 * A completed APB read: compare with what the model knows.
 * Returns 0 on agreement or when the value is not predicted, else 1.
 */
DPI int m_apb_read(int addr, int data, int err, long long cyc) {
  uint32_t a = (uint32_t)addr, v = (uint32_t)data;
  int kind = reg_kind(a);
  int known = 1;
  uint32_t exp = 0;
  now_cyc = cyc;
  if (a & 3) kind = 0;
  if ((kind == 0) != (err != 0)) {
    fail("APB read %04x: PSLVERR %d, expected %d", a, err, kind == 0);
    return 1;
  }
  if (err) {
    if (v) {
      fail("APB read %04x with PSLVERR returned %08x, expected zero", a, v);
      return 1;
    }
    return 0;
  }
  if (a < 0x8000) vb_read_seen(a);
  if (a >= 0x8000) {
    last_cnt_port = -1;
    known = vb_stats_read(a, &exp);
  } else if (a >= 0x1000) {
    int p = (a - 0x1000) / 0x200;
    uint32_t off = (a - 0x1000) % 0x200;
    port_t *P = &port[p];
    if (off >= 0x100) {
      int k = (off - 0x100) / 8;
      if (!(off & 4)) {
        exp = (uint32_t)P->cnt[k];
        latched_hi = (uint32_t)(P->cnt[k] >> 32);
        last_cnt_port = p;
        last_cnt_k = k;
      } else {
        exp = (last_cnt_port == p && last_cnt_k == k) ? latched_hi : (uint32_t)(P->cnt[k] >> 32);
        last_cnt_port = -1;
      }
    } else {
      last_cnt_port = -1;
      switch (off) {
        case GFT_PORT_CTRL:
          exp = P->ctrl;
          break;
        case GFT_PORT_STATUS:
          exp = (((merge_mask >> p) & 1) && p < np) ? 2 : 0;
          known = !(P->ctrl & 2);
          break;
        case GFT_PORT_VLAN:
          exp = P->vlan;
          break;
        case GFT_PORT_PCP_MAP:
          exp = P->pcp_map;
          break;
        case GFT_PORT_LATENCY:
          exp = P->latency;
          break;
        case GFT_PORT_PREEMPT:
          exp = P->preempt;
          break;
        case GFT_PORT_MAX_SDU(0):
        case GFT_PORT_MAX_SDU(1):
        case GFT_PORT_MAX_SDU(2):
        case GFT_PORT_MAX_SDU(3): {
          /* the fields of classes at or above the class count are reserved */
          int k = (off - GFT_PORT_MAX_SDU(0)) / 4;
          exp = P->max_sdu[k] & ((2 * k < ncls ? 0x7FFu : 0) | (2 * k + 1 < ncls ? 0x07FF0000u : 0));
          break;
        }
        case GFT_PORT_CELL_LIMIT:
          exp = P->cell_limit;
          break;
        default: {
          uint32_t *cbs_reg, cbs_mask;
          if (vb_cbs_reg(p, off, &cbs_reg, &cbs_mask))
            exp = *cbs_reg;
          else
            known = 0;
        }
      }
    }
  } else if (a >= 0x400) {
    int e = (a - 0x400) / 0x40;
    uint32_t off = (a - 0x400) % 0x40;
    engine_t *E = &eng[e];
    last_cnt_port = -1;
    switch (off) {
      case GFT_GCL_LEN:
        exp = E->len;
        break;
      case GFT_GCL_BASE_SEC_LO:
        exp = E->base_lo;
        break;
      case GFT_GCL_BASE_SEC_HI:
        exp = E->base_hi;
        break;
      case GFT_GCL_BASE_NS:
        exp = E->base_ns;
        break;
      case GFT_GCL_CYCLE:
        exp = E->cycle;
        break;
      case GFT_GCL_EXT:
        exp = E->ext;
        break;
      case GFT_GCL_COMMIT:
        exp = 0;
        break;
      default:
        known = 0;
    }
  } else {
    last_cnt_port = -1;
    switch (a) {
      case GFT_ID:
        exp = GFT_ID_VALUE;
        break;
      case GFT_VERSION:
        exp = 0x100;
        break;
      case GFT_BUILD0:
      case GFT_BUILD1:
      case GFT_BUILD2:
      case GFT_BUILD3:
        exp = build_reg((a - GFT_BUILD0) / 4);
        break;
      case GFT_SCRATCH:
        exp = scratch;
        break;
      case GFT_SW_TICK:
        exp = sw_tick;
        break;
      case GFT_SW_RESIDENCE:
        exp = sw_res;
        break;
      case GFT_SW_CELLS:
        exp = sw_cells;
        break;
      case GFT_SW_QUEUE:
        exp = sw_queue;
        break;
      case GFT_SW_FWD:
        exp = sw_fwd;
        break;
      case GFT_SW_LEARN_DROPS:
        exp = (uint32_t)learn_drops;
        break;
      case GFT_TB_INCR_FRAC:
        exp = tb_frac;
        break;
      case GFT_TB_INCR_NS:
        exp = tb_ns;
        break;
      case GFT_TB_STEP_LO:
        exp = tb_step_lo;
        break;
      case GFT_TB_STEP_HI:
        exp = tb_step_hi;
        break;
      case GFT_TB_CTRL:
        exp = 0;
        break;
      case GFT_IRQ_ENABLE:
        exp = irq_en;
        break;
      case GFT_IRQ_SWAP_ENABLE:
        exp = irq_swap_en;
        break;
      case GFT_IRQ_DROP_ENABLE:
        exp = irq_drop_en;
        break;
      case GFT_IRQ_TS:
        exp = irq_ts_value();
        break;
      case GFT_GCL_SEL:
        exp = gcl_sel;
        break;
      case GFT_GCL_INDEX:
        exp = gcl_index;
        break;
      case GFT_GCL_GATES:
        exp = gcl_gates;
        break;
      case GFT_GCL_INTERVAL:
        exp = gcl_interval;
        break;
      case GFT_GCL_WRITE:
        exp = gcl_write;
        break;
      case GFT_TBL_CMD:
        exp = tbl_cmd;
        break;
      case GFT_TBL_STATUS:
        if (v & 1)
          known = 0;
        else {
          exp = tbl_answer_known ? (uint32_t)(tbl_err << 1) : (v & 2);
        }
        break;
      default:
        if (a >= GFT_TBL_DATA(0) && a <= GFT_TBL_DATA(5)) {
          int i = (a - GFT_TBL_DATA(0)) / 4;
          int op = tbl_cmd & 7;
          if (op == GFT_OP_READ) {
            known = tbl_answer_known && !tbl_err;
            exp = tbl_answer[i];
          } else {
            exp = tbl_data[i];
          }
        } else {
          known = 0;
        }
    }
  }
  if (known && exp != v) {
    fail("APB read %04x returned %08x, expected %08x", a, v, exp);
    return 1;
  }
  return 0;
}

/* Register offsets of the C header, for the testbench's mirror to check */
DPI int m_hdr_const(int i) {
  static const uint32_t values[] = {
      GFT_ID,          GFT_SCRATCH,         GFT_SW_TICK,      GFT_SW_FWD,       GFT_SW_CELLS,     GFT_SW_QUEUE,
      GFT_SW_FREE_CELLS, GFT_TB_INCR_FRAC,  GFT_TB_INCR_NS,   GFT_TB_STEP_LO,   GFT_TB_STEP_HI,   GFT_TB_CTRL,
      GFT_TB_STATUS,   GFT_TB_TIME_NS,      GFT_TB_TIME_SEC_LO, GFT_IRQ_STATUS, GFT_IRQ_ENABLE,   GFT_IRQ_SWAP,
      GFT_TBL_CMD,     GFT_TBL_STATUS,      GFT_TBL_DATA(0),  GFT_GCL_SEL,      GFT_GCL_INDEX,    GFT_GCL_GATES,
      GFT_GCL_INTERVAL, GFT_GCL_WRITE,      GFT_GATE_BASE(0), GFT_GCL_LEN,      GFT_GCL_BASE_SEC_LO, GFT_GCL_BASE_SEC_HI,
      GFT_GCL_BASE_NS, GFT_GCL_CYCLE,       GFT_GCL_EXT,      GFT_GCL_COMMIT,   GFT_GCL_STATUS,   GFT_GCL_SWAP_SEC_LO,
      GFT_GCL_SWAP_SEC_HI, GFT_GCL_SWAP_NS, GFT_GCL_GATE_STATE, GFT_PORT_BASE(0), GFT_PORT_CTRL,  GFT_PORT_STATUS,
      GFT_PORT_VLAN,   GFT_PORT_PCP_MAP,    GFT_PORT_LATENCY, GFT_PORT_PREEMPT, GFT_PORT_CELL_LIMIT, GFT_PORT_CELLS_USED,
      GFT_TS_RX_POP,   GFT_TS_TX_POP,       GFT_COUNTER_LO(0), GFT_VERSION,     GFT_BUILD0,       GFT_TB_SLEW,
      GFT_TB_LOAD_NS,  GFT_IRQ_DROP,        GFT_SW_RESIDENCE, GFT_TB_TIME_SEC_HI, GFT_TS_RX_NS,   GFT_TS_TX_NS,
      GFT_SW_SPARE_CELLS};
  if (i < 0 || i >= (int)(sizeof(values) / sizeof(values[0]))) return -1;
  return (int)values[i];
}

/* Loopback of the testbench's own models: the frame is expected back unchanged */
DPI void m_expect_raw(int p, int id, long long cyc) {
  exp_t *e = (exp_t *)calloc(1, sizeof(exp_t));
  e->port = p;
  e->cls = 0;
  e->len = frames[id]->len;
  memcpy(e->b, frames[id]->b, e->len);
  e->stream = -1;
  e->seq = -1;
  e->ingress = p;
  e->enq_cyc = cyc;
  e->ready_ptp = INF_NS / 2;
  push_expected(p, e);
}

/* Queue of APB operations for the testbench's bus master */
typedef struct {
  int kind, addr, data, strb, limit;
} apb_op_t;

static apb_op_t *apb_ops;
static int apb_head, apb_tail, apb_cap, apb_writes;

DPI void m_apb_push(int kind, int addr, int data, int strb, int limit) {
  if (apb_tail == apb_cap) {
    if (apb_head > 0) {
      memmove(apb_ops, apb_ops + apb_head, sizeof(apb_op_t) * (apb_tail - apb_head));
      apb_tail -= apb_head;
      apb_head = 0;
    }
    if (apb_tail == apb_cap) {
      apb_cap = apb_cap ? 2 * apb_cap : 256;
      apb_ops = (apb_op_t *)realloc(apb_ops, sizeof(apb_op_t) * apb_cap);
    }
  }
  apb_op_t *op = &apb_ops[apb_tail++];
  op->kind = kind;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  op->limit = limit;
  if (kind == 0) apb_writes++;
}

DPI int m_apb_count(void) { return apb_tail - apb_head; }

DPI int m_apb_writes(void) { return apb_writes; }

/* The operation at the head, without removing it */
DPI void m_apb_peek(int *kind, int *addr, int *data, int *strb, int *limit) {
  apb_op_t *op = &apb_ops[apb_head];
  *kind = op->kind;
  *addr = op->addr;
  *data = op->data;
  *strb = op->strb;
  *limit = op->limit;
}

DPI void m_apb_pop(void) {
  if (apb_head < apb_tail) {
    if (apb_ops[apb_head].kind == 0) apb_writes--;
    apb_head++;
  }
}
