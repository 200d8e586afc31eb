// =============================================================================
// tb_capacity.sv : full-table load of the lpm4 build
// =============================================================================

`timescale 1ns / 1ps

module tb;

  localparam int unsigned MAX_ROUTES = 65536;
  localparam int unsigned MAX_LOOKUPS = 65536;
  localparam int unsigned MAX_CHURN = 4096;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_VRF = 16;
  localparam int unsigned NUM_POOLS = 5;
  localparam int unsigned VRF_OUTSTANDING = 2;
  localparam int unsigned TOTAL_OUTSTANDING = 8;
  localparam int unsigned PROGRESS_STEP = 4096;
  localparam int unsigned RECLAIM_CYCLES = 1024;
  localparam int unsigned RETRY_LIMIT = 64;
  localparam int unsigned NUM_CLASSES = 5;
  localparam int unsigned TARGET_CLASS = 3;
  localparam int unsigned LISTED_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_POOL_USAGE = 16'h0300;
  localparam logic [15:0] REG_STS_OK = 16'h0540;
  localparam logic [15:0] REG_STS_QUOTA = 16'h0544;
  localparam logic [15:0] REG_STS_FULL = 16'h0548;
  localparam logic [15:0] REG_STS_MALFORMED = 16'h054C;
  localparam logic [15:0] REG_MERGES = 16'h0550;
  localparam logic [15:0] REG_DELTA_OCC = 16'h0554;
  localparam logic [15:0] REG_DELTA_PEAK = 16'h0558;
  localparam logic [15:0] REG_POOL_FREE = 16'h0560;
  localparam logic [15:0] REG_POOL_LIVE = 16'h0580;
  localparam logic [15:0] REG_POOL_CHARGED = 16'h05A0;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NUM_PORTS-1:0]       lookup_req_valid = '0;
  logic [NUM_PORTS-1:0]       lookup_req_ready;
  logic [NUM_PORTS-1:0][ 3:0] lookup_req_vrf = '0;
  logic [NUM_PORTS-1:0][31:0] lookup_req_addr = '0;
  logic [NUM_PORTS-1:0][ 7:0] lookup_req_tag = '0;
  logic [NUM_PORTS-1:0]       lookup_rsp_valid;
  logic [NUM_PORTS-1:0]       lookup_rsp_hit;
  logic [NUM_PORTS-1:0][13:0] lookup_rsp_nh;
  logic [NUM_PORTS-1:0][ 5:0] lookup_rsp_len;
  logic [NUM_PORTS-1:0][ 7:0] lookup_rsp_tag;
  logic [NUM_PORTS-1:0]       lookup_credit_return = '0;

  logic                       cmd_tvalid = 1'b0;
  logic                       cmd_tready;
  logic [        127:0]       cmd_tdata = '0;
  logic                       sts_tvalid;
  logic [         31:0]       sts_tdata;
  logic                       sts_tlast;

  logic                       apb_psel = 1'b0;
  logic                       apb_penable = 1'b0;
  logic                       apb_pwrite = 1'b0;
  logic [         15:0]       apb_paddr = '0;
  logic [         31:0]       apb_pwdata = '0;
  logic [         31:0]       apb_prdata;
  logic                       apb_pready;
  logic                       apb_pslverr;

  chn_lpm4_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_hit      (lookup_rsp_hit),
      .lookup_rsp_nh       (lookup_rsp_nh),
      .lookup_rsp_len      (lookup_rsp_len),
      .lookup_rsp_tag      (lookup_rsp_tag),
      .lookup_credit_return(lookup_credit_return),
      .cmd_tvalid          (cmd_tvalid),
      .cmd_tready          (cmd_tready),
      .cmd_tdata           (cmd_tdata),
      .cmd_tlast           (1'b1),
      .sts_tvalid          (sts_tvalid),
      .sts_tready          (1'b1),
      .sts_tdata           (sts_tdata),
      .sts_tlast           (sts_tlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (4'hF),
      .apb_pprot           (3'd0),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------

  logic        [127:0] routes          [ MAX_ROUTES];
  logic        [ 35:0] lookups         [MAX_LOOKUPS];
  string               routes_file;
  string               lookups_file;
  string               results_file;
  int unsigned         route_count;
  int unsigned         lookup_count;
  int unsigned         occupancy_limit;
  longint              watchdog_cycles;
  longint              stall_cycles;
  int                  results;

  int unsigned         error_limit;
  bit                  trace;

  // Churn after the load
  typedef longint class_times_t[NUM_CLASSES];

  typedef struct {
    int unsigned command;
    int unsigned length;
    logic [3:0]  vrf;
    logic [31:0] prefix;
    longint      commit;
  } pending_t;

  logic         [127:0] churn                [MAX_CHURN];
  string                churn_file;
  int unsigned          churn_count = 0;
  int unsigned          churn_period;
  int unsigned          retire_limit;
  int unsigned          churn_drain_cycles;
  bit                   churning = 1'b0;
  bit                   churn_lookups = 1'b0;
  bit                   churn_polling = 1'b0;
  int unsigned          churn_sent = 0;
  int unsigned          churn_retried = 0;
  int unsigned          churn_codes          [        4];
  int unsigned          churn_ok = 0;
  int unsigned          churn_over = 0;
  int unsigned          churn_peak = 0;
  class_times_t         churn_worst;
  int unsigned          churn_issued         [NUM_PORTS];
  int unsigned          churn_returned       [NUM_PORTS];
  longint               churn_stalls         [NUM_PORTS];
  pending_t             churn_pending        [        $];
  int unsigned          slot_command         [MAX_CHURN];
  int unsigned          churn_loaded;
  bit                   slot_answered        [MAX_CHURN];
  logic         [  2:0] slot_code            [MAX_CHURN];

  // Short entries of every other VRF beside a long one, after the churn
  localparam int unsigned STEP_BOUND = 1300;
  localparam int unsigned MERGE_BOUND = 1756;

  string        burst_file;
  int unsigned  burst_count = 0;
  int unsigned  burst_wait;
  int unsigned  burst_drain_cycles;
  int unsigned  burst_bound;
  bit           bursting = 1'b0;
  class_times_t burst_worst;

  int           passed = 0;
  int           failed = 0;

  // A broken build can answer every cycle, so the run stops at the error limit. The message is
  // displayed rather than raised, because the compiled model stops at its first $error and the
  // pool fill would then go unreported.
  function automatic void fail(input string message);
    failed++;
    $display("capacity: error: %s", message);
    if (failed >= error_limit) begin
      $fdisplay(results, "stopped %0d", failed);
      $fclose(results);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) passed++;
    else fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle count and watchdogs
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles || cycle - last_progress > stall_cycles) begin
      $display("capacity: watchdog at cycle %0d, last progress at cycle %0d", cycle, last_progress);
      $fdisplay(results, "watchdog %0d %0d", cycle, last_progress);
      $fflush(results);
      $error("capacity: watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= address;
    @(negedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    data = apb_prdata;
    if (apb_pslverr) fail($sformatf("APB read of 0x%04h answered with an error", address));
    @(negedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    @(negedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b1;
    apb_paddr   <= address;
    apb_pwdata  <= data;
    @(negedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_pslverr) fail($sformatf("APB write of 0x%04h answered with an error", address));
    @(negedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Command stream
  // ---------------------------------------------------------------------------

  int unsigned sent = 0;
  int unsigned answered = 0;
  int unsigned outstanding_total = 0;
  int unsigned outstanding           [   NUM_VRF];
  int unsigned status_count          [         4];
  int unsigned delta_occupancy = 0;
  int unsigned full_retries = 0;
  int unsigned retry_queue           [         $];
  int unsigned tries                 [MAX_ROUTES];
  bit          sent_alone            [MAX_ROUTES];
  bit          loading = 1'b0;
  longint      load_start;
  longint      load_end;

  function automatic logic [3:0] route_vrf(input int unsigned index);
    return routes[index][7:4];
  endfunction

  function automatic bit may_send(input int unsigned index);
    logic [3:0] vrf = route_vrf(index);
    return outstanding[vrf] < VRF_OUTSTANDING && outstanding_total < TOTAL_OUTSTANDING &&
        delta_occupancy + outstanding_total < occupancy_limit;
  endfunction

  function automatic void report_refusal(input int unsigned index, input logic [2:0] code);
    logic [127:0] route = routes[index];
    $display("capacity: seq %0d (VRF %0d, 0x%08h/%0d) refused with code %0d at cycle %0d", index, route[7:4],
             route[63:32], route[13:8], code, cycle);
  endfunction

  // Sent and answered commands
  always @(posedge clk) begin
    automatic int unsigned index;
    automatic logic [2:0] code;
    if (churning) begin
      churn_handshakes();
    end else if (cmd_tvalid && cmd_tready) begin
      if (trace) $display("capacity: command seq %0d sent at cycle %0d", cmd_tdata[31:16], cycle);
      outstanding[route_vrf(int'(cmd_tdata[31:16]))]++;
      outstanding_total++;
      sent++;
    end
    if (sts_tvalid && !churning) begin
      index = sts_tdata[15:0];
      code  = sts_tdata[18:16] > 3'd3 ? 3'd3 : sts_tdata[18:16];
      status_count[code]++;
      if (!sts_tlast) fail($sformatf("status for seq %0d without sts_tlast", index));
      if (trace) $display("capacity: status seq %0d code %0d at cycle %0d", index, code, cycle);
      if (index >= route_count || outstanding[route_vrf(index)] == 0) begin
        fail($sformatf("status for seq %0d that has no command outstanding", index));
      end else begin
        outstanding[route_vrf(index)]--;
        outstanding_total--;
      end
      // Full is legal while other holds are pending, so the command goes again later
      if (code == 3'd2 && !sent_alone[index] && tries[index] < RETRY_LIMIT) begin
        $fdisplay(results, "retried %0d %0d", index, cycle);
        retry_queue.push_back(index);
        full_retries++;
      end else begin
        if (code != 3'd0) begin
          $fdisplay(results, "refused %0d %0d %0d", index, code, cycle);
          if (status_count[1] + status_count[2] + status_count[3] <= 20) report_refusal(index, code);
        end
        answered++;
      end
      last_progress <= cycle;
      if (answered % PROGRESS_STEP == 0) begin
        $display("capacity: %0d statuses at cycle %0d, delta occupancy %0d", answered, cycle, delta_occupancy);
        $fflush();
        $fflush(results);
      end
    end
  end

  task automatic send_one(input int unsigned index);
    @(negedge clk);
    if (!may_send(index)) begin
      cmd_tvalid <= 1'b0;
      do @(negedge clk); while (!may_send(index));
    end
    tries[index]++;
    sent_alone[index] = delta_occupancy == 0 && outstanding_total == 0 && tries[index] > 1;
    cmd_tvalid <= 1'b1;
    cmd_tdata  <= routes[index];
    do @(posedge clk); while (!cmd_tready);
  endtask

  // A refused command waits for the delta buffer to drain to half the occupancy limit
  function automatic bit retry_due();
    return retry_queue.size() != 0 && delta_occupancy <= occupancy_limit / 2;
  endfunction

  task automatic send_commands();
    for (int unsigned index = 0; index < route_count; index++) begin
      while (retry_due()) send_one(retry_queue.pop_front());
      send_one(index);
    end
    while (answered < route_count) begin
      @(negedge clk);
      cmd_tvalid <= 1'b0;
      if (retry_queue.size() != 0) begin
        do @(negedge clk); while (!retry_due());
        send_one(retry_queue.pop_front());
      end
    end
    @(negedge clk);
    cmd_tvalid <= 1'b0;
  endtask

  // Fill of every pool, written as a growth curve while loading
  task automatic log_pool_fill(input int unsigned routes_answered);
    logic [31:0] live;
    logic [31:0] free;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      apb_read(REG_POOL_LIVE + 16'(4 * pool), live);
      apb_read(REG_POOL_FREE + 16'(4 * pool), free);
      $fdisplay(results, "growth %0d %0d %0d %0d", routes_answered, pool, live[16:0], free[16:0]);
    end
  endtask

  task automatic poll_occupancy();
    logic [31:0] value;
    int unsigned growth_step = route_count >= 16 ? route_count / 16 : 1;
    int unsigned next_growth = growth_step;
    while (loading) begin
      apb_read(REG_DELTA_OCC, value);
      delta_occupancy = value[8:0];
      if (answered >= next_growth) begin
        log_pool_fill(answered);
        next_growth += growth_step;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup sample
  // ---------------------------------------------------------------------------

  int unsigned lookups_issued  [NUM_PORTS];
  int unsigned lookups_returned[NUM_PORTS];

  function automatic int unsigned lookup_index(input int port, input int unsigned order);
    return order * NUM_PORTS + port;
  endfunction

  function automatic int unsigned port_share(input int port);
    return (lookup_count + NUM_PORTS - 1 - port) / NUM_PORTS;
  endfunction

  always @(posedge clk) begin
    automatic int unsigned index;
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookup_credit_return[port] <= lookup_rsp_valid[port];
      if (lookup_rsp_valid[port] && churning) begin
        if (lookup_rsp_tag[port] != 8'(churn_returned[port]))
          fail($sformatf("port %0d churn result %0d carries tag %0d", port, churn_returned[port], lookup_rsp_tag[port]
               ));
        churn_returned[port]++;
        last_progress <= cycle;
      end else if (lookup_rsp_valid[port]) begin
        index = lookup_index(port, lookups_returned[port]);
        if (lookup_rsp_tag[port] != 8'(lookups_returned[port]))
          fail($sformatf("port %0d result %0d carries tag %0d", port, lookups_returned[port], lookup_rsp_tag[port]));
        $fdisplay(results, "lookup %0d %0d %08h %0d %0d %0d", index, lookups[index][35:32], lookups[index][31:0],
                  lookup_rsp_hit[port], lookup_rsp_nh[port], lookup_rsp_len[port]);
        lookups_returned[port]++;
        last_progress <= cycle;
      end
    end
  end

  task automatic send_lookups(input int port);
    for (int unsigned order = 0; order < port_share(port); order++) begin
      @(negedge clk);
      lookup_req_valid[port] <= 1'b1;
      lookup_req_vrf[port]   <= lookups[lookup_index(port, order)][35:32];
      lookup_req_addr[port]  <= lookups[lookup_index(port, order)][31:0];
      lookup_req_tag[port]   <= 8'(order);
      do @(posedge clk); while (!lookup_req_ready[port]);
      lookups_issued[port]++;
    end
    @(negedge clk);
    lookup_req_valid[port] <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sustained churn
  // ---------------------------------------------------------------------------

  function automatic int unsigned length_class(input int unsigned length);
    if (length == 0) return 0;
    if (length <= 9) return 1;
    if (length <= 15) return 2;
    if (length <= 24) return 3;
    return 4;
  endfunction

  function automatic string class_name(input int unsigned index);
    case (index)
      0: return "len0";
      1: return "len1_9";
      2: return "len10_15";
      3: return "len16_24";
      default: return "len25_32";
    endcase
  endfunction

  function automatic string churn_key(input logic [127:0] word);
    return $sformatf("VRF %0d %0d.%0d.%0d.%0d/%0d", word[7:4], word[63:56], word[55:48], word[47:40], word[39:32],
                     word[13:8]);
  endfunction

  function automatic void churn_error(input string message);
    churn_over++;
    if (churn_over <= LISTED_ERRORS) $display("capacity: error: %s", message);
  endfunction

  // One command in flight, so the seq is the slot and the status needs no lookup
  function automatic void churn_handshakes();
    int unsigned slot;
    logic [127:0] word;
    string key;
    if (sts_tvalid) begin
      slot = sts_tdata[15:0];
      if (slot >= churn_sent || slot_answered[slot]) begin
        churn_error($sformatf("churn status for seq %0d that has no command outstanding", slot));
      end else begin
        word                = churn[slot_command[slot]];
        slot_answered[slot] = 1'b1;
        slot_code[slot]     = sts_tdata[18:16] > 3'd3 ? 3'd3 : sts_tdata[18:16];
        churn_codes[slot_code[slot]]++;
        $fdisplay(results, "%s %0d %0d %0d %0d %0d", bursting ? "burst_status" : "churn_status", slot,
                  slot_command[slot], word[3:0], word[13:8], slot_code[slot]);
        if (slot_code[slot] == 3'd0) begin
          churn_pending.push_back(pending_t'{slot_command[slot], word[13:8], word[7:4], word[63:32], cycle});
        end else begin
          key = churn_key(word);
          churn_error($sformatf("churn command %0d (%s) refused, code %0d", slot_command[slot], key, slot_code[slot]));
        end
      end
      last_progress = cycle;
    end
  endfunction

  // Retirements are watched on the delta buffer itself, because the MERGES counter does not name
  // the entry. The key is registered one cycle after the merge engine's request, so the request
  // cycle is the cycle before the one seen here.
  always @(negedge clk) begin
    automatic logic [3:0] vrf;
    automatic logic [31:0] prefix;
    automatic int unsigned length;
    automatic int position;
    automatic longint took;
    if (churning && u_dut.u_core.u_delta_buf.retire_q) begin
      vrf      = u_dut.u_core.u_delta_buf.retire_key_q.vrf;
      prefix   = u_dut.u_core.u_delta_buf.retire_key_q.prefix;
      length   = u_dut.u_core.u_delta_buf.retire_key_q.len;
      position = -1;
      foreach (churn_pending[index]) begin
        if (position < 0 && churn_pending[index].vrf == vrf && churn_pending[index].prefix == prefix &&
            churn_pending[index].length == length)
          position = index;
      end
      if (position < 0) begin
        churn_error(
            $sformatf(
            "retirement of VRF %0d 0x%08h/%0d at cycle %0d with no command pending", vrf, prefix, length, cycle - 1));
      end else if (bursting) begin
        took = cycle - 1 - churn_pending[position].commit;
        if (took > burst_worst[length_class(length)]) burst_worst[length_class(length)] = took;
        $fdisplay(results, "burst_retire %0d %0d %0d %0d", churn_pending[position].command - churn_loaded, length,
                  churn_pending[position].commit, took);
        if (length_class(length) == TARGET_CLASS && took > burst_bound)
          churn_error($sformatf(
                      "burst command %0d (VRF %0d 0x%08h/%0d) retired %0d cycles after its commit, over %0d",
                      churn_pending[position].command - churn_loaded,
                      vrf,
                      prefix,
                      length,
                      took,
                      burst_bound
                      ));
        churn_pending.delete(position);
      end else begin
        took = cycle - 1 - churn_pending[position].commit;
        churn_ok++;
        if (took > churn_worst[length_class(length)]) churn_worst[length_class(length)] = took;
        $fdisplay(results, "churn_retire %0d %0d %0d %0d", churn_pending[position].command, length,
                  churn_pending[position].commit, took);
        if (length_class(length) == TARGET_CLASS && took > retire_limit)
          churn_error($sformatf(
                      "churn command %0d (VRF %0d 0x%08h/%0d) retired %0d cycles after its commit, over %0d",
                      churn_pending[position].command,
                      vrf,
                      prefix,
                      length,
                      took,
                      retire_limit
                      ));
        churn_pending.delete(position);
      end
    end
  end

  // Every port offers a request in every cycle
  task automatic saturate_port(input int port);
    int unsigned order = churn_issued[port];
    while (churn_lookups && churning) begin
      @(negedge clk);
      lookup_req_valid[port] <= 1'b1;
      lookup_req_vrf[port]   <= lookups[(order*NUM_PORTS+port)%lookup_count][35:32];
      lookup_req_addr[port]  <= lookups[(order*NUM_PORTS+port)%lookup_count][31:0];
      lookup_req_tag[port]   <= 8'(order);
      @(posedge clk);
      while (!lookup_req_ready[port]) begin
        churn_stalls[port]++;
        @(posedge clk);
      end
      churn_issued[port]++;
      order++;
    end
    @(negedge clk);
    lookup_req_valid[port] <= 1'b0;
  endtask

  task automatic poll_churn_occupancy();
    logic [31:0] value;
    while (churn_polling) begin
      apb_read(REG_DELTA_OCC, value);
      if (value[8:0] > churn_peak) churn_peak = value[8:0];
    end
  endtask

  task automatic send_churn(input int unsigned index);
    int unsigned slot = churn_sent;
    logic [127:0] word = churn[index];
    longint sent_cycle;
    slot_command[slot]  = index;
    slot_answered[slot] = 1'b0;
    word[31:16]         = 16'(slot);
    @(negedge clk);
    cmd_tvalid <= 1'b1;
    cmd_tdata  <= word;
    do @(posedge clk); while (!cmd_tready);
    churn_sent++;
    sent_cycle = cycle;
    @(negedge clk);
    cmd_tvalid <= 1'b0;
    while (!slot_answered[slot] && cycle - sent_cycle < churn_period) @(negedge clk);
    if (!slot_answered[slot]) begin
      churn_error(
          $sformatf(
          "churn command %0d (%s) has no status %0d cycles after it was sent", index, churn_key(word), churn_period));
      slot_answered[slot] = 1'b1;
      slot_code[slot]     = 3'd7;
    end
  endtask

  // Every port saturated from some cycles before the first command until all results are back
  task automatic start_lookups();
    churn_lookups = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int port_number = port;
      fork
        saturate_port(port_number);
      join_none
    end
    repeat (300) @(negedge clk);
  endtask

  task automatic stop_lookups();
    churn_lookups = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int port_number = port;
      wait (churn_returned[port_number] == churn_issued[port_number]);
    end
    repeat (64) @(negedge clk);
  endtask

  function automatic void report_unretired(input string phase, input int unsigned first);
    foreach (churn_pending[position]) begin
      churn_error($sformatf(
                  "%s command %0d (VRF %0d 0x%08h/%0d) committed at cycle %0d never retired",
                  phase,
                  churn_pending[position].command - first,
                  churn_pending[position].vrf,
                  churn_pending[position].prefix,
                  churn_pending[position].length,
                  churn_pending[position].commit
                  ));
      $fdisplay(results, "%s_unretired %0d", phase, churn_pending[position].command - first);
    end
  endfunction

  function automatic string worst_fields(input class_times_t worst);
    string fields = "";
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (worst[class_index] < 0) fields = {fields, $sformatf(" worst_%s=none", class_name(class_index))};
      else fields = {fields, $sformatf(" worst_%s=%0d", class_name(class_index), worst[class_index])};
    end
    return fields;
  endfunction

  // A refused command is sent again in the next period in place of a new one, because the
  // fallbacks of the later deletes count on it
  task automatic run_churn();
    longint slot_start;
    longint begin_cycle;
    longint drain_start;
    int unsigned index = 0;
    logic [31:0] value;
    logic [31:0] peak;

    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) churn_worst[class_index] = -1;
    apb_write(REG_DELTA_PEAK, 32'd0);
    churning = 1'b1;
    start_lookups();

    churn_polling = 1'b1;
    begin_cycle   = cycle;
    fork
      poll_churn_occupancy();
      begin
        while (churn_sent < churn_count && index < churn_count) begin
          slot_start = cycle;
          send_churn(index);
          if (slot_code[churn_sent-1] == 3'd0) index++;
          else churn_retried++;
          if (churn_sent % 50 == 0)
            $display(
                "capacity: %0d churn commands sent at cycle %0d, delta occupancy peak %0d",
                churn_sent,
                cycle,
                churn_peak
            );
          while (cycle - slot_start < churn_period) @(negedge clk);
        end
        $fdisplay(results, "cycles churn %0d", cycle - begin_cycle);

        drain_start = cycle;
        while (churn_pending.size() != 0 && cycle - drain_start < churn_drain_cycles) @(negedge clk);
        churn_polling = 1'b0;
      end
    join
    stop_lookups();
    apb_read(REG_DELTA_OCC, value);
    apb_read(REG_DELTA_PEAK, peak);
    churning = 1'b0;

    report_unretired("churn", 0);
    if (value[8:0] != 0) churn_error($sformatf("delta buffer holds %0d entries after the churn", value[8:0]));
    if (peak[8:0] < churn_peak)
      churn_error($sformatf("DELTA_PEAK reads %0d, DELTA_OCC was seen at %0d", peak[8:0], churn_peak));
    if (peak[8:0] > churn_peak) churn_peak = peak[8:0];
    report_churn(cycle - begin_cycle);

    // Fill after the churn
    repeat (RECLAIM_CYCLES) @(negedge clk);
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      logic [31:0] live;
      logic [31:0] free;
      apb_read(REG_POOL_LIVE + 16'(4 * pool), live);
      apb_read(REG_POOL_FREE + 16'(4 * pool), free);
      $fdisplay(results, "churn_pool %0d %0d %0d", pool, live[16:0], free[16:0]);
    end
  endtask

  task automatic report_churn(input longint span);
    string  line;
    longint lookups_total = 0;
    longint stalls_total = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookups_total += churn_returned[port];
      stalls_total += churn_stalls[port];
      $fdisplay(results, "churn_port %0d %0d %0d", port, churn_returned[port], churn_stalls[port]);
    end
    line = $sformatf(
        "commands=%0d cycles=%0d ok=%0d full=%0d quota=%0d malformed=%0d retried=%0d peak_occupancy=%0d",
        churn_sent,
        span,
        churn_ok,
        churn_codes[2],
        churn_codes[1],
        churn_codes[3],
        churn_retried,
        churn_peak
    );
    line = {line, worst_fields(churn_worst)};
    line = {line, $sformatf(" lookups=%0d stalls=%0d errors=%0d", lookups_total, stalls_total, churn_over)};
    $display("sustained-summary %s", line);
    $fdisplay(results, "sustained-summary %s", line);
    check(churn_over == 0, $sformatf(
          "%0d churn errors (refusals, retire times over %0d, unretired entries)", churn_over, retire_limit));
  endtask

  // ---------------------------------------------------------------------------
  // Burst beside a long entry
  // ---------------------------------------------------------------------------

  // The burst commands follow the churn commands in the churn array, and go
  // through the same status and retirement monitors
  task automatic run_burst();
    longint begin_cycle;
    longint drain_start;
    int unsigned errors_before = churn_over;
    string line;

    // Churn entries left over were reported with the churn
    churn_pending.delete();
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) burst_worst[class_index] = -1;
    churning = 1'b1;
    bursting = 1'b1;
    start_lookups();

    // The long entry, then one short entry of every other VRF once its steps run
    begin_cycle = cycle;
    send_churn(churn_loaded);
    repeat (burst_wait) @(negedge clk);
    for (int unsigned index = 1; index < burst_count; index++) send_churn(churn_loaded + index);
    $display("capacity: burst of %0d short entries committed by cycle %0d", burst_count - 1, cycle);

    drain_start = cycle;
    while (churn_pending.size() != 0 && cycle - drain_start < burst_drain_cycles) @(negedge clk);
    $fdisplay(results, "cycles burst %0d", cycle - begin_cycle);
    stop_lookups();
    bursting = 1'b0;
    churning = 1'b0;

    report_unretired("burst", churn_loaded);
    churn_pending.delete();

    line = $sformatf("commands=%0d bound=%0d", burst_count, burst_bound);
    line = {line, worst_fields(burst_worst)};
    line = {line, $sformatf(" errors=%0d", churn_over - errors_before)};
    $display("burst-summary %s", line);
    $fdisplay(results, "burst-summary %s", line);
    check(
        churn_over == errors_before, $sformatf(
        "%0d burst errors (refusals, retire times over %0d, unretired entries)", churn_over - errors_before, burst_bound
        ));
  endtask

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  task automatic report_pools();
    logic [31:0] value;
    logic [31:0] free;
    logic [31:0] charged;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      apb_read(REG_POOL_LIVE + 16'(4 * pool), value);
      apb_read(REG_POOL_FREE + 16'(4 * pool), free);
      apb_read(REG_POOL_CHARGED + 16'(4 * pool), charged);
      $fdisplay(results, "pool %0d %0d %0d %0d", pool, value[16:0], free[16:0], charged[16:0]);
    end
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        apb_read(REG_POOL_USAGE + 16'(32 * vrf + 4 * pool), value);
        $fdisplay(results, "usage %0d %0d %0d %0d", vrf, pool, value[15:0], value[31:16]);
      end
    end
  endtask

  task automatic report_counter(input string name, input logic [15:0] address, output logic [31:0] value);
    apb_read(address, value);
    $fdisplay(results, "counter %s %0d", name, value);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    logic   [31:0] value;
    logic   [31:0] ok_count;
    logic   [31:0] merges;
    longint        drain_start;
    bit            drained;

    if (!$value$plusargs("routes=%s", routes_file)) $fatal(1, "capacity: +routes= is missing");
    if (!$value$plusargs("lookups=%s", lookups_file)) $fatal(1, "capacity: +lookups= is missing");
    if (!$value$plusargs("results=%s", results_file)) $fatal(1, "capacity: +results= is missing");
    if (!$value$plusargs("count=%d", route_count)) route_count = MAX_ROUTES;
    if (!$value$plusargs("lookup_count=%d", lookup_count)) lookup_count = 8192;
    if (!$value$plusargs("occupancy=%d", occupancy_limit)) occupancy_limit = 32;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400_000_000;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 2_000_000;
    if (!$value$plusargs("errors=%d", error_limit)) error_limit = 20;
    if ($value$plusargs("churn=%s", churn_file) && !$value$plusargs("churn_count=%d", churn_count)) churn_count = 300;
    if (!$value$plusargs("period=%d", churn_period)) churn_period = 4000;
    if (!$value$plusargs("retire_limit=%d", retire_limit)) retire_limit = 16000;
    if (!$value$plusargs("churn_drain=%d", churn_drain_cycles)) churn_drain_cycles = 400_000;
    if ($value$plusargs("burst=%s", burst_file) && !$value$plusargs("burst_count=%d", burst_count)) burst_count = 16;
    if (!$value$plusargs("burst_wait=%d", burst_wait)) burst_wait = 2000;
    if (!$value$plusargs("burst_drain=%d", burst_drain_cycles)) burst_drain_cycles = 4_000_000;

    // The specification's bound for a short entry: one whole step, the entry in merge at its commit and those
    // taken after it (at most the other short entries), and its own merge
    burst_bound = STEP_BOUND + (burst_count - 2) * MERGE_BOUND + MERGE_BOUND;
    trace = $test$plusargs("trace");
    if (route_count > MAX_ROUTES || lookup_count > MAX_LOOKUPS || churn_count + burst_count > MAX_CHURN)
      $fatal(1, "capacity: counts above the arrays");

    for (int index = 0; index < MAX_ROUTES; index++) routes[index] = 'x;
    for (int index = 0; index < MAX_LOOKUPS; index++) lookups[index] = 'x;
    $readmemh(routes_file, routes, 0, route_count - 1);
    $readmemh(lookups_file, lookups, 0, lookup_count - 1);
    if (churn_count != 0) begin
      for (int index = 0; index < MAX_CHURN; index++) churn[index] = 'x;
      $readmemh(churn_file, churn, 0, churn_count - 1);
      for (int index = 0; index < churn_count; index++)
      if ($isunknown(churn[index])) $fatal(1, "capacity: %s has fewer than %0d commands", churn_file, churn_count);
    end
    churn_loaded = churn_count;
    if (burst_count != 0) begin
      if (churn_count == 0) for (int index = 0; index < MAX_CHURN; index++) churn[index] = 'x;
      $readmemh(burst_file, churn, churn_count, churn_count + burst_count - 1);
      for (int index = churn_count; index < churn_count + burst_count; index++)
      if ($isunknown(churn[index])) $fatal(1, "capacity: %s has fewer than %0d commands", burst_file, burst_count);
    end
    for (int index = 0; index < route_count; index++)
    if ($isunknown(routes[index])) $fatal(1, "capacity: %s has fewer than %0d routes", routes_file, route_count);
    for (int index = 0; index < lookup_count; index++)
    if ($isunknown(lookups[index])) $fatal(1, "capacity: %s has fewer than %0d lookups", lookups_file, lookup_count);
    results = $fopen(results_file, "w");
    if (results == 0) $fatal(1, "capacity: cannot write %s", results_file);
    $fdisplay(results, "start %0d %0d %0d", route_count, lookup_count, occupancy_limit);

    // Reset and initialization
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    do apb_read(REG_STATUS, value); while (!value[0]);
    $fdisplay(results, "cycles init %0d", cycle);
    $display("capacity: initialized at cycle %0d", cycle);
    repeat (2) @(posedge clk);
    check(cmd_tready === 1'b1, "cmd_tready low two cycles after initialization");

    // Full table load
    load_start    = cycle;
    last_progress = cycle;
    loading       = 1'b1;
    fork
      poll_occupancy();
      begin
        send_commands();
        load_end = cycle;
        loading  = 1'b0;
      end
    join
    $fdisplay(results, "cycles load %0d", load_end - load_start);
    $fdisplay(results, "statuses %0d %0d %0d %0d", status_count[0], status_count[1], status_count[2], status_count[3]);
    $fdisplay(results, "retries %0d", full_retries);
    $display("capacity: %0d commands answered in %0d cycles", answered, load_end - load_start);
    check(status_count[0] == route_count, $sformatf(
          "%0d of %0d commands ok (quota %0d, full %0d, malformed %0d)",
          status_count[0],
          route_count,
          status_count[1],
          status_count[2],
          status_count[3]
          ));

    // Merge engine drains the delta buffer
    drain_start = cycle;
    do begin
      repeat (64) @(negedge clk);
      apb_read(REG_DELTA_OCC, value);
      last_progress = cycle;
    end while (value[8:0] != 0 && cycle - drain_start < stall_cycles);
    $fdisplay(results, "cycles drain %0d", cycle - drain_start);
    drained = value[8:0] == 0;
    check(drained, $sformatf("delta buffer holds %0d entries after the drain", value[8:0]));

    // Replaced blocks return to the free lists some cycles after the last retirement
    repeat (RECLAIM_CYCLES) @(negedge clk);

    // Fill and counters
    report_pools();
    report_counter("STS_OK", REG_STS_OK, ok_count);
    report_counter("STS_QUOTA", REG_STS_QUOTA, value);
    report_counter("STS_FULL", REG_STS_FULL, value);
    report_counter("STS_MALFORMED", REG_STS_MALFORMED, value);
    report_counter("MERGES", REG_MERGES, merges);
    report_counter("DELTA_PEAK", REG_DELTA_PEAK, value);
    check(ok_count == status_count[0], $sformatf("STS_OK reads %0d, %0d ok statuses seen", ok_count, status_count[0]));
    check(merges == status_count[0], $sformatf("MERGES reads %0d after %0d ok adds", merges, status_count[0]));

    // Lookup sample against the loaded table
    last_progress = cycle;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int port_number = port;
      fork
        send_lookups(port_number);
      join_none
    end
    wait fork;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int port_number = port;
      wait (lookups_returned[port_number] == port_share(port_number));
    end
    check(1'b1, "lookup sample returned");

    // Sustained churn on the loaded table
    if (churn_count != 0 && drained) begin
      $fdisplay(results, "churn_start %0d %0d %0d %0d", churn_count, churn_period, retire_limit, cycle);
      $display("capacity: churn of %0d commands, one every %0d cycles, from cycle %0d", churn_count, churn_period,
               cycle);
      last_progress = cycle;
      run_churn();
    end else if (churn_count != 0) begin
      $display("capacity: churn skipped, because the delta buffer did not drain after the load");
      $fdisplay(results, "churn_skipped");
    end

    // Short entries of 15 VRFs beside a long one
    if (burst_count != 0 && drained) begin
      $fdisplay(results, "burst_start %0d %0d %0d %0d", burst_count, burst_wait, burst_bound, cycle);
      $display("capacity: burst of %0d commands from cycle %0d", burst_count, cycle);
      last_progress = cycle;
      run_burst();
    end else if (burst_count != 0) begin
      $display("capacity: burst skipped, because the delta buffer did not drain after the load");
      $fdisplay(results, "burst_skipped");
    end

    $fdisplay(results, "cycles total %0d", cycle);
    $fdisplay(results, "end");
    $fclose(results);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
