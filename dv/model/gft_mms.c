/* Merge sublayer mPackets for the testbench */

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#ifdef __cplusplus
#define DPI extern "C"
#else
#define DPI
#endif

#define MM_PORTS 17
#define MM_FRAME 2100
#define MM_FRAGS 64
#define MCRC_XOR 0x0000FFFFu
#define MM_LOG 4096

/* Frame store of the reference model */
DPI int m_frame_build(long long dmac, long long smac, int vlan, int rtag, int etype, int len, int uid);
DPI int m_frame_copy(int id);
DPI void m_frame_set_byte(int id, int i, int v);
DPI void m_frame_set_len(int id, int len);
DPI int m_frame_len(int id);
DPI int m_frame_byte(int id, int i);

static const uint8_t smd_s[4] = {0xE6, 0x4C, 0x7F, 0xB3};
static const uint8_t smd_c[4] = {0x61, 0x52, 0x9E, 0x2A};
static const uint8_t frag_code[4] = {0xE6, 0x4C, 0x7F, 0xB3};

enum { MmFragments, MmFrames, MmPreempted, MmAbandoned, MmErrors, MmExpress, MmKinds };

typedef struct {
  /* mPacket being received by the monitor */
  int smd;
  uint8_t pkt[MM_FRAME + 8];
  int pkt_len;
  int64_t pkt_start, pkt_sfd;
  /* reassembly */
  int open, f, next_frag, last_f, frames_started;
  uint8_t buf[MM_FRAME + 8];
  int len;
  int64_t start, sfd, end;
  int frag_len[MM_FRAGS];
  int nfrag;
  int stomped;
  int min_frag;
  /* finished frame */
  uint8_t out[MM_FRAME + 8];
  int out_len;
  int64_t out_start, out_sfd, out_end;
  int out_frags;
  long long cnt[MmKinds];
  /* start and end times of the preemptable mPackets */
  int64_t log_start[MM_LOG], log_end[MM_LOG];
  int nlog;
} mm_port_t;

static mm_port_t mm[MM_PORTS];
static int mm_errs;
static int mm_ready;

static uint32_t crc32_le(const uint8_t *b, int n) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), b, (uInt)n);
}

static uint32_t tail32(const uint8_t *b, int n) {
  return b[n - 4] | (b[n - 3] << 8) | (b[n - 2] << 16) | ((uint32_t)b[n - 1] << 24);
}

static void put32(uint8_t *b, uint32_t v) {
  for (int k = 0; k < 4; k++) b[k] = (uint8_t)(v >> (8 * k));
}

static void mm_fail(int p, const char *what, int v) {
  mm_errs++;
  mm[p].cnt[MmErrors]++;
  printf("mms: ERROR port %d: %s (%d)\n", p, what, v);
}

/* Kind of a delimiter byte: 1 SMD-E, 2 SMD-S, 3 SMD-C, 0 none; *f gets the frame number */
DPI int mm_smd_kind(int b, int *f) {
  *f = 0;
  if (b == 0xD5) return 1;
  for (int i = 0; i < 4; i++) {
    if (b == smd_s[i]) {
      *f = i;
      return 2;
    }
    if (b == smd_c[i]) {
      *f = i;
      return 3;
    }
  }
  return 0;
}

DPI int mm_smd_s(int f) { return smd_s[f & 3]; }
DPI int mm_smd_c(int f) { return smd_c[f & 3]; }

/* Frame numbers start at 0 when a port leaves reset, so the last one is taken as 3 */
DPI void mm_reset(int p) {
  memset(&mm[p], 0, sizeof(mm[p]));
  mm[p].last_f = 3;
  mm[p].min_frag = 64;
}

DPI void mm_reset_all(void) {
  for (int p = 0; p < MM_PORTS; p++) mm_reset(p);
  mm_errs = 0;
}

DPI void mm_set_min_frag(int p, int bytes) {
  if (!mm_ready) {
    mm_reset_all();
    mm_ready = 1;
  }
  mm[p].min_frag = bytes;
}

/* A transmitter restarts its frame numbers at 0 when its port leaves soft reset */
DPI void mm_port_restart(int p) {
  mm[p].open = 0;
  mm[p].last_f = 3;
}

DPI int mm_errors(void) { return mm_errs; }

DPI long long mm_count(int p, int k) { return mm[p].cnt[k]; }

DPI void mm_tx_start(int p, int smd, long long t_start, long long t_sfd) {
  if (!mm_ready) {
    mm_reset_all();
    mm_ready = 1;
  }
  mm[p].smd = smd;
  mm[p].pkt_len = 0;
  mm[p].pkt_start = t_start;
  mm[p].pkt_sfd = t_sfd;
}

DPI void mm_tx_word(int p, int w, int n) {
  for (int k = 0; k < n && mm[p].pkt_len < MM_FRAME + 8; k++) mm[p].pkt[mm[p].pkt_len++] = (uint8_t)(w >> (8 * k));
}

/* Close the reassembly with the final mPacket's data */
static void mm_finish(mm_port_t *m, int stomped) {
  memcpy(m->out, m->buf, m->len);
  uint32_t fcs = crc32_le(m->buf, m->len);
  put32(m->out + m->len, stomped ? fcs ^ 0xFFFFFFFFu : fcs);
  m->out_len = m->len + 4;
  m->out_start = m->start;
  m->out_sfd = m->sfd;
  m->out_frags = m->nfrag;
  m->open = 0;
}

/*
 * An mPacket ended on port p at time t_end. Returns 1 when it completes a
 * preemptable frame (read it with mm_out_*), 0 when it holds a fragment and
 * -1 when it is malformed.
 */
DPI int mm_tx_end(int p, long long t_end) {
  mm_port_t *m = &mm[p];
  int f, kind = mm_smd_kind(m->smd, &f);
  int n = m->pkt_len, hdr = kind == 3 ? 1 : 0;
  if (m->nlog < MM_LOG) {
    m->log_start[m->nlog] = m->pkt_start;
    m->log_end[m->nlog++] = t_end;
  }
  if (n < hdr + 4) {
    mm_fail(p, "mPacket too short", n);
    return -1;
  }
  uint32_t crc = crc32_le(m->pkt, n - 4), seen = tail32(m->pkt, n);
  int final;
  int stomped = 0;
  if (seen == crc) final = 1;
  else if (seen == (crc ^ MCRC_XOR)) final = 0;
  else if (seen == (crc ^ 0xFFFFFFFFu)) {
    final = 1;
    stomped = 1;
  } else {
    mm_fail(p, "mPacket check value matches neither an FCS nor an mCRC", n);
    return -1;
  }

  /* first fragment */
  if (kind == 2) {
    if (m->open) {
      m->cnt[MmAbandoned]++;
      printf("mms: port %d frame %d abandoned after %d bytes in %d fragments\n", p, m->f, m->len, m->nfrag);
    }
    if (f != ((m->last_f + 1) & 3)) mm_fail(p, "frame number does not follow the last", f);
    m->last_f = f;
    m->open = 1;
    m->f = f;
    m->next_frag = 0;
    m->len = 0;
    m->nfrag = 0;
    m->start = m->pkt_start;
    m->sfd = m->pkt_sfd;
  } else {
    /* continuation */
    if (!m->open) {
      mm_fail(p, "continuation with no frame open", f);
      return -1;
    }
    if (f != m->f) {
      mm_fail(p, "continuation of another frame number", f);
      return -1;
    }
    if (m->pkt[0] != frag_code[m->next_frag & 3]) {
      mm_fail(p, "fragment count out of order", m->pkt[0]);
      return -1;
    }
    m->next_frag++;
  }
  int data = n - 4 - hdr;
  if (m->len + data > MM_FRAME) {
    mm_fail(p, "reassembled frame too long", m->len + data);
    m->open = 0;
    return -1;
  }
  memcpy(m->buf + m->len, m->pkt + hdr, data);
  m->len += data;
  if (m->nfrag < MM_FRAGS) m->frag_len[m->nfrag] = n;
  m->nfrag++;
  m->end = t_end;
  if (!final) {
    m->cnt[MmFragments]++;
    if (n < m->min_frag) mm_fail(p, "mPacket before a boundary shorter than the minimum fragment", n);
    if (m->len % 4) mm_fail(p, "boundary not after a multiple of four frame bytes", m->len);
    return 0;
  }

  /* a continuation of all the rest of the frame behind every boundary would be a minimum fragment */
  if (m->nfrag > 1) {
    int rest = 5 + data;
    for (int i = m->nfrag - 2; i >= 0; i--) {
      if (rest < m->min_frag) mm_fail(p, "boundary leaves less than a minimum fragment", rest);
      if (i > 0 && i < MM_FRAGS) rest += m->frag_len[i] - 5;
    }
    m->cnt[MmPreempted]++;
  }
  m->cnt[MmFrames]++;
  mm_finish(m, stomped);
  m->out_end = t_end;
  return 1;
}

/* Check value of the last mPacket of port p: 0 an FCS, 1 an FCS XOR McrcXor, 2 neither */
DPI int mm_pkt_check(int p) {
  mm_port_t *m = &mm[p];
  int f, hdr = mm_smd_kind(m->smd, &f) == 3 ? 1 : 0;
  if (m->pkt_len < hdr + 4) return 2;
  uint32_t crc = crc32_le(m->pkt, m->pkt_len - 4), seen = tail32(m->pkt, m->pkt_len);
  if (seen == crc) return 0;
  if (seen == (crc ^ MCRC_XOR)) return 1;
  return 2;
}

/* Fragment count of the last mPacket of port p when it is a continuation, else -1 */
DPI int mm_pkt_frag(int p) {
  mm_port_t *m = &mm[p];
  int f;
  if (mm_smd_kind(m->smd, &f) != 3 || m->pkt_len < 1) return -1;
  for (int i = 0; i < 4; i++)
    if (m->pkt[0] == frag_code[i]) return i;
  return 4;
}

DPI int mm_log_count(int p) { return mm[p].nlog; }
DPI long long mm_log_start(int p, int i) { return mm[p].log_start[i]; }
DPI long long mm_log_end(int p, int i) { return mm[p].log_end[i]; }

/*
 * The mPacket on the wire of port p ended early with Error words. Its frame
 * will be sent again whole with a new frame number. A cut first mPacket has
 * used its number.
 */
DPI int mm_tx_abort(int p) {
  mm_port_t *m = &mm[p];
  int f, kind = mm_smd_kind(m->smd, &f), rc = 0;
  if (kind == 2) {
    if (f != ((m->last_f + 1) & 3)) {
      mm_fail(p, "frame number does not follow the last", f);
      rc = 1;
    }
    m->last_f = f;
  }
  /* a frame counts as abandoned only once its first mPacket was sent whole */
  if (m->open) {
    m->cnt[MmAbandoned]++;
    printf("mms: port %d frame %d ended early after %d bytes in %d fragments\n", p, f, m->len + m->pkt_len, m->nfrag);
  }
  m->open = 0;
  return rc;
}

DPI int mm_out_len(int p) { return mm[p].out_len; }
DPI int mm_out_word(int p, int i) {
  uint32_t w = 0;
  for (int k = 0; k < 4; k++)
    if (i + k < mm[p].out_len) w |= (uint32_t)mm[p].out[i + k] << (8 * k);
  return (int)w;
}
DPI long long mm_out_start(int p) { return mm[p].out_start; }
DPI long long mm_out_sfd(int p) { return mm[p].out_sfd; }
DPI int mm_out_frags(int p) { return mm[p].out_frags; }
DPI int mm_open(int p) { return mm[p].open; }
DPI int mm_open_len(int p) { return mm[p].len; }

/* Store bytes as a frame of the model, for a port that loops them into another port */
static int mm_store(const uint8_t *b, int n) {
  int id = m_frame_build(0, 0, -1, -1, 0x88b5, 64, 0);
  for (int i = 0; i < n; i++) m_frame_set_byte(id, i, b[i]);
  m_frame_set_len(id, n);
  return id;
}

DPI int mm_pkt_frame(int p) { return mm_store(mm[p].pkt, mm[p].pkt_len); }
DPI int mm_pkt_len(int p) { return mm[p].pkt_len; }
DPI int mm_out_frame(int p) { return mm_store(mm[p].out, mm[p].out_len); }

/* ---------------------------------------------------------------- */
/* mPackets for the receive model */

enum { MmGood, MmBadCheck, MmCodeError };

/*
 * Build the bytes after the delimiter of one mPacket of frame id: bytes off
 * to off + n - 1 of the frame without its FCS, behind a fragment count byte
 * for a continuation (frag >= 0), and a check value. A final mPacket ends
 * with the check value of its own bytes, any other with that value XOR the
 * mCRC constant. bad_check flips one check value bit. Returns a new frame id.
 */
DPI int mm_build(int id, int frag, int off, int n, int final, int bad_check) {
  uint8_t b[MM_FRAME + 8];
  int k = 0;
  if (frag >= 0) b[k++] = frag_code[frag & 3];
  for (int i = 0; i < n; i++) b[k++] = (uint8_t)m_frame_byte(id, off + i);
  uint32_t c = crc32_le(b, k);
  if (!final) c ^= MCRC_XOR;
  if (bad_check) c ^= 0x00010000u;
  put32(b + k, c);
  k += 4;
  int nid = m_frame_copy(id);
  for (int i = 0; i < k; i++) m_frame_set_byte(nid, i, b[i]);
  m_frame_set_len(nid, k);
  return nid;
}
