// Initiator network-side formats

package cld_ni_net_pkg;

  import cld_pkg::*;

  localparam int unsigned BlockOffsetWidth = $clog2(BlockBytes);
  localparam int unsigned ChunkBeatsWidth = BlockOffsetWidth + 1;
  localparam int unsigned WriteBuffers = 2;
  localparam int unsigned WriteBufferWidth = $clog2(WriteBuffers);
  localparam int unsigned WordIndexWidth = $clog2(WordsPerBlock);

  typedef logic [AddrWidth-1:BlockOffsetWidth] cld_block_t;

  // Read chunk from the splitter
  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [2:0] size;
    logic [ChunkBeatsWidth-1:0] beats;
    logic [BlockOffsetWidth-1:0] last_byte;
    logic first;
    logic last;
    logic forbidden;
    logic [3:0] qos;
    logic [3:0] cache;
    logic [2:0] prot;
  } cld_rd_chunk_t;

  // Collected write chunk
  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    cld_block_t block;
    logic [WordIndexWidth-1:0] word_first;
    logic [WordIndexWidth-1:0] word_last;
    logic [BlockBytes-1:0] strb;
    logic [WriteBufferWidth-1:0] buffer;
    logic first;
    logic last;
    logic forbidden;
    logic [3:0] qos;
    logic [3:0] cache;
    logic [2:0] prot;
  } cld_wr_chunk_t;

  // Packet waiting for injection
  typedef struct packed {
    cld_header_t header;
    logic write;
    logic [WriteBufferWidth-1:0] buffer;
  } cld_inj_desc_t;

  // Reorder-buffer slot geometry
  typedef struct packed {
    logic [BlockOffsetWidth-1:0] offset;
    logic [2:0] size;
    logic [ChunkBeatsWidth-1:0] beats;
    logic first;
    logic last;
    logic answered_here;
  } cld_rob_slot_meta_t;

endpackage
