// =============================================================================
// tb_lookup_harness.sv : lookup pipeline stimulus and checks, one build
// =============================================================================

module tb_lookup_harness
  import chn_pkg::*;
  import tb_lookup_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter int unsigned SEED      = 1,
    parameter int unsigned LOOKUPS   = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output int   pass_count,
    output int   fail_count,
    output logic done
);

  // ===========================================================================
  // Reduced build sizes
  // ===========================================================================

  localparam int unsigned NUM_VRF = 2;
  localparam int unsigned LF1_WORDS = 1024;
  localparam int unsigned C2_WORDS = 1024;
  localparam int unsigned LF2_WORDS = 2048;
  localparam int unsigned C3_WORDS = 1024;
  localparam int unsigned LF3_WORDS = 1024;
  localparam string BUILD = RPF ? "rpf2" : "lpm4";

  // Result offset from the slot's cycle 1; an rpf2 destination trails its request by one slot
  localparam int unsigned DUE_OFFSET = LATENCY - CYC_ISSUE;
  localparam int unsigned DUE_OFFSET_DEST = LATENCY - CYC_ISSUE - 1;
  localparam int unsigned DELTA_OFFSET = CYC_RESOLVE - CYC_ISSUE;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  slot_t                                 slot_s1;
  level_t                                l1_level;
  level_t                                l2_level;
  level_t                                l3_level;
  delta_hit_t                            delta_hit;
  ram_req_t   [ NUM_RAMS-1:0]            merge_ram_req;
  logic       [ NUM_RAMS-1:0]            ram_merge_pop;
  ram_rsp_t   [ NUM_RAMS-1:0]            ram_merge_rsp;
  logic                                  l1_init_done;
  logic                                  resolve_init_done;
  logic       [  MAX_VRF-1:0]            cfg_rpf_strict;
  logic                                  regs_nhport_req_valid;
  logic                                  regs_nhport_req_write;
  logic       [         13:0]            regs_nhport_req_addr;
  logic       [NH_PORT_W-1:0]            regs_nhport_req_wdata;
  logic                                  nhport_regs_rsp_valid;
  logic       [NH_PORT_W-1:0]            nhport_regs_rsp_rdata;
  logic       [NUM_PORTS-1:0]            lookup_rsp_valid;
  logic       [NUM_PORTS-1:0]            lookup_rsp_hit;
  logic       [NUM_PORTS-1:0][ NH_W-1:0] lookup_rsp_nh;
  logic       [NUM_PORTS-1:0][LEN_W-1:0] lookup_rsp_len;
  logic       [NUM_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag;
  logic       [NUM_PORTS-1:0]            lookup_rsp_rpf_pass;
  logic       [MAX_PORTS-1:0]            resolve_regs_hit;
  logic                                  resolve_regs_rpf_fail;

  chn_l1_stage #(
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS)
  ) u_l1_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (l1_init_done),
      .slot_s1      (slot_s1),
      .level_out    (l1_level),
      .merge_g1_req (merge_ram_req[RAM_G1]),
      .g1_merge_pop (ram_merge_pop[RAM_G1]),
      .g1_merge_rsp (ram_merge_rsp[RAM_G1]),
      .merge_lf1_req(merge_ram_req[RAM_LF1]),
      .lf1_merge_pop(ram_merge_pop[RAM_LF1]),
      .lf1_merge_rsp(ram_merge_rsp[RAM_LF1])
  );

  chn_chunk_stage #(
      .LEVEL      (2),
      .CHUNK_WORDS(C2_WORDS),
      .LEAF_WORDS (LF2_WORDS)
  ) u_l2_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .level_in       (l1_level),
      .level_out      (l2_level),
      .merge_chunk_req(merge_ram_req[RAM_C2]),
      .chunk_merge_pop(ram_merge_pop[RAM_C2]),
      .chunk_merge_rsp(ram_merge_rsp[RAM_C2]),
      .merge_cover_req(merge_ram_req[RAM_COV2]),
      .cover_merge_pop(ram_merge_pop[RAM_COV2]),
      .cover_merge_rsp(ram_merge_rsp[RAM_COV2]),
      .merge_leaf_req (merge_ram_req[RAM_LF2]),
      .leaf_merge_pop (ram_merge_pop[RAM_LF2]),
      .leaf_merge_rsp (ram_merge_rsp[RAM_LF2])
  );

  chn_chunk_stage #(
      .LEVEL      (3),
      .CHUNK_WORDS(C3_WORDS),
      .LEAF_WORDS (LF3_WORDS)
  ) u_l3_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .level_in       (l2_level),
      .level_out      (l3_level),
      .merge_chunk_req(merge_ram_req[RAM_C3]),
      .chunk_merge_pop(ram_merge_pop[RAM_C3]),
      .chunk_merge_rsp(ram_merge_rsp[RAM_C3]),
      .merge_cover_req(merge_ram_req[RAM_COV3]),
      .cover_merge_pop(ram_merge_pop[RAM_COV3]),
      .cover_merge_rsp(ram_merge_rsp[RAM_COV3]),
      .merge_leaf_req (merge_ram_req[RAM_LF3]),
      .leaf_merge_pop (ram_merge_pop[RAM_LF3]),
      .leaf_merge_rsp (ram_merge_rsp[RAM_LF3])
  );

  chn_resolve #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF)
  ) u_resolve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (resolve_init_done),
      .level_in             (l3_level),
      .delta_hit            (delta_hit),
      .merge_def_req        (merge_ram_req[RAM_DEF]),
      .def_merge_pop        (ram_merge_pop[RAM_DEF]),
      .def_merge_rsp        (ram_merge_rsp[RAM_DEF]),
      .regs_nhport_req_valid(regs_nhport_req_valid),
      .regs_nhport_req_write(regs_nhport_req_write),
      .regs_nhport_req_addr (regs_nhport_req_addr),
      .regs_nhport_req_wdata(regs_nhport_req_wdata),
      .nhport_regs_rsp_valid(nhport_regs_rsp_valid),
      .nhport_regs_rsp_rdata(nhport_regs_rsp_rdata),
      .lookup_rsp_valid     (lookup_rsp_valid),
      .lookup_rsp_hit       (lookup_rsp_hit),
      .lookup_rsp_nh        (lookup_rsp_nh),
      .lookup_rsp_len       (lookup_rsp_len),
      .lookup_rsp_tag       (lookup_rsp_tag),
      .lookup_rsp_rpf_pass  (lookup_rsp_rpf_pass),
      .resolve_regs_hit     (resolve_regs_hit),
      .resolve_regs_rpf_fail(resolve_regs_rpf_fail)
  );

  // End-to-end checks, bound to the core in the full design
  chn_lookup_chk #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF)
  ) u_lookup_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (l1_init_done && resolve_init_done),
      .slot_s1         (slot_s1),
      .merge_ram_req   (merge_ram_req),
      .ram_merge_pop   (ram_merge_pop),
      .ram_merge_rsp   (ram_merge_rsp),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp_tag  (lookup_rsp_tag)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    slot_t       slot;
    delta_hit_t  delta;
    bit          expect_result;
    int unsigned due_offset;
    result_t     result;
  } issue_t;

  typedef struct {
    longint     due;
    bit [103:0] data;
  } read_t;

  typedef struct {
    longint  due;
    result_t result;
  } expect_t;

  typedef struct {
    bit       valid;
    bit [7:0] port;
  } nhport_t;

  tb_route_table         table_ref;
  tb_encoder             encoder;
  tb_delta_t             deltas           [       $];
  tb_match_t             def_model        [ MAX_VRF];
  nhport_t               nhport_model     [int unsigned];

  issue_t                issue_q          [       $];
  ram_req_t              merge_q          [NUM_RAMS]     [$];
  read_t                 read_q           [NUM_RAMS]     [$];
  bit            [103:0] shadow           [NUM_RAMS]     [int unsigned];
  int unsigned           written          [NUM_RAMS]     [$];
  expect_t               expect_q         [       $];
  delta_hit_t            delta_sched      [longint];
  longint                cyc;
  int                    lookups_checked;
  int                    reads_checked;
  int                    nhport_checked;
  int                    rpf_passed;
  int                    rpf_failed;
  bit                    regs_outstanding;
  bit                    trie_loaded;

  function automatic void check(bit ok, string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("%s cycle %0d: %s", BUILD, cyc, what);
    end
  endfunction

  function automatic void remember(int unsigned ram, int unsigned addr, bit [103:0] data);
    if (!shadow[ram].exists(addr)) begin
      written[ram].push_back(addr);
    end
    shadow[ram][addr] = data;
  endfunction

  function automatic bit [103:0] ram_mask(int unsigned ram);
    case (ram)
      RAM_G1, RAM_C2, RAM_C3:    return {104{1'b1}};
      RAM_LF1, RAM_LF2, RAM_LF3: return {16'h0, {88{1'b1}}};
      default:                   return {83'h0, {21{1'b1}}};
    endcase
  endfunction

  // ===========================================================================
  // Reference results
  // ===========================================================================

  function automatic tb_match_t expect_lookup(int unsigned vrf, bit vrf_en, bit [31:0] addr, output delta_hit_t delta);
    tb_match_t best;
    tb_match_t miss;
    int        hit_index;
    miss      = '{valid: 1'b0, len: 0, nh: 0};
    best      = trie_loaded ? table_ref.lpm(vrf, addr) : miss;
    hit_index = -1;
    foreach (deltas[index]) begin
      if (deltas[index].vrf == vrf && tb_covers(deltas[index].prefix, deltas[index].len, addr)) begin
        if (hit_index < 0 || deltas[index].len > deltas[hit_index].len) begin
          hit_index = index;
        end
      end
    end
    delta = '0;
    if (hit_index >= 0) begin
      delta.match        = 1'b1;
      delta.len          = LEN_W'(deltas[hit_index].len);
      delta.result.valid = deltas[hit_index].result.valid;
      delta.result.len   = LEN_W'(deltas[hit_index].result.len);
      delta.result.nh    = NH_W'(deltas[hit_index].result.nh);
    end
    if (!vrf_en) begin
      return miss;
    end
    if (hit_index >= 0 && (!best.valid || best.len <= deltas[hit_index].len)) begin
      return deltas[hit_index].result.valid ? deltas[hit_index].result : miss;
    end
    if (best.valid) begin
      return best;
    end
    if (vrf < NUM_VRF && def_model[vrf].valid) begin
      return '{valid: 1'b1, len: 0, nh: def_model[vrf].nh};
    end
    return miss;
  endfunction

  function automatic slot_t make_slot(int unsigned port, int unsigned vrf, bit vrf_en, bit [31:0] addr,
                                      int unsigned tag, int unsigned in_port, bit src);
    slot_t slot;
    slot         = '0;
    slot.valid   = 1'b1;
    slot.port    = PORT_W'(port);
    slot.src     = src;
    slot.vrf     = VRF_W'(vrf);
    slot.vrf_en  = vrf_en;
    slot.rpf_strict = cfg_rpf_strict[vrf];
    slot.addr    = addr;
    slot.tag     = TAG_W'(tag);
    slot.in_port = IN_PORT_W'(in_port);
    return slot;
  endfunction

  function automatic result_t make_result(tb_match_t match, int unsigned port, int unsigned tag, bit rpf_pass);
    result_t result;
    result          = '0;
    result.valid    = 1'b1;
    result.hit      = match.valid;
    result.nh       = match.valid ? NH_W'(match.nh) : '0;
    result.len      = match.valid ? LEN_W'(match.len) : '0;
    result.tag      = TAG_W'(tag);
    result.port     = PORT_W'(port);
    result.rpf_pass = rpf_pass;
    return result;
  endfunction

  // lpm4 lookup, or an rpf2 source and destination pair
  function automatic void queue_lookup(int unsigned port, int unsigned vrf, bit vrf_en, bit [31:0] dst, bit [31:0] src,
                                       int unsigned tag, int unsigned in_port);
    issue_t     entry;
    issue_t     source;
    tb_match_t  dst_match;
    tb_match_t  src_match;
    delta_hit_t dst_delta;
    delta_hit_t src_delta;
    bit         pass;
    dst_match = expect_lookup(vrf, vrf_en, dst, dst_delta);
    if (!RPF) begin
      entry = '{
          slot: make_slot(port, vrf, vrf_en, dst, tag, in_port, 1'b0),
          delta: dst_delta,
          expect_result: 1'b1,
          due_offset: DUE_OFFSET,
          result: make_result(dst_match, port, tag, 1'b0)
      };
      issue_q.push_back(entry);
      return;
    end
    src_match = expect_lookup(vrf, vrf_en, src, src_delta);
    pass      = src_match.valid && src_match.len > 0;
    if (pass && cfg_rpf_strict[vrf]) begin
      pass = nhport_model.exists(src_match.nh) && nhport_model[src_match.nh].valid &&
          nhport_model[src_match.nh].port == 8'(in_port);
    end
    if (pass) begin
      rpf_passed++;
    end else begin
      rpf_failed++;
    end
    source = '{
        slot: make_slot(port, vrf, vrf_en, src, tag, in_port, 1'b1),
        delta: src_delta,
        expect_result: 1'b0,
        due_offset: 0,
        result: '0
    };
    entry = '{
        slot: make_slot(port, vrf, vrf_en, dst, tag, in_port, 1'b0),
        delta: dst_delta,
        expect_result: 1'b1,
        due_offset: DUE_OFFSET_DEST,
        result: make_result(dst_match, port, tag, pass)
    };
    issue_q.push_back(source);
    issue_q.push_back(entry);
  endfunction

  function automatic void queue_token();
    issue_t entry;
    entry            = '{slot: '0, delta: '0, expect_result: 1'b0, due_offset: 0, result: '0};
    entry.slot.token = 1'b1;
    issue_q.push_back(entry);
  endfunction

  function automatic void queue_idle();
    issue_t entry;
    entry = '{slot: '0, delta: '0, expect_result: 1'b0, due_offset: 0, result: '0};
    issue_q.push_back(entry);
  endfunction

  function automatic void queue_read(int unsigned ram, int unsigned addr);
    ram_req_t request;
    request       = '0;
    request.valid = 1'b1;
    request.addr  = addr[15:0];
    merge_q[ram].push_back(request);
  endfunction

  // ===========================================================================
  // Slot driver and monitors
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc           <= 0;
      slot_s1       <= '0;
      delta_hit     <= '0;
      merge_ram_req <= '0;
    end else begin
      longint now;
      longint next;
      issue_t entry;
      int     valid_ports;
      now         = cyc;
      next        = cyc + 1;
      valid_ports = $countones(lookup_rsp_valid);

      // Results of cycle now
      if (expect_q.size() > 0 && expect_q[0].due == now) begin
        expect_t expected;
        int      port;
        expected = expect_q.pop_front();
        port     = expected.result.port;
        lookups_checked++;
        check(lookup_rsp_valid[port] && valid_ports == 1, $sformatf(
              "no result on port %0d at latency %0d", port, LATENCY));
        if (lookup_rsp_valid[port]) begin
          check(
              lookup_rsp_hit[port] == expected.result.hit && lookup_rsp_nh[port] == expected.result.nh &&
                lookup_rsp_len[port] == expected.result.len && lookup_rsp_tag[port] == expected.result.tag &&
                lookup_rsp_rpf_pass[port] == expected.result.rpf_pass,
              $sformatf(
              "port %0d tag %0d got hit %0b nh %0d len %0d rpf %0b, expected hit %0b nh %0d len %0d rpf %0b",
              port,
              lookup_rsp_tag[port],
              lookup_rsp_hit[port],
              lookup_rsp_nh[port],
              lookup_rsp_len[port],
              lookup_rsp_rpf_pass[port],
              expected.result.hit,
              expected.result.nh,
              expected.result.len,
              expected.result.rpf_pass
              ));
          check(resolve_regs_hit == MAX_PORTS'(expected.result.hit) << port, "hit counter event");
          check(resolve_regs_rpf_fail == (RPF && !expected.result.rpf_pass), "rpf failure event");
        end
      end else if (valid_ports != 0) begin
        check(1'b0, $sformatf("result without a lookup, ports %b", lookup_rsp_valid));
      end else if (resolve_regs_hit != '0 || resolve_regs_rpf_fail) begin
        check(1'b0, "counter event without a result");
      end

      // Merge queue pops and read responses
      for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
        if (ram_merge_pop[ram]) begin
          if (merge_q[ram].size() == 0) begin
            check(1'b0, $sformatf("pop of empty queue %0d", ram));
          end else begin
            ram_req_t request;
            request = merge_q[ram].pop_front();
            if (request.write) begin
              remember(ram, request.addr, request.wdata & ram_mask(ram));
            end else begin
              check(shadow[ram].exists(request.addr), $sformatf("read of unwritten word, ram %0d", ram));
              read_q[ram].push_back('{due: now + RAM_LATENCY, data: shadow[ram][request.addr]});
            end
          end
        end
        if (read_q[ram].size() > 0 && read_q[ram][0].due == now) begin
          read_t expected;
          expected = read_q[ram].pop_front();
          reads_checked++;
          check(ram_merge_rsp[ram].valid && ram_merge_rsp[ram].rdata == expected.data, $sformatf(
                "ram %0d read: valid %0b data %h, expected %h",
                ram,
                ram_merge_rsp[ram].valid,
                ram_merge_rsp[ram].rdata,
                expected.data
                ));
        end else if (ram_merge_rsp[ram].valid) begin
          check(1'b0, $sformatf("ram %0d response without a read", ram));
        end
      end

      // Register access responses
      if (nhport_regs_rsp_valid && !regs_outstanding) begin
        check(1'b0, "table response without a request");
      end

      // Drive cycle next
      if (issue_q.size() > 0) begin
        entry = issue_q.pop_front();
        slot_s1 <= entry.slot;
        if (entry.expect_result) begin
          expect_q.push_back('{due: next + entry.due_offset, result: entry.result});
        end
        if (entry.slot.valid) begin
          delta_sched[next+DELTA_OFFSET] = entry.delta;
        end
      end else begin
        slot_s1 <= '0;
      end
      if (delta_sched.exists(next)) begin
        delta_hit <= delta_sched[next];
        delta_sched.delete(next);
      end else begin
        delta_hit <= '0;
      end
      for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
        merge_ram_req[ram] <= (merge_q[ram].size() > 0) ? merge_q[ram][0] : '0;
      end
      cyc <= next;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Waits until every queued slot, request and response has passed
  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = (issue_q.size() != 0) || (expect_q.size() != 0);
      for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
        busy |= (read_q[ram].size() != 0);
      end
    end while (busy);
    wait_cycles(LATENCY + 4);
  endtask

  // Tokens until every merge queue is empty
  task automatic flush_merge_queues();
    int unsigned most;
    most = 0;
    for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
      most = (merge_q[ram].size() > most) ? merge_q[ram].size() : most;
    end
    repeat (most) begin
      queue_token();
    end
    drain();
    for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
      check(merge_q[ram].size() == 0, $sformatf("merge queue %0d not drained", ram));
    end
  endtask

  task automatic nhport_access(bit write, int unsigned addr, bit [NH_PORT_W-1:0] wdata,
                               output bit [NH_PORT_W-1:0] rdata);
    int unsigned waited;
    regs_outstanding = 1'b1;
    regs_nhport_req_valid <= 1'b1;
    regs_nhport_req_write <= write;
    regs_nhport_req_addr  <= 14'(addr);
    regs_nhport_req_wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!nhport_regs_rsp_valid && waited < 200);
    check(nhport_regs_rsp_valid, "table access not answered");
    rdata = nhport_regs_rsp_rdata;
    regs_nhport_req_valid <= 1'b0;
    @(posedge clk);
    regs_outstanding = 1'b0;
  endtask

  task automatic nhport_write(int unsigned nh, bit valid, int unsigned port);
    bit [NH_PORT_W-1:0] unused_rdata;
    nhport_access(1'b1, nh, {valid, 8'(port)}, unused_rdata);
    nhport_model[nh] = '{valid: valid, port: 8'(port)};
  endtask

  task automatic nhport_read_check(int unsigned nh);
    bit [NH_PORT_W-1:0] rdata;
    bit [NH_PORT_W-1:0] expected;
    nhport_access(1'b0, nh, '0, rdata);
    expected = nhport_model.exists(nh) ? {nhport_model[nh].valid, nhport_model[nh].port} : '0;
    nhport_checked++;
    if (!nhport_model.exists(nh)) begin
      check(rdata[NH_PORT_W-1] == 1'b0, $sformatf("table entry %0d valid after initialization", nh));
    end else begin
      check(rdata == expected, $sformatf("table entry %0d read %h, expected %h", nh, rdata, expected));
    end
  endtask

  // Default route change on its own token, with nothing else in flight
  task automatic def_write(int unsigned vrf, bit valid, int unsigned nh);
    ram_req_t request;
    drain();
    request       = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.addr  = 16'(vrf);
    request.wdata = {83'h0, valid, 6'd0, 14'(nh)};
    merge_q[RAM_DEF].push_back(request);
    queue_token();
    def_model[vrf] = '{valid: valid, len: 0, nh: valid ? nh : 0};
  endtask

  // ===========================================================================
  // Route list
  // ===========================================================================

  function automatic void build_routes();
    // VRF 0: nested level-1 routes, a run of groups, siblings
    table_ref.add(0, 32'h0A00_0000, 8, 100);
    table_ref.add(0, 32'h0A01_0000, 16, 101);
    table_ref.add(0, 32'h0A80_0000, 9, 701);
    table_ref.add(0, 32'hE000_0000, 3, 700);
    table_ref.add(0, 32'hAC10_0000, 12, 500);
    table_ref.add(0, 32'hAC14_0000, 14, 501);
    table_ref.add(0, 32'hC0A8_0000, 16, 600);
    table_ref.add(0, 32'h0A04_0000, 17, 800);
    table_ref.add(0, 32'h0A04_8000, 17, 800);

    // Sparse level-2 and level-3 chunks
    table_ref.add(0, 32'h0A01_8000, 17, 102);
    table_ref.add(0, 32'h0A01_0500, 24, 103);
    table_ref.add(0, 32'h0A01_0580, 25, 104);
    table_ref.add(0, 32'h0A01_05C8, 32, 105);
    table_ref.add(0, 32'h0A01_0540, 26, 106);
    table_ref.add(0, 32'hC0A8_0100, 24, 601);
    table_ref.add(0, 32'hC0A8_0101, 32, 602);
    table_ref.add(0, 32'h0A03_0700, 24, 300);
    table_ref.add(0, 32'h0A03_0000, 20, 301);
    table_ref.add(0, 32'h0A04_0900, 25, 801);
    table_ref.add(0, 32'h0A04_0980, 25, 801);

    // Dense level-2 chunk
    for (int unsigned third = 0; third < 40; third += 2) begin
      table_ref.add(0, 32'h0A02_0000 | (third << 8), 24, 200 + third);
    end
    table_ref.add(0, 32'h0A02_4000, 18, 250);
    table_ref.add(0, 32'h0A02_C000, 20, 251);

    // Dense level-3 chunk, covered by the /20
    for (int unsigned host = 1; host < 44; host += 2) begin
      table_ref.add(0, 32'h0A03_0900 | host, 32, 400 + host);
    end
    table_ref.add(0, 32'h0A03_0980, 27, 450);

    // Random deeper routes in two /16s
    for (int unsigned count = 0; count < 40; count++) begin
      int unsigned len;
      bit [31:0] prefix;
      len    = $urandom_range(17, 32);
      prefix = {16'h0A05 + 16'($urandom_range(0, 1)), 8'($urandom_range(0, 15)), 8'($urandom)};
      table_ref.add(0, prefix, len, 1000 + count);
    end

    // Default route of VRF 0
    table_ref.add(0, 32'h0, 0, 1);

    // VRF 1: same prefixes, other next hops, no default route
    table_ref.add(1, 32'h0A00_0000, 8, 900);
    table_ref.add(1, 32'h0A01_0500, 24, 901);
    table_ref.add(1, 32'h0A01_0507, 32, 902);
    table_ref.add(1, 32'hC000_0000, 2, 903);

    // Delta entries: an add, tombstones with and without fallback
    deltas.push_back('{vrf: 0, prefix: 32'h0A01_0500, len: 25, result: '{valid: 1'b1, len: 25, nh: 2000}});
    deltas.push_back('{vrf: 0, prefix: 32'hC0A8_0100, len: 24, result: '{valid: 1'b1, len: 16, nh: 600}});
    deltas.push_back('{vrf: 0, prefix: 32'hAC10_0000, len: 12, result: '{valid: 1'b0, len: 0, nh: 0}});
    deltas.push_back('{vrf: 1, prefix: 32'h0A01_0000, len: 16, result: '{valid: 1'b1, len: 16, nh: 2100}});
    deltas.push_back('{vrf: 1, prefix: 32'h0A01_0507, len: 32, result: '{valid: 1'b0, len: 0, nh: 0}});
  endfunction

  // Addresses at and around route boundaries, and anywhere
  function automatic bit [31:0] pick_addr(int unsigned vrf);
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (choice < 6) begin
      tb_route_t route;
      bit [31:0] first;
      bit [31:0] last;
      do begin
        route = table_ref.routes[$urandom_range(0, table_ref.routes.size()-1)];
      end while (route.vrf != vrf && $urandom_range(
          0, 3
      ) != 0);
      first = route.prefix;
      last  = route.prefix | ~tb_mask(route.len);
      case ($urandom_range(
          0, 4
      ))
        0:       return first;
        1:       return last;
        2:       return first - 1;
        3:       return last + 1;
        default: return first | ($urandom & ~tb_mask(route.len));
      endcase
    end else if (choice < 9) begin
      return {8'h0A, 8'($urandom_range(0, 6)), 16'($urandom)};
    end
    return $urandom;
  endfunction

  function automatic void queue_random_lookup(int unsigned tag);
    int unsigned        vrf;
    bit                 vrf_en;
    bit          [31:0] dst;
    bit          [31:0] src;
    int unsigned        in_port;
    int unsigned        choice;
    tb_match_t          src_match;
    delta_hit_t         unused_delta;
    choice = $urandom_range(0, 99);
    vrf    = (choice < 50) ? 0 : (choice < 88) ? 1 : $urandom_range(NUM_VRF, MAX_VRF - 1);
    vrf_en = (vrf < NUM_VRF) && ($urandom_range(0, 19) != 0);
    dst    = pick_addr(vrf);
    src    = pick_addr(vrf);
    in_port = $urandom_range(0, 3);
    src_match = expect_lookup(vrf, vrf_en, src, unused_delta);
    if (src_match.valid && nhport_model.exists(src_match.nh) && $urandom_range(0, 1) != 0) begin
      in_port = nhport_model[src_match.nh].port;
    end
    queue_lookup($urandom_range(0, NUM_PORTS - 1), vrf, vrf_en, dst, src, tag, in_port);
  endfunction

  // Lookups mixed with idle slots and read-back tokens
  task automatic run_lookups(int unsigned count, int unsigned token_percent);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned choice;
      choice = $urandom_range(0, 99);
      if (choice < token_percent) begin
        int unsigned ram;
        ram = $urandom_range(0, NUM_RAMS - 1);
        if (written[ram].size() > 0) begin
          queue_read(ram, written[ram][$urandom_range(0, written[ram].size()-1)]);
        end
        queue_token();
      end else if (choice < token_percent + 10) begin
        queue_idle();
      end
      queue_random_lookup(index);
      while (issue_q.size() > 8) begin
        @(posedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    bit [NH_PORT_W-1:0] unused_rdata;
    process::self().srandom(SEED);
    pass_count            = 0;
    fail_count            = 0;
    done                  = 1'b0;
    lookups_checked       = 0;
    reads_checked         = 0;
    nhport_checked        = 0;
    rpf_passed            = 0;
    rpf_failed            = 0;
    regs_outstanding      = 1'b0;
    trie_loaded           = 1'b0;
    regs_nhport_req_valid = 1'b0;
    regs_nhport_req_write = 1'b0;
    regs_nhport_req_addr  = '0;
    regs_nhport_req_wdata = '0;
    cfg_rpf_strict        = MAX_VRF'(1);
    foreach (def_model[vrf]) begin
      def_model[vrf] = '{valid: 1'b0, len: 0, nh: 0};
    end

    // Reset contents: G1 single-EMPTY words, LF1 word 0 empty
    for (int unsigned word = 0; word < NUM_VRF * GROUPS_PER_VRF; word++) begin
      remember(RAM_G1, word, {16'h0, 6'd1, 6'd1, 6'd1, 6'd0, 16'h0, 16'h0, 16'h0, 16'h0001});
    end
    remember(RAM_LF1, 0, '0);
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      remember(RAM_DEF, vrf, '0);
    end

    table_ref = new();
    build_routes();
    encoder = new(table_ref, NUM_VRF, LF1_WORDS, C2_WORDS, LF2_WORDS, C3_WORDS, LF3_WORDS);
    encoder.build();
    $display("%s: %0d routes, level-2 chunks %0d sparse %0d dense, level-3 chunks %0d sparse %0d dense", BUILD,
             table_ref.routes.size(), encoder.sparse_chunks[0], encoder.dense_chunks[0], encoder.sparse_chunks[1],
             encoder.dense_chunks[1]);
    check(
        encoder.sparse_chunks[0] > 0 && encoder.dense_chunks[0] > 0 && encoder.sparse_chunks[1] > 0 &&
          encoder.dense_chunks[1] > 0,
        "table lacks a sparse or dense chunk at some level");

    wait (rst_n === 1'b1);
    do begin
      @(posedge clk);
    end while (!(l1_init_done && resolve_init_done));
    $display("%s: initialization done at cycle %0d", BUILD, cyc);

    // Lookups on the empty table: every result misses
    for (int unsigned index = 0; index < 50; index++) begin
      queue_random_lookup(index);
    end
    drain();

    // Table load through merge tokens
    for (int unsigned ram = 0; ram < NUM_RAMS; ram++) begin
      foreach (encoder.requests[ram, index]) begin
        merge_q[ram].push_back(encoder.requests[ram][index]);
      end
    end
    flush_merge_queues();
    trie_loaded = 1'b1;
    foreach (table_ref.routes[index]) begin
      if (table_ref.routes[index].len == 0) begin
        def_model[table_ref.routes[index].vrf] = '{valid: 1'b1, len: 0, nh: table_ref.routes[index].nh};
      end
    end

    // Next-hop-to-port table
    if (RPF) begin
      nhport_read_check(5);
      foreach (table_ref.routes[index]) begin
        if ($urandom_range(0, 3) != 0) begin
          nhport_write(table_ref.routes[index].nh, $urandom_range(0, 5) != 0, $urandom_range(0, 3));
        end
      end
      nhport_write(1, 1'b1, 0);
      nhport_read_check(table_ref.routes[0].nh);
    end

    // Lookups with read-back tokens
    run_lookups(LOOKUPS, 8);

    // Default routes change behind their tokens
    def_write(1, 1'b1, 77);
    run_lookups(LOOKUPS / 4, 4);
    def_write(0, 1'b0, 0);
    run_lookups(LOOKUPS / 4, 4);

    // Register table reads between back-to-back lookups
    if (RPF) begin
      fork
        run_lookups(LOOKUPS / 4, 0);
        begin
          repeat (20) begin
            nhport_read_check(table_ref.routes[$urandom_range(0, table_ref.routes.size()-1)].nh);
          end
        end
      join
    end
    drain();

    check(lookups_checked > LOOKUPS, $sformatf("only %0d results checked", lookups_checked));
    check(reads_checked > 0, "no merge read checked");
    if (RPF) begin
      check(nhport_checked > 0 && rpf_passed > 0 && rpf_failed > 0, "rpf verdicts not covered both ways");
    end
    $display("%s: %0d results, %0d merge reads, %0d table reads checked, rpf pass %0d fail %0d", BUILD,
             lookups_checked, reads_checked, nhport_checked, rpf_passed, rpf_failed);
    done = 1'b1;
  end

  // ===========================================================================
  // Unused outputs
  // ===========================================================================

  logic unused_outputs;

  assign unused_outputs = ^{l1_level, l2_level};

endmodule
