/* Reference model: stimulus helpers of the table and counter tests */

#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "../../include/gft_regs.h"
#include "gft_model_stats.h"

#ifdef __cplusplus
#define DPI extern "C"
#else
#define DPI
#endif

#define VC_BUCKETS_MAX 4096
#define VC_FILL_DEPTH 5

/* FDB hash key CRC from zlib's crc32 */
static uint32_t vc_crc32(const uint8_t *b, int n) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), b, (uInt)n);
}

/* FDB bucket of a MAC address and VID, from the hash key of the shared rules */
DPI int m_fdb_bucket_of(long long mac, int vid, int buckets) {
  uint8_t k[8];
  for (int i = 0; i < 6; i++) k[i] = (uint8_t)((uint64_t)mac >> (40 - 8 * i));
  k[6] = (uint8_t)((vid >> 8) & 0xf);
  k[7] = (uint8_t)vid;
  return (int)(vc_crc32(k, 8) & (uint32_t)(buckets - 1));
}

static uint64_t fill_mac[VC_BUCKETS_MAX][VC_FILL_DEPTH];
static int fill_count[VC_BUCKETS_MAX];

/*
 * Walk unicast addresses from base upwards and keep the first few that fall
 * in each bucket. Returns the number of addresses tried, or -1 when the walk
 * gave up before every bucket had its share.
 */
DPI int m_fdb_fill_plan(long long base, int stride, int vid, int buckets) {
  int missing = buckets;
  if (buckets > VC_BUCKETS_MAX) return -1;
  memset(fill_count, 0, sizeof(fill_count));
  for (int i = 0; i < 1 << 22; i++) {
    uint64_t m = ((uint64_t)base + (uint64_t)i * (uint64_t)stride) & 0xfeffffffffffULL;
    int b = m_fdb_bucket_of((long long)m, vid, buckets);
    if (fill_count[b] >= VC_FILL_DEPTH) continue;
    fill_mac[b][fill_count[b]++] = m;
    if (fill_count[b] == VC_FILL_DEPTH && --missing == 0) return i + 1;
  }
  return -1;
}

/* Address number w of bucket b in the last plan */
DPI long long m_fdb_fill_mac(int b, int w) {
  if (b < 0 || b >= VC_BUCKETS_MAX || w < 0 || w >= fill_count[b]) return -1;
  return (long long)fill_mac[b][w];
}

/* ---------------------------------------------------------------- */
/* Reassembly counts of the merge sublayer receive */

#define VC_PORTS 17

typedef struct {
  int open, f, next;
} vc_reassembly_t;

static vc_reassembly_t reassembly[VC_PORTS];

DPI void m_vb_stat_add(int p, int k, long long n) { vb_stats_add(p, k, (uint64_t)n); }
DPI void m_vb_stat_unknown(int p, int k) { vb_stats_unknown(p, k); }

DPI void m_mm_rx_reset(int p) {
  if (p >= 0 && p < VC_PORTS) reassembly[p].open = 0;
}

/*
 * An mPacket that receive port p takes: kind 1 SMD-E, 2 SMD-S, 3 SMD-C,
 * its frame number f, the fragment count of a continuation, and its check
 * value (0 an FCS, 1 an FCS XOR McrcXor, 2 bad or a code error). The
 * reassembly follows Reassembly in the specification and counts its events.
 */
DPI void m_mm_rx(int p, int kind, int f, int frag, int check) {
  vc_reassembly_t *r;
  if (p < 0 || p >= VC_PORTS || kind == 1) return;
  r = &reassembly[p];
  if (kind == 2) {
    if (r->open) vb_stats_add(p, GFT_STAT_MM_RX_LOST_END, 1);
    r->open = check == 1;
    r->f = f;
    r->next = 0;
    if (check == 2) vb_stats_add(p, GFT_STAT_MM_RX_BAD_MPACKET, 1);
    return;
  }
  if (!r->open || f != r->f) {
    vb_stats_add(p, GFT_STAT_MM_RX_DELIMITER, 1);
    r->open = 0;
    return;
  }
  if (frag != r->next) {
    vb_stats_add(p, GFT_STAT_MM_RX_COUNT, 1);
    r->open = 0;
    return;
  }
  if (check == 2) {
    vb_stats_add(p, GFT_STAT_MM_RX_BAD_MPACKET, 1);
    r->open = 0;
    return;
  }
  vb_stats_add(p, GFT_STAT_MM_RX_FRAGMENTS, 1);
  r->next = (r->next + 1) & 3;
  if (check == 0) {
    vb_stats_add(p, GFT_STAT_MM_RX_REASSEMBLED, 1);
    r->open = 0;
  }
}
