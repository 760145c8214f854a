/* Caldera-NoC memory model and response predictor */

#ifndef CLD_MEM_H
#define CLD_MEM_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Response codes, as on the AXI RESP fields */
#define CLD_RESP_OKAY 0
#define CLD_RESP_EXOKAY 1
#define CLD_RESP_SLVERR 2
#define CLD_RESP_DECERR 3

#define CLD_BURST_FIXED 0
#define CLD_BURST_INCR 1
#define CLD_BURST_WRAP 2

#define CLD_TILE_BUS_BYTES 16
#define CLD_REGION_BUS_BYTES 32
#define CLD_BLOCK_BYTES 128
#define CLD_MEM_MAX_NODES 64
#define CLD_MEM_MAX_REGIONS 4

/* Setup */
void cld_mem_reset(void);
void cld_mem_add_region(int region, unsigned int base, unsigned int mask, int num_aps);
void cld_mem_set_ap_node(int region, int ap, int node);
void cld_mem_set_ap_table(int src_node, int region, int entry, int ap);
int cld_mem_get_ap_table(int src_node, int region, int entry);
void cld_mem_set_route(int src_node, int dst_node, int valid);
void cld_mem_set_slverr_word(unsigned int addr, int on);

/* Address decode and burst geometry */
int cld_mem_decode(unsigned int addr);
int cld_mem_burst_legal(unsigned int addr, int len, int size, int burst);
unsigned int cld_mem_beat_addr(unsigned int addr, int len, int size, int burst, int beat);
int cld_mem_beat_lanes(unsigned int addr, int len, int size, int burst, int beat, int bus_bytes);
int cld_mem_ap_of(int src_node, unsigned int addr);

/* Response prediction for a tile burst */
int cld_mem_predict_read(int src_node, unsigned int addr, int len, int size, int burst, int beat,
                         svBitVecVal *data, svBitVecVal *known);
int cld_mem_predict_bresp(int src_node, unsigned int addr, int len, int size, int burst);
void cld_mem_commit_write(int src_node, unsigned int addr, int len, int size, int burst, int beat,
                          const svBitVecVal *data, const svBitVecVal *strb);
void cld_mem_forget_write(unsigned int addr, int len, int size, int burst);
int cld_mem_ref_byte(unsigned int addr);

/* Storage behind the region slaves */
void cld_mem_region_write(unsigned int addr, const svBitVecVal *data, const svBitVecVal *strb);
void cld_mem_region_read(unsigned int addr, svBitVecVal *data);
int cld_mem_region_slverr(unsigned int addr);

#ifdef __cplusplus
}
#endif

#endif
