// Mesh testbench packets

package cld_mesh_tb_pkg;

  import cld_pkg::*;

`ifdef CLD_COVERAGE_SAVE
  import "DPI-C" function void cld_coverage_save();
`endif

  // Routers in reset, one bit per node, written by the reset probes
  logic [MaxNodes-1:0] router_in_reset = '0;

  // VC kinds inside a class
  localparam int KindEscape = 0;
  localparam int KindAdaptive = 1;
  localparam int KindExpress = 2;

  class cld_packet;
    int id;
    int src;
    int dst;
    int dst_node;
    int dst_port;
    int src_node;
    int src_port;
    int cls;
    int kind;
    int length;
    int hops;
    longint create_cycle;
    longint inject_cycle;
    longint eject_cycle;
    int eject_vc;
    bit delivered;

    function int vc();
      return cls * 3 + kind;
    endfunction

    // Build a header at the low bits of a head flit and a pattern elsewhere
    function logic [FlitWidth-1:0] payload(int index);
      cld_header_t header;
      logic [FlitWidth-1:0] data;
      for (int w = 0; w < FlitWidth / 32; w++) begin
        data[w*32+:32] = 32'(id) * 32'd2654435761 + 32'(index) * 32'd40503 + 32'(w);
      end
      if (index == 0) begin
        header = '0;
        header.dst.node = cld_node_t'(dst_node);
        header.dst.port = cld_port_t'(dst_port);
        header.src.node = cld_node_t'(src_node);
        header.src.port = cld_port_t'(src_port);
        if (cls == 0) header.pkt_type = length == 1 ? PktReadReq : PktWriteReq;
        else header.pkt_type = length == 1 ? PktWriteRsp : PktReadRsp;
        header.express = kind == KindExpress;
        header.tag = TagWidth'(id);
        header.addr = 32'(id);
        data[HeaderWidth-1:0] = header;
      end
      return data;
    endfunction

    function cld_flit_t flit(int index);
      cld_flit_t value;
      value = '0;
      value.valid = 1'b1;
      value.vc = cld_vc_t'(vc());
      value.head = index == 0;
      value.tail = index == length - 1;
      value.payload = payload(index);
      return value;
    endfunction
  endclass

  // One router passed by a packet, as seen on the links
  class cld_hop_record;
    int node;
    int in_port;
    int out_port;
    int vc;
    longint arrive;
    longint depart;
    string contenders;
  endclass

  // A packet followed by the link monitor from injection to ejection
  class cld_packet_track;
    int id;
    int src_node;
    int dst_node;
    int dst_port;
    int cls;
    int start_kind;
    int kind;
    longint inject;
    longint eject;
    longint arrive;
    int node;
    int in_port;
    int in_vc;
    int hops;
    int routers;
    int fallback_router;
    bit flagged;
    cld_hop_record path[$];
  endclass

endpackage
