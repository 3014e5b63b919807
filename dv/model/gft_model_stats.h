/* Reference model: shaper registers, meters, port statistics, latent error test */

#ifndef GFT_MODEL_STATS_H
#define GFT_MODEL_STATS_H

#include <stdint.h>

typedef void (*vb_report_fn)(const char *fmt, ...);
typedef uint64_t (*vb_frer_get_fn)(int stream, int counter);
typedef void (*vb_frer_add_fn)(int stream, int counter);

/* Set-up and resets */
void vb_init(int ports, int classes, int streams, vb_report_fn fail_fn, vb_report_fn note_fn);
void vb_reset(int64_t cyc);
void vb_set_tick(uint32_t sw_tick);

/* Shaper registers of the port blocks */
int vb_cbs_reg(int p, uint32_t off, uint32_t **reg, uint32_t *mask);
int vb_cbs_write_error(uint32_t off, uint32_t value);

/* Port statistics at 0x8000 + 0x200 p */
int vb_stats_kind(uint32_t a);
int vb_stats_read(uint32_t a, uint32_t *expected);
void vb_read_seen(uint32_t a);
void vb_stats_rx(int p, const uint8_t *b, int len, int error_counter, int fcs_good);
void vb_stats_tx(int p, const uint8_t *b, int len, int cls);
void vb_stats_add(int p, int k, uint64_t n);
void vb_stats_unknown(int p, int k);

/* Meters: the row written, the color at the header, the charge at the end */
void vb_meter_row(int stream, const uint32_t *w, int64_t cyc);
int vb_meter_color(int stream, const uint32_t *w, int64_t sfd_cyc);
void vb_meter_charge(int stream, int color, int len, int64_t end_cyc);

/* Frames sent, per port */
void vb_tx_log(int p, int cls, int len, int64_t t_start);

/* Latent error test */
void vb_latent_row(int stream, const uint32_t *d, int64_t cyc, vb_frer_get_fn get, vb_frer_add_fn add);
void vb_latent_poll(int64_t cyc);
int vb_latent_irq(void);
void vb_latent_irq_clear(void);

#endif
