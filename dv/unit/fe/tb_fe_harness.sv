// =============================================================================
// tb_fe_harness.sv : front end stimulus, reference model and measurements
// =============================================================================

`timescale 1ns / 1ps

module tb_fe_harness
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned CREDITS   = DEFAULT_CREDITS,
    parameter int unsigned SEED      = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  // ===========================================================================
  // Constants from the specification
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CREDIT_DELAY = LATENCY + 1;
  localparam int unsigned WAIT_TARGET = 8;
  localparam int unsigned COST = RPF ? 2 : 1;
  localparam string BUILD = RPF ? "rpf2" : "lpm4";

  typedef struct {
    logic [VRF_W-1:0]     vrf;
    logic [ADDR_W-1:0]    addr;
    logic [ADDR_W-1:0]    src;
    logic [IN_PORT_W-1:0] in_port;
    logic [TAG_W-1:0]     tag;
  } request_t;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                 rst_n;
  logic                                 init_done;
  logic  [  MAX_VRF-1:0]                cfg_vrf_enable;
  logic  [  MAX_VRF-1:0]                cfg_rpf_strict;
  logic  [MAX_PORTS-1:0][ WEIGHT_W-1:0] cfg_port_weight;
  logic  [  SHARE_W-1:0]                cfg_merge_share;
  logic  [NUM_PORTS-1:0]                lookup_req_valid;
  logic  [NUM_PORTS-1:0]                lookup_req_ready;
  logic  [NUM_PORTS-1:0][    VRF_W-1:0] lookup_req_vrf;
  logic  [NUM_PORTS-1:0][   ADDR_W-1:0] lookup_req_addr;
  logic  [NUM_PORTS-1:0][   ADDR_W-1:0] lookup_req_src;
  logic  [NUM_PORTS-1:0][IN_PORT_W-1:0] lookup_req_in_port;
  logic  [NUM_PORTS-1:0][    TAG_W-1:0] lookup_req_tag;
  logic  [NUM_PORTS-1:0]                lookup_credit_return;
  logic                                 merge_fe_want;
  logic                                 fe_merge_grant;
  slot_t                                fe_slot_s1;
  logic  [MAX_PORTS-1:0]                fe_regs_accept;

  chn_fe #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF),
      .CREDITS  (CREDITS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg_vrf_enable      (cfg_vrf_enable),
      .cfg_rpf_strict      (cfg_rpf_strict),
      .cfg_port_weight     (cfg_port_weight),
      .cfg_merge_share     (cfg_merge_share),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_src      (lookup_req_src),
      .lookup_req_in_port  (lookup_req_in_port),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_credit_return(lookup_credit_return),
      .merge_fe_want       (merge_fe_want),
      .fe_merge_grant      (fe_merge_grant),
      .fe_slot_s1          (fe_slot_s1),
      .fe_regs_accept      (fe_regs_accept)
  );

  // ===========================================================================
  // Scenario settings, changed by the phase sequence
  // ===========================================================================

  int unsigned                 offer_rate                               [NUM_PORTS];  // requests per 1000 cycles
  bit                          credit_hold                              [NUM_PORTS];
  bit                          credit_jitter;
  int unsigned                 want_rate;  // merge want per 1000 cycles
  bit                          random_vrf_enable;

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  bit                          m_run;
  bit                          m_ready                                  [NUM_PORTS];
  bit                          m_in_valid                               [NUM_PORTS];
  request_t                    m_in_req                                 [NUM_PORTS];
  request_t                    m_queue                                  [NUM_PORTS]                              [$];
  int                          m_credit                                 [NUM_PORTS];
  int                          m_pass;
  bit                          m_served                                 [NUM_PORTS];
  int                          m_last;
  bit                          m_pair;
  request_t                    m_pair_req;
  int                          m_pair_port;
  bit                          m_pair_vrf_en;
  bit                          m_pair_rpf_strict;
  int                          m_share_count;
  bit                          m_earned;

  // Expected registered outputs for the current cycle
  bit                          e_valid;
  bit                          e_token;
  int                          e_port;
  bit                          e_src;
  request_t                    e_req;
  bit                          e_vrf_en;
  bit                          e_rpf_strict;
  bit          [NUM_PORTS-1:0] e_accept;

  // Client state
  int unsigned                 credit_due                               [NUM_PORTS]                              [$];
  longint                      cycle;
  int                          mismatches;

  // Measurements of the running phase
  longint                      st_cycles;
  longint                      st_lookup_slots;
  longint                      st_token_slots;
  longint                      st_grants                                [NUM_PORTS];
  longint                      st_offered                               [NUM_PORTS];
  int                          st_wait_max                              [NUM_PORTS];
  longint                      wait_since                               [NUM_PORTS];
  longint                      st_ready_low_full;

  // Transfer to accept, measured on the ports over the whole run
  longint                      transfer_cycle                           [NUM_PORTS]                              [$];
  longint                      accept_delay_min;
  longint                      accept_delay_max;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", BUILD, what);
    end
  endfunction

  function automatic void mismatch(input string what);
    mismatches++;
    if (mismatches <= 20) begin
      $error("%s cycle %0d: %s", BUILD, cycle, what);
    end
  endfunction

  function automatic void model_reset();
    m_run = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_ready[p]    = 1'b0;
      m_in_valid[p] = 1'b0;
      m_queue[p].delete();
      transfer_cycle[p].delete();
      m_credit[p] = CREDITS;
      m_served[p] = 1'b0;
      credit_due[p].delete();
      wait_since[p] = -1;
    end
    m_pass        = 1;
    m_last        = NUM_PORTS - 1;
    m_pair        = 1'b0;
    m_share_count = 0;
    m_earned      = 1'b0;
    e_valid       = 1'b0;
    e_token       = 1'b0;
    e_accept      = '0;
  endfunction

  // Requests held by a port, input register included
  function automatic int held(input int p);
    return m_queue[p].size() + int'(m_in_valid[p]);
  endfunction

  function automatic void accept_delay(input longint delay);
    if (delay < accept_delay_min) accept_delay_min = delay;
    if (delay > accept_delay_max) accept_delay_max = delay;
  endfunction

  function automatic bit vrf_enabled(input logic [VRF_W-1:0] vrf);
    return vrf < NUM_VRF && cfg_vrf_enable[vrf];
  endfunction

  // ===========================================================================
  // One model cycle: compare, decide, update
  // ===========================================================================

  function automatic void model_cycle();
    bit                       ready         [NUM_PORTS];
    bit                       eligible      [NUM_PORTS];
    bit                       any_eligible;
    bit                       boundary;
    bit                       merge_grant;
    int                       grant;
    bit                       candidate     [NUM_PORTS];
    bit                       any_candidate;
    bit                       pass_end;
    bit                       more;
    int                       weight;
    request_t                 head;
    bit                       n_valid;
    bit                       n_token;
    int                       n_port;
    bit                       n_src;
    request_t                 n_req;
    bit                       n_vrf_en;
    bit                       n_rpf_strict;
    bit       [NUM_PORTS-1:0] n_accept;

    // Registered outputs against the expectation
    if (fe_slot_s1.valid !== e_valid || fe_slot_s1.token !== e_token) begin
      mismatch($sformatf("slot valid/token %b%b, expected %b%b", fe_slot_s1.valid, fe_slot_s1.token, e_valid, e_token));
    end else if (e_valid) begin
      if (fe_slot_s1.port !== PORT_W'(e_port) || fe_slot_s1.src !== e_src || fe_slot_s1.vrf !== e_req.vrf ||
          fe_slot_s1.vrf_en !== e_vrf_en || fe_slot_s1.tag !== e_req.tag ||
          fe_slot_s1.rpf_strict !== e_rpf_strict ||
          fe_slot_s1.addr !== (e_src ? e_req.src : e_req.addr) ||
          (RPF && fe_slot_s1.in_port !== e_req.in_port)) begin
        mismatch($sformatf(
                 "slot port %0d src %b vrf %0d en %b addr %h tag %h, expected port %0d src %b vrf %0d en %b",
                 fe_slot_s1.port,
                 fe_slot_s1.src,
                 fe_slot_s1.vrf,
                 fe_slot_s1.vrf_en,
                 fe_slot_s1.addr,
                 fe_slot_s1.tag,
                 e_port,
                 e_src,
                 e_req.vrf,
                 e_vrf_en
                 ));
      end
    end
    if (fe_regs_accept[NUM_PORTS-1:0] !== e_accept) begin
      mismatch($sformatf("accept events %b, expected %b", fe_regs_accept, e_accept));
    end
    for (int p = NUM_PORTS; p < MAX_PORTS; p++) begin
      if (fe_regs_accept[p] !== 1'b0) mismatch("accept events on absent ports");
    end

    // Current cycle decisions
    any_eligible = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ready[p]    = m_ready[p];
      eligible[p] = m_run && m_queue[p].size() > 0 && m_credit[p] > 0;
      any_eligible |= eligible[p];
      if (lookup_req_ready[p] !== ready[p]) begin
        mismatch($sformatf("port %0d ready %b, expected %b", p, lookup_req_ready[p], ready[p]));
      end
    end

    boundary    = m_run && !m_pair;
    merge_grant = boundary && merge_fe_want && (m_earned || !any_eligible);
    if (fe_merge_grant !== merge_grant) begin
      mismatch($sformatf("merge grant %b, expected %b", fe_merge_grant, merge_grant));
    end

    // Weighted round robin: one grant per port per pass
    grant = -1;
    pass_end = 1'b0;
    more = 1'b0;
    if (boundary && !merge_grant && any_eligible) begin
      any_candidate = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        candidate[p] = eligible[p] && !m_served[p] && int'(cfg_port_weight[p]) >= m_pass;
        any_candidate |= candidate[p];
      end
      if (!any_candidate) begin
        pass_end = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          more |= eligible[p] && int'(cfg_port_weight[p]) > m_pass;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          weight = int'(cfg_port_weight[p]);
          candidate[p] = eligible[p] && (more ? weight > m_pass : weight >= 1);
        end
      end
      for (int offset = 1; offset <= NUM_PORTS; offset++) begin
        if (grant < 0 && candidate[(m_last+offset)%NUM_PORTS]) begin
          grant = (m_last + offset) % NUM_PORTS;
        end
      end
    end

    // Slot of the next cycle
    n_valid  = 1'b0;
    n_token  = 1'b0;
    n_port   = e_port;
    n_src    = 1'b0;
    n_req    = e_req;
    n_vrf_en = e_vrf_en;
    n_rpf_strict = e_rpf_strict;
    n_accept = '0;
    if (m_pair) begin
      n_valid  = 1'b1;
      n_port   = m_pair_port;
      n_src    = 1'b0;
      n_req    = m_pair_req;
      n_vrf_en = m_pair_vrf_en;
      n_rpf_strict = m_pair_rpf_strict;
    end else if (merge_grant) begin
      n_token = 1'b1;
    end else if (grant >= 0) begin
      head            = m_queue[grant][0];
      n_valid         = 1'b1;
      n_port          = grant;
      n_src           = RPF;
      n_req           = head;
      n_vrf_en        = vrf_enabled(head.vrf);
      n_rpf_strict    = cfg_rpf_strict[head.vrf];
      n_accept[grant] = 1'b1;
    end

    // Measurements
    st_cycles++;
    if (n_valid) st_lookup_slots++;
    if (n_token) st_token_slots++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (eligible[p] && wait_since[p] < 0) begin
        wait_since[p] = cycle;
      end
      if (grant == p) begin
        st_grants[p]++;
        if (cycle - wait_since[p] > st_wait_max[p]) begin
          st_wait_max[p] = int'(cycle - wait_since[p]);
        end
        wait_since[p] = -1;
        credit_due[p].push_back(cycle + CREDIT_DELAY + (credit_jitter ? $urandom_range(0, 3) : 0));
      end
      if (lookup_req_valid[p] && ready[p]) begin
        st_offered[p]++;
      end
      if (lookup_req_valid[p] && !ready[p] && m_run && held(p) == QUEUE_DEPTH) begin
        st_ready_low_full++;
      end
      if (fe_regs_accept[p] && transfer_cycle[p].size() == 0) begin
        mismatch($sformatf("port %0d accepted a request it never took", p));
      end else if (fe_regs_accept[p]) begin
        accept_delay(cycle - 1 - transfer_cycle[p].pop_front());
      end
      if (lookup_req_valid[p] && lookup_req_ready[p]) begin
        transfer_cycle[p].push_back(cycle);
      end
    end

    // State update
    if (grant >= 0) begin
      head   = m_queue[grant].pop_front();
      m_last = grant;
      if (pass_end) begin
        m_pass = more ? m_pass + 1 : 1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          m_served[p] = 1'b0;
        end
      end
      m_served[grant] = 1'b1;
      if (RPF) begin
        m_pair            = 1'b1;
        m_pair_req        = head;
        m_pair_port       = grant;
        m_pair_vrf_en     = n_vrf_en;
        m_pair_rpf_strict = n_rpf_strict;
      end
    end else begin
      m_pair = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant == p && !lookup_credit_return[p]) begin
        m_credit[p]--;
      end else if (grant != p && lookup_credit_return[p] && m_credit[p] != CREDITS) begin
        m_credit[p]++;
      end
      // A transfer waits a cycle in the input register before it joins the queue
      if (m_in_valid[p]) begin
        m_queue[p].push_back(m_in_req[p]);
      end
      m_in_valid[p] = lookup_req_valid[p] && ready[p];
      m_in_req[p] = '{
          lookup_req_vrf[p],
          lookup_req_addr[p],
          lookup_req_src[p],
          lookup_req_in_port[p],
          lookup_req_tag[p]
      };
      m_ready[p] = init_done && held(p) < QUEUE_DEPTH;
    end
    if (merge_fe_want && m_run) begin
      if (m_share_count >= (int'(cfg_merge_share) + 31) % 32) begin
        m_share_count = 0;
        m_earned      = 1'b1;
      end else begin
        m_share_count++;
        if (merge_grant) m_earned = 1'b0;
      end
    end
    m_run = init_done;

    e_valid  = n_valid;
    e_token  = n_token;
    e_port   = n_port;
    e_src    = n_src;
    e_req    = n_req;
    e_vrf_en = n_vrf_en;
    e_rpf_strict = n_rpf_strict;
    e_accept = n_accept;
  endfunction

  // ===========================================================================
  // Clocked model and client
  // ===========================================================================

  logic     [NUM_PORTS-1:0] n_req_valid;
  logic     [NUM_PORTS-1:0] n_credit_return;
  logic                     n_want;
  request_t                 n_req           [NUM_PORTS];

  function automatic request_t random_request();
    request_t req;
    req.vrf     = VRF_W'($urandom);
    req.addr    = $urandom;
    req.src     = $urandom;
    req.in_port = IN_PORT_W'($urandom);
    req.tag     = TAG_W'($urandom);
    return req;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      n_credit_return = '0;
      n_want          = 1'b0;
      // The client leaves reset with the block and may present a request at once
      for (int p = 0; p < NUM_PORTS; p++) begin
        n_req_valid[p] = $urandom_range(0, 999) < offer_rate[p];
        n_req[p]       = random_request();
      end
    end else begin
      bit accepted[NUM_PORTS];
      for (int p = 0; p < NUM_PORTS; p++) begin
        accepted[p] = lookup_req_valid[p] && m_ready[p];
      end
      model_cycle();

      // Next requests: a refused request is held, an accepted one replaced at the offered rate
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lookup_req_valid[p] && !accepted[p]) begin
          n_req_valid[p] = 1'b1;
        end else begin
          n_req_valid[p] = $urandom_range(0, 999) < offer_rate[p];
          n_req[p]       = random_request();
        end
        n_credit_return[p] = 1'b0;
        if (!credit_hold[p] && credit_due[p].size() > 0 && credit_due[p][0] <= cycle + 1) begin
          void'(credit_due[p].pop_front());
          n_credit_return[p] = 1'b1;
        end
      end
      n_want = $urandom_range(0, 999) < want_rate;
    end
    cycle++;
  end

  always @(posedge clk) begin
    merge_fe_want <= n_want;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup_req_valid[p]     <= n_req_valid[p];
      lookup_credit_return[p] <= n_credit_return[p];
      if (!(lookup_req_valid[p] && n_req_valid[p] && !lookup_req_ready[p])) begin
        lookup_req_vrf[p]     <= n_req[p].vrf;
        lookup_req_addr[p]    <= n_req[p].addr;
        lookup_req_src[p]     <= n_req[p].src;
        lookup_req_in_port[p] <= n_req[p].in_port;
        lookup_req_tag[p]     <= n_req[p].tag;
      end
    end
  end

  // ===========================================================================
  // Phase helpers
  // ===========================================================================

  function automatic void stats_clear();
    st_cycles         = 0;
    st_lookup_slots   = 0;
    st_token_slots    = 0;
    st_ready_low_full = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      st_grants[p]   = 0;
      st_offered[p]  = 0;
      st_wait_max[p] = 0;
    end
  endfunction

  function automatic void set_offer(input int unsigned rate);
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_rate[p] = rate;
    end
  endfunction

  function automatic void set_weights(input int unsigned weight);
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg_port_weight[p] = WEIGHT_W'(weight);
    end
  endfunction

  // Settings change just after a clock edge, so the design and the model see them from the same cycle
  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic model_phase_check(input string name);
    check(mismatches == 0, $sformatf("%s: %0d cycles differ from the model", name, mismatches));
    mismatches = 0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    run_cycles(cycles);
    rst_n = 1'b1;
  endtask

  function automatic void report(input string name);
    string line;
    line = $sformatf(
        "%s %s: %0d cycles, lookup slots %0.4f, tokens %0.4f, port shares",
        BUILD,
        name,
        st_cycles,
        real'(st_lookup_slots) / real'(st_cycles),
        real'(st_token_slots) / real'(st_cycles)
    );
    for (int p = 0; p < NUM_PORTS; p++) line = {line, $sformatf(" %0.4f", share(p))};
    line = {line, ", max waits"};
    for (int p = 0; p < NUM_PORTS; p++) line = {line, $sformatf(" %0d", st_wait_max[p])};
    $display("%s", line);
  endfunction

  // Slot share of a port
  function automatic real share(input int p);
    return real'(st_grants[p]) * COST / real'(st_cycles);
  endfunction

  // ===========================================================================
  // Phase sequence
  // ===========================================================================

  initial begin
    int unsigned max_wait;
    real         lookup_share;
    real         total_weight;

    done             = 1'b0;
    passed           = 0;
    failed           = 0;
    mismatches       = 0;
    cycle            = 0;
    accept_delay_min = 1 << 30;
    accept_delay_max = -1;
    void'($urandom(SEED));
    rst_n           = 1'b0;
    init_done       = 1'b0;
    cfg_vrf_enable  = '1;
    cfg_rpf_strict  = MAX_VRF'($urandom);
    cfg_merge_share = SHARE_W'(DEFAULT_MERGE_SHARE);
    set_weights(1);
    set_offer(0);
    want_rate         = 0;
    credit_jitter     = 1'b0;
    random_vrf_enable = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) credit_hold[p] = 1'b0;
    lookup_req_valid     = '0;
    lookup_credit_return = '0;
    merge_fe_want        = 1'b0;
    n_req_valid          = '0;
    n_credit_return      = '0;
    n_want               = 1'b0;
    wait (start);

    // Ready stays low through reset and initialization
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    set_offer(1000);
    stats_clear();
    run_cycles(40);
    check(st_offered[0] == 0 && lookup_req_ready == '0, "ready before initialization");
    init_done <= 1'b1;
    run_cycles(20);
    model_phase_check("initialization");

    // Saturated ports at equal weights
    for (int weight = 1; weight <= 7; weight += 6) begin
      set_weights(weight);
      run_cycles(200);
      stats_clear();
      run_cycles(4000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(share(p) >= 1.0 / NUM_PORTS - 0.002 && share(p) <= 1.0 / NUM_PORTS + 0.002, $sformatf(
              "weight %0d: port %0d slot share %f, expected %f", weight, p, share(p), 1.0 / NUM_PORTS));
        check(st_wait_max[p] <= WAIT_TARGET, $sformatf(
              "weight %0d: port %0d waited %0d cycles", weight, p, st_wait_max[p]));
      end
      report($sformatf("saturated weight %0d", weight));
      model_phase_check($sformatf("saturated weight %0d", weight));
    end

    // One port offering three times its share, the others saturated or at their share
    for (int weight = 1; weight <= 4; weight += 3) begin
      for (int others = 0; others < 2; others++) begin
        set_weights(weight);
        offer_rate[0] = 3000 / (NUM_PORTS * COST);
        for (int p = 1; p < NUM_PORTS; p++) offer_rate[p] = others ? 1000 / (NUM_PORTS * COST) : 1000;
        run_cycles(200);
        stats_clear();
        run_cycles(8000);
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (others) begin
            check(st_grants[p] + QUEUE_DEPTH >= st_offered[p], $sformatf(
                  "heavy port 0: port %0d got %0d of %0d offered", p, st_grants[p], st_offered[p]));
          end else begin
            check(share(p) >= 1.0 / NUM_PORTS - 0.002, $sformatf(
                  "heavy port 0: port %0d share %f below a quarter", p, share(p)));
          end
          check(st_wait_max[p] <= WAIT_TARGET, $sformatf("heavy port 0: port %0d waited %0d cycles", p, st_wait_max[p]
                ));
        end
        report($sformatf("heavy port 0, weight %0d, others %s", weight, others ? "at their share" : "saturated"));
        model_phase_check("heavy port");
      end
    end

    // Unequal weights share in proportion
    set_offer(1000);
    total_weight = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_port_weight[p] = WEIGHT_W'(p + 1);
      total_weight += p + 1;
    end
    run_cycles(200);
    stats_clear();
    run_cycles(10000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(share(p) >= (p + 1) / total_weight - 0.003 && share(p) <= (p + 1) / total_weight + 0.003, $sformatf(
            "weights: port %0d share %f, expected %f", p, share(p), (p + 1) / total_weight));
    end
    report("weights 1..N");
    model_phase_check("unequal weights");

    // Merge share with saturated ports
    set_weights(1);
    want_rate = 1000;
    for (int n = 8; n >= 3; n -= 5) begin
      cfg_merge_share = SHARE_W'(n);
      run_cycles(200);
      stats_clear();
      run_cycles(8000);
      lookup_share = real'(st_lookup_slots) / real'(st_cycles);
      check(lookup_share >= 1.0 - 1.0 / n - 0.002, $sformatf("merge share %0d: lookups kept %f", n, lookup_share));
      check(real'(st_token_slots) / real'(st_cycles) >= 1.0 / n - 0.002, $sformatf(
            "merge share %0d: merge got %f", n, real'(st_token_slots) / real'(st_cycles)));
      if (n == 8) begin
        max_wait = 0;
        for (int p = 0; p < NUM_PORTS; p++) max_wait = st_wait_max[p] > max_wait ? st_wait_max[p] : max_wait;
        check(max_wait <= WAIT_TARGET, $sformatf("merge share 8: wait %0d", max_wait));
      end
      report($sformatf("merge share %0d", n));
      model_phase_check($sformatf("merge share %0d", n));
    end
    cfg_merge_share = SHARE_W'(DEFAULT_MERGE_SHARE);

    // Idle lookups give every slot to the merge engine
    set_offer(0);
    run_cycles(100);
    stats_clear();
    run_cycles(500);
    check(st_token_slots == st_cycles, $sformatf("idle: %0d tokens in %0d cycles", st_token_slots, st_cycles));
    want_rate = 0;
    model_phase_check("idle merge");

    // Credits: a port without credits stops and fills its queue
    set_offer(1000);
    credit_hold[1] = 1'b1;
    run_cycles(400);
    check(credit_due[1].size() == CREDITS, $sformatf(
          "credits held: %0d results outstanding, expected %0d", credit_due[1].size(), CREDITS));
    stats_clear();
    run_cycles(200);
    check(st_grants[1] == 0 && st_ready_low_full > 0, $sformatf("credits held: port 1 granted %0d", st_grants[1]));
    credit_hold[1] = 1'b0;
    run_cycles(200);
    check(st_grants[1] > 0, "credits returned: port 1 resumed");
    model_phase_check("credits");

    // Random traffic, weights, merge requests and VRF enables
    credit_jitter = 1'b1;
    for (int round = 0; round < 20; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        offer_rate[p]      = $urandom_range(0, 1000);
        cfg_port_weight[p] = WEIGHT_W'($urandom_range(1, 6));
      end
      want_rate       = $urandom_range(0, 1000);
      cfg_merge_share = SHARE_W'($urandom_range(2, 31));
      cfg_vrf_enable  = MAX_VRF'($urandom);
      cfg_rpf_strict  = MAX_VRF'($urandom);
      run_cycles(500);
    end
    credit_jitter = 1'b0;
    model_phase_check("random");

    // Reset in mid-traffic, then a request in the first cycle after reset
    set_weights(1);
    set_offer(1000);
    want_rate = 500;
    cfg_vrf_enable = '1;
    run_cycles(301);
    apply_reset(3);
    run_cycles(300);
    model_phase_check("reset in traffic");
    set_offer(0);
    want_rate = 0;
    run_cycles(100);
    offer_rate[0] = 1000;
    apply_reset(1);
    stats_clear();
    check(lookup_req_valid[0] && !lookup_req_ready[0], "request in the first cycle after reset");
    run_cycles(1);
    offer_rate[0] = 0;
    run_cycles(10);
    check(st_grants[0] == 1, $sformatf("first request after reset granted %0d times", st_grants[0]));
    model_phase_check("request after reset");

    // A request is accepted in the cycle after its transfer at the earliest
    check(accept_delay_max >= 0 && accept_delay_min >= 1, $sformatf(
          "accept %0d cycles after the transfer at the earliest", accept_delay_min));
    $display("%s accept after transfer: %0d to %0d cycles", BUILD, accept_delay_min, accept_delay_max);

    done = 1'b1;
  end

endmodule
