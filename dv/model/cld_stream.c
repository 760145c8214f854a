/* Caldera-NoC stream model */

#include "cld_stream.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cld_model.h"

#define MAX_EP CLD_MAX_ENDPOINTS
#define RX_MAX_BEATS (2 * CLD_STREAM_MAX_BEATS + 2)
#define PRINT_LIMIT 30
#define SEQ_MASK (CLD_STREAM_SEQ_MOD - 1)

typedef struct frame {
  int serial;
  int src;
  int dst;
  int tdest;
  int bytes;
  int beats;
  int packets;
  int risky;
  int cut;
  int doomed;
  int context;
  int generation;
  int owed;
  uint8_t data[CLD_STREAM_MAX_BEATS][CLD_STREAM_AP_BYTES];
  uint32_t keep[CLD_STREAM_MAX_BEATS];
  struct frame *next;
} frame_t;

typedef struct {
  int dest;
  int express;
  int window;
  int seq;
  int credits;
  int untracked;
  int generation;
} tx_context_t;

typedef struct {
  int source;
  int enable;
  int expected;
  int base;
  int size;
} rx_context_t;

typedef struct {
  int code;
  int node;
  int port;
  int bytes;
  int sstatus;
  tx_context_t tx[CLD_STREAM_FLOWS];
  rx_context_t rx[CLD_STREAM_FLOWS];
  frame_t *sending;
  int rx_active;
  int rx_tid;
  int rx_beats;
  int rx_overrun;
  uint8_t rx_data[RX_MAX_BEATS][CLD_STREAM_AP_BYTES];
  uint32_t rx_keep[RX_MAX_BEATS];
  int rx_user[RX_MAX_BEATS];
} endpoint_t;

typedef struct {
  frame_t *head;
  frame_t *tail;
} queue_t;

static int num_endpoints;
static endpoint_t endpoints[MAX_EP];
static queue_t flows[MAX_EP][MAX_EP];
static int flow_packets[MAX_EP][MAX_EP];
static queue_t held;
static int holding;
static int route_valid[CLD_MAX_NODES][CLD_MAX_NODES];
static int unroute_log;
static int irq_unroute;
static int serial_count;
static int generation_count;
static int errors;
static int trace;
static int delivered;
static int discarded;
static int rejected;
static int cut_frames;
static int lost_frames;

static void fail(const char *format, const char *text) {
  errors++;
  if (errors <= PRINT_LIMIT) printf("ERROR stream model: %s%s\n", format, text);
  if (errors == PRINT_LIMIT) printf("ERROR stream model: further errors not printed\n");
  fflush(stdout);
}

static void failf(const char *text) { fail("", text); }

static int popcount_ok(int value) { return value > 0 && (value & (value - 1)) == 0; }

static int packet_beats(int bytes) { return CLD_STREAM_PACKET_BYTES / bytes; }

/* Queues */

static void push(queue_t *queue, frame_t *frame) {
  frame->next = NULL;
  if (queue->tail) queue->tail->next = frame;
  else queue->head = frame;
  queue->tail = frame;
}

static frame_t *pop(queue_t *queue) {
  frame_t *frame = queue->head;
  if (frame) {
    queue->head = frame->next;
    if (!queue->head) queue->tail = NULL;
  }
  return frame;
}

static void free_queue(queue_t *queue) {
  frame_t *frame;
  while ((frame = pop(queue)) != NULL) free(frame);
}

/* Setup */

int cld_stream_endpoint_code(int endpoint) {
  if (endpoint < 0 || endpoint >= num_endpoints) return -1;
  return endpoints[endpoint].code;
}

int cld_stream_endpoint_of_code(int code) {
  return cld_model_endpoint_index(code & 0x3f, (code >> 6) & 0x7);
}

int cld_stream_endpoint_bytes(int endpoint) {
  if (endpoint < 0 || endpoint >= num_endpoints) return 0;
  return endpoints[endpoint].bytes;
}

int cld_stream_block_offset(int endpoint) {
  if (endpoint < 0 || endpoint >= num_endpoints) return -1;
  return 0x800 + 0x100 * endpoints[endpoint].port;
}

void cld_stream_trace(int on) { trace = on; }

void cld_stream_clear(void) {
  for (int e = 0; e < num_endpoints; e++) {
    memset(endpoints[e].tx, 0, sizeof(endpoints[e].tx));
    memset(endpoints[e].rx, 0, sizeof(endpoints[e].rx));
    endpoints[e].sstatus = 0;
  }
  memset(route_valid, 0, sizeof(route_valid));
  unroute_log = 0;
  irq_unroute = 0;
}

int cld_stream_init(void) {
  for (int s = 0; s < MAX_EP; s++) {
    for (int d = 0; d < MAX_EP; d++) free_queue(&flows[s][d]);
    if (s < num_endpoints) free(endpoints[s].sending);
  }
  free_queue(&held);
  memset(endpoints, 0, sizeof(endpoints));
  memset(flow_packets, 0, sizeof(flow_packets));
  num_endpoints = cld_model_num_endpoints();
  if (num_endpoints <= 0 || num_endpoints > MAX_EP) return -1;
  for (int e = 0; e < num_endpoints; e++) {
    endpoint_t *ep = &endpoints[e];
    ep->node = cld_model_endpoint_node(e);
    ep->port = cld_model_endpoint_port(e);
    ep->code = (ep->port << 6) | ep->node;
    ep->bytes = ep->port == CLD_LOCAL ? CLD_STREAM_TILE_BYTES : CLD_STREAM_AP_BYTES;
  }
  cld_stream_clear();
  holding = 1;
  serial_count = 0;
  errors = 0;
  delivered = 0;
  discarded = 0;
  rejected = 0;
  cut_frames = 0;
  lost_frames = 0;
  return num_endpoints;
}

void cld_stream_set_route(int src_node, int dst_node, int valid) {
  if (src_node < 0 || dst_node < 0 || src_node >= CLD_MAX_NODES || dst_node >= CLD_MAX_NODES)
    return;
  route_valid[src_node][dst_node] = valid != 0;
}

/* Registers */

static int window_legal(int size) { return popcount_ok(size) && size <= CLD_STREAM_MAX_WINDOW; }

int cld_stream_tx_flow_write(int endpoint, int index, int value) {
  int window = (value >> 16) & 0x7f;
  tx_context_t *tx;
  if (endpoint < 0 || endpoint >= num_endpoints || index < 0 || index >= CLD_STREAM_FLOWS)
    return 1;
  if (window != 0 && !window_legal(window)) return 1;
  tx = &endpoints[endpoint].tx[index];
  tx->dest = value & 0x1ff;
  tx->express = (value >> 15) & 1;
  tx->window = window;
  tx->seq = 0;
  tx->credits = window;
  tx->untracked = 0;
  tx->generation = ++generation_count;
  return 0;
}

int cld_stream_rx_flow_write(int endpoint, int index, int value) {
  rx_context_t *rx;
  if (endpoint < 0 || endpoint >= num_endpoints || index < 0 || index >= CLD_STREAM_FLOWS)
    return 1;
  rx = &endpoints[endpoint].rx[index];
  rx->source = value & 0x1ff;
  rx->enable = (value >> 15) & 1;
  rx->expected = (value >> 16) & 0xff;
  return 0;
}

int cld_stream_rx_window_write(int endpoint, int index, int value) {
  int base = value & 0x3f;
  int size = (value >> 16) & 0x7f;
  rx_context_t *rx;
  if (endpoint < 0 || endpoint >= num_endpoints || index < 0 || index >= CLD_STREAM_FLOWS)
    return 1;
  if (!window_legal(size) || base + size > CLD_STREAM_SLOTS) return 1;
  rx = &endpoints[endpoint].rx[index];
  rx->base = base;
  rx->size = size;
  return 0;
}

int cld_stream_tx_flow_read(int endpoint, int index) {
  tx_context_t *tx = &endpoints[endpoint].tx[index];
  return tx->dest | (tx->express << 15) | (tx->window << 16) | (tx->seq << 24);
}

int cld_stream_rx_flow_read(int endpoint, int index) {
  rx_context_t *rx = &endpoints[endpoint].rx[index];
  return rx->source | (rx->enable << 15) | (rx->expected << 16);
}

int cld_stream_tx_credits(int endpoint, int index) {
  tx_context_t *tx;
  if (endpoint < 0 || endpoint >= num_endpoints || index < 0 || index >= CLD_STREAM_FLOWS)
    return -1;
  tx = &endpoints[endpoint].tx[index];
  return tx->window == 0 || tx->untracked ? -1 : tx->credits;
}

int cld_stream_windows_whole(void) {
  for (int e = 0; e < num_endpoints; e++) {
    for (int c = 0; c < CLD_STREAM_FLOWS; c++) {
      tx_context_t *tx = &endpoints[e].tx[c];
      if (tx->window != 0 && !tx->untracked && tx->credits != tx->window) return 0;
    }
  }
  return 1;
}

int cld_stream_rx_window_read(int endpoint, int index) {
  rx_context_t *rx = &endpoints[endpoint].rx[index];
  return rx->base | (rx->size << 16);
}

/* Logs */

int cld_stream_unroute(void) { return unroute_log; }

void cld_stream_unroute_clear(void) { unroute_log = 0; }

int cld_stream_irq_unroute(void) { return irq_unroute; }

void cld_stream_irq_clear(void) { irq_unroute = 0; }

int cld_stream_sstatus(int endpoint) {
  return endpoint >= 0 && endpoint < num_endpoints ? endpoints[endpoint].sstatus : 0;
}

void cld_stream_sstatus_clear(int endpoint, int bits) {
  if (endpoint >= 0 && endpoint < num_endpoints) endpoints[endpoint].sstatus &= ~bits;
}

static void log_unroute(int node, int tdest) {
  if (unroute_log & 1) unroute_log |= 2;
  else unroute_log = 1 | ((node & 0x3f) << 2) | ((tdest & 0x3f) << 8) | (((tdest >> 6) & 7) << 14);
  irq_unroute = 1;
}

/* Destination check of a transmit port, 0 when the frame may leave */
static int tdest_fault(int src, int tdest) {
  int node = tdest & 0x3f;
  int port = (tdest >> 6) & 7;
  endpoint_t *ep = &endpoints[src];
  if (node >= cld_model_num_nodes() || !cld_model_node_live(node)) return 1;
  if (port != CLD_LOCAL && !(port < CLD_NUM_DIRS && ((cld_model_port_region(node) >> port) & 1)))
    return 2;
  if (!route_valid[ep->node][node]) return 3;
  for (int c = 0; c < CLD_STREAM_FLOWS; c++)
    if (ep->tx[c].window != 0 && ep->tx[c].dest == tdest) return 0;
  return 4;
}

static int tx_context_index(int src, int tdest) {
  for (int c = 0; c < CLD_STREAM_FLOWS; c++) {
    tx_context_t *tx = &endpoints[src].tx[c];
    if (tx->window != 0 && tx->dest == tdest) return c;
  }
  return -1;
}

static rx_context_t *rx_context(int dst, int source_code) {
  for (int c = 0; c < CLD_STREAM_FLOWS; c++) {
    rx_context_t *rx = &endpoints[dst].rx[c];
    if (rx->enable && rx->source == source_code) return rx;
  }
  return NULL;
}

static void describe(char *text, size_t size, const frame_t *frame) {
  snprintf(text, size, "frame %d from endpoint %d to %03x (endpoint %d), %d beats of %d bytes",
           frame->serial, frame->src, frame->tdest, frame->dst, frame->beats, frame->bytes);
}

static void return_credits(const frame_t *frame) {
  tx_context_t *tx;
  if (frame->context < 0) return;
  tx = &endpoints[frame->src].tx[frame->context];
  if (tx->generation == frame->generation) tx->credits += frame->owed;
}

/* Stop tracking the credits of every context that sends from or to an endpoint */
static void untrack(int endpoint) {
  for (int s = 0; s < num_endpoints; s++) {
    for (int c = 0; c < CLD_STREAM_FLOWS; c++) {
      tx_context_t *tx = &endpoints[s].tx[c];
      if (endpoint < 0 || s == endpoint || tx->dest == endpoints[endpoint].code) tx->untracked = 1;
    }
  }
}

/* Decide what becomes of a frame whose TLAST was accepted */
static int classify(frame_t *frame) {
  char text[200];
  int fault;
  int packet_count;
  int refused = 0;
  int unknown = 0;
  tx_context_t *tx;
  rx_context_t *rx;

  frame->packets = (frame->beats + packet_beats(frame->bytes) - 1) / packet_beats(frame->bytes);
  if (frame->doomed || frame->cut) {
    if (frame->dst >= 0 && frame->beats > 0) {
      frame->risky = 1;
      push(&flows[frame->src][frame->dst], frame);
      return CLD_STREAM_DOOMED;
    }
    free(frame);
    return CLD_STREAM_DOOMED;
  }

  fault = tdest_fault(frame->src, frame->tdest);
  if (fault) {
    log_unroute(endpoints[frame->src].node, frame->tdest);
    endpoints[frame->src].sstatus |= 1;
    discarded++;
    if (trace) {
      describe(text, sizeof(text), frame);
      printf("stream model: %s discarded at the source (check %d)\n", text, fault);
    }
    free(frame);
    return CLD_STREAM_DISCARDED;
  }

  frame->context = tx_context_index(frame->src, frame->tdest);
  tx = &endpoints[frame->src].tx[frame->context];
  frame->generation = tx->generation;
  rx = rx_context(frame->dst, endpoints[frame->src].code);
  packet_count = frame->packets;
  for (int p = 0; p < packet_count; p++) {
    int distance;
    if (!rx) {
      refused++;
    } else {
      distance = (tx->seq - rx->expected) & SEQ_MASK;
      if (distance == 0) rx->expected = (rx->expected + 1) & SEQ_MASK;
      else if (distance >= rx->size) refused++;
      else unknown++;
    }
    tx->seq = (tx->seq + 1) & SEQ_MASK;
  }

  /* A refused packet still returns its window credit at once; the others
     return theirs when the frame is delivered */
  frame->owed = packet_count - refused;
  tx->credits -= frame->owed;
  if (refused) endpoints[frame->dst].sstatus |= 2;
  if (refused == packet_count) {
    rejected++;
    if (trace) {
      describe(text, sizeof(text), frame);
      printf("stream model: %s refused at the receiver\n", text);
    }
    free(frame);
    return CLD_STREAM_REJECTED;
  }
  if (refused || unknown) frame->risky = 1;
  if (trace) {
    describe(text, sizeof(text), frame);
    printf("stream model: %s sent in %d packets\n", text, packet_count);
  }
  push(&flows[frame->src][frame->dst], frame);
  return CLD_STREAM_SENT;
}

void cld_stream_hold(int on) {
  frame_t *frame;
  holding = on;
  if (on) return;
  while ((frame = pop(&held)) != NULL) classify(frame);
}

/* Reset edges */

static void mark_queue(queue_t *queue) {
  for (frame_t *frame = queue->head; frame; frame = frame->next) frame->risky = 1;
}

static void mark_risky(int endpoint) {
  for (int s = 0; s < num_endpoints; s++) {
    for (int d = 0; d < num_endpoints; d++)
      if (endpoint < 0 || s == endpoint || d == endpoint) mark_queue(&flows[s][d]);
    if (endpoints[s].sending &&
        (endpoint < 0 || s == endpoint || endpoints[s].sending->dst == endpoint))
      endpoints[s].sending->risky = 1;
  }
  for (frame_t *frame = held.head; frame; frame = frame->next)
    if (endpoint < 0 || frame->src == endpoint || frame->dst == endpoint) frame->risky = 1;
}

void cld_stream_reset_edge(int endpoint, int cut_tx, int drop_rx) {
  int first = endpoint < 0 ? 0 : endpoint;
  int last = endpoint < 0 ? num_endpoints - 1 : endpoint;
  mark_risky(endpoint);
  untrack(endpoint);
  for (int e = first; e <= last; e++) {
    endpoint_t *ep = &endpoints[e];
    if (cut_tx && ep->sending) {
      ep->sending->cut = 1;
      classify(ep->sending);
      ep->sending = NULL;
    }
    if (drop_rx) ep->rx_active = 0;
  }
}

void cld_stream_doom_tx(int endpoint) {
  if (endpoint >= 0 && endpoint < num_endpoints && endpoints[endpoint].sending) {
    endpoints[endpoint].sending->doomed = 1;
    endpoints[endpoint].sending->risky = 1;
  }
}

/* Transmit side */

static void unpack(const svBitVecVal *data, int bytes, uint8_t *out) {
  for (int b = 0; b < bytes; b++) out[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
}

int cld_stream_tx_beat(int endpoint, int tdest, const svBitVecVal *data, int keep, int last) {
  endpoint_t *ep;
  frame_t *frame;
  char text[200];
  if (endpoint < 0 || endpoint >= num_endpoints) return 0;
  ep = &endpoints[endpoint];
  frame = ep->sending;
  if (!frame) {
    frame = (frame_t *)calloc(1, sizeof(frame_t));
    frame->serial = serial_count++;
    frame->context = -1;
    frame->src = endpoint;
    frame->tdest = tdest & 0x1ff;
    frame->dst = cld_stream_endpoint_of_code(frame->tdest);
    frame->bytes = ep->bytes;
    ep->sending = frame;
  }
  if ((tdest & 0x1ff) != frame->tdest) {
    snprintf(text, sizeof(text), "endpoint %d changed TDEST inside a frame", endpoint);
    failf(text);
  }
  if (frame->beats < CLD_STREAM_MAX_BEATS) {
    unpack(data, ep->bytes, frame->data[frame->beats]);
    frame->keep[frame->beats] = ep->bytes == CLD_STREAM_AP_BYTES ? (uint32_t)keep
                                                                  : ((uint32_t)keep & 0xffffu);
    frame->beats++;
  } else {
    snprintf(text, sizeof(text), "endpoint %d sent a frame longer than %d beats", endpoint,
             CLD_STREAM_MAX_BEATS);
    failf(text);
  }
  if (!last) return 0;
  ep->sending = NULL;
  if (holding && !frame->doomed) {
    push(&held, frame);
    return CLD_STREAM_HELD;
  }
  return classify(frame);
}

/* Receive side */

typedef struct {
  int beats;
  uint8_t data[RX_MAX_BEATS][CLD_STREAM_AP_BYTES];
  uint32_t keep[RX_MAX_BEATS];
} beats_t;

static beats_t converted;

/* Beats of a frame as the destination port must show them */
static void convert(const frame_t *frame, int out_bytes, beats_t *out) {
  int in_bytes = frame->bytes;
  out->beats = 0;
  if (in_bytes == out_bytes) {
    for (int i = 0; i < frame->beats; i++) {
      memcpy(out->data[out->beats], frame->data[i], CLD_STREAM_AP_BYTES);
      out->keep[out->beats++] = frame->keep[i];
    }
  } else if (in_bytes < out_bytes) {
    for (int i = 0; i < frame->beats; i += 2) {
      memset(out->data[out->beats], 0, CLD_STREAM_AP_BYTES);
      memcpy(out->data[out->beats], frame->data[i], CLD_STREAM_TILE_BYTES);
      out->keep[out->beats] = frame->keep[i] & 0xffffu;
      if (i + 1 < frame->beats) {
        memcpy(out->data[out->beats] + CLD_STREAM_TILE_BYTES, frame->data[i + 1],
               CLD_STREAM_TILE_BYTES);
        out->keep[out->beats] |= (frame->keep[i + 1] & 0xffffu) << 16;
      }
      out->beats++;
    }
  } else {
    for (int i = 0; i < frame->beats; i++) {
      memset(out->data[out->beats], 0, CLD_STREAM_AP_BYTES);
      memcpy(out->data[out->beats], frame->data[i], CLD_STREAM_TILE_BYTES);
      out->keep[out->beats++] = frame->keep[i] & 0xffffu;
      if (i == frame->beats - 1 && (frame->keep[i] >> 16) == 0) continue;
      memset(out->data[out->beats], 0, CLD_STREAM_AP_BYTES);
      memcpy(out->data[out->beats], frame->data[i] + CLD_STREAM_TILE_BYTES, CLD_STREAM_TILE_BYTES);
      out->keep[out->beats++] = frame->keep[i] >> 16;
    }
  }
}

/* Index of the first beat that differs in TKEEP or a kept byte, or -1 */
static int first_difference(const endpoint_t *ep, int count, int subset_last) {
  for (int i = 0; i < count; i++) {
    uint32_t keep = ep->rx_keep[i];
    uint32_t want = converted.keep[i];
    if (subset_last && i == count - 1) {
      if (keep & ~want) return i;
    } else if (keep != want) {
      return i;
    }
    for (int b = 0; b < ep->bytes; b++)
      if (((keep >> b) & 1) && ep->rx_data[i][b] != converted.data[i][b]) return i;
  }
  return -1;
}

/* Print TKEEP of every received and expected beat */
static void show_keeps(const endpoint_t *ep, int count) {
  if (errors > PRINT_LIMIT) return;
  printf("  received TKEEP:");
  for (int i = 0; i < count; i++) printf(" %0*x", ep->bytes / 4, ep->rx_keep[i]);
  printf("\n  expected TKEEP:");
  for (int i = 0; i < converted.beats; i++) printf(" %0*x", ep->bytes / 4, converted.keep[i]);
  printf("\n");
  fflush(stdout);
}

static void match_frame(int endpoint) {
  endpoint_t *ep = &endpoints[endpoint];
  char text[400];
  char name[200];
  int src = cld_stream_endpoint_of_code(ep->rx_tid);
  int ended_by_error = ep->rx_user[ep->rx_beats - 1];
  int data_beats = ended_by_error ? ep->rx_beats - 1 : ep->rx_beats;
  queue_t *queue;
  frame_t *frame;

  if (src < 0 || src >= num_endpoints) {
    snprintf(text, sizeof(text), "endpoint %d received a frame with TID %03x, no endpoint",
             endpoint, ep->rx_tid);
    failf(text);
    return;
  }
  queue = &flows[src][endpoint];
  for (;;) {
    int diff;
    frame = queue->head;
    if (!frame) {
      snprintf(text, sizeof(text),
               "endpoint %d received a frame of %d beats from endpoint %d with none expected",
               endpoint, ep->rx_beats, src);
      failf(text);
      return;
    }
    convert(frame, ep->bytes, &converted);
    describe(name, sizeof(name), frame);

    /* Whole frame */
    if (!ended_by_error && data_beats == converted.beats &&
        first_difference(ep, data_beats, 0) < 0) {
      pop(queue);
      delivered++;
      flow_packets[src][endpoint] += frame->packets;
      return_credits(frame);
      if (trace) printf("stream model: %s delivered\n", name);
      free(frame);
      return;
    }

    /* Frame cut short by a reset and ended with an error beat */
    if (frame->risky && ended_by_error && data_beats <= converted.beats &&
        first_difference(ep, data_beats, 1) < 0) {
      pop(queue);
      cut_frames++;
      if (trace) printf("stream model: %s cut after %d beats\n", name, data_beats);
      free(frame);
      return;
    }

    /* A frame caught by a reset may be lost; try the next one */
    if (frame->risky) {
      pop(queue);
      lost_frames++;
      if (trace) printf("stream model: %s lost in a reset\n", name);
      free(frame);
      continue;
    }

    if (ended_by_error) {
      snprintf(text, sizeof(text), "%s: received %d beats ended by an error beat", name,
               data_beats);
    } else if (data_beats != converted.beats) {
      snprintf(text, sizeof(text), "%s: received %d beats, expected %d", name, data_beats,
               converted.beats);
    } else {
      diff = first_difference(ep, data_beats, 0);
      snprintf(text, sizeof(text), "%s: beat %d has TKEEP %08x, expected %08x, or wrong data",
               name, diff, ep->rx_keep[diff], converted.keep[diff]);
    }
    failf(text);
    show_keeps(ep, data_beats);
    pop(queue);
    free(frame);
    return;
  }
}

int cld_stream_rx_beat(int endpoint, int tid, int tdest, const svBitVecVal *data, int keep,
                       int last, int user) {
  endpoint_t *ep;
  char text[200];
  int before = errors;
  if (endpoint < 0 || endpoint >= num_endpoints) return 0;
  ep = &endpoints[endpoint];
  tid &= 0x1ff;
  if ((tdest & 0x1ff) != ep->code) {
    snprintf(text, sizeof(text), "endpoint %d received TDEST %03x, its own is %03x", endpoint,
             tdest & 0x1ff, ep->code);
    failf(text);
  }
  if (!ep->rx_active) {
    ep->rx_active = 1;
    ep->rx_tid = tid;
    ep->rx_beats = 0;
    ep->rx_overrun = 0;
  } else if (tid != ep->rx_tid) {
    snprintf(text, sizeof(text),
             "endpoint %d received a beat from %03x inside a frame from %03x", endpoint, tid,
             ep->rx_tid);
    failf(text);
  }
  if (user && !(last && keep == 0)) {
    snprintf(text, sizeof(text), "endpoint %d received TUSER on a beat with TKEEP %08x, TLAST %d",
             endpoint, keep, last);
    failf(text);
  }
  if (ep->rx_beats < RX_MAX_BEATS) {
    unpack(data, ep->bytes, ep->rx_data[ep->rx_beats]);
    ep->rx_keep[ep->rx_beats] = ep->bytes == CLD_STREAM_AP_BYTES ? (uint32_t)keep
                                                                  : ((uint32_t)keep & 0xffffu);
    ep->rx_user[ep->rx_beats] = user != 0;
    ep->rx_beats++;
  } else if (!ep->rx_overrun) {
    ep->rx_overrun = 1;
    snprintf(text, sizeof(text), "endpoint %d received a frame past %d beats", endpoint,
             RX_MAX_BEATS);
    failf(text);
  }
  if (last) {
    ep->rx_active = 0;
    if (!ep->rx_overrun) match_frame(endpoint);
  }
  return errors - before;
}

/* Progress and results */

static int count_waiting(int endpoint) {
  int count = 0;
  for (int s = 0; s < num_endpoints; s++) {
    for (int d = 0; d < num_endpoints; d++) {
      if (endpoint >= 0 && d != endpoint) continue;
      for (frame_t *frame = flows[s][d].head; frame; frame = frame->next)
        if (!frame->risky) count++;
    }
  }
  return count;
}

int cld_stream_outstanding(void) { return count_waiting(-1); }

int cld_stream_outstanding_to(int endpoint) { return count_waiting(endpoint); }

int cld_stream_delivered(void) { return delivered; }

int cld_stream_discarded(void) { return discarded + rejected; }

int cld_stream_cut(void) { return cut_frames; }

int cld_stream_lost(void) { return lost_frames; }

int cld_stream_flow_packets(int src, int dst) {
  if (src < 0 || dst < 0 || src >= num_endpoints || dst >= num_endpoints) return 0;
  return flow_packets[src][dst];
}

int cld_stream_errors(void) { return errors; }

int cld_stream_finish(void) {
  char text[300];
  char name[200];
  int missing = 0;
  for (int s = 0; s < num_endpoints; s++) {
    for (int d = 0; d < num_endpoints; d++) {
      frame_t *frame;
      while ((frame = pop(&flows[s][d])) != NULL) {
        if (frame->risky) {
          lost_frames++;
        } else {
          missing++;
          describe(name, sizeof(name), frame);
          snprintf(text, sizeof(text), "%s never delivered", name);
          failf(text);
        }
        free(frame);
      }
    }
  }
  for (frame_t *frame = held.head; frame; frame = frame->next) {
    describe(name, sizeof(name), frame);
    snprintf(text, sizeof(text), "%s still held for setup at the end", name);
    failf(text);
  }
  printf("stream model: %d frames delivered, %d discarded or refused, %d cut by resets, %d lost "
         "in resets, %d never delivered\n",
         delivered, discarded + rejected, cut_frames, lost_frames, missing);
  fflush(stdout);
  return errors;
}
