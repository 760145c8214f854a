// Route rules of the router checks

package cld_router_check_pkg;
  import cld_pkg::*;

  // Allow an express head eight cycles to reach the top lateness level
  localparam int unsigned ExpressBound = NumPorts + 8;
  localparam int unsigned EscapeBound = 2 * NumPorts;

  // Compare the routing fields of two routes
  function automatic logic same_route(cld_route_t a, cld_route_t b);
    return a.unroutable == b.unroutable && a.adaptive == b.adaptive && a.escape == b.escape;
  endfunction

  // Give the route a head has at a router, from that router's entry
  function automatic cld_route_t route_at(cld_table_entry_t entry, cld_endpoint_t dst,
                                          cld_node_t here, logic rsp);
    cld_route_t route;
    route = '0;
    if (dst.node == here) begin
      route.escape = dst.port;
    end else begin
      route.unroutable = rsp ? !entry.rsp_valid : !entry.req_valid;
      route.adaptive   = entry.adaptive;
      route.escape     = rsp ? entry.rsp_escape : entry.req_escape;
    end
    return route;
  endfunction

  // Tell whether a router with these ports forwards a head with this route
  function automatic logic forwards(cld_route_t route, logic at_dest, logic [NumPorts-1:0] present,
                                    logic [NumPorts-1:0] ejection,
                                    logic [NumDirs-1:0] router_links);
    logic escape_ok;
    escape_ok = route.escape < cld_port_t'(NumPorts) && present[route.escape] &&
        ejection[route.escape] == at_dest;
    return escape_ok && !route.unroutable && (route.adaptive & ~router_links) == '0;
  endfunction

  // Tell whether a head may leave by output port o on a VC of this kind
  // An escape or express head takes the escape port, an adaptive one a port of the mask.
  function automatic logic port_permitted(cld_route_t route, int o, logic adaptive, logic at_dest);
    if (adaptive && !at_dest) begin
      return o < NumDirs && route.adaptive[o%NumDirs];
    end
    return cld_port_t'(o) == route.escape;
  endfunction

endpackage
