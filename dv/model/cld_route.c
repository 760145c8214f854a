/* Caldera-NoC model routing tables */

#include <stdio.h>
#include <string.h>

#include "cld_model.h"

#define BALANCE_PASSES 4

static int built;
static int adaptive_tables;
static int root;
static int extra_turns;
static int refined_moves;
static int split_classes = 1;
static int split_moves;
static int split_kept;
static int label[CLD_MAX_NODES];
static int escape[CLD_MAX_NODES][CLD_MAX_NODES];
static int route_len[CLD_MAX_NODES][CLD_MAX_NODES];
static int class_escape[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_MAX_NODES];
static int class_len[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_MAX_NODES];
static int mask[CLD_MAX_NODES][CLD_MAX_NODES];
static unsigned char valid[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_MAX_NODES];
static int dropped;
static double pair_load[CLD_MAX_NODES][CLD_NUM_DIRS];
static double class_pair_load[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_NUM_DIRS];
static double demand[CLD_MAX_NODES][CLD_MAX_NODES];
static double class_demand[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_MAX_NODES];
static double class_fraction[CLD_NUM_CLASSES][CLD_MAX_NODES];
static double shared_peak;
static int shared_escape[CLD_MAX_NODES][CLD_MAX_NODES];
static int shared_len[CLD_MAX_NODES][CLD_MAX_NODES];
static int response_root;
static int balance_removed;
static double adaptiveness_before;
static double peak_before[CLD_NUM_SELECT_RULES];
static double predicted[CLD_NUM_SELECT_RULES][CLD_MAX_NODES][CLD_NUM_DIRS];
static double predicted_escape[CLD_NUM_SELECT_RULES][CLD_MAX_NODES][CLD_NUM_DIRS];
static double predicted_class[CLD_NUM_SELECT_RULES][CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_NUM_DIRS];

static double adaptiveness(void);

void cld_route_invalidate(void) { built = 0; }

void cld_model_split_classes(int split) {
  split_classes = split != 0;
  built = 0;
}

static int nodes(void) { return cld_model_num_nodes(); }

static int live_neighbour(int node, int dir) {
  int other = cld_model_neighbour(node, dir);
  return cld_model_node_live(other) ? other : -1;
}

static int channel(int node, int dir) { return node * CLD_NUM_DIRS + dir; }

/* Label every live router by its distance from the root */
static void compute_labels(int start) {
  int queue[CLD_MAX_NODES];
  int head = 0;
  int tail = 0;
  for (int n = 0; n < nodes(); n++) label[n] = CLD_UNREACHABLE;
  label[start] = 0;
  queue[tail++] = start;
  while (head < tail) {
    int n = queue[head++];
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      int m = live_neighbour(n, d);
      if (m >= 0 && label[m] == CLD_UNREACHABLE) {
        label[m] = label[n] + 1;
        queue[tail++] = m;
      }
    }
  }
}

/* Sort live routers by label, ascending */
static int sort_by_label(int *order) {
  int count = 0;
  for (int level = 0; level < 2 * CLD_MAX_NODES; level++)
    for (int n = 0; n < nodes(); n++)
      if (cld_model_node_live(n) && label[n] == level) order[count++] = n;
  return count;
}

/*
 * Build the escape tree towards one destination. A hop is "down" when it
 * moves away from the root. Routes take up hops, then down hops, and a router
 * with a down-only route always takes it, so a packet that arrived on a down
 * hop never turns up again. This keeps the dependency graph acyclic.
 */
static void build_tree(int dest, double load[][CLD_NUM_DIRS]) {
  int order[CLD_MAX_NODES];
  int down[CLD_MAX_NODES];
  int flow[CLD_MAX_NODES];
  int count = sort_by_label(order);

  /* Find down-only distances, deepest label first */
  for (int n = 0; n < nodes(); n++) down[n] = CLD_UNREACHABLE;
  down[dest] = 0;
  for (int i = count - 1; i >= 0; i--) {
    int n = order[i];
    if (n == dest) continue;
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      int m = live_neighbour(n, d);
      if (m >= 0 && label[m] > label[n] && down[m] + 1 < down[n]) down[n] = down[m] + 1;
    }
  }

  /* Find route lengths, nearest the root first */
  for (int n = 0; n < nodes(); n++) route_len[n][dest] = CLD_UNREACHABLE;
  for (int i = 0; i < count; i++) {
    int n = order[i];
    if (down[n] < CLD_UNREACHABLE) {
      route_len[n][dest] = down[n];
      continue;
    }
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      int m = live_neighbour(n, d);
      if (m >= 0 && label[m] < label[n] && route_len[m][dest] + 1 < route_len[n][dest])
        route_len[n][dest] = route_len[m][dest] + 1;
    }
  }

  /* Pick next hops, longest routes first, on the least loaded link */
  for (int n = 0; n < nodes(); n++) {
    flow[n] = cld_model_node_live(n) ? 1 : 0;
    escape[n][dest] = -1;
  }
  escape[dest][dest] = CLD_LOCAL;
  for (int length = 2 * CLD_MAX_NODES; length > 0; length--) {
    for (int i = 0; i < count; i++) {
      int n = order[i];
      int best = -1;
      if (route_len[n][dest] != length) continue;
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        int is_down;
        if (m < 0) continue;
        is_down = label[m] > label[n];
        if (down[n] < CLD_UNREACHABLE ? !(is_down && down[m] == down[n] - 1)
                                      : !(!is_down && route_len[m][dest] == length - 1))
          continue;
        if (best < 0 || load[n][d] < load[n][best]) best = d;
      }
      escape[n][dest] = best;
      if (best >= 0) {
        load[n][best] += flow[n];
        flow[live_neighbour(n, best)] += flow[n];
      }
    }
  }
}

/* Remove one destination's tree from the link loads */
static void remove_tree(int dest, double load[][CLD_NUM_DIRS]) {
  for (int n = 0; n < nodes(); n++) {
    int hop = n;
    if (!cld_model_node_live(n) || n == dest) continue;
    for (int step = 0; step < nodes() && hop != dest && escape[hop][dest] >= 0; step++) {
      load[hop][escape[hop][dest]] -= 1;
      hop = live_neighbour(hop, escape[hop][dest]);
    }
  }
}

/*
 * Build and balance every tree for one root on top of a base load, if any,
 * and return the largest link load of the sum
 */
static double build_escape(int start, long *hops, double base[][CLD_NUM_DIRS]) {
  static double load[CLD_MAX_NODES][CLD_NUM_DIRS];
  double worst = 0;
  compute_labels(start);
  if (base)
    memcpy(load, base, sizeof load);
  else
    memset(load, 0, sizeof load);
  for (int pass = 0; pass < BALANCE_PASSES; pass++) {
    for (int d = 0; d < nodes(); d++) {
      if (!cld_model_node_live(d)) continue;
      if (pass > 0) remove_tree(d, load);
      build_tree(d, load);
    }
  }
  *hops = 0;
  for (int n = 0; n < nodes(); n++) {
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      pair_load[n][d] = load[n][d];
      if (load[n][d] > worst) worst = load[n][d];
    }
    for (int d = 0; d < nodes(); d++)
      if (cld_model_node_live(n) && cld_model_node_live(d)) *hops += route_len[n][d];
  }
  return worst;
}

/* Depth-first search over the dependency lists built so far */
static int successors[CLD_NUM_CHANNELS][3];
static int successor_count[CLD_NUM_CHANNELS];

static int reaches(int from, int target) {
  static unsigned char seen[CLD_NUM_CHANNELS];
  int stack[CLD_NUM_CHANNELS];
  int depth = 0;
  memset(seen, 0, sizeof seen);
  stack[depth++] = from;
  seen[from] = 1;
  while (depth > 0) {
    int c = stack[--depth];
    if (c == target) return 1;
    for (int i = 0; i < successor_count[c]; i++) {
      int t = successors[c][i];
      if (!seen[t]) {
        seen[t] = 1;
        stack[depth++] = t;
      }
    }
  }
  return 0;
}

/* Add a dependency unless it closes a cycle */
static int try_dependency(int from, int to) {
  for (int i = 0; i < successor_count[from]; i++)
    if (successors[from][i] == to) return 1;
  if (successor_count[from] >= 3 || reaches(to, from)) return 0;
  successors[from][successor_count[from]++] = to;
  return 1;
}

/*
 * Grow every destination tree one hop length at a time, across all
 * destinations together, so short routes claim turns first. A router joins
 * through the neighbour whose new turn keeps the dependency graph acyclic and
 * whose link was least loaded in the previous pass. A router that finds no
 * such turn retries next round on a longer route.
 */
static int build_greedy(double previous[][CLD_NUM_DIRS], long *hops) {
  static double first_hop[CLD_MAX_NODES][CLD_NUM_DIRS];
  int remaining = 0;
  int stalled = 0;
  memset(successor_count, 0, sizeof successor_count);
  memset(first_hop, 0, sizeof first_hop);

  /* Seed the turns up*-then-down* allows under the current labels */
  for (int n = 0; n < nodes(); n++) {
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      int m = live_neighbour(n, d);
      if (m < 0) continue;
      for (int e = 0; e < CLD_NUM_DIRS; e++) {
        int k = live_neighbour(m, e);
        if (k < 0 || k == n || (label[m] > label[n] && label[k] < label[m])) continue;
        successors[channel(n, d)][successor_count[channel(n, d)]++] = channel(m, e);
      }
    }
  }
  for (int n = 0; n < nodes(); n++) {
    for (int d = 0; d < nodes(); d++) {
      escape[n][d] = -1;
      route_len[n][d] = CLD_UNREACHABLE;
      if (!cld_model_node_live(n) || !cld_model_node_live(d)) continue;
      if (n == d) {
        escape[n][d] = CLD_LOCAL;
        route_len[n][d] = 0;
      } else {
        remaining++;
      }
    }
  }
  for (int dest = 0; dest < nodes(); dest++) {
    int left = 0;
    if (!cld_model_node_live(dest)) continue;
    for (int n = 0; n < nodes(); n++) left += cld_model_node_live(n) && n != dest;
    stalled = 0;
    for (int round = 1; left > 0; round++) {
      int progress = 0;
      for (int n = 0; n < nodes(); n++) {
        int best = -1;
        if (escape[n][dest] >= 0 || !cld_model_node_live(n)) continue;

        /* Try candidates cheapest first */
        int candidate[CLD_NUM_DIRS];
        double cost[CLD_NUM_DIRS];
        int count = 0;
        for (int d = 0; d < CLD_NUM_DIRS; d++) {
          int m = live_neighbour(n, d);
          int slot;
          double value;
          if (m < 0 || route_len[m][dest] >= round) continue;
          value = 1000.0 * route_len[m][dest] + previous[n][d] + 0.001 * first_hop[n][d];
          for (slot = count; slot > 0 && cost[slot - 1] > value; slot--) {
            candidate[slot] = candidate[slot - 1];
            cost[slot] = cost[slot - 1];
          }
          candidate[slot] = d;
          cost[slot] = value;
          count++;
        }
        for (int i = 0; i < count && best < 0; i++) {
          int m = live_neighbour(n, candidate[i]);
          if (m == dest || try_dependency(channel(n, candidate[i]), channel(m, escape[m][dest])))
            best = candidate[i];
        }
        if (best < 0) continue;
        escape[n][dest] = best;
        route_len[n][dest] = route_len[live_neighbour(n, best)][dest] + 1;
        first_hop[n][best] += 1;
        remaining--;
        left--;
        progress++;
      }
      stalled = progress ? 0 : stalled + 1;
      if (stalled > CLD_MAX_NODES) break;
    }
  }
  if (remaining > 0) return 0;
  *hops = 0;
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < nodes(); d++)
      if (cld_model_node_live(n) && cld_model_node_live(d)) *hops += route_len[n][d];
  return 1;
}

/* Count one unit per router pair on every link of the working escape routes */
static double measure_load(void) {
  double worst = 0;
  memset(pair_load, 0, sizeof pair_load);
  for (int s = 0; s < nodes(); s++) {
    for (int dest = 0; dest < nodes(); dest++) {
      int hop = s;
      if (!cld_model_node_live(s) || !cld_model_node_live(dest)) continue;
      for (int step = 0; step < nodes() && hop != dest && escape[hop][dest] >= 0; step++) {
        pair_load[hop][escape[hop][dest]] += 1.0;
        hop = live_neighbour(hop, escape[hop][dest]);
      }
    }
  }
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++)
      if (pair_load[n][d] > worst) worst = pair_load[n][d];
  return worst;
}

/* Weight of the traffic from s to dest in one class */
static double class_weight(int use_demand, int cls, int s, int dest) {
  return use_demand ? class_demand[cls][s][dest] : 0.5;
}

/*
 * Count the traffic of each class on every link of its escape routes, and
 * their sum. Each class carries half a unit per router pair, or its demand
 * in the communication graph.
 */
static double measure_classes(int use_demand) {
  double worst = 0;
  memset(class_pair_load, 0, sizeof class_pair_load);
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    for (int s = 0; s < nodes(); s++) {
      for (int dest = 0; dest < nodes(); dest++) {
        int hop = s;
        double weight = class_weight(use_demand, c, s, dest);
        if (!cld_model_node_live(s) || !cld_model_node_live(dest) || weight == 0) continue;
        for (int step = 0; step < nodes() && hop != dest && class_escape[c][hop][dest] >= 0;
             step++) {
          class_pair_load[c][hop][class_escape[c][hop][dest]] += weight;
          hop = live_neighbour(hop, class_escape[c][hop][dest]);
        }
      }
    }
  }
  for (int n = 0; n < nodes(); n++) {
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      pair_load[n][d] = class_pair_load[CLD_CLASS_REQ][n][d] + class_pair_load[CLD_CLASS_RSP][n][d];
      if (pair_load[n][d] > worst) worst = pair_load[n][d];
    }
  }
  return worst;
}

/*
 * Grow the routes again with extra turns and keep the lightest pass, counting
 * a base load, if any, under the routes. Returns 1 if that pass beats the
 * given load, leaving its routes in place.
 */
static int rebalance(double limit, double base[][CLD_NUM_DIRS]) {
  static double previous[CLD_MAX_NODES][CLD_NUM_DIRS];
  static int kept_escape[CLD_MAX_NODES][CLD_MAX_NODES];
  static int kept_len[CLD_MAX_NODES][CLD_MAX_NODES];
  double kept_load = -1;
  long hops;

  memset(previous, 0, sizeof previous);
  compute_labels(root);
  for (int pass = 0; pass < BALANCE_PASSES; pass++) {
    double worst = 0;
    if (!build_greedy(previous, &hops)) break;
    measure_load();
    for (int n = 0; n < nodes(); n++) {
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        if (base) pair_load[n][d] += base[n][d];
        if (pair_load[n][d] > worst) worst = pair_load[n][d];
      }
    }
    if (kept_load < 0 || worst < kept_load) {
      kept_load = worst;
      memcpy(kept_escape, escape, sizeof escape);
      memcpy(kept_len, route_len, sizeof route_len);
    }
    for (int n = 0; n < nodes(); n++)
      for (int d = 0; d < CLD_NUM_DIRS; d++)
        previous[n][d] = 0.5 * previous[n][d] + pair_load[n][d];
  }
  if (kept_load < 0 || kept_load >= limit) return 0;
  memcpy(escape, kept_escape, sizeof escape);
  memcpy(route_len, kept_len, sizeof route_len);
  return 1;
}

/*
 * Refine the escape routes one next hop at a time. Each step takes the
 * busiest link of the summed load and moves one router's route towards one
 * destination off it, where the new route is no longer than the old one or
 * at most REFINE_SLACK hops longer than the shortest, every link on it stays
 * below the old peak, and the dependency graph of every class it changes
 * stays acyclic. With shared routes a move changes both classes together.
 * With split routes it changes one class, and the routes of the two classes
 * can part.
 */
#define REFINE_SLACK 2
#define REFINE_STEPS 4000

static int dependency_count[CLD_NUM_CLASSES][CLD_NUM_CHANNELS][CLD_NUM_CHANNELS];

/* Walk the escape route of every pair of one class and count its dependencies */
static void count_dependencies(int cls) {
  memset(dependency_count[cls], 0, sizeof dependency_count[cls]);
  for (int n = 0; n < nodes(); n++) {
    for (int dest = 0; dest < nodes(); dest++) {
      int m;
      if (n == dest || !cld_model_node_live(n) || !cld_model_node_live(dest)) continue;
      m = live_neighbour(n, class_escape[cls][n][dest]);
      if (m == dest) continue;
      dependency_count[cls][channel(n, class_escape[cls][n][dest])]
                      [channel(m, class_escape[cls][m][dest])]++;
    }
  }
}

static int channel_reaches(int cls, int from, int target) {
  static unsigned char seen[CLD_NUM_CHANNELS];
  int stack[CLD_NUM_CHANNELS];
  int depth = 0;
  int channels = nodes() * CLD_NUM_DIRS;
  memset(seen, 0, sizeof seen);
  stack[depth++] = from;
  seen[from] = 1;
  while (depth > 0) {
    int c = stack[--depth];
    if (c == target) return 1;
    for (int t = 0; t < channels; t++) {
      if (dependency_count[cls][c][t] && !seen[t]) {
        seen[t] = 1;
        stack[depth++] = t;
      }
    }
  }
  return 0;
}

/* Change or restore the dependencies of router n towards dest in one class */
static void move_dependencies(int cls, int n, int dest, int port, int sign) {
  int (*route)[CLD_MAX_NODES] = class_escape[cls];
  int m = live_neighbour(n, port);
  for (int d = 0; d < CLD_NUM_DIRS; d++) {
    int p = live_neighbour(n, d);
    if (p < 0 || p == dest || route[p][dest] != (d + 2) % CLD_NUM_DIRS) continue;
    dependency_count[cls][channel(p, route[p][dest])][channel(n, port)] += sign;
  }
  if (m != dest) dependency_count[cls][channel(n, port)][channel(m, route[m][dest])] += sign;
}

/* Tell whether moving router n towards dest onto port keeps one class acyclic */
static int move_acyclic(int cls, int n, int dest, int port) {
  int (*route)[CLD_MAX_NODES] = class_escape[cls];
  int old = route[n][dest];
  int m = live_neighbour(n, port);
  int acyclic = 1;
  move_dependencies(cls, n, dest, old, -1);
  route[n][dest] = port;
  move_dependencies(cls, n, dest, port, 1);
  for (int d = 0; d < CLD_NUM_DIRS && acyclic; d++) {
    int p = live_neighbour(n, d);
    if (p < 0 || p == dest || route[p][dest] != (d + 2) % CLD_NUM_DIRS) continue;
    if (channel_reaches(cls, channel(n, port), channel(p, route[p][dest]))) acyclic = 0;
  }
  if (acyclic && m != dest && channel_reaches(cls, channel(m, route[m][dest]), channel(n, port)))
    acyclic = 0;
  move_dependencies(cls, n, dest, port, -1);
  route[n][dest] = old;
  move_dependencies(cls, n, dest, old, 1);
  return acyclic;
}

/* Refresh the route lengths of one class towards one destination */
static void refresh_lengths(int cls, int dest) {
  for (int n = 0; n < nodes(); n++) {
    int hop = n, length = 0;
    if (!cld_model_node_live(n)) continue;
    for (; length < nodes() && hop != dest; length++)
      hop = live_neighbour(hop, class_escape[cls][hop][dest]);
    class_len[cls][n][dest] = length;
  }
}

static int refine_routes(int use_demand, int split) {
  int groups = split ? CLD_NUM_CLASSES : 1;
  int moves = 0;
  double class_cap = 0;
  for (int c = 0; c < CLD_NUM_CLASSES; c++) count_dependencies(c);

  /* Hold each class under the busiest link of either class at the start */
  measure_classes(use_demand);
  for (int c = 0; c < CLD_NUM_CLASSES; c++)
    for (int n = 0; n < nodes(); n++)
      for (int d = 0; d < CLD_NUM_DIRS; d++)
        if (class_pair_load[c][n][d] > class_cap) class_cap = class_pair_load[c][n][d];
  for (int step = 0; step < REFINE_STEPS; step++) {
    double peak = measure_classes(use_demand);
    int peak_node = -1, peak_dir = -1;
    int best_group = -1, best_n = -1, best_dest = -1, best_port = -1;
    double best_value = 0;
    for (int n = 0; n < nodes(); n++)
      for (int d = 0; d < CLD_NUM_DIRS; d++)
        if (pair_load[n][d] == peak && peak_node < 0) {
          peak_node = n;
          peak_dir = d;
        }
    if (peak_node < 0 || peak == 0) break;

    /* Try every router whose route crosses the peak link, in each group of classes */
    for (int group = 0; group < groups; group++) {
      int first = split ? group : 0;
      int last = split ? group : CLD_NUM_CLASSES - 1;
      int (*route)[CLD_MAX_NODES] = class_escape[first];
      for (int dest = 0; dest < nodes(); dest++) {
        double through[CLD_MAX_NODES];
        if (!cld_model_node_live(dest)) continue;
        memset(through, 0, sizeof through);
        for (int s = 0; s < nodes(); s++) {
          int hop = s;
          double weight = 0;
          if (!cld_model_node_live(s)) continue;
          for (int c = first; c <= last; c++) weight += class_weight(use_demand, c, s, dest);
          for (int k = 0; k < nodes() && hop != dest; k++) {
            through[hop] += weight;
            hop = live_neighbour(hop, route[hop][dest]);
          }
        }
        if (through[peak_node] == 0 || route[peak_node][dest] != peak_dir) continue;
        for (int n = 0; n < nodes(); n++) {
          int on_peak = 0, hop = n;
          if (n == dest || through[n] == 0) continue;
          for (int k = 0; k < nodes() && hop != dest; k++) {
            if (hop == peak_node) on_peak = 1;
            hop = live_neighbour(hop, route[hop][dest]);
          }
          if (!on_peak) continue;
          for (int port = 0; port < CLD_NUM_DIRS; port++) {
            int m = live_neighbour(n, port);
            int length = 1, fits = 1, passes_peak = 0, acyclic = 1;
            double value = 0;
            if (m < 0 || port == route[n][dest]) continue;

            /* The new route must avoid n, stay short and stay below the peak */
            hop = m;
            for (int k = 0; k < nodes() && hop != dest && fits; k++) {
              int next = route[hop][dest];
              if (hop == n) fits = 0;
              if (hop == peak_node) passes_peak = 1;
              if (pair_load[hop][next] + through[n] >= peak) fits = 0;
              if (split && class_pair_load[first][hop][next] + through[n] > class_cap + 1e-9)
                fits = 0;
              hop = live_neighbour(hop, next);
              length++;
            }
            if (!fits || passes_peak || hop != dest) continue;
            if (pair_load[n][port] + through[n] >= peak) continue;
            if (split && class_pair_load[first][n][port] + through[n] > class_cap + 1e-9) continue;
            if (length > class_len[first][n][dest] &&
                length > cld_model_shortest(n, dest) + REFINE_SLACK)
              continue;
            value = pair_load[n][port] + through[n] + 0.5 * length;
            if (best_n >= 0 && value >= best_value) continue;

            /* Keep the dependency graph of every class in the group acyclic */
            for (int c = first; c <= last && acyclic; c++) acyclic = move_acyclic(c, n, dest, port);
            if (!acyclic) continue;
            best_group = group;
            best_n = n;
            best_dest = dest;
            best_port = port;
            best_value = value;
          }
        }
      }
    }
    if (best_n < 0) break;

    /* Apply the best move and refresh the route lengths towards its destination */
    for (int c = split ? best_group : 0; c <= (split ? best_group : CLD_NUM_CLASSES - 1); c++) {
      move_dependencies(c, best_n, best_dest, class_escape[c][best_n][best_dest], -1);
      class_escape[c][best_n][best_dest] = best_port;
      move_dependencies(c, best_n, best_dest, best_port, 1);
      refresh_lengths(c, best_dest);
    }
    moves++;
  }
  measure_classes(use_demand);
  return moves;
}

/*
 * Demand between routers, in the units of the escape pair count. The
 * all-to-all graph stands for uniform traffic among tiles, one unit per tile
 * pair, half in each class. Otherwise every source endpoint offers the same
 * load, split evenly over its flows. The total adds both classes because
 * they share the adaptive masks and the links.
 */
static void compute_demand(void) {
  static int source_flows[CLD_MAX_ENDPOINTS];
  int flows = cld_model_graph_size();
  int tiles = cld_model_num_tiles();
  memset(class_demand, 0, sizeof class_demand);
  if (cld_model_graph_uniform()) {
    for (int s = 0; s < tiles; s++)
      for (int d = 0; d < tiles; d++)
        for (int c = 0; c < CLD_NUM_CLASSES && s != d; c++)
          class_demand[c][cld_model_tile_node(s)][cld_model_tile_node(d)] = 0.5;
  } else {
    memset(source_flows, 0, sizeof source_flows);
    for (int f = 0; f < flows; f++) source_flows[cld_model_flow_source(f)]++;
    for (int f = 0; f < flows; f++) {
      const cld_flow_t *flow = cld_model_graph_flow(f);
      if (flow->src_node == flow->dst_node) continue;
      class_demand[flow->cls][flow->src_node][flow->dst_node] +=
          (double)(tiles - 1) / source_flows[cld_model_flow_source(f)];
    }
  }

  /* Total demand and the class mix towards each destination */
  memset(class_fraction, 0, sizeof class_fraction);
  for (int dest = 0; dest < nodes(); dest++) {
    double total = 0;
    for (int s = 0; s < nodes(); s++) {
      demand[s][dest] = class_demand[CLD_CLASS_REQ][s][dest] + class_demand[CLD_CLASS_RSP][s][dest];
      total += demand[s][dest];
      for (int c = 0; c < CLD_NUM_CLASSES; c++) class_fraction[c][dest] += class_demand[c][s][dest];
    }
    for (int c = 0; c < CLD_NUM_CLASSES; c++)
      class_fraction[c][dest] = total > 0 ? class_fraction[c][dest] / total : 0.5;
  }
}

static int port_count(int ports) {
  int count = 0;
  for (int d = 0; d < CLD_NUM_DIRS; d++) count += ports >> d & 1;
  return count;
}

/*
 * Predict the load of every link when adaptive packets never fall back and
 * take either the lowest-numbered permitted port or an even share of every
 * permitted port. A router with an empty mask hands its traffic to the
 * escape routes of its class.
 */
static void predict(int rule) {
  double arriving[CLD_MAX_NODES];
  double fallen[CLD_MAX_NODES];
  memset(predicted[rule], 0, sizeof predicted[rule]);
  memset(predicted_escape[rule], 0, sizeof predicted_escape[rule]);
  memset(predicted_class[rule], 0, sizeof predicted_class[rule]);
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    int (*route)[CLD_MAX_NODES] = class_escape[c];
    double (*load)[CLD_NUM_DIRS] = predicted_class[rule][c];
    for (int dest = 0; dest < nodes(); dest++) {
      if (!cld_model_node_live(dest)) continue;
      for (int n = 0; n < nodes(); n++) {
        arriving[n] = class_demand[c][n][dest];
        fallen[n] = 0;
      }

      /* Spread adaptive traffic, farthest routers first */
      for (int length = 2 * CLD_MAX_NODES - 1; length > 0; length--) {
        for (int n = 0; n < nodes(); n++) {
          int ports, count;
          if (!cld_model_node_live(n) || cld_model_shortest(n, dest) != length) continue;
          if (arriving[n] == 0) continue;
          ports = mask[n][dest];
          if (rule == CLD_SELECT_LOWEST) ports &= -ports;
          count = port_count(ports);
          if (count == 0) {
            fallen[n] += arriving[n];
            continue;
          }
          for (int d = 0; d < CLD_NUM_DIRS; d++) {
            if (!(ports >> d & 1)) continue;
            load[n][d] += arriving[n] / count;
            arriving[live_neighbour(n, d)] += arriving[n] / count;
          }
        }
      }

      /* Follow the escape routes from where traffic fell back */
      for (int n = 0; n < nodes(); n++) {
        int hop = n;
        if (fallen[n] == 0) continue;
        for (int step = 0; step < nodes() && hop != dest && route[hop][dest] >= 0; step++) {
          load[hop][route[hop][dest]] += fallen[n];
          predicted_escape[rule][hop][route[hop][dest]] += fallen[n];
          hop = live_neighbour(hop, route[hop][dest]);
        }
      }
    }
    for (int n = 0; n < nodes(); n++)
      for (int d = 0; d < CLD_NUM_DIRS; d++) predicted[rule][n][d] += load[n][d];
  }
}

static double predicted_worst(int rule) {
  double worst = 0;
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++)
      if (predicted[rule][n][d] > worst) worst = predicted[rule][n][d];
  return worst;
}

/*
 * Balance the adaptive masks on the demand. With an even split, the traffic
 * a router sends towards one destination loads every link by a fixed share
 * of each unit that enters it, so a change at one router moves the load of
 * that destination by the flow through the router times the change of its
 * share vector. Each step removes the one mask port that best lowers the
 * busiest link, then the number of links at that load, then the sum of
 * squares, and the builder stops when no removal lowers any of them.
 */
#define BALANCE_STEPS 8000
#define BALANCE_EPSILON 1e-9

typedef struct {
  double peak;
  int at_peak;
  double squares;
} load_score_t;

static double share[CLD_MAX_NODES][CLD_MAX_NODES][CLD_NUM_CHANNELS];
static double flow_in[CLD_MAX_NODES][CLD_MAX_NODES];
static double destination_load[CLD_MAX_NODES][CLD_NUM_CHANNELS];
static double balance_load[CLD_NUM_CHANNELS];

/* Compute the share vectors and flows of one destination */
static void balance_destination(int dest) {
  int channels = nodes() * CLD_NUM_DIRS;
  memset(share[dest], 0, sizeof share[dest]);
  for (int length = 1; length < 2 * CLD_MAX_NODES; length++) {
    for (int n = 0; n < nodes(); n++) {
      int ports, count;
      double *vector = share[dest][n];
      if (!cld_model_node_live(n) || cld_model_shortest(n, dest) != length) continue;
      ports = mask[n][dest];
      count = port_count(ports);
      if (count == 0) {
        for (int c = 0; c < CLD_NUM_CLASSES; c++) {
          int (*route)[CLD_MAX_NODES] = class_escape[c];
          int hop = n;
          for (int step = 0; step < nodes() && hop != dest && route[hop][dest] >= 0; step++) {
            vector[channel(hop, route[hop][dest])] += class_fraction[c][dest];
            hop = live_neighbour(hop, route[hop][dest]);
          }
        }
        continue;
      }
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m;
        if (!(ports >> d & 1)) continue;
        m = live_neighbour(n, d);
        vector[channel(n, d)] += 1.0 / count;
        for (int c = 0; c < channels; c++) vector[c] += share[dest][m][c] / count;
      }
    }
  }

  /* Flow entering each router, farthest first */
  for (int n = 0; n < nodes(); n++) flow_in[dest][n] = demand[n][dest];
  for (int length = 2 * CLD_MAX_NODES - 1; length > 0; length--) {
    for (int n = 0; n < nodes(); n++) {
      int count;
      if (!cld_model_node_live(n) || cld_model_shortest(n, dest) != length) continue;
      count = port_count(mask[n][dest]);
      for (int d = 0; d < CLD_NUM_DIRS; d++)
        if (mask[n][dest] >> d & 1) flow_in[dest][live_neighbour(n, d)] += flow_in[dest][n] / count;
    }
  }

  /* Load of this destination's traffic */
  memset(destination_load[dest], 0, sizeof destination_load[dest]);
  for (int n = 0; n < nodes(); n++) {
    if (demand[n][dest] == 0) continue;
    for (int c = 0; c < channels; c++) destination_load[dest][c] += demand[n][dest] * share[dest][n][c];
  }
}

/* Score a load vector, optionally with a change added */
static load_score_t score_load(const double *change, double scale) {
  load_score_t score = {0, 0, 0};
  int channels = nodes() * CLD_NUM_DIRS;
  for (int c = 0; c < channels; c++) {
    double value = balance_load[c] + (change ? scale * change[c] : 0);
    if (value > score.peak + BALANCE_EPSILON) {
      score.peak = value;
      score.at_peak = 1;
    } else if (value > score.peak - BALANCE_EPSILON) {
      score.at_peak++;
    }
    score.squares += value * value;
  }
  return score;
}

static int score_better(load_score_t a, load_score_t b) {
  if (a.peak < b.peak - BALANCE_EPSILON) return 1;
  if (a.peak > b.peak + BALANCE_EPSILON) return 0;
  if (a.at_peak != b.at_peak) return a.at_peak < b.at_peak;
  return a.squares < b.squares - BALANCE_EPSILON;
}

/* Change of the share vector at n towards dest when one mask port is removed */
static void removal_change(int n, int dest, int port, double *change) {
  int channels = nodes() * CLD_NUM_DIRS;
  int count = port_count(mask[n][dest]);
  for (int c = 0; c < channels; c++) change[c] = -share[dest][n][c];
  for (int d = 0; d < CLD_NUM_DIRS; d++) {
    const double *next;
    if (!(mask[n][dest] >> d & 1) || d == port) continue;
    next = share[dest][live_neighbour(n, d)];
    change[channel(n, d)] += 1.0 / (count - 1);
    for (int c = 0; c < channels; c++) change[c] += next[c] / (count - 1);
  }
}

/* Remove one mask port and refresh the loads of its destination */
static void remove_port(int n, int dest, int port) {
  int channels = nodes() * CLD_NUM_DIRS;
  mask[n][dest] &= ~(1 << port);
  for (int c = 0; c < channels; c++) balance_load[c] -= destination_load[dest][c];
  balance_destination(dest);
  for (int c = 0; c < channels; c++) balance_load[c] += destination_load[dest][c];
}

static int balance_masks(void) {
  static double change[CLD_NUM_CHANNELS];
  int channels = nodes() * CLD_NUM_DIRS;
  int removed = 0;

  for (int dest = 0; dest < nodes(); dest++)
    if (cld_model_node_live(dest)) balance_destination(dest);
  memset(balance_load, 0, sizeof balance_load);
  for (int dest = 0; dest < nodes(); dest++)
    for (int c = 0; c < channels; c++) balance_load[c] += destination_load[dest][c];

  /*
   * Trim every mask to two ports first. The router breaks a tie between two
   * ports evenly, but not among three, which occur where two detours around
   * a region are equally long.
   */
  for (int dest = 0; dest < nodes(); dest++) {
    if (!cld_model_node_live(dest)) continue;
    for (int n = 0; n < nodes(); n++) {
      while (port_count(mask[n][dest]) > 2) {
        load_score_t best = {0, 0, 0};
        int best_port = -1;
        for (int port = 0; port < CLD_NUM_DIRS; port++) {
          load_score_t score;
          if (!(mask[n][dest] >> port & 1)) continue;
          removal_change(n, dest, port, change);
          score = score_load(change, flow_in[dest][n]);
          if (best_port < 0 || score_better(score, best)) {
            best = score;
            best_port = port;
          }
        }
        remove_port(n, dest, best_port);
        removed++;
      }
    }
  }

  for (int step = 0; step < BALANCE_STEPS; step++) {
    load_score_t current = score_load(0, 0);
    load_score_t best = current;
    int peak_channel = -1;
    int best_n = -1, best_dest = -1, best_port = -1;

    for (int c = 0; c < channels && peak_channel < 0; c++)
      if (balance_load[c] > current.peak - BALANCE_EPSILON) peak_channel = c;

    /* Try removing each port that carries traffic onto the busiest link */
    for (int dest = 0; dest < nodes(); dest++) {
      if (!cld_model_node_live(dest) || destination_load[dest][peak_channel] <= BALANCE_EPSILON)
        continue;
      for (int n = 0; n < nodes(); n++) {
        int count = port_count(mask[n][dest]);
        double flow = flow_in[dest][n];
        if (count < 2 || flow <= BALANCE_EPSILON) continue;
        if (share[dest][n][peak_channel] <= BALANCE_EPSILON) continue;
        for (int port = 0; port < CLD_NUM_DIRS; port++) {
          double relief;
          load_score_t score;
          if (!(mask[n][dest] >> port & 1)) continue;

          /* Change of the share vector at n, first on the busiest link alone */
          relief = -share[dest][n][peak_channel];
          for (int d = 0; d < CLD_NUM_DIRS; d++) {
            if (!(mask[n][dest] >> d & 1) || d == port) continue;
            relief += ((channel(n, d) == peak_channel) +
                       share[dest][live_neighbour(n, d)][peak_channel]) /
                      (count - 1);
          }
          if (flow * relief >= -BALANCE_EPSILON) continue;

          removal_change(n, dest, port, change);
          score = score_load(change, flow);
          if (!score_better(score, best)) continue;
          best = score;
          best_n = n;
          best_dest = dest;
          best_port = port;
        }
      }
    }
    if (best_n < 0) break;

    remove_port(best_n, best_dest, best_port);
    removed++;
  }
  return removed;
}

/* Add the routers a class can reach towards dest from one source */
static void close_over(int cls, int source, int dest) {
  int stack[CLD_MAX_NODES];
  int depth = 0;
  if (valid[cls][source][dest]) return;
  valid[cls][source][dest] = 1;
  stack[depth++] = source;
  while (depth > 0) {
    int n = stack[--depth];
    int ports;
    if (n == dest) continue;
    ports = mask[n][dest];
    if (class_escape[cls][n][dest] >= 0 && class_escape[cls][n][dest] < CLD_NUM_DIRS)
      ports |= 1 << class_escape[cls][n][dest];
    for (int d = 0; d < CLD_NUM_DIRS; d++) {
      int m;
      if (!(ports >> d & 1)) continue;
      m = live_neighbour(n, d);
      if (m >= 0 && !valid[cls][m][dest]) {
        valid[cls][m][dest] = 1;
        stack[depth++] = m;
      }
    }
  }
}

/* Give the closure of every flow valid entries and keep only closed mask ports */
static void validate_closure(void) {
  int flows = cld_model_graph_size();
  memset(valid, 0, sizeof valid);
  for (int f = 0; f < flows; f++) {
    const cld_flow_t *flow = cld_model_graph_flow(f);
    close_over(flow->cls, flow->src_node, flow->dst_node);
  }
  for (int n = 0; n < nodes(); n++) {
    for (int dest = 0; dest < nodes(); dest++) {
      if (!valid[CLD_CLASS_REQ][n][dest] && !valid[CLD_CLASS_RSP][n][dest]) {
        mask[n][dest] = 0;
        continue;
      }
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        if (!(mask[n][dest] >> d & 1)) continue;
        for (int c = 0; c < CLD_NUM_CLASSES; c++) {
          if (valid[c][n][dest] && !valid[c][m][dest]) {
            mask[n][dest] &= ~(1 << d);
            dropped++;
            break;
          }
        }
      }
    }
  }
}

/* Map a node or a port through one symmetry of the mesh */
enum { FLIP_NORTH_SOUTH = 1, FLIP_EAST_WEST = 2, NUM_SYMMETRIES = 4 };

static int mirror_node(int symmetry, int node) {
  int mesh_x = cld_model_mesh_x();
  int x = node % mesh_x, y = node / mesh_x;
  if (symmetry & FLIP_EAST_WEST) x = mesh_x - 1 - x;
  if (symmetry & FLIP_NORTH_SOUTH) y = cld_model_mesh_y() - 1 - y;
  return y * mesh_x + x;
}

static int mirror_port(int symmetry, int port) {
  if (port < 0 || port >= CLD_NUM_DIRS) return port;
  if ((symmetry & FLIP_NORTH_SOUTH) && (port == CLD_NORTH || port == CLD_SOUTH)) return port ^ 2;
  if ((symmetry & FLIP_EAST_WEST) && (port == CLD_EAST || port == CLD_WEST)) return port ^ 2;
  return port;
}

/* Tell whether a symmetry maps the live routers and the tiles onto themselves */
static int symmetry_holds(int symmetry) {
  for (int n = 0; n < nodes(); n++) {
    int m = mirror_node(symmetry, n);
    if (cld_model_node_live(n) != cld_model_node_live(m)) return 0;
    if ((cld_model_node_tile(n) < 0) != (cld_model_node_tile(m) < 0)) return 0;
  }
  return 1;
}

/*
 * Seed the response routes, leaving the request routes as they are. The
 * candidates are the image of the request routes under every symmetry of
 * the mesh and its regions, which keeps them acyclic and as long, and a set
 * of trees built again on top of the request load from the root that gives
 * the lightest sum. The candidate with the lightest sum is kept.
 */
static int split_responses(void) {
  static double base[CLD_MAX_NODES][CLD_NUM_DIRS];
  static int kept_escape[CLD_MAX_NODES][CLD_MAX_NODES];
  static int kept_len[CLD_MAX_NODES][CLD_MAX_NODES];
  double kept_load = -1;
  double best_load = -1;
  long best_hops = 0;
  int best_root = -1;
  int request_root = root;
  int (*request)[CLD_MAX_NODES] = class_escape[CLD_CLASS_REQ];

  /* Count the request routes one unit per router pair */
  measure_classes(0);
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++) base[n][d] = 2 * class_pair_load[CLD_CLASS_REQ][n][d];

  /* Build trees on top of the request load from the lightest root */
  for (int start = 0; start < nodes(); start++) {
    long hops;
    double worst;
    if (!cld_model_node_live(start)) continue;
    worst = build_escape(start, &hops, base);
    if (best_root < 0 || worst < best_load || (worst == best_load && hops < best_hops)) {
      best_root = start;
      best_load = worst;
      best_hops = hops;
    }
  }
  if (best_root < 0) return 0;
  root = best_root;
  if (!rebalance(best_load, base)) build_escape(root, &best_hops, base);
  root = request_root;
  response_root = best_root;
  memcpy(class_escape[CLD_CLASS_RSP], escape, sizeof escape);
  memcpy(class_len[CLD_CLASS_RSP], route_len, sizeof route_len);
  kept_load = measure_classes(0);
  memcpy(kept_escape, escape, sizeof escape);
  memcpy(kept_len, route_len, sizeof route_len);

  /* Try the image of the request routes under each symmetry */
  for (int symmetry = 1; symmetry < NUM_SYMMETRIES; symmetry++) {
    double worst;
    if (!symmetry_holds(symmetry)) continue;
    for (int n = 0; n < nodes(); n++) {
      for (int dest = 0; dest < nodes(); dest++) {
        int from = mirror_node(symmetry, n), to = mirror_node(symmetry, dest);
        class_escape[CLD_CLASS_RSP][n][dest] = mirror_port(symmetry, request[from][to]);
        class_len[CLD_CLASS_RSP][n][dest] = class_len[CLD_CLASS_REQ][from][to];
      }
    }
    worst = measure_classes(0);
    if (worst < kept_load) {
      kept_load = worst;
      response_root = mirror_node(symmetry, request_root);
      memcpy(kept_escape, class_escape[CLD_CLASS_RSP], sizeof kept_escape);
      memcpy(kept_len, class_len[CLD_CLASS_RSP], sizeof kept_len);
    }
  }
  memcpy(class_escape[CLD_CLASS_RSP], kept_escape, sizeof kept_escape);
  memcpy(class_len[CLD_CLASS_RSP], kept_len, sizeof kept_len);
  return 1;
}

int cld_model_build(int adaptive) {
  static unsigned char on_path[CLD_MAX_NODES][CLD_MAX_NODES];
  double best_load = -1;
  long best_hops = 0;
  int best_root = -1;
  int flows = cld_model_graph_size();

  /* Choose the root with the best balanced escape routes */
  compute_demand();
  dropped = 0;
  for (int start = 0; start < nodes(); start++) {
    long hops;
    double worst;
    if (!cld_model_node_live(start)) continue;
    worst = build_escape(start, &hops, 0);
    if (best_root < 0 || worst < best_load || (worst == best_load && hops < best_hops)) {
      best_root = start;
      best_load = worst;
      best_hops = hops;
    }
  }
  if (best_root < 0) return 1;

  /* Keep the rebalanced routes if they are lighter */
  root = best_root;
  extra_turns = rebalance(best_load, 0);
  if (!extra_turns) build_escape(root, &best_hops, 0);

  /* Refine the routes shared by both classes */
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    memcpy(class_escape[c], escape, sizeof escape);
    memcpy(class_len[c], route_len, sizeof route_len);
  }
  refined_moves = refine_routes(0, 0);
  if (!cld_model_graph_uniform()) refined_moves += refine_routes(1, 0);
  shared_peak = measure_classes(1);
  memcpy(shared_escape, class_escape[CLD_CLASS_REQ], sizeof shared_escape);
  memcpy(shared_len, class_len[CLD_CLASS_REQ], sizeof shared_len);

  /* Let the classes part where that lowers the busiest link of the sum */
  split_moves = 0;
  split_kept = 0;
  response_root = root;
  if (split_classes && split_responses()) {
    split_kept = 1;
    split_moves = refine_routes(0, 1);
    if (!cld_model_graph_uniform()) split_moves += refine_routes(1, 1);
  }

  /* Keep the shared routes unless the split ones are lighter */
  if (measure_classes(1) >= shared_peak - 1e-9) {
    for (int c = 0; c < CLD_NUM_CLASSES; c++) {
      memcpy(class_escape[c], shared_escape, sizeof shared_escape);
      memcpy(class_len[c], shared_len, sizeof shared_len);
    }
    split_moves = 0;
    split_kept = 0;
    response_root = root;
    measure_classes(1);
  }

  /* Mark routers on a shortest path of some flow */
  memset(on_path, 0, sizeof on_path);
  for (int f = 0; f < flows; f++) {
    const cld_flow_t *flow = cld_model_graph_flow(f);
    int total = cld_model_shortest(flow->src_node, flow->dst_node);
    for (int n = 0; n < nodes(); n++)
      if (cld_model_node_live(n) && cld_model_shortest(flow->src_node, n) +
                                            cld_model_shortest(n, flow->dst_node) ==
                                        total)
        on_path[n][flow->dst_node] = 1;
  }

  /* Allow every shortest-path port on those routers */
  adaptive_tables = adaptive;
  memset(mask, 0, sizeof mask);
  for (int n = 0; adaptive && n < nodes(); n++) {
    for (int dest = 0; dest < nodes(); dest++) {
      if (!on_path[n][dest] || n == dest) continue;
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        if (m >= 0 && cld_model_shortest(m, dest) == cld_model_shortest(n, dest) - 1)
          mask[n][dest] |= 1 << d;
      }
    }
  }

  /* Validate the closure of each class and drop ports without an entry */
  validate_closure();

  /* Balance the masks on the demand and close them again */
  balance_removed = 0;
  adaptiveness_before = adaptiveness();
  for (int rule = 0; rule < CLD_NUM_SELECT_RULES; rule++) {
    predict(rule);
    peak_before[rule] = predicted_worst(rule);
  }
  if (adaptive) {
    balance_removed = balance_masks();
    validate_closure();
    for (int rule = 0; rule < CLD_NUM_SELECT_RULES; rule++) predict(rule);
  }

  built = 1;
  return cld_model_check();
}

/* Depth-first search for a cycle among channel dependencies */
static int has_cycle(unsigned char edge[][CLD_NUM_CHANNELS], int count) {
  unsigned char colour[CLD_NUM_CHANNELS];
  int stack[CLD_NUM_CHANNELS];
  int next[CLD_NUM_CHANNELS];
  memset(colour, 0, sizeof colour);
  for (int start = 0; start < count; start++) {
    int depth = 0;
    if (colour[start]) continue;
    stack[depth] = start;
    next[depth] = 0;
    colour[start] = 1;
    depth++;
    while (depth > 0) {
      int c = stack[depth - 1];
      if (next[depth - 1] >= count) {
        colour[c] = 2;
        depth--;
        continue;
      }
      int t = next[depth - 1]++;
      if (!edge[c][t]) continue;
      if (colour[t] == 1) return 1;
      if (colour[t] == 0) {
        colour[t] = 1;
        stack[depth] = t;
        next[depth] = 0;
        depth++;
      }
    }
  }
  return 0;
}

/* Add the escape dependencies from router n towards dest */
static void add_dependency(unsigned char edge[][CLD_NUM_CHANNELS], int cls, int n, int dest) {
  int (*route)[CLD_MAX_NODES] = class_escape[cls];
  int m, out;
  if (n == dest) return;
  m = live_neighbour(n, route[n][dest]);
  if (m < 0 || m == dest || route[m][dest] < 0 || route[m][dest] >= CLD_NUM_DIRS) return;
  out = channel(n, route[n][dest]);
  edge[out][channel(m, route[m][dest])] = 1;
}

int cld_model_check(void) {
  static unsigned char edge[CLD_NUM_CHANNELS][CLD_NUM_CHANNELS];
  int errors = 0;
  int channels = nodes() * CLD_NUM_DIRS;
  int flows = cld_model_graph_size();

  if (!built) {
    fprintf(stderr, "cld_model: tables not built\n");
    return 1;
  }

  /* Check every valid entry reaches its destination on escape */
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    for (int n = 0; n < nodes(); n++) {
      for (int dest = 0; dest < nodes(); dest++) {
        int hop = n;
        int steps = 0;
        if (!valid[c][n][dest]) continue;
        while (hop != dest && steps <= nodes()) {
          int port = class_escape[c][hop][dest];
          int m = port >= 0 && port < CLD_NUM_DIRS ? live_neighbour(hop, port) : -1;
          if (m < 0 || !valid[c][m][dest]) break;
          hop = m;
          steps++;
        }
        if (hop != dest) {
          fprintf(stderr, "cld_model: class %d from node %d cannot reach node %d\n", c, n, dest);
          errors++;
        }
      }
    }
  }

  /* Check adaptive ports lead to valid entries */
  for (int n = 0; n < nodes(); n++) {
    for (int dest = 0; dest < nodes(); dest++) {
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        if (!(mask[n][dest] >> d & 1)) continue;
        for (int c = 0; c < CLD_NUM_CLASSES; c++) {
          if (m < 0 || (valid[c][n][dest] && !valid[c][m][dest])) {
            fprintf(stderr, "cld_model: adaptive port %d at node %d to node %d has no entry\n", d,
                    n, dest);
            errors++;
          }
        }
      }
    }
  }

  /* Check masks hold at most two ports, each on a shortest path */
  for (int n = 0; n < nodes(); n++) {
    for (int dest = 0; dest < nodes(); dest++) {
      if (port_count(mask[n][dest]) > 2) {
        fprintf(stderr, "cld_model: mask at node %d to node %d holds more than two ports\n", n, dest);
        errors++;
      }
      for (int d = 0; d < CLD_NUM_DIRS; d++) {
        int m = live_neighbour(n, d);
        if (!(mask[n][dest] >> d & 1) || m < 0) continue;
        if (cld_model_shortest(m, dest) != cld_model_shortest(n, dest) - 1) {
          fprintf(stderr, "cld_model: adaptive port %d at node %d to node %d is not minimal\n", d, n,
                  dest);
          errors++;
        }
      }
    }
  }

  /* Check every flow source holds an entry */
  for (int f = 0; f < flows; f++) {
    const cld_flow_t *flow = cld_model_graph_flow(f);
    if (!valid[flow->cls][flow->src_node][flow->dst_node]) {
      fprintf(stderr, "cld_model: flow %d has no entry at its source\n", f);
      errors++;
    }
  }

  /* Check escape dependencies of each class over its closure */
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    memset(edge, 0, sizeof edge);
    for (int n = 0; n < nodes(); n++)
      for (int dest = 0; dest < nodes(); dest++)
        if (valid[c][n][dest]) add_dependency(edge, c, n, dest);
    if (has_cycle(edge, channels)) {
      fprintf(stderr, "cld_model: escape dependency cycle in class %d\n", c);
      errors++;
    }
  }

  /* Check express dependencies, which follow escape routes from the sources */
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    memset(edge, 0, sizeof edge);
    for (int f = 0; f < flows; f++) {
      const cld_flow_t *flow = cld_model_graph_flow(f);
      int hop = flow->src_node;
      if (flow->cls != c) continue;
      for (int step = 0; step < nodes() && hop != flow->dst_node; step++) {
        add_dependency(edge, c, hop, flow->dst_node);
        hop = live_neighbour(hop, class_escape[c][hop][flow->dst_node]);
        if (hop < 0) break;
      }
    }
    if (has_cycle(edge, channels)) {
      fprintf(stderr, "cld_model: express dependency cycle in class %d\n", c);
      errors++;
    }
  }

  return errors;
}

int cld_model_table_entry(int router, int dest) {
  int entry = 0;
  int request, response;
  if (!built || router < 0 || dest < 0 || router >= nodes() || dest >= nodes()) return 0;
  request = class_escape[CLD_CLASS_REQ][router][dest];
  response = class_escape[CLD_CLASS_RSP][router][dest];
  if (valid[CLD_CLASS_REQ][router][dest])
    entry |= CLD_ENTRY_REQ_VALID | (request < 0 ? 0 : request) << CLD_ENTRY_REQ_PORT_SHIFT;
  if (valid[CLD_CLASS_RSP][router][dest])
    entry |= CLD_ENTRY_RSP_VALID | (response < 0 ? 0 : response) << CLD_ENTRY_RSP_PORT_SHIFT;
  return entry | mask[router][dest] << CLD_ENTRY_MASK_SHIFT;
}

int cld_model_entry_valid(int router, int dest, int cls) {
  if (!built || router < 0 || dest < 0 || router >= nodes() || dest >= nodes()) return 0;
  if (cls < 0 || cls >= CLD_NUM_CLASSES) return 0;
  return valid[cls][router][dest];
}

int cld_model_escape_port(int router, int dest, int cls) {
  if (!built || router < 0 || dest < 0 || router >= nodes() || dest >= nodes()) return -1;
  if (cls < 0 || cls >= CLD_NUM_CLASSES) return -1;
  return class_escape[cls][router][dest];
}

int cld_model_adaptive_mask(int router, int dest) {
  if (!built || router < 0 || dest < 0 || router >= nodes() || dest >= nodes()) return 0;
  return mask[router][dest];
}

/* Count the entries valid for both classes whose escape ports differ */
int cld_model_split_entries(void) {
  int count = 0;
  if (!built) return 0;
  for (int n = 0; n < nodes(); n++)
    for (int dest = 0; dest < nodes(); dest++)
      if (valid[CLD_CLASS_REQ][n][dest] && valid[CLD_CLASS_RSP][n][dest] &&
          class_escape[CLD_CLASS_REQ][n][dest] != class_escape[CLD_CLASS_RSP][n][dest])
        count++;
  return count;
}

int cld_model_escape_root(void) { return built ? root : -1; }

int cld_model_mask_ports_dropped(void) { return dropped; }

int cld_model_route_length(int src_node, int dst_node, int cls) {
  if (!built || !cld_model_node_live(src_node) || !cld_model_node_live(dst_node)) return -1;
  if (cls < 0 || cls >= CLD_NUM_CLASSES) return -1;
  return class_len[cls][src_node][dst_node];
}

int cld_model_route_node(int src_node, int dst_node, int hop, int cls) {
  int node = src_node;
  if (cld_model_route_length(src_node, dst_node, cls) < hop || hop < 0) return -1;
  for (int step = 0; step < hop; step++)
    node = live_neighbour(node, class_escape[cls][node][dst_node]);
  return node;
}

int cld_model_hops(int src_node, int src_port, int dst_node, int dst_port, int cls) {
  if (cld_model_endpoint_index(src_node, src_port) < 0) return -1;
  if (cld_model_endpoint_index(dst_node, dst_port) < 0) return -1;
  return cld_model_route_length(src_node, dst_node, cls);
}

double cld_model_adaptiveness(void) { return built ? adaptiveness() : 0; }

/* Count shortest paths the tables admit, starting on an adaptive channel */
static double adaptiveness(void) {
  static double admitted[CLD_NUM_CLASSES][CLD_MAX_NODES][CLD_MAX_NODES];
  double sum = 0;
  int counted = 0;
  int flows = cld_model_graph_size();
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    for (int dest = 0; dest < nodes(); dest++) {
      if (!cld_model_node_live(dest)) continue;
      for (int length = 0; length < 2 * CLD_MAX_NODES; length++) {
        for (int n = 0; n < nodes(); n++) {
          double count = 0;
          int port = class_escape[c][n][dest];
          if (!cld_model_node_live(n) || cld_model_shortest(n, dest) != length) continue;
          if (n == dest) {
            admitted[c][n][dest] = 1;
            continue;
          }
          for (int d = 0; d < CLD_NUM_DIRS; d++)
            if (mask[n][dest] >> d & 1) count += admitted[c][live_neighbour(n, d)][dest];
          if (port >= 0 && port < CLD_NUM_DIRS && !(mask[n][dest] >> port & 1) &&
              class_len[c][n][dest] == length)
            count += 1;
          admitted[c][n][dest] = count;
        }
      }
    }
  }
  for (int f = 0; f < flows; f++) {
    const cld_flow_t *flow = cld_model_graph_flow(f);
    int paths = cld_model_shortest_paths(flow->src_node, flow->dst_node);
    if (flow->src_node == flow->dst_node || paths == 0) continue;
    sum += admitted[flow->cls][flow->src_node][flow->dst_node] / paths;
    counted++;
  }
  return counted ? sum / counted : 1.0;
}

/* Escape load of a link per flit/node/cycle of uniform tile traffic */
double cld_model_link_load(int node, int dir) {
  int tiles = cld_model_num_tiles();
  if (!built || node < 0 || node >= nodes() || dir < 0 || dir >= CLD_NUM_DIRS || tiles < 2)
    return 0;
  return pair_load[node][dir] / (tiles - 1);
}

/* Escape load of one class on a link, in the same units */
double cld_model_class_link_load(int cls, int node, int dir) {
  int tiles = cld_model_num_tiles();
  if (!built || cls < 0 || cls >= CLD_NUM_CLASSES || node < 0 || node >= nodes() || dir < 0 ||
      dir >= CLD_NUM_DIRS || tiles < 2)
    return 0;
  return class_pair_load[cls][node][dir] / (tiles - 1);
}

double cld_model_class_max_link_load(int cls) {
  double worst = 0;
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++)
      if (cld_model_class_link_load(cls, n, d) > worst) worst = cld_model_class_link_load(cls, n, d);
  return worst;
}

/* Busiest escape link of the sum with routes shared by both classes */
double cld_model_shared_max_link_load(void) {
  int tiles = cld_model_num_tiles();
  return built && tiles > 1 ? shared_peak / (tiles - 1) : 0;
}

double cld_model_max_link_load(void) {
  double worst = 0;
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++)
      if (cld_model_link_load(n, d) > worst) worst = cld_model_link_load(n, d);
  return worst;
}

/* Uniform tile throughput at which the busiest escape link is full */
double cld_model_escape_saturation(void) {
  double worst = cld_model_max_link_load();
  return worst > 1.0 ? 1.0 / worst : 1.0;
}

double cld_model_predicted_load(int rule, int node, int dir) {
  int tiles = cld_model_num_tiles();
  if (!built || rule < 0 || rule >= CLD_NUM_SELECT_RULES || node < 0 || node >= nodes() || dir < 0 ||
      dir >= CLD_NUM_DIRS || tiles < 2)
    return 0;
  return predicted[rule][node][dir] / (tiles - 1);
}

double cld_model_predicted_escape_load(int rule, int node, int dir) {
  int tiles = cld_model_num_tiles();
  if (!built || rule < 0 || rule >= CLD_NUM_SELECT_RULES || node < 0 || node >= nodes() || dir < 0 ||
      dir >= CLD_NUM_DIRS || tiles < 2)
    return 0;
  return predicted_escape[rule][node][dir] / (tiles - 1);
}

double cld_model_predicted_peak(int rule) {
  int tiles = cld_model_num_tiles();
  if (!built || rule < 0 || rule >= CLD_NUM_SELECT_RULES || tiles < 2) return 0;
  return predicted_worst(rule) / (tiles - 1);
}

/* Offered load at which the busiest link of a prediction is full */
double cld_model_predicted_bound(int rule) {
  double worst = cld_model_predicted_peak(rule);
  return worst > 1.0 ? 1.0 / worst : 1.0;
}

int cld_model_balance_removed(void) { return built ? balance_removed : 0; }

/* Print the busiest links of one prediction */
static void report_prediction(int rule, const char *name) {
  static const char names[] = "NESW";
  int mesh_x = cld_model_mesh_x();
  int tiles = cld_model_num_tiles();
  double worst = cld_model_predicted_peak(rule);
  double before = tiles > 1 ? peak_before[rule] / (tiles - 1) : 0;
  printf("cld_model: %s, busiest link load %.3f, bound %.3f flit/node/cycle", name, worst,
         cld_model_predicted_bound(rule));
  if (adaptive_tables)
    printf(" (before balancing %.3f, bound %.3f)", before, before > 1.0 ? 1.0 / before : 1.0);
  printf("\n");

  /* List the six busiest links */
  int listed[CLD_NUM_CHANNELS];
  int count = 0;
  for (int c = 0; c < nodes() * CLD_NUM_DIRS; c++) {
    int slot;
    double value = cld_model_predicted_load(rule, c / CLD_NUM_DIRS, c % CLD_NUM_DIRS);
    if (value <= 0) continue;
    for (slot = count; slot > 0; slot--) {
      int other = listed[slot - 1];
      if (cld_model_predicted_load(rule, other / CLD_NUM_DIRS, other % CLD_NUM_DIRS) >= value) break;
      listed[slot] = other;
    }
    listed[slot] = c;
    count++;
  }
  for (int i = 0; i < count && i < 6; i++) {
    int n = listed[i] / CLD_NUM_DIRS, d = listed[i] % CLD_NUM_DIRS;
    printf("cld_model: %s, link (%d,%d) %c load %.3f, on escape VCs %.3f\n", name, n % mesh_x,
           n / mesh_x, names[d], cld_model_predicted_load(rule, n, d),
           cld_model_predicted_escape_load(rule, n, d));
  }
}

void cld_model_report(void) {
  static const char names[] = "NESW";
  static const char *class_names[CLD_NUM_CLASSES] = {"request", "response"};
  long hops = 0;
  long shortest = 0;
  int pairs = 0;
  double worst = cld_model_max_link_load();
  int mesh_x = cld_model_mesh_x();

  if (!built) {
    printf("cld_model: tables not built\n");
    return;
  }

  printf("cld_model: %dx%d mesh, %d tiles, %d access points, %d flows, %s tables\n", mesh_x,
         cld_model_mesh_y(), cld_model_num_tiles(), cld_model_num_aps(), cld_model_graph_size(),
         adaptive_tables ? "adaptive" : "escape-only");
  printf("cld_model: escape routes up*/down* from root (%d,%d)%s, %d next hops moved off peak links\n",
         root % mesh_x, root / mesh_x, extra_turns ? ", rebalanced with extra turns" : "",
         refined_moves);
  if (split_kept)
    printf("cld_model: classes split, response routes seeded from root (%d,%d), %d next hops of one "
           "class moved off peak links of the sum, %d entries with two escape ports\n",
           response_root % mesh_x, response_root / mesh_x, split_moves, cld_model_split_entries());
  else if (split_classes)
    printf("cld_model: classes share their escape routes, split routes were no lighter\n");
  else
    printf("cld_model: classes share their escape routes\n");

  /* Route lengths of each class */
  for (int c = 0; c < CLD_NUM_CLASSES; c++) {
    hops = 0;
    shortest = 0;
    pairs = 0;
    for (int s = 0; s < nodes(); s++) {
      for (int d = 0; d < nodes(); d++) {
        if (s == d || !cld_model_node_live(s) || !cld_model_node_live(d)) continue;
        hops += class_len[c][s][d];
        shortest += cld_model_shortest(s, d);
        pairs++;
      }
    }
    printf("cld_model: %s class, mean escape route %.3f hops, mean shortest %.3f hops, busiest "
           "escape link %.3f\n",
           class_names[c], pairs ? (double)hops / pairs : 0.0,
           pairs ? (double)shortest / pairs : 0.0, cld_model_class_max_link_load(c));
  }
  printf("cld_model: degree of adaptiveness %.3f (%.3f before balancing), mask ports dropped %d, "
         "removed by balancing %d\n",
         cld_model_adaptiveness(), adaptiveness_before, dropped, balance_removed);
  printf("cld_model: busiest escape link load of both classes %.3f (%.3f with shared routes) with "
         "every packet on escape, escape-only bound %.3f flit/node/cycle\n",
         worst, cld_model_shared_max_link_load(), cld_model_escape_saturation());

  /* Predicted link loads of the graph's traffic */
  printf("cld_model: predicted loads for %s, no fall-back\n",
         cld_model_graph_uniform() ? "uniform traffic among tiles" : "the graph's flows");
  report_prediction(CLD_SELECT_LOWEST, "lowest port");
  report_prediction(CLD_SELECT_EVEN, "even split");

  /* Horizontal cuts */
  for (int y = 0; y + 1 < cld_model_mesh_y(); y++) {
    double up = 0, down = 0;
    int links = 0;
    for (int x = 0; x < mesh_x; x++) {
      int n = y * mesh_x + x;
      if (live_neighbour(n, CLD_NORTH) < 0 || !cld_model_node_live(n)) continue;
      links++;
      if (cld_model_link_load(n, CLD_NORTH) > up) up = cld_model_link_load(n, CLD_NORTH);
      if (cld_model_link_load(n + mesh_x, CLD_SOUTH) > down)
        down = cld_model_link_load(n + mesh_x, CLD_SOUTH);
    }
    printf("cld_model: cut between rows %d and %d, %d links, busiest north %.3f, south %.3f\n", y,
           y + 1, links, up, down);
  }

  /* Busiest links, with the share of each class */
  for (int n = 0; n < nodes(); n++)
    for (int d = 0; d < CLD_NUM_DIRS; d++)
      if (cld_model_link_load(n, d) >= 0.9 * worst && worst > 0)
        printf("cld_model: link (%d,%d) %c load %.3f, request %.3f, response %.3f\n", n % mesh_x,
               n / mesh_x, names[d], cld_model_link_load(n, d),
               cld_model_class_link_load(CLD_CLASS_REQ, n, d),
               cld_model_class_link_load(CLD_CLASS_RSP, n, d));
}
