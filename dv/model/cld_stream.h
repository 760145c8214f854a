/* Caldera-NoC stream model */

#ifndef CLD_STREAM_H
#define CLD_STREAM_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CLD_STREAM_FLOWS 8
#define CLD_STREAM_SLOTS 64
#define CLD_STREAM_MAX_WINDOW 64
#define CLD_STREAM_SEQ_MOD 256
#define CLD_STREAM_PACKET_BYTES 128
#define CLD_STREAM_MAX_BEATS 64
#define CLD_STREAM_TILE_BYTES 16
#define CLD_STREAM_AP_BYTES 32

/* Outcome of a frame when its TLAST is accepted */
enum {
  CLD_STREAM_SENT = 1,
  CLD_STREAM_DISCARDED = 2,
  CLD_STREAM_HELD = 3,
  CLD_STREAM_REJECTED = 4,
  CLD_STREAM_DOOMED = 5
};

/* Setup; the topology must already be loaded into the model */
int cld_stream_init(void);
void cld_stream_trace(int on);
int cld_stream_endpoint_code(int endpoint);
int cld_stream_endpoint_of_code(int code);
int cld_stream_endpoint_bytes(int endpoint);
int cld_stream_block_offset(int endpoint);

/* Configuration as software writes it; each returns 1 when the write must be refused */
void cld_stream_set_route(int src_node, int dst_node, int valid);
int cld_stream_tx_flow_write(int endpoint, int index, int value);
int cld_stream_rx_flow_write(int endpoint, int index, int value);
int cld_stream_rx_window_write(int endpoint, int index, int value);
int cld_stream_tx_flow_read(int endpoint, int index);
int cld_stream_rx_flow_read(int endpoint, int index);
int cld_stream_rx_window_read(int endpoint, int index);

/* Window credits a transmit context holds once traffic has settled, -1 when a
   reset made the count unknown; 1 when every tracked context holds its window */
int cld_stream_tx_credits(int endpoint, int index);
int cld_stream_windows_whole(void);

/* Network reset: contexts, routes and logs return to their reset values */
void cld_stream_clear(void);
void cld_stream_hold(int on);
void cld_stream_reset_edge(int endpoint, int cut_tx, int drop_rx);
void cld_stream_doom_tx(int endpoint);

/* Port traffic */
int cld_stream_tx_beat(int endpoint, int tdest, const svBitVecVal *data, int keep, int last);
int cld_stream_rx_beat(int endpoint, int tid, int tdest, const svBitVecVal *data, int keep,
                       int last, int user);

/* Logs and status */
int cld_stream_unroute(void);
void cld_stream_unroute_clear(void);
int cld_stream_irq_unroute(void);
void cld_stream_irq_clear(void);
int cld_stream_sstatus(int endpoint);
void cld_stream_sstatus_clear(int endpoint, int bits);

/* Progress and results */
int cld_stream_outstanding(void);
int cld_stream_outstanding_to(int endpoint);
int cld_stream_delivered(void);
int cld_stream_discarded(void);
int cld_stream_cut(void);
int cld_stream_lost(void);
int cld_stream_flow_packets(int src, int dst);
int cld_stream_errors(void);
int cld_stream_finish(void);

#ifdef __cplusplus
}
#endif

#endif
