// =============================================================================
// tb_merge_offer.svh : delta hand-off model with rounds and step monitor
// =============================================================================

  // Rest of one long step, and the hand-off latency per entry, in cycles at one token in 8. A
  // step is a group rebuild and at most 64 chunk covers, measured at 1,178 cycles.
  localparam int unsigned STEP_BOUND    = 1300;
  localparam int unsigned HANDOFF_SLACK = 16;

  // ===========================================================================
  // Pending entries and offers
  // ===========================================================================

  typedef struct {
    delta_route_t route;
    int unsigned  idx;
    bit           charged;
  } pending_t;

  // Entries in the engine or waiting for it, by delta index
  typedef struct {
    delta_route_t    route;
    bit              tracked;
    longint unsigned commit_cycle;
    longint unsigned take_cycle;
  } flight_t;

  pending_t    pending_q [$];
  flight_t     flight [int unsigned];
  bit          offer_on;
  int          offer_pos;
  bit          round_open;
  int unsigned round_snapshot [$];
  int          round_settle;

  function automatic bit is_long(input delta_route_t route);
    return (route.len != 0) && (route.len < 10);
  endfunction

  function automatic bit in_snapshot(input int unsigned idx);
    foreach (round_snapshot[i]) begin
      if (round_snapshot[i] == idx) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit snapshot_left();
    foreach (pending_q[i]) begin
      if (round_open && in_snapshot(pending_q[i].idx)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned free_idx();
    int unsigned idx;
    do idx = $urandom % 256; while (flight.exists(idx));
    return idx;
  endfunction

  // Commit an entry to the hand-off. Tracked entries update the table at retirement.
  function automatic int unsigned commit_entry(input delta_route_t route, input bit charged, input bit tracked);
    int unsigned idx;
    idx = free_idx();
    flight[idx] = '{route: route, tracked: tracked, commit_cycle: cycle, take_cycle: 0};
    pending_q.push_back('{route: route, idx: idx, charged: charged});
    return idx;
  endfunction

  // Offers follow commit order, with the filter of the hand-off
  always @(negedge clk) begin
    if (rst_n && !offer_on) begin
      foreach (pending_q[i]) begin
        automatic bit allowed;
        allowed = round_open ? in_snapshot(pending_q[i].idx) :
                  merge_delta_long_held ? !is_long(pending_q[i].route) : 1'b1;
        if (allowed) begin
          offer_on  = 1'b1;
          offer_pos = i;
          break;
        end
      end
    end
    delta_merge_valid      = rst_n && offer_on;
    delta_merge_idx        = offer_on ? DELTA_IDX_W'(pending_q[offer_pos].idx) : '0;
    delta_merge_route      = offer_on ? pending_q[offer_pos].route : '0;
    delta_merge_charged    = offer_on && pending_q[offer_pos].charged;
    delta_merge_round_done = round_open && (round_settle == 0) && !snapshot_left();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_on     = 1'b0;
      round_open   = 1'b0;
      round_settle = 0;
    end else begin
      if (merge_delta_take) begin
        if (!offer_on) begin
          fail("take without an offer");
        end else begin
          flight[pending_q[offer_pos].idx].take_cycle = cycle;
          foreach (round_snapshot[i]) begin
            if (round_snapshot[i] == pending_q[offer_pos].idx) begin
              round_snapshot.delete(i);
              break;
            end
          end
          pending_q.delete(offer_pos);
          offer_on = 1'b0;
        end
      end
      if (merge_delta_round_start) begin
        offer_on = 1'b0;
        round_snapshot.delete();
        foreach (pending_q[i]) begin
          if (!is_long(pending_q[i].route)) round_snapshot.push_back(pending_q[i].idx);
        end
        round_open   = 1'b1;
        round_settle = 2;
      end else if (round_settle > 0) begin
        round_settle--;
      end
      // The round after a long entry's last step runs on until its snapshot is served
      if (!merge_delta_long_held && !merge_delta_round_start && round_open && (round_settle == 0) &&
          !snapshot_left()) begin
        round_open = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Entries merged together, applied to the table at retirement
  // ===========================================================================

  longint unsigned short_merge_sum;
  longint unsigned retire_wait_worst;
  longint unsigned retire_bound_worst;
  int unsigned     retire_checks;
  longint unsigned sum_at_commit [int unsigned];
  int unsigned     retired_total;
  int unsigned     retired_at_commit [int unsigned];

  function automatic void apply_entry(input delta_route_t route);
    int index;
    index = find_route(route.vrf, route.prefix, route.len);
    if (route.del) begin
      if (index >= 0) table_q[route.vrf].delete(index);
    end else if (index >= 0) begin
      table_q[route.vrf][index].nh = route.nh;
    end else begin
      table_q[route.vrf].push_back('{prefix: route.prefix, len: route.len, nh: route.nh});
    end
  endfunction

  function automatic delta_route_t make_route(input int vrf, input bit del, input bit [31:0] prefix, input int len,
                                              input int nh);
    delta_route_t route;
    int           fb;
    route        = '0;
    route.del    = del;
    route.vrf    = VRF_W'(vrf);
    route.prefix = prefix & mask_of(len);
    route.len    = LEN_W'(len);
    route.nh     = NH_W'(nh);
    if (del) begin
      fb = lpm(vrf, route.prefix, 0, len - 1);
      if (fb >= 0) begin
        route.fallback = '{valid: 1'b1, len: LEN_W'(table_q[vrf][fb].len), nh: NH_W'(table_q[vrf][fb].nh)};
      end
    end
    return route;
  endfunction

  // Commit without waiting; the fallback is taken from the table as it stands
  task automatic submit(input int vrf, input bit del, input bit [31:0] prefix, input int len, input int nh);
    int unsigned idx;
    idx = commit_entry(make_route(vrf, del, prefix, len, nh), !del, 1'b1);
    sum_at_commit[idx]     = short_merge_sum;
    retired_at_commit[idx] = retired_total;
  endtask

  task automatic wait_all();
    longint unsigned start = cycle;
    while (flight.num() != 0) begin
      @(negedge clk);
      if (cycle - start > 20 * MERGE_WATCHDOG) begin
        fail($sformatf("%0d committed entries not retired", flight.num()));
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  // A short entry retires within the rest of one long step, the short merges ahead of it and its own merge
  always @(posedge clk) begin
    if (rst_n && merge_delta_retire) begin
      automatic int unsigned idx = merge_delta_retire_idx;
      retired_total++;
      if (flight.exists(idx) && !is_long(flight[idx].route)) begin
        short_merge_sum += cycle - flight[idx].take_cycle;
      end
      if (flight.exists(idx) && flight[idx].tracked) begin
        if (!is_long(flight[idx].route) && (token_period == 8) && !token_random) begin
          automatic longint unsigned waited = cycle - flight[idx].commit_cycle;
          automatic longint unsigned ahead  = short_merge_sum - sum_at_commit[idx];
          automatic longint unsigned bound  = STEP_BOUND + ahead +
                                              HANDOFF_SLACK * (retired_total - retired_at_commit[idx]);
          retire_checks++;
          if (waited > retire_wait_worst) retire_wait_worst = waited;
          if (bound > retire_bound_worst) retire_bound_worst = bound;
          if (waited > bound) begin
            fail($sformatf("/%0d retired %0d cycles after its commit, bound %0d", flight[idx].route.len, waited,
                           bound));
          end
        end
        apply_entry(flight[idx].route);
        flight.delete(idx);
      end
    end
  end

  // ===========================================================================
  // Step monitor
  // ===========================================================================

  bit              step_open;
  bit              step_long;
  longint unsigned step_start;
  longint unsigned step_max;
  int unsigned     step_count;
  bit              round_watch;
  bit              round_armed;
  longint unsigned armed_begin;
  int unsigned     armed_size;
  longint unsigned round_begin;
  int unsigned     round_size;
  longint unsigned round_short_total;
  longint unsigned round_worst;
  int unsigned     round_checks;

  function automatic void step_finish();
    longint unsigned took;
    took = cycle - step_start;
    if (step_long) begin
      step_count++;
      if (took > step_max) step_max = took;
      if ((token_period == 8) && !token_random && (took > STEP_BOUND)) begin
        fail($sformatf("long step took %0d cycles, bound %0d", took, STEP_BOUND));
      end
    end
    step_open = 1'b0;
    if (step_long && round_watch) begin
      automatic longint unsigned elapsed = cycle - round_begin;
      automatic longint unsigned bound   = round_short_total + STEP_BOUND + HANDOFF_SLACK * (round_size + 1);
      if ((token_period == 8) && !token_random) begin
        round_checks++;
        if (elapsed > round_worst) round_worst = elapsed;
        if (elapsed > bound) begin
          fail($sformatf("long step done %0d cycles after the round start, bound %0d (%0d short entries)", elapsed,
                         bound, round_size));
        end
      end
      round_watch = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open   = 1'b0;
      round_watch = 1'b0;
      round_armed = 1'b0;
    end else begin
      if (merge_delta_take) begin
        if (step_open) begin
          fail("take while a step is in progress");
        end
        step_open  = 1'b1;
        step_long  = is_long(delta_merge_route);
        step_start = cycle;
        if (step_long) begin
          step_max   = 0;
          step_count = 0;
        end
      end
      if (u_dut.u_step.resume) begin
        if (step_open) begin
          fail("resume while a step is in progress");
        end
        step_open  = 1'b1;
        step_long  = 1'b1;
        step_start = cycle;
      end
      // The round starts while the step's last covers drain, and bounds the step after it
      if (merge_delta_round_start) begin
        round_armed = 1'b1;
        armed_begin = cycle;
        armed_size  = 0;
        foreach (pending_q[i]) begin
          if (!is_long(pending_q[i].route)) armed_size++;
        end
      end
      if ((u_dut.u_step.step_end && !merge_delta_retire) || u_dut.u_step.ahead_end) begin
        step_finish();
        round_watch       = round_armed;
        round_begin       = armed_begin;
        round_size        = armed_size;
        round_short_total = 0;
        round_armed       = 1'b0;
      end
      if (u_dut.u_step.ahead_end) begin
        step_open  = 1'b1;
        step_long  = 1'b1;
        step_start = cycle;
      end
      if (merge_delta_retire) begin
        if (!step_open) begin
          fail("retire with no step in progress");
        end
        if (!step_long && round_watch) begin
          round_short_total += cycle - step_start;
        end
        step_finish();
        if (step_long) begin
          round_armed = 1'b0;
        end
      end
    end
  end
