/* Caldera-NoC model topology and graphs */

#include <stdio.h>
#include <string.h>

#include "cld_model.h"

int cld_topo_mesh_x;
int cld_topo_mesh_y;

static int num_regions;
static cld_region_geom_t regions[CLD_MAX_REGIONS];

static int num_tiles;
static int tile_nodes[CLD_MAX_NODES];
static int node_tiles[CLD_MAX_NODES];

static int num_aps;
static int ap_nodes[CLD_MAX_APS];
static int ap_dirs[CLD_MAX_APS];
static int ap_regions[CLD_MAX_APS];
static int ap_local_index[CLD_MAX_APS];
static int region_ap_count[CLD_MAX_REGIONS];

static int distance[CLD_MAX_NODES][CLD_MAX_NODES];
static int path_count[CLD_MAX_NODES][CLD_MAX_NODES];

static int num_flows;
static int uniform_graph;
static cld_flow_t flows[CLD_MAX_FLOWS];

int cld_topo_dir_dx(int dir) { return dir == CLD_EAST ? 1 : dir == CLD_WEST ? -1 : 0; }

int cld_topo_dir_dy(int dir) { return dir == CLD_NORTH ? 1 : dir == CLD_SOUTH ? -1 : 0; }

static int in_mesh(int x, int y) {
  return x >= 0 && y >= 0 && x < cld_topo_mesh_x && y < cld_topo_mesh_y;
}

int cld_model_region_at(int x, int y) {
  int found = -1;
  for (int r = 0; r < num_regions; r++) {
    if (x >= regions[r].x0 && x < regions[r].x0 + regions[r].width && y >= regions[r].y0 &&
        y < regions[r].y0 + regions[r].height)
      found = r;
  }
  return found;
}

int cld_model_mesh_x(void) { return cld_topo_mesh_x; }

int cld_model_mesh_y(void) { return cld_topo_mesh_y; }

int cld_model_num_nodes(void) { return cld_topo_mesh_x * cld_topo_mesh_y; }

int cld_model_node_live(int node) {
  if (node < 0 || node >= cld_model_num_nodes()) return 0;
  return cld_model_region_at(node % cld_topo_mesh_x, node / cld_topo_mesh_x) < 0;
}

int cld_model_neighbour(int node, int dir) {
  int x = node % cld_topo_mesh_x + cld_topo_dir_dx(dir);
  int y = node / cld_topo_mesh_x + cld_topo_dir_dy(dir);
  return in_mesh(x, y) ? y * cld_topo_mesh_x + x : -1;
}

/* Neighbour that is a live router, or -1 */
static int live_neighbour(int node, int dir) {
  int other = cld_model_neighbour(node, dir);
  return cld_model_node_live(other) ? other : -1;
}

int cld_model_port_present(int node) {
  int mask = 0;
  if (!cld_model_node_live(node)) return 0;
  mask |= 1 << CLD_LOCAL;
  for (int d = 0; d < CLD_NUM_DIRS; d++)
    if (cld_model_neighbour(node, d) >= 0) mask |= 1 << d;
  return mask;
}

int cld_model_port_region(int node) {
  int mask = 0;
  if (!cld_model_node_live(node)) return 0;
  for (int d = 0; d < CLD_NUM_DIRS; d++) {
    int other = cld_model_neighbour(node, d);
    if (other >= 0 && !cld_model_node_live(other)) mask |= 1 << d;
  }
  return mask;
}

/* Walk the border of region r from its south-west corner, anticlockwise */
static void border_step(int r, int k, int *x, int *y, int *dir) {
  int w = regions[r].width;
  int h = regions[r].height;
  if (k < w) {
    *x = regions[r].x0 + k;
    *y = regions[r].y0 - 1;
    *dir = CLD_NORTH;
  } else if (k < w + h) {
    *x = regions[r].x0 + w;
    *y = regions[r].y0 + (k - w);
    *dir = CLD_WEST;
  } else if (k < 2 * w + h) {
    *x = regions[r].x0 + w - 1 - (k - w - h);
    *y = regions[r].y0 + h;
    *dir = CLD_SOUTH;
  } else {
    *x = regions[r].x0 - 1;
    *y = regions[r].y0 + h - 1 - (k - 2 * w - h);
    *dir = CLD_EAST;
  }
}

/* Fill tile, access-point and distance tables */
static void topo_refresh(void) {
  int nodes = cld_model_num_nodes();

  /* Number tiles */
  num_tiles = 0;
  for (int n = 0; n < nodes; n++) {
    node_tiles[n] = -1;
    if (cld_model_node_live(n)) {
      node_tiles[n] = num_tiles;
      tile_nodes[num_tiles++] = n;
    }
  }

  /* Enumerate access points */
  num_aps = 0;
  for (int r = 0; r < num_regions; r++) {
    int length = 2 * (regions[r].width + regions[r].height);
    region_ap_count[r] = 0;
    for (int k = 0; k < length; k++) {
      int x, y, dir;
      border_step(r, k, &x, &y, &dir);
      if (!in_mesh(x, y) || cld_model_region_at(x, y) >= 0) continue;
      ap_nodes[num_aps] = y * cld_topo_mesh_x + x;
      ap_dirs[num_aps] = dir;
      ap_regions[num_aps] = r;
      ap_local_index[num_aps] = region_ap_count[r]++;
      num_aps++;
    }
  }

  /* Breadth-first search from every live router */
  for (int s = 0; s < nodes; s++) {
    int queue[CLD_MAX_NODES];
    int head = 0;
    int tail = 0;
    for (int n = 0; n < nodes; n++) {
      distance[s][n] = CLD_UNREACHABLE;
      path_count[s][n] = 0;
    }
    if (!cld_model_node_live(s)) continue;
    distance[s][s] = 0;
    path_count[s][s] = 1;
    queue[tail++] = s;
    while (head < tail) {
      int n = queue[head++];
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        if (m < 0) continue;
        if (distance[s][m] == CLD_UNREACHABLE) {
          distance[s][m] = distance[s][n] + 1;
          queue[tail++] = m;
        }
        if (distance[s][m] == distance[s][n] + 1) path_count[s][m] += path_count[s][n];
      }
    }
  }

  cld_route_invalidate();
}

int cld_model_config(int mesh_x, int mesh_y) {
  if (mesh_x < 1 || mesh_y < 1 || mesh_x > CLD_MAX_DIM || mesh_y > CLD_MAX_DIM) return -1;
  cld_topo_mesh_x = mesh_x;
  cld_topo_mesh_y = mesh_y;
  num_regions = 0;
  num_flows = 0;
  topo_refresh();
  return 0;
}

int cld_model_add_region(int x0, int y0, int width, int height, int num_ports) {
  if (num_regions >= CLD_MAX_REGIONS || width < 1 || height < 1 || num_ports < 1) return -1;
  if (x0 < 0 || y0 < 0 || x0 + width > cld_topo_mesh_x || y0 + height > cld_topo_mesh_y) return -1;
  regions[num_regions].x0 = x0;
  regions[num_regions].y0 = y0;
  regions[num_regions].width = width;
  regions[num_regions].height = height;
  regions[num_regions].num_ports = num_ports;
  num_regions++;
  topo_refresh();
  return num_regions - 1;
}

int cld_model_num_tiles(void) { return num_tiles; }

int cld_model_tile_node(int tile) { return tile >= 0 && tile < num_tiles ? tile_nodes[tile] : -1; }

int cld_model_node_tile(int node) {
  return node >= 0 && node < cld_model_num_nodes() ? node_tiles[node] : -1;
}

int cld_model_num_aps(void) { return num_aps; }

int cld_model_region_aps(int region) {
  return region >= 0 && region < num_regions ? region_ap_count[region] : 0;
}

int cld_model_ap_node(int ap) { return ap >= 0 && ap < num_aps ? ap_nodes[ap] : -1; }

int cld_model_ap_dir(int ap) { return ap >= 0 && ap < num_aps ? ap_dirs[ap] : -1; }

int cld_model_ap_region(int ap) { return ap >= 0 && ap < num_aps ? ap_regions[ap] : -1; }

int cld_model_ap_axi_port(int ap) {
  int r;
  if (ap < 0 || ap >= num_aps) return -1;
  r = ap_regions[ap];
  return ap_local_index[ap] * regions[r].num_ports / region_ap_count[r];
}

int cld_model_ap_index(int node, int dir) {
  for (int ap = 0; ap < num_aps; ap++)
    if (ap_nodes[ap] == node && ap_dirs[ap] == dir) return ap;
  return -1;
}

int cld_model_num_endpoints(void) { return num_tiles + num_aps; }

int cld_model_endpoint_node(int endpoint) {
  if (endpoint < 0) return -1;
  if (endpoint < num_tiles) return tile_nodes[endpoint];
  return cld_model_ap_node(endpoint - num_tiles);
}

int cld_model_endpoint_port(int endpoint) {
  if (endpoint < 0) return -1;
  if (endpoint < num_tiles) return CLD_LOCAL;
  return cld_model_ap_dir(endpoint - num_tiles);
}

int cld_model_endpoint_index(int node, int port) {
  int ap;
  if (port == CLD_LOCAL) return cld_model_node_tile(node);
  ap = cld_model_ap_index(node, port);
  return ap < 0 ? -1 : num_tiles + ap;
}

int cld_model_shortest(int src_node, int dst_node) {
  int nodes = cld_model_num_nodes();
  if (src_node < 0 || dst_node < 0 || src_node >= nodes || dst_node >= nodes) return -1;
  return distance[src_node][dst_node];
}

int cld_model_shortest_paths(int src_node, int dst_node) {
  int nodes = cld_model_num_nodes();
  if (src_node < 0 || dst_node < 0 || src_node >= nodes || dst_node >= nodes) return 0;
  return path_count[src_node][dst_node];
}

void cld_model_graph_clear(void) {
  num_flows = 0;
  uniform_graph = 0;
  cld_route_invalidate();
}

int cld_model_graph_add(int src_node, int src_port, int dst_node, int dst_port, int cls) {
  if (num_flows >= CLD_MAX_FLOWS) return -1;
  if (cld_model_endpoint_index(src_node, src_port) < 0) return -1;
  if (cld_model_endpoint_index(dst_node, dst_port) < 0) return -1;
  if (cls != CLD_CLASS_REQ && cls != CLD_CLASS_RSP) return -1;
  flows[num_flows].src_node = src_node;
  flows[num_flows].src_port = src_port;
  flows[num_flows].dst_node = dst_node;
  flows[num_flows].dst_port = dst_port;
  flows[num_flows].cls = cls;
  num_flows++;
  uniform_graph = 0;
  cld_route_invalidate();
  return num_flows - 1;
}

/*
 * Requests run from every tile to every endpoint. Responses run from every
 * endpoint to every tile, which covers access points answering tiles and the
 * tile-to-tile response traffic of the stream build and the network tests.
 */
int cld_model_graph_all_to_all(void) {
  int endpoints = cld_model_num_endpoints();
  cld_model_graph_clear();
  for (int s = 0; s < endpoints; s++) {
    for (int d = 0; d < endpoints; d++) {
      int sn = cld_model_endpoint_node(s);
      int sp = cld_model_endpoint_port(s);
      int dn = cld_model_endpoint_node(d);
      int dp = cld_model_endpoint_port(d);
      if (s == d) continue;
      if (s < num_tiles && cld_model_graph_add(sn, sp, dn, dp, CLD_CLASS_REQ) < 0) return -1;
      if (d < num_tiles && cld_model_graph_add(sn, sp, dn, dp, CLD_CLASS_RSP) < 0) return -1;
    }
  }
  uniform_graph = 1;
  return num_flows;
}

int cld_model_graph_uniform(void) { return uniform_graph; }

static int parse_port(const char *text) {
  if (!strcmp(text, "N")) return CLD_NORTH;
  if (!strcmp(text, "E")) return CLD_EAST;
  if (!strcmp(text, "S")) return CLD_SOUTH;
  if (!strcmp(text, "W")) return CLD_WEST;
  if (!strcmp(text, "L")) return CLD_LOCAL;
  return -1;
}

static int parse_endpoint(const char *text, int *node, int *port) {
  int x, y;
  char name[4];
  if (sscanf(text, "%d,%d,%3s", &x, &y, name) != 3) return -1;
  if (!in_mesh(x, y)) return -1;
  *node = y * cld_topo_mesh_x + x;
  *port = parse_port(name);
  return cld_model_endpoint_index(*node, *port) < 0 ? -1 : 0;
}

/* Read flows, one "req|rsp x,y,port x,y,port" per line */
int cld_model_graph_load(const char *path) {
  char line[256];
  int number = 0;
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "cld_model: cannot open graph %s\n", path);
    return -1;
  }
  cld_model_graph_clear();
  while (fgets(line, sizeof line, file)) {
    char cls_text[8], src_text[32], dst_text[32];
    char *comment = strchr(line, '#');
    int fields, cls, src_node, src_port, dst_node, dst_port;
    number++;
    if (comment) *comment = '\0';
    fields = sscanf(line, "%7s %31s %31s", cls_text, src_text, dst_text);
    if (fields <= 0) continue;
    cls = !strcmp(cls_text, "req") ? CLD_CLASS_REQ : !strcmp(cls_text, "rsp") ? CLD_CLASS_RSP : -1;
    if (fields != 3 || cls < 0 || parse_endpoint(src_text, &src_node, &src_port) < 0 ||
        parse_endpoint(dst_text, &dst_node, &dst_port) < 0 ||
        cld_model_graph_add(src_node, src_port, dst_node, dst_port, cls) < 0) {
      fprintf(stderr, "cld_model: %s line %d is not a valid flow\n", path, number);
      fclose(file);
      return -1;
    }
  }
  fclose(file);
  return num_flows;
}

int cld_model_graph_size(void) { return num_flows; }

const cld_flow_t *cld_model_graph_flow(int index) {
  return index >= 0 && index < num_flows ? &flows[index] : 0;
}

int cld_model_flow_source(int index) {
  const cld_flow_t *flow = cld_model_graph_flow(index);
  return flow ? cld_model_endpoint_index(flow->src_node, flow->src_port) : -1;
}

int cld_model_flow_destination(int index) {
  const cld_flow_t *flow = cld_model_graph_flow(index);
  return flow ? cld_model_endpoint_index(flow->dst_node, flow->dst_port) : -1;
}

int cld_model_flow_class(int index) {
  const cld_flow_t *flow = cld_model_graph_flow(index);
  return flow ? flow->cls : -1;
}
