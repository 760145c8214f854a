/* Caldera-NoC memory model and response predictor */

#include "cld_mem.h"

#include <stdlib.h>
#include <string.h>

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define TABLE_SIZE 4096
#define ERROR_WORDS 256
#define AP_ENTRIES 8

typedef struct {
  uint32_t number;
  int used;
  uint8_t data[PAGE_BYTES];
  uint8_t known[PAGE_BYTES];
} page_t;

typedef struct {
  page_t *slots[TABLE_SIZE];
} memory_t;

typedef struct {
  int present;
  uint32_t base;
  uint32_t mask;
  int num_aps;
  int ap_node[16];
} region_t;

static memory_t reference;
static memory_t behind_region;
static region_t regions[CLD_MEM_MAX_REGIONS];
static int ap_table[CLD_MEM_MAX_NODES][CLD_MEM_MAX_REGIONS][AP_ENTRIES];
static int route_valid[CLD_MEM_MAX_NODES][CLD_MEM_MAX_NODES];
static uint32_t error_words[ERROR_WORDS];
static int error_count;

/* Fill unwritten bytes with a pattern both memories agree on */
static uint8_t fill_byte(uint32_t addr) {
  uint32_t value = addr * 0x9e3779b1u;
  value ^= value >> 15;
  value *= 0x85ebca6bu;
  value ^= value >> 13;
  return (uint8_t)value;
}

static void memory_clear(memory_t *memory) {
  for (int i = 0; i < TABLE_SIZE; i++) {
    free(memory->slots[i]);
    memory->slots[i] = NULL;
  }
}

/* Find or create the page holding addr, by open addressing on the page number */
static page_t *memory_page(memory_t *memory, uint32_t addr) {
  uint32_t number = addr >> PAGE_BITS;
  uint32_t slot = (number * 2654435761u) % TABLE_SIZE;
  for (int probe = 0; probe < TABLE_SIZE; probe++) {
    page_t *page = memory->slots[slot];
    if (page == NULL) {
      page = (page_t *)malloc(sizeof(page_t));
      page->number = number;
      page->used = 1;
      for (uint32_t i = 0; i < PAGE_BYTES; i++) {
        page->data[i] = fill_byte((number << PAGE_BITS) + i);
        page->known[i] = 1;
      }
      memory->slots[slot] = page;
      return page;
    }
    if (page->number == number) return page;
    slot = (slot + 1) % TABLE_SIZE;
  }
  abort();
}

static uint8_t memory_read(memory_t *memory, uint32_t addr, int *known) {
  page_t *page = memory_page(memory, addr);
  uint32_t offset = addr & (PAGE_BYTES - 1);
  if (known) *known = page->known[offset];
  return page->data[offset];
}

static void memory_write(memory_t *memory, uint32_t addr, uint8_t value) {
  page_t *page = memory_page(memory, addr);
  uint32_t offset = addr & (PAGE_BYTES - 1);
  page->data[offset] = value;
  page->known[offset] = 1;
}

static void memory_forget(memory_t *memory, uint32_t addr) {
  page_t *page = memory_page(memory, addr);
  page->known[addr & (PAGE_BYTES - 1)] = 0;
}

static int byte_of(const svBitVecVal *vector, int index) {
  return (vector[index / 4] >> (8 * (index % 4))) & 0xff;
}

static int bit_of(const svBitVecVal *vector, int index) {
  return (vector[index / 32] >> (index % 32)) & 1;
}

static int worse(int a, int b) {
  /* DECERR over SLVERR over OKAY */
  static const int rank[4] = {0, 0, 1, 2};
  return rank[b] > rank[a] ? b : a;
}

void cld_mem_reset(void) {
  memory_clear(&reference);
  memory_clear(&behind_region);
  memset(regions, 0, sizeof(regions));
  memset(route_valid, 0, sizeof(route_valid));
  memset(ap_table, 0, sizeof(ap_table));
  error_count = 0;
}

void cld_mem_add_region(int region, unsigned int base, unsigned int mask, int num_aps) {
  regions[region].present = 1;
  regions[region].base = base;
  regions[region].mask = mask;
  regions[region].num_aps = num_aps;
  for (int node = 0; node < CLD_MEM_MAX_NODES; node++) {
    for (int entry = 0; entry < AP_ENTRIES; entry++) {
      ap_table[node][region][entry] = entry % num_aps;
    }
  }
}

void cld_mem_set_ap_node(int region, int ap, int node) { regions[region].ap_node[ap] = node; }

void cld_mem_set_ap_table(int src_node, int region, int entry, int ap) {
  ap_table[src_node][region][entry] = ap;
}

int cld_mem_get_ap_table(int src_node, int region, int entry) {
  return ap_table[src_node][region][entry];
}

void cld_mem_set_route(int src_node, int dst_node, int valid) {
  route_valid[src_node][dst_node] = valid;
}

void cld_mem_set_slverr_word(unsigned int addr, int on) {
  uint32_t word = addr / CLD_REGION_BUS_BYTES;
  for (int i = 0; i < error_count; i++) {
    if (error_words[i] == word) {
      if (!on) error_words[i] = error_words[--error_count];
      return;
    }
  }
  if (on && error_count < ERROR_WORDS) error_words[error_count++] = word;
}

int cld_mem_region_slverr(unsigned int addr) {
  uint32_t word = addr / CLD_REGION_BUS_BYTES;
  for (int i = 0; i < error_count; i++) {
    if (error_words[i] == word) return 1;
  }
  return 0;
}

int cld_mem_decode(unsigned int addr) {
  for (int r = 0; r < CLD_MEM_MAX_REGIONS; r++) {
    if (regions[r].present && (addr & ~regions[r].mask) == regions[r].base) return r;
  }
  return -1;
}

int cld_mem_burst_legal(unsigned int addr, int len, int size, int burst) {
  int beats = len + 1;
  if ((1 << size) > CLD_TILE_BUS_BYTES) return 0;
  if (burst == 3) return 0;
  if (burst == CLD_BURST_WRAP) {
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return 0;
    if (addr % (1u << size)) return 0;
  }
  return 1;
}

unsigned int cld_mem_beat_addr(unsigned int addr, int len, int size, int burst, int beat) {
  uint32_t bytes = 1u << size;
  uint32_t aligned = addr & ~(bytes - 1);
  uint32_t total = bytes * (uint32_t)(len + 1);
  if (burst == CLD_BURST_FIXED || beat == 0) return addr;
  if (burst == CLD_BURST_WRAP) {
    uint32_t boundary = addr - addr % total;
    uint32_t next = aligned + (uint32_t)beat * bytes;
    if (next >= boundary + total) next -= total;
    return next;
  }
  return aligned + (uint32_t)beat * bytes;
}

/* Byte lanes of one beat as a mask, lowest lane in bit 0 */
int cld_mem_beat_lanes(unsigned int addr, int len, int size, int burst, int beat, int bus_bytes) {
  uint32_t bytes = 1u << size;
  uint32_t beat_addr = cld_mem_beat_addr(addr, len, size, burst, beat);
  uint32_t lower = beat_addr % (uint32_t)bus_bytes;
  uint32_t upper = (beat_addr & ~(bytes - 1)) % (uint32_t)bus_bytes + bytes - 1;
  int mask = 0;
  if (bytes > (uint32_t)bus_bytes) return (int)((1ull << bus_bytes) - 1);
  for (uint32_t lane = lower; lane <= upper; lane++) mask |= 1 << lane;
  return mask;
}

int cld_mem_ap_of(int src_node, unsigned int addr) {
  int region = cld_mem_decode(addr);
  if (region < 0) return -1;
  return ap_table[src_node][region][(addr >> 7) & 7];
}

/* Response of the chunk holding addr, before any region error */
static int chunk_resp(int src_node, uint32_t addr) {
  int region = cld_mem_decode(addr);
  int ap;
  if (region < 0) return CLD_RESP_DECERR;
  ap = ap_table[src_node][region][(addr >> 7) & 7];
  if (!route_valid[src_node][regions[region].ap_node[ap]]) return CLD_RESP_DECERR;
  return CLD_RESP_OKAY;
}

int cld_mem_predict_read(int src_node, unsigned int addr, int len, int size, int burst, int beat,
                         svBitVecVal *data, svBitVecVal *known) {
  uint32_t beat_addr = cld_mem_beat_addr(addr, len, size, burst, beat);
  uint32_t row = beat_addr & ~(uint32_t)(CLD_TILE_BUS_BYTES - 1);
  int lanes = cld_mem_beat_lanes(addr, len, size, burst, beat, CLD_TILE_BUS_BYTES);
  int resp;

  for (int i = 0; i < CLD_TILE_BUS_BYTES / 4; i++) data[i] = 0;
  known[0] = 0;

  if (!cld_mem_burst_legal(addr, len, size, burst)) return CLD_RESP_SLVERR;
  resp = chunk_resp(src_node, beat_addr);
  if (resp != CLD_RESP_OKAY) return resp;
  if (cld_mem_region_slverr(beat_addr)) return CLD_RESP_SLVERR;

  for (int lane = 0; lane < CLD_TILE_BUS_BYTES; lane++) {
    int is_known;
    uint8_t value;
    if (!((lanes >> lane) & 1)) continue;
    value = memory_read(&reference, row + (uint32_t)lane, &is_known);
    data[lane / 4] |= (svBitVecVal)value << (8 * (lane % 4));
    if (is_known) known[0] |= 1u << lane;
  }
  return CLD_RESP_OKAY;
}

/* A chunk with a region error is answered with SLVERR for the words it touched */
int cld_mem_predict_bresp(int src_node, unsigned int addr, int len, int size, int burst) {
  int resp = CLD_RESP_OKAY;
  if (!cld_mem_burst_legal(addr, len, size, burst)) return CLD_RESP_SLVERR;
  for (int beat = 0; beat <= len; beat++) {
    uint32_t beat_addr = cld_mem_beat_addr(addr, len, size, burst, beat);
    int beat_resp = chunk_resp(src_node, beat_addr);
    if (beat_resp == CLD_RESP_OKAY && cld_mem_region_slverr(beat_addr)) beat_resp = CLD_RESP_SLVERR;
    resp = worse(resp, beat_resp);
  }
  return resp;
}

void cld_mem_commit_write(int src_node, unsigned int addr, int len, int size, int burst, int beat,
                          const svBitVecVal *data, const svBitVecVal *strb) {
  uint32_t beat_addr = cld_mem_beat_addr(addr, len, size, burst, beat);
  uint32_t row = beat_addr & ~(uint32_t)(CLD_TILE_BUS_BYTES - 1);
  int lanes = cld_mem_beat_lanes(addr, len, size, burst, beat, CLD_TILE_BUS_BYTES);

  if (!cld_mem_burst_legal(addr, len, size, burst)) return;
  if (chunk_resp(src_node, beat_addr) != CLD_RESP_OKAY) return;

  for (int lane = 0; lane < CLD_TILE_BUS_BYTES; lane++) {
    uint32_t byte_addr = row + (uint32_t)lane;
    if (!((lanes >> lane) & 1) || !bit_of(strb, lane)) continue;
    if (cld_mem_region_slverr(byte_addr)) continue;
    memory_write(&reference, byte_addr, (uint8_t)byte_of(data, lane));
  }
}

/* Mark every byte a burst may have written as unknown */
void cld_mem_forget_write(unsigned int addr, int len, int size, int burst) {
  for (int beat = 0; beat <= len; beat++) {
    uint32_t beat_addr = cld_mem_beat_addr(addr, len, size, burst, beat);
    uint32_t row = beat_addr & ~(uint32_t)(CLD_TILE_BUS_BYTES - 1);
    int lanes = cld_mem_beat_lanes(addr, len, size, burst, beat, CLD_TILE_BUS_BYTES);
    for (int lane = 0; lane < CLD_TILE_BUS_BYTES; lane++) {
      if ((lanes >> lane) & 1) memory_forget(&reference, row + (uint32_t)lane);
    }
  }
}

int cld_mem_ref_byte(unsigned int addr) {
  int known;
  int value = memory_read(&reference, addr, &known);
  return known ? value : -1;
}

/* Region side: one 32-byte word per call, error words are left untouched */
void cld_mem_region_write(unsigned int addr, const svBitVecVal *data, const svBitVecVal *strb) {
  uint32_t row = addr & ~(uint32_t)(CLD_REGION_BUS_BYTES - 1);
  if (cld_mem_region_slverr(row)) return;
  for (int lane = 0; lane < CLD_REGION_BUS_BYTES; lane++) {
    if (bit_of(strb, lane)) memory_write(&behind_region, row + (uint32_t)lane, (uint8_t)byte_of(data, lane));
  }
}

void cld_mem_region_read(unsigned int addr, svBitVecVal *data) {
  uint32_t row = addr & ~(uint32_t)(CLD_REGION_BUS_BYTES - 1);
  for (int i = 0; i < CLD_REGION_BUS_BYTES / 4; i++) data[i] = 0;
  for (int lane = 0; lane < CLD_REGION_BUS_BYTES; lane++) {
    data[lane / 4] |= (svBitVecVal)memory_read(&behind_region, row + (uint32_t)lane, NULL) << (8 * (lane % 4));
  }
}
