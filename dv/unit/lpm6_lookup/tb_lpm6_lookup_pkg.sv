// =============================================================================
// tb_lpm6_lookup_pkg.sv : IPv6 routes, reference match and table encoding
// =============================================================================

package tb_lpm6_lookup_pkg;

  import chn_pkg::*;
  import chn_lpm6_pkg::*;

  // ===========================================================================
  // Routes and the reference match
  // ===========================================================================

  typedef struct {
    logic [L6_ADDR_W-1:0] prefix;
    int unsigned          len;
    int unsigned          nh;
  } route_s;

  typedef route_s route_list_t[$];

  function automatic route_s make_route(logic [L6_ADDR_W-1:0] prefix, int unsigned len, int unsigned nh);
    route_s route;
    route.prefix = prefix & l6_prefix_mask(L6_LEN_W'(len));
    route.len    = len;
    route.nh     = nh;
    return route;
  endfunction

  function automatic bit route_covers(route_s route, logic [L6_ADDR_W-1:0] addr);
    return (addr & l6_prefix_mask(L6_LEN_W'(route.len))) == route.prefix;
  endfunction

  // Longest route of length 1 to 128 that holds the address; the default
  // route is the resolve stage's and is never in these lists
  function automatic l6_route_t reference_match(route_s routes[$], logic [L6_ADDR_W-1:0] addr);
    l6_route_t best;
    best = '0;
    foreach (routes[index]) begin
      if (routes[index].len >= 1 && route_covers(
              routes[index], addr
          ) && (!best.valid || routes[index].len > int'(best.len))) begin
        best = '{valid: 1'b1, len: L6_LEN_W'(routes[index].len), nh: NH_W'(routes[index].nh)};
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Address fields
  // ===========================================================================

  function automatic int unsigned stage_of(int unsigned len);
    return (len <= 16) ? 1 : (len - 1) / 8;
  endfunction

  function automatic logic [7:0] byte_of(logic [L6_ADDR_W-1:0] addr, int unsigned index);
    return addr[L6_ADDR_W-1-8*index-:8];
  endfunction

  function automatic logic [L6_ADDR_W-1:0] random_addr();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ===========================================================================
  // Leaf encoding
  // ===========================================================================

  function automatic l6_leaf_t route_leaf(l6_route_t route);
    l6_leaf_t leaf;
    leaf = '0;
    if (route.valid) begin
      leaf.kind = LEAF_ROUTE;
      leaf.data = {route.len, route.nh};
    end
    return leaf;
  endfunction

  function automatic l6_leaf_t pointer_leaf(bit dense, int unsigned stage, int unsigned addr);
    l6_pointer_t pointer;
    l6_leaf_t    leaf;
    pointer.stage    = L6_STAGE_W'(stage);
    pointer.reserved = '0;
    pointer.addr     = POOL_ADDR_W'(addr);
    leaf.kind        = dense ? LEAF_DENSE_PTR : LEAF_SPARSE_PTR;
    leaf.data        = pointer;
    return leaf;
  endfunction

  // Interval starts of a run of leaves: the first position and every change
  function automatic int unsigned interval_count(l6_leaf_t leaves[], int unsigned first, int unsigned count);
    int unsigned intervals;
    intervals = 0;
    for (int unsigned index = 0; index < count; index++) begin
      if (index == 0 || leaves[first+index] != leaves[first+index-1]) begin
        intervals++;
      end
    end
    return intervals;
  endfunction

endpackage
