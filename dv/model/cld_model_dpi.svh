// Caldera-NoC reference model imports

// Topology
import "DPI-C" function int cld_model_config(
  input int mesh_x,
  input int mesh_y
);
import "DPI-C" function int cld_model_add_region(
  input int x0,
  input int y0,
  input int width,
  input int height,
  input int num_ports
);
import "DPI-C" function int cld_model_num_nodes();
import "DPI-C" function int cld_model_node_live(input int node);
import "DPI-C" function int cld_model_neighbour(
  input int node,
  input int dir
);
import "DPI-C" function int cld_model_port_present(input int node);
import "DPI-C" function int cld_model_port_region(input int node);
import "DPI-C" function int cld_model_num_tiles();
import "DPI-C" function int cld_model_tile_node(input int tile);
import "DPI-C" function int cld_model_node_tile(input int node);
import "DPI-C" function int cld_model_num_aps();
import "DPI-C" function int cld_model_region_aps(input int region);
import "DPI-C" function int cld_model_ap_node(input int ap);
import "DPI-C" function int cld_model_ap_dir(input int ap);
import "DPI-C" function int cld_model_ap_region(input int ap);
import "DPI-C" function int cld_model_ap_axi_port(input int ap);
import "DPI-C" function int cld_model_ap_index(
  input int node,
  input int dir
);
import "DPI-C" function int cld_model_num_endpoints();
import "DPI-C" function int cld_model_endpoint_node(input int endpoint);
import "DPI-C" function int cld_model_endpoint_port(input int endpoint);
import "DPI-C" function int cld_model_endpoint_index(
  input int node,
  input int port
);
import "DPI-C" function int cld_model_shortest(
  input int src_node,
  input int dst_node
);

// Communication graph
import "DPI-C" function void cld_model_graph_clear();
import "DPI-C" function int cld_model_graph_add(
  input int src_node,
  input int src_port,
  input int dst_node,
  input int dst_port,
  input int cls
);
import "DPI-C" function int cld_model_graph_all_to_all();
import "DPI-C" function int cld_model_graph_load(input string path);
import "DPI-C" function int cld_model_graph_size();
import "DPI-C" function int cld_model_flow_source(input int index);
import "DPI-C" function int cld_model_flow_destination(input int index);
import "DPI-C" function int cld_model_flow_class(input int index);

// Tables
import "DPI-C" function void cld_model_split_classes(input int split);
import "DPI-C" function int cld_model_build(input int adaptive);
import "DPI-C" function int cld_model_check();
import "DPI-C" function int cld_model_table_entry(
  input int router,
  input int dest
);
import "DPI-C" function int cld_model_entry_valid(
  input int router,
  input int dest,
  input int cls
);
import "DPI-C" function int cld_model_escape_port(
  input int router,
  input int dest,
  input int cls
);
import "DPI-C" function int cld_model_adaptive_mask(
  input int router,
  input int dest
);

// Routes and figures of merit
import "DPI-C" function int cld_model_route_length(
  input int src_node,
  input int dst_node,
  input int cls
);
import "DPI-C" function int cld_model_route_node(
  input int src_node,
  input int dst_node,
  input int hop,
  input int cls
);
import "DPI-C" function int cld_model_hops(
  input int src_node,
  input int src_port,
  input int dst_node,
  input int dst_port,
  input int cls
);
import "DPI-C" function real cld_model_adaptiveness();
import "DPI-C" function real cld_model_link_load(
  input int node,
  input int dir
);
import "DPI-C" function real cld_model_class_link_load(
  input int cls,
  input int node,
  input int dir
);
import "DPI-C" function real cld_model_class_max_link_load(input int cls);
import "DPI-C" function real cld_model_shared_max_link_load();
import "DPI-C" function real cld_model_max_link_load();
import "DPI-C" function real cld_model_escape_saturation();
import "DPI-C" function void cld_model_report();

// Load the topology of a build configuration into the model
function automatic int cld_model_from_cfg(input cld_pkg::cld_cfg_t cfg);
  int status;
  status = cld_model_config(cfg.mesh_x, cfg.mesh_y);
  for (int r = 0; r < int'(cfg.num_regions); r++) begin
    if (cld_model_add_region(
            cfg.regions[r].x0,
            cfg.regions[r].y0,
            cfg.regions[r].width,
            cfg.regions[r].height,
            cfg.regions[r].num_ports
        ) != r) begin
      status = -1;
    end
  end
  return status;
endfunction
