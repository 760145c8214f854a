/* Caldera-NoC reference model */

#ifndef CLD_MODEL_H
#define CLD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define CLD_MAX_DIM 8
#define CLD_MAX_NODES (CLD_MAX_DIM * CLD_MAX_DIM)
#define CLD_MAX_REGIONS 4
#define CLD_MAX_APS 64
#define CLD_MAX_ENDPOINTS (CLD_MAX_NODES + CLD_MAX_APS)
#define CLD_MAX_FLOWS (CLD_MAX_ENDPOINTS * CLD_MAX_ENDPOINTS * 2)
#define CLD_NUM_DIRS 4
#define CLD_NUM_CHANNELS (CLD_MAX_NODES * CLD_NUM_DIRS)
#define CLD_UNREACHABLE 1000

/* Router ports, as in cld_pkg */
enum { CLD_NORTH = 0, CLD_EAST = 1, CLD_SOUTH = 2, CLD_WEST = 3, CLD_LOCAL = 4 };

/* Adaptive port selection rules of the load prediction */
enum { CLD_SELECT_LOWEST = 0, CLD_SELECT_EVEN = 1, CLD_NUM_SELECT_RULES = 2 };

/* Message classes */
enum { CLD_CLASS_REQ = 0, CLD_CLASS_RSP = 1, CLD_NUM_CLASSES = 2 };

/* Table entry fields (cld_table_entry_t) */
#define CLD_ENTRY_REQ_VALID 0x001u
#define CLD_ENTRY_REQ_PORT_SHIFT 1
#define CLD_ENTRY_RSP_VALID 0x010u
#define CLD_ENTRY_RSP_PORT_SHIFT 5
#define CLD_ENTRY_MASK_SHIFT 8
#define CLD_ENTRY_WIDTH 12

typedef struct {
  int x0;
  int y0;
  int width;
  int height;
  int num_ports;
} cld_region_geom_t;

typedef struct {
  int src_node;
  int src_port;
  int dst_node;
  int dst_port;
  int cls;
} cld_flow_t;

/* Topology */
int cld_model_config(int mesh_x, int mesh_y);
int cld_model_add_region(int x0, int y0, int width, int height, int num_ports);
int cld_model_mesh_x(void);
int cld_model_mesh_y(void);
int cld_model_num_nodes(void);
int cld_model_node_live(int node);
int cld_model_neighbour(int node, int dir);
int cld_model_port_present(int node);
int cld_model_port_region(int node);
int cld_model_region_at(int x, int y);
int cld_model_num_tiles(void);
int cld_model_tile_node(int tile);
int cld_model_node_tile(int node);
int cld_model_num_aps(void);
int cld_model_region_aps(int region);
int cld_model_ap_node(int ap);
int cld_model_ap_dir(int ap);
int cld_model_ap_region(int ap);
int cld_model_ap_axi_port(int ap);
int cld_model_ap_index(int node, int dir);

/* Endpoints: tiles first in node order, then access points in global order */
int cld_model_num_endpoints(void);
int cld_model_endpoint_node(int endpoint);
int cld_model_endpoint_port(int endpoint);
int cld_model_endpoint_index(int node, int port);

/* Shortest path length between live routers, around the regions */
int cld_model_shortest(int src_node, int dst_node);
int cld_model_shortest_paths(int src_node, int dst_node);

/* Communication graph */
void cld_model_graph_clear(void);
int cld_model_graph_add(int src_node, int src_port, int dst_node, int dst_port, int cls);
int cld_model_graph_all_to_all(void);
int cld_model_graph_load(const char *path);
int cld_model_graph_size(void);
int cld_model_graph_uniform(void);
const cld_flow_t *cld_model_graph_flow(int index);
int cld_model_flow_source(int index);
int cld_model_flow_destination(int index);
int cld_model_flow_class(int index);

/* Table builder and checks */
void cld_model_split_classes(int split);
int cld_model_build(int adaptive);
int cld_model_check(void);
int cld_model_table_entry(int router, int dest);
int cld_model_entry_valid(int router, int dest, int cls);
int cld_model_escape_port(int router, int dest, int cls);
int cld_model_adaptive_mask(int router, int dest);
int cld_model_escape_root(void);
int cld_model_split_entries(void);
int cld_model_mask_ports_dropped(void);

/* Routes on the escape channels of one class */
int cld_model_route_length(int src_node, int dst_node, int cls);
int cld_model_route_node(int src_node, int dst_node, int hop, int cls);
int cld_model_hops(int src_node, int src_port, int dst_node, int dst_port, int cls);

/* Figures of merit */
double cld_model_adaptiveness(void);
double cld_model_link_load(int node, int dir);
double cld_model_class_link_load(int cls, int node, int dir);
double cld_model_class_max_link_load(int cls);
double cld_model_shared_max_link_load(void);
double cld_model_max_link_load(void);
double cld_model_escape_saturation(void);
double cld_model_predicted_load(int rule, int node, int dir);
double cld_model_predicted_escape_load(int rule, int node, int dir);
double cld_model_predicted_peak(int rule);
double cld_model_predicted_bound(int rule);
int cld_model_balance_removed(void);
void cld_model_report(void);

/* Internal to the model */
extern int cld_topo_mesh_x;
extern int cld_topo_mesh_y;
int cld_topo_dir_dx(int dir);
int cld_topo_dir_dy(int dir);
void cld_route_invalidate(void);

#ifdef __cplusplus
}
#endif

#endif
