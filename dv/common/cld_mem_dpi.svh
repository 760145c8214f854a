// Memory model imports

import "DPI-C" function void cld_mem_reset();
import "DPI-C" function void cld_mem_add_region(
  input int region,
  input int unsigned base,
  input int unsigned mask,
  input int num_aps
);
import "DPI-C" function void cld_mem_set_ap_node(
  input int region,
  input int ap,
  input int node
);
import "DPI-C" function void cld_mem_set_ap_table(
  input int src_node,
  input int region,
  input int entry,
  input int ap
);
import "DPI-C" function int cld_mem_get_ap_table(
  input int src_node,
  input int region,
  input int entry
);
import "DPI-C" function void cld_mem_set_route(
  input int src_node,
  input int dst_node,
  input int valid
);
import "DPI-C" function void cld_mem_set_slverr_word(
  input int unsigned addr,
  input int on
);
import "DPI-C" function int cld_mem_decode(input int unsigned addr);
import "DPI-C" function int cld_mem_burst_legal(
  input int unsigned addr,
  input int len,
  input int size,
  input int burst
);
import "DPI-C" function int unsigned cld_mem_beat_addr(
  input int unsigned addr,
  input int len,
  input int size,
  input int burst,
  input int beat
);
import "DPI-C" function int cld_mem_beat_lanes(
  input int unsigned addr,
  input int len,
  input int size,
  input int burst,
  input int beat,
  input int bus_bytes
);
import "DPI-C" function int cld_mem_ap_of(
  input int src_node,
  input int unsigned addr
);
import "DPI-C" function int cld_mem_predict_read(
  input int src_node,
  input int unsigned addr,
  input int len,
  input int size,
  input int burst,
  input int beat,
  output bit [127:0] data,
  output bit [15:0] known
);
import "DPI-C" function int cld_mem_predict_bresp(
  input int src_node,
  input int unsigned addr,
  input int len,
  input int size,
  input int burst
);
import "DPI-C" function void cld_mem_commit_write(
  input int src_node,
  input int unsigned addr,
  input int len,
  input int size,
  input int burst,
  input int beat,
  input bit [127:0] data,
  input bit [15:0] strb
);
import "DPI-C" function void cld_mem_forget_write(
  input int unsigned addr,
  input int len,
  input int size,
  input int burst
);
import "DPI-C" function int cld_mem_ref_byte(input int unsigned addr);
import "DPI-C" function void cld_mem_region_write(
  input int unsigned addr,
  input bit [255:0] data,
  input bit [31:0] strb
);
import "DPI-C" function void cld_mem_region_read(
  input int unsigned addr,
  output bit [255:0] data
);
import "DPI-C" function int cld_mem_region_slverr(input int unsigned addr);
