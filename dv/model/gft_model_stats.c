/* Reference model: shaper registers, meters, port statistics, latent error test */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "gft_model_stats.h"

#ifdef __cplusplus
#define DPI extern "C"
#else
#define DPI
#endif

#define VB_PORTS 17
#define VB_CLASSES 8
#define VB_STREAMS 256
#define VB_STATS 64

static int vb_np = 8, vb_ncls = 8, vb_nstreams = 128;
static vb_report_fn vb_fail, vb_note;
static int64_t vb_rst_cyc;
static uint32_t vb_tick = 0x50;

/* ---------------------------------------------------------------- */
/* Set-up */

void vb_init(int ports, int classes, int streams, vb_report_fn fail_fn, vb_report_fn note_fn) {
  vb_np = ports;
  vb_ncls = classes;
  vb_nstreams = streams;
  vb_fail = fail_fn;
  vb_note = note_fn;
}

static void vb_meter_reset(void);
static void vb_stats_reset(void);
static void vb_cbs_reset(void);
static void vb_latent_reset(void);
static void vb_tx_reset(void);

void vb_reset(int64_t cyc) {
  vb_rst_cyc = cyc;
  vb_tick = 0x50;
  vb_meter_reset();
  vb_stats_reset();
  vb_cbs_reset();
  vb_latent_reset();
  vb_tx_reset();
}

void vb_set_tick(uint32_t sw_tick) { vb_tick = sw_tick; }

static int64_t tick_cycles(void) {
  int64_t div = vb_tick & 0xffff;
  return div < 1 ? 1 : div;
}

/* ---------------------------------------------------------------- */
/* Shaper registers */

static uint32_t cbs_slope[VB_PORTS][VB_CLASSES], cbs_hi[VB_PORTS][VB_CLASSES];

static void vb_cbs_reset(void) {
  memset(cbs_slope, 0, sizeof(cbs_slope));
  for (int p = 0; p < VB_PORTS; p++)
    for (int c = 0; c < VB_CLASSES; c++) cbs_hi[p][c] = 0x1000;
}

int vb_cbs_reg(int p, uint32_t off, uint32_t **reg, uint32_t *mask) {
  if (p >= vb_np) return 0;
  if (off >= 0x40 && off < 0x40 + 4u * (uint32_t)vb_ncls && !(off & 3)) {
    *reg = &cbs_slope[p][(off - 0x40) / 4];
    *mask = 0x1ffff;
    return 1;
  }
  if (off >= 0x60 && off < 0x60 + 4u * (uint32_t)vb_ncls && !(off & 3)) {
    *reg = &cbs_hi[p][(off - 0x60) / 4];
    *mask = 0xffff;
    return 1;
  }
  return 0;
}

int vb_cbs_write_error(uint32_t off, uint32_t value) { return off < 0x60 && (value & 0x1ffff) > 65536; }

/* ---------------------------------------------------------------- */
/* Port statistics */

#define ST_RX_BCAST 0
#define ST_RX_MCAST 1
#define ST_RX_UNDERSIZE 2
#define ST_RX_FRAGMENTS 3
#define ST_RX_LONG 4
#define ST_RX_JABBER 5
#define ST_RX_BAND 8
#define ST_TX_BCAST 16
#define ST_TX_MCAST 17
#define ST_TX_BAND 24
#define ST_TX_CLASS 32

/* Counter indices of the basic set that the receive side reports */
#define CNT_RX_FCS 9
#define CNT_RX_RUNT 10
#define CNT_RX_OVERSIZE 11

static uint64_t stats[VB_PORTS][VB_STATS];
static uint64_t stats_unknown[VB_PORTS];
static int latch_valid, latch_p, latch_k;
static uint32_t latch_hi;

static void vb_stats_reset(void) {
  memset(stats, 0, sizeof(stats));
  memset(stats_unknown, 0, sizeof(stats_unknown));
  latch_valid = 0;
}

/* Events that the other parts of the model count */
void vb_stats_add(int p, int k, uint64_t n) {
  if (p >= 0 && p < VB_PORTS && k >= 0 && k < VB_STATS) stats[p][k] += n;
}

/* A counter whose events the model cannot know from then on is no longer compared */
void vb_stats_unknown(int p, int k) {
  if (p >= 0 && p < VB_PORTS && k >= 0 && k < VB_STATS) stats_unknown[p] |= UINT64_C(1) << k;
}

static int band(int len) {
  if (len < 64 || len > 2000) return -1;
  if (len == 64) return 0;
  if (len < 128) return 1;
  if (len < 256) return 2;
  if (len < 512) return 3;
  if (len < 1024) return 4;
  if (len <= 1518) return 5;
  return 6;
}

static int is_bcast(const uint8_t *b) {
  for (int i = 0; i < 6; i++)
    if (b[i] != 0xff) return 0;
  return 1;
}

void vb_stats_rx(int p, const uint8_t *b, int len, int error_counter, int fcs_good) {
  uint64_t *s = stats[p];
  int bd = band(len);
  if (!error_counter) {
    if (is_bcast(b))
      s[ST_RX_BCAST]++;
    else if (b[0] & 1)
      s[ST_RX_MCAST]++;
    if (bd >= 0) s[ST_RX_BAND + bd]++;
    return;
  }
  if (p >= vb_np) return;
  switch (error_counter) {
    case CNT_RX_FCS:
      if (bd >= 0) s[ST_RX_BAND + bd]++;
      break;
    case CNT_RX_RUNT:
      s[fcs_good ? ST_RX_UNDERSIZE : ST_RX_FRAGMENTS]++;
      break;
    case CNT_RX_OVERSIZE:
      s[fcs_good ? ST_RX_LONG : ST_RX_JABBER]++;
      break;
    default:
      break;
  }
}

void vb_stats_tx(int p, const uint8_t *b, int len, int cls) {
  uint64_t *s = stats[p];
  int bd = band(len);
  if (is_bcast(b))
    s[ST_TX_BCAST]++;
  else if (b[0] & 1)
    s[ST_TX_MCAST]++;
  if (bd >= 0) s[ST_TX_BAND + bd]++;
  if (cls >= 0 && cls < vb_ncls) s[ST_TX_CLASS + cls]++;
}

/* 0 unmapped, 2 RO, 4 RC */
int vb_stats_kind(uint32_t a) {
  if (a < 0x8000 || a >= 0x8000 + 0x200u * (uint32_t)(vb_np + 1)) return 0;
  return (a & 4) ? 2 : 4;
}

int vb_stats_read(uint32_t a, uint32_t *expected) {
  int p = (int)((a - 0x8000) / 0x200), k = (int)((a - 0x8000) % 0x200) / 8;
  uint64_t v = stats[p][k];
  if (!(a & 4)) {
    *expected = (uint32_t)v;
    latch_valid = 1;
    latch_p = p;
    latch_k = k;
    latch_hi = (uint32_t)(v >> 32);
  } else {
    *expected = latch_valid && latch_p == p && latch_k == k ? latch_hi : (uint32_t)(v >> 32);
    latch_valid = 0;
  }
  return !((stats_unknown[p] >> k) & 1);
}

void vb_read_seen(uint32_t a) {
  (void)a;
  latch_valid = 0;
}

DPI long long m_vb_stat(int p, int k) { return (long long)stats[p][k]; }

/* ---------------------------------------------------------------- */
/* Meters */

/* Window of a lookup after the delimiter and of a charge after the last word, with margin */
#define METER_WINDOW_CYC 328
#define METER_SLACK_CYC 8
#define METER_SEEN_CYC 400

typedef struct {
  int64_t c, e, t;
} bucket_state_t;

typedef struct {
  int used;
  int64_t cir, cbs, eir, ebs;
  /* charges at their earliest times give the highest levels, at their latest the lowest */
  bucket_state_t hi, lo;
  int in_flight;
  int64_t last_end;
  int greens, yellows, reds;
} meter_t;

static meter_t meters[VB_STREAMS];

static void vb_meter_reset(void) { memset(meters, 0, sizeof(meters)); }

static int64_t meter_time(int64_t cyc) {
  int64_t d = cyc - vb_rst_cyc;
  return d < 0 ? 0 : d / 80;
}

static void fill(const meter_t *m, bucket_state_t *s, int64_t t) {
  if (t <= s->t) return;
  int64_t dt = t - s->t;
  s->c += m->cir * dt;
  if (s->c > m->cbs * 8000) s->c = m->cbs * 8000;
  s->e += m->eir * dt;
  if (s->e > m->ebs * 8000) s->e = m->ebs * 8000;
  s->t = t;
}

static uint64_t row_bits(const uint32_t *w, int lo, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) v |= (uint64_t)((w[(lo + i) / 32] >> ((lo + i) % 32)) & 1) << i;
  return v;
}

void vb_meter_row(int stream, const uint32_t *w, int64_t cyc) {
  meter_t *m = &meters[stream];
  memset(m, 0, sizeof(*m));
  m->used = (int)row_bits(w, 121, 1) && (int)row_bits(w, 16, 1);
  m->cir = (int64_t)row_bits(w, 17, 32);
  m->cbs = (int64_t)row_bits(w, 49, 24);
  m->eir = (int64_t)row_bits(w, 73, 24);
  m->ebs = (int64_t)row_bits(w, 97, 24);
  m->hi.c = m->lo.c = m->cbs * 8000;
  m->hi.e = m->lo.e = m->ebs * 8000;
  m->hi.t = m->lo.t = meter_time(cyc);
  m->last_end = -(INT64_C(1) << 40);
  if (m->used)
    vb_note("meter %d: CIR %lld kb/s, CBS %lld, EIR %lld kb/s, EBS %lld", stream, (long long)m->cir,
            (long long)m->cbs, (long long)m->eir, (long long)m->ebs);
}

/* Color at the header: -1 not metered, 0 green, 1 yellow, 2 red */
int vb_meter_color(int stream, const uint32_t *w, int64_t sfd_cyc) {
  meter_t *m = &meters[stream];
  (void)w;
  if (!m->used) return -1;
  if (m->in_flight || sfd_cyc - m->last_end < METER_SEEN_CYC)
    vb_fail("meter %d: a frame at cycle %lld starts less than 5 us after the end of the last frame of its stream, so "
            "the test cannot know whether its color sees that charge",
            stream, (long long)sfd_cyc);
  bucket_state_t lo = m->lo, hi = m->hi;
  fill(m, &lo, meter_time(sfd_cyc - METER_SLACK_CYC));
  fill(m, &hi, meter_time(sfd_cyc + METER_WINDOW_CYC));
  int color;
  if (lo.c > 0)
    color = 0;
  else if (hi.c > 0) {
    vb_fail("meter %d: committed level at the frame of cycle %lld lies between %lld and %lld millibits, so the test "
            "cannot know its color",
            stream, (long long)sfd_cyc, (long long)lo.c, (long long)hi.c);
    color = 0;
  } else if (lo.e > 0)
    color = 1;
  else if (hi.e > 0) {
    vb_fail("meter %d: excess level at the frame of cycle %lld lies between %lld and %lld millibits", stream,
            (long long)sfd_cyc, (long long)lo.e, (long long)hi.e);
    color = 1;
  } else
    color = 2;
  vb_note("meter %d: frame at cycle %lld is %s, committed %lld to %lld millibits", stream, (long long)sfd_cyc,
          color == 0 ? "green" : color == 1 ? "yellow" : "red", (long long)lo.c, (long long)hi.c);
  if (color == 0) m->greens++;
  if (color == 1) m->yellows++;
  if (color == 2) m->reds++;
  if (color != 2) m->in_flight++;
  return color;
}

/* Charge at the end of a frame colored green or yellow; color -1 for a frame dropped at its header */
void vb_meter_charge(int stream, int color, int len, int64_t end_cyc) {
  meter_t *m = &meters[stream];
  if (m->in_flight > 0) m->in_flight--;
  m->last_end = end_cyc;
  if (color < 0 || color > 1) return;
  int64_t amount = (int64_t)len * 8000;
  fill(m, &m->hi, meter_time(end_cyc - METER_SLACK_CYC));
  fill(m, &m->lo, meter_time(end_cyc + METER_WINDOW_CYC));
  if (color == 0) {
    m->hi.c -= amount;
    m->lo.c -= amount;
  } else {
    m->hi.e -= amount;
    m->lo.e -= amount;
  }
}

DPI int m_vb_meter_count(int stream, int color) {
  const meter_t *m = &meters[stream & (VB_STREAMS - 1)];
  return color == 0 ? m->greens : color == 1 ? m->yellows : m->reds;
}

/* ---------------------------------------------------------------- */
/* Frames sent, per port, for the shaper checks */

typedef struct {
  int cls, len;
  int64_t t;
} tx_entry_t;

static tx_entry_t *txlog[VB_PORTS];
static int ntx[VB_PORTS], captx[VB_PORTS];

static void vb_tx_reset(void) {
  for (int p = 0; p < VB_PORTS; p++) ntx[p] = 0;
}

void vb_tx_log(int p, int cls, int len, int64_t t_start) {
  if (ntx[p] == captx[p]) {
    captx[p] = captx[p] ? 2 * captx[p] : 1024;
    txlog[p] = (tx_entry_t *)realloc(txlog[p], sizeof(tx_entry_t) * (size_t)captx[p]);
  }
  txlog[p][ntx[p]].cls = cls;
  txlog[p][ntx[p]].len = len;
  txlog[p][ntx[p]].t = t_start;
  ntx[p]++;
}

DPI int m_vb_tx_count(int p) { return ntx[p]; }

DPI void m_vb_tx_entry(int p, int i, int *cls, int *len, long long *t) {
  *cls = txlog[p][i].cls;
  *len = txlog[p][i].len;
  *t = txlog[p][i].t;
}

/* ---------------------------------------------------------------- */
/* Latent error test */

/* Test windows that may be open at once, and the slack of a row write's table command */
#define LATENT_OPEN 16
#define ROW_CYC 200

/*
 * Every test and reset takes place within a sweep after it falls due, and the
 * next period counts from then, so the due windows of later tests widen by a
 * sweep each. Test k may take place before test k - 1 is certain once they
 * widen past the period, so one window is kept for each test that may have
 * taken place but is not yet certain.
 */
typedef struct {
  int en, paths;
  int64_t diff, period_cyc, reset_cyc, sweep_cyc;
  /* due window of the oldest test not yet certain, and of the next reset */
  int64_t t_lo, t_hi, r_lo, r_hi;
  int64_t base_lo, base_hi;
  /* open tests, oldest first, with the balance seen while each was open */
  int in_test, in_reset;
  int64_t tmin[LATENT_OPEN], tmax[LATENT_OPEN];
  int64_t rmin, rmax;
  int tests, errors;
} latent_t;

static latent_t latent[VB_STREAMS];
static vb_frer_get_fn frer_get;
static vb_frer_add_fn frer_add;
static int latent_irq;

static void vb_latent_reset(void) {
  memset(latent, 0, sizeof(latent));
  latent_irq = 0;
}

static int64_t balance(int s, const latent_t *L) {
  uint32_t b = (uint32_t)frer_get(s, 0) * (uint32_t)(L->paths - 1) - (uint32_t)frer_get(s, 1);
  return (int64_t)(int32_t)b;
}

void vb_latent_row(int stream, const uint32_t *d, int64_t cyc, vb_frer_get_fn get, vb_frer_add_fn add) {
  latent_t *L = &latent[stream];
  frer_get = get;
  frer_add = add;
  memset(L, 0, sizeof(*L));
  L->en = (d[1] >> 11) & 1 && (d[0] & 3) == 3;
  if (!L->en) return;
  L->paths = (int)((d[1] >> 12) & 7);
  L->diff = (d[1] >> 15) & 0xffff;
  int64_t period = ((d[1] >> 31) & 1) | ((int64_t)(d[2] & 0x7fff) << 1);
  int64_t reset = (d[2] >> 15) & 0xffff;
  L->period_cyc = period * 1024 * tick_cycles();
  L->reset_cyc = reset * 1024 * tick_cycles();
  /* two visits of a row are at most 8 x S cycles apart */
  L->sweep_cyc = 8 * (int64_t)vb_nstreams;
  L->base_lo = L->base_hi = balance(stream, L);
  /* the row takes effect within the table command, and the period counts whole ticks */
  L->t_lo = cyc + L->period_cyc;
  L->t_hi = cyc + ROW_CYC + tick_cycles() + L->period_cyc;
  L->r_lo = cyc + L->reset_cyc;
  L->r_hi = cyc + ROW_CYC + tick_cycles() + L->reset_cyc;
  vb_note("latent %d: %d paths, difference %lld, period %lld cycles, reset period %lld cycles, sweep %lld cycles, "
          "base %lld",
          stream, L->paths, (long long)L->diff, (long long)L->period_cyc, (long long)L->reset_cyc,
          (long long)L->sweep_cyc, (long long)L->base_lo);
}

/* End the oldest open test, which has now taken place */
static void latent_test_end(int s, latent_t *L) {
  int64_t dmin = L->tmin[0] - L->base_hi, dmax = L->tmax[0] - L->base_lo;
  int all_err = dmin > L->diff || dmax < -L->diff;
  int all_ok = dmin >= -L->diff && dmax <= L->diff;
  if (!all_err && !all_ok)
    vb_fail("latent %d: the balance less the base lies between %lld and %lld at the test, across the difference %lld, "
            "so the test cannot know the outcome",
            s, (long long)dmin, (long long)dmax, (long long)L->diff);
  L->tests++;
  if (all_err) {
    L->errors++;
    frer_add(s, 6);
    latent_irq = 1;
  }
  vb_note("latent %d: test %d, balance less base %lld to %lld, %s", s, L->tests, (long long)dmin, (long long)dmax,
          all_err ? "error" : "no error");
  for (int i = 1; i < L->in_test; i++) {
    L->tmin[i - 1] = L->tmin[i];
    L->tmax[i - 1] = L->tmax[i];
  }
  L->in_test--;
  /* the next period counts from the test, which takes place within a sweep after it falls due */
  L->t_lo += L->period_cyc;
  L->t_hi += L->sweep_cyc + L->period_cyc;
}

static void latent_reset_end(int s, latent_t *L) {
  L->base_lo = L->rmin;
  L->base_hi = L->rmax;
  vb_note("latent %d: reset, base %lld to %lld", s, (long long)L->base_lo, (long long)L->base_hi);
  L->r_lo += L->reset_cyc;
  L->r_hi += L->sweep_cyc + L->reset_cyc;
  L->in_reset = 0;
}

void vb_latent_poll(int64_t cyc) {
  /* the flush at the end of a run is no time at which a test can take place */
  if (cyc >= INT64_MAX / 4) return;
  for (int s = 0; s < vb_nstreams && s < VB_STREAMS; s++) {
    latent_t *L = &latent[s];
    if (!L->en || !L->period_cyc) continue;
    int64_t b = balance(s, L);

    /* open every test that may have fallen due, the later ones a period after the one before */
    while (L->in_test < LATENT_OPEN && cyc >= L->t_lo + L->in_test * L->period_cyc) {
      L->tmin[L->in_test] = L->tmax[L->in_test] = b;
      L->in_test++;
    }
    if (L->in_test == LATENT_OPEN && cyc >= L->t_lo + LATENT_OPEN * L->period_cyc)
      vb_fail("latent %d: more than %d tests may have taken place without one being certain", s, LATENT_OPEN);
    for (int i = 0; i < L->in_test; i++) {
      if (b < L->tmin[i]) L->tmin[i] = b;
      if (b > L->tmax[i]) L->tmax[i] = b;
    }
    if (L->reset_cyc && cyc >= L->r_lo) {
      if (!L->in_reset) L->rmin = L->rmax = b;
      L->in_reset = 1;
      if (b < L->rmin) L->rmin = b;
      if (b > L->rmax) L->rmax = b;
    }

    /* a test and a reset due together: the test first */
    int test_done = L->in_test && cyc > L->t_hi + L->sweep_cyc;
    int reset_done = L->in_reset && cyc > L->r_hi + L->sweep_cyc;
    if (L->in_reset && L->in_test > 1 && L->t_lo + L->period_cyc < L->r_hi + L->sweep_cyc)
      vb_fail("latent %d: a reset may fall between two tests that may both have taken place", s);
    if (test_done && reset_done) {
      if (L->r_lo < L->t_lo)
        vb_fail("latent %d: a reset falls due before a test whose window it overlaps", s);
      latent_test_end(s, L);
      latent_reset_end(s, L);
    } else if (test_done) {
      if (L->in_reset && L->r_lo < L->t_lo)
        vb_fail("latent %d: a test falls due while a reset may or may not have happened", s);
      latent_test_end(s, L);
    } else if (reset_done) {
      if (L->in_test && L->t_lo < L->r_lo)
        vb_fail("latent %d: a reset takes place while a test may or may not have happened", s);
      latent_reset_end(s, L);
    }
  }
}

int vb_latent_irq(void) { return latent_irq; }

void vb_latent_irq_clear(void) { latent_irq = 0; }

DPI int m_vb_latent_irq(void) { return latent_irq; }

DPI void m_vb_latent_irq_clear(void) { latent_irq = 0; }

DPI int m_vb_latent_tests(int s) { return latent[s & (VB_STREAMS - 1)].tests; }

DPI int m_vb_latent_errors(int s) { return latent[s & (VB_STREAMS - 1)].errors; }

/* Tests whose windows are open may or may not have taken place yet */
DPI int m_vb_latent_open(int s) { return latent[s & (VB_STREAMS - 1)].in_test; }
