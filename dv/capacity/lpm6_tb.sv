// =============================================================================
// lpm6_tb.sv : full-table load of the lpm6 build
// =============================================================================

`timescale 1ns / 1ps

module tb;

  localparam int unsigned MAX_ROUTES = 65536;
  localparam int unsigned MAX_LOOKUPS = 65536;
  localparam int unsigned MAX_CHURN = 4096;
  localparam int unsigned L6_LATENCY = 110;
  localparam int unsigned CREDITS = 128;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_VRF = 16;
  localparam int unsigned NUM_POOLS = 29;
  localparam int unsigned VRF_OUTSTANDING = 2;
  localparam int unsigned TOTAL_OUTSTANDING = 8;
  localparam int unsigned PROGRESS_STEP = 2048;
  localparam int unsigned REPORT_CYCLES = 100_000;
  localparam int unsigned RECLAIM_CYCLES = 1024;
  localparam int unsigned RETRY_LIMIT = 64;
  localparam int unsigned ALONE_AFTER = 8;
  localparam int unsigned RETRY_WAIT = 256;
  localparam int unsigned LISTED_REFUSALS = 20;
  localparam int unsigned BURST_COUNT = 17;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_POOL_SELECT = 16'h0040;
  localparam logic [15:0] REG_POOL_PAGES = 16'h0044;
  localparam logic [15:0] REG_POOL_FREE = 16'h0048;
  localparam logic [15:0] REG_POOL_OWNED = 16'h004C;
  localparam logic [15:0] REG_POOL_HELD = 16'h0050;
  localparam logic [15:0] REG_VRF_ROUTES = 16'h0200;
  localparam logic [15:0] REG_LOOKUPS = 16'h0500;
  localparam logic [15:0] REG_HITS = 16'h0504;
  localparam logic [15:0] REG_STS_OK = 16'h0540;
  localparam logic [15:0] REG_STS_QUOTA = 16'h0544;
  localparam logic [15:0] REG_STS_FULL = 16'h0548;
  localparam logic [15:0] REG_STS_MALFORMED = 16'h054C;
  localparam logic [15:0] REG_MERGES = 16'h0550;
  localparam logic [15:0] REG_DELTA_OCC = 16'h0554;
  localparam logic [15:0] REG_DELTA_PEAK = 16'h0558;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NUM_PORTS-1:0]        lookup_req_valid = '0;
  logic [NUM_PORTS-1:0]        lookup_req_ready;
  logic [NUM_PORTS-1:0][  3:0] lookup_req_vrf = '0;
  logic [NUM_PORTS-1:0][127:0] lookup_req_addr = '0;
  logic [NUM_PORTS-1:0][  7:0] lookup_req_tag = '0;
  logic [NUM_PORTS-1:0]        lookup_rsp_valid;
  logic [NUM_PORTS-1:0]        lookup_rsp_hit;
  logic [NUM_PORTS-1:0][ 13:0] lookup_rsp_nh;
  logic [NUM_PORTS-1:0][  7:0] lookup_rsp_len;
  logic [NUM_PORTS-1:0][  7:0] lookup_rsp_tag;
  logic [NUM_PORTS-1:0]        lookup_credit_return = '0;

  logic                        cmd_tvalid = 1'b0;
  logic                        cmd_tready;
  logic [        127:0]        cmd_tdata = '0;
  logic                        cmd_tlast = 1'b0;
  logic                        sts_tvalid;
  logic [         31:0]        sts_tdata;
  logic                        sts_tlast;

  logic                        apb_psel = 1'b0;
  logic                        apb_penable = 1'b0;
  logic                        apb_pwrite = 1'b0;
  logic [         15:0]        apb_paddr = '0;
  logic [         31:0]        apb_pwdata = '0;
  logic [         31:0]        apb_prdata;
  logic                        apb_pready;
  logic                        apb_pslverr;

  // Credits are set above L + 1, so that a port whose results return its credits is never held
  // back. The top's default of 32 would hold a port on its own to 32 lookups in 112 cycles.
  chn_lpm6_top #(
      .CREDITS(CREDITS)
  ) u_dut (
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
      .cmd_tlast           (cmd_tlast),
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

  logic        [255:0] routes          [ MAX_ROUTES];
  logic        [131:0] lookups         [MAX_LOOKUPS];
  string               routes_file;
  string               lookups_file;
  string               results_file;
  int unsigned         route_count;
  int unsigned         lookup_count;
  int unsigned         occupancy_limit;
  longint              watchdog_cycles;
  longint              stall_cycles;
  int unsigned         error_limit;
  int                  results;

  int                  passed = 0;
  int                  failed = 0;

  // Failures are displayed rather than raised, because the compiled model stops at its first
  // $error and the pool fill would then go unreported.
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

  // A file in the folder of another
  function automatic string sibling_file(input string path, input string name);
    for (int position = path.len() - 1; position >= 0; position--)
    if (path[position] == "/") return {path.substr(0, position), name};
    return name;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle count and watchdog
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles || cycle - last_progress > stall_cycles) begin
      $display("capacity: watchdog at cycle %0d, last progress at cycle %0d", cycle, last_progress);
      $fdisplay(results, "watchdog %0d %0d", cycle, last_progress);
      $fclose(results);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= address;
    apb_pwdata  <= wdata;
    @(negedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    if (apb_pslverr) fail($sformatf("APB access of 0x%04h answered with an error", address));
    @(negedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    apb_access(1'b0, address, '0, data);
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, address, data, unused);
  endtask

  // ---------------------------------------------------------------------------
  // Command stream
  // ---------------------------------------------------------------------------

  int unsigned sent = 0;
  int unsigned command_index = 0;
  int unsigned answered = 0;
  int unsigned outstanding_total = 0;
  int unsigned outstanding           [   NUM_VRF];
  int unsigned status_count          [         4];
  int unsigned delta_occupancy = 0;
  int unsigned full_retries = 0;
  longint      hold_off_until = 0;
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
    return outstanding[route_vrf(index)] < VRF_OUTSTANDING && outstanding_total < TOTAL_OUTSTANDING &&
        delta_occupancy + outstanding_total < occupancy_limit && cycle >= hold_off_until;
  endfunction

  always @(posedge clk) begin
    automatic int unsigned index;
    automatic logic [2:0] code;

    if (cmd_tvalid && cmd_tready && cmd_tlast && !churning) begin
      outstanding[route_vrf(command_index)]++;
      outstanding_total++;
      sent++;
    end

    if (sts_tvalid && !churning) begin
      index = sts_tdata[15:0];
      code  = sts_tdata[18:16] > 3'd3 ? 3'd3 : sts_tdata[18:16];
      if (!sts_tlast) fail($sformatf("status for seq %0d without sts_tlast", index));
      if (index >= route_count || outstanding[route_vrf(index)] == 0) begin
        fail($sformatf("status for seq %0d that has no command outstanding", index));
      end else begin
        outstanding[route_vrf(index)]--;
        outstanding_total--;
      end
      status_count[code]++;

      // Full is legal while other holds are pending, so the command goes again later
      if (code == 3'd2 && !sent_alone[index] && tries[index] < RETRY_LIMIT) begin
        $fdisplay(results, "retried %0d %0d", index, cycle);
        hold_off_until = cycle + RETRY_WAIT;
        retry_queue.push_back(index);
        full_retries++;
      end else begin
        if (code != 3'd0) begin
          $fdisplay(results, "refused %0d %0d %0d %0d %0d", index, route_vrf(index), routes[index][15:8], code, cycle);
          if (status_count[1] + status_count[2] + status_count[3] <= LISTED_REFUSALS)
            $display(
                "capacity: seq %0d (VRF %0d, %032h/%0d) refused with code %0d at cycle %0d",
                index,
                route_vrf(
                    index
                ),
                routes[index][255:128],
                routes[index][15:8],
                code,
                cycle
            );
        end
        answered++;
        if (answered % PROGRESS_STEP == 0) begin
          $display("capacity: %0d commands answered at cycle %0d, delta occupancy %0d", answered, cycle,
                   delta_occupancy);
          $fflush();
        end
      end
      last_progress <= cycle;
    end
  end

  // Two beats, the prefix last
  task automatic send_frame(input logic [255:0] word);
    cmd_tvalid <= 1'b1;
    cmd_tdata  <= word[127:0];
    cmd_tlast  <= 1'b0;
    do @(posedge clk); while (!cmd_tready);
    @(negedge clk);
    cmd_tdata <= word[255:128];
    cmd_tlast <= 1'b1;
    do @(posedge clk); while (!cmd_tready);
    @(negedge clk);
    cmd_tvalid <= 1'b0;
    cmd_tlast  <= 1'b0;
  endtask

  task automatic send_one(input int unsigned index);
    @(negedge clk);
    if (!may_send(index)) begin
      cmd_tvalid <= 1'b0;
      do @(negedge clk); while (!may_send(index));
    end
    tries[index]++;
    sent_alone[index] = quiet() && tries[index] > 1;

    command_index = index;
    send_frame(routes[index]);
  endtask

  // After a full answer nothing is sent for a while, because the holds free up no faster than the
  // merge engine retires entries and reclaims their pages. A command that keeps coming back full is
  // sent alone into an empty delta buffer, where a full answer is final.
  function automatic bit quiet();
    return delta_occupancy == 0 && outstanding_total == 0;
  endfunction

  function automatic bit retry_due();
    return retry_queue.size() != 0 && cycle >= hold_off_until && (tries[retry_queue[0]] < ALONE_AFTER || quiet());
  endfunction

  task automatic send_retries();
    while (retry_queue.size() != 0) begin
      @(negedge clk);
      while (!retry_due()) @(negedge clk);
      send_one(retry_queue.pop_front());
    end
  endtask

  task automatic send_commands();
    for (int unsigned index = 0; index < route_count; index++) begin
      send_retries();
      send_one(index);
    end
    while (answered < route_count) begin
      @(negedge clk);
      send_retries();
    end
  endtask

  task automatic poll_occupancy();
    logic [31:0] value;
    longint next_report = cycle + REPORT_CYCLES;
    while (loading) begin
      apb_read(REG_DELTA_OCC, value);
      delta_occupancy = value[8:0];
      if (cycle >= next_report) begin
        $display("capacity: cycle %0d, %0d answered, statuses %0d %0d %0d %0d, delta occupancy %0d", cycle, answered,
                 status_count[0], status_count[1], status_count[2], status_count[3], delta_occupancy);
        $fflush();
        next_report += REPORT_CYCLES;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  int unsigned lookups_issued  [NUM_PORTS];
  int unsigned lookups_returned[NUM_PORTS];
  longint      first_accept    [NUM_PORTS];
  longint      last_accept     [NUM_PORTS];
  longint      lookup_stalls   [NUM_PORTS];

  function automatic int unsigned port_share(input int port);
    return (lookup_count + NUM_PORTS - 1 - port) / NUM_PORTS;
  endfunction

  function automatic int unsigned lookup_index(input int port, input int unsigned order);
    return order * NUM_PORTS + port;
  endfunction

  always @(posedge clk) begin
    automatic int unsigned index;
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookup_credit_return[port] <= lookup_rsp_valid[port];

      if (churning) begin
        if (lookup_req_valid[port] && lookup_req_ready[port]) churn_accepted[port]++;
        else if (lookup_req_valid[port]) churn_stalls[port]++;
        if (lookup_rsp_valid[port]) begin
          if (lookup_rsp_tag[port] != 8'(churn_returned[port]))
            fail($sformatf("port %0d churn result %0d carries tag %0d", port, churn_returned[port], lookup_rsp_tag[port]
                 ));
          churn_returned[port]++;
        end
      end else if (lookup_req_valid[port] && lookup_req_ready[port]) begin
        if (lookups_issued[port] == 0) first_accept[port] = cycle;
        last_accept[port] = cycle;
        lookups_issued[port]++;
      end else if (lookup_req_valid[port]) begin
        lookup_stalls[port]++;
      end

      if (lookup_rsp_valid[port] && !churning) begin
        index = lookup_index(port, lookups_returned[port]);
        if (lookups_returned[port] >= port_share(port))
          fail($sformatf("port %0d returned a result with no lookup outstanding", port));
        else if (lookup_rsp_tag[port] != 8'(lookups_returned[port]))
          fail($sformatf("port %0d result %0d carries tag %0d", port, lookups_returned[port], lookup_rsp_tag[port]));
        $fdisplay(results, "lookup %0d %0d %0d %0d %0d", index, port, lookup_rsp_hit[port], lookup_rsp_nh[port],
                  lookup_rsp_len[port]);
        lookups_returned[port]++;
        last_progress <= cycle;
      end
    end
  end

  // The port keeps its valid asserted throughout, so every cycle without an accept is a stall
  task automatic send_lookups(input int port);
    @(negedge clk);
    for (int unsigned order = 0; order < port_share(port); order++) begin
      lookup_req_valid[port] <= 1'b1;
      lookup_req_vrf[port]   <= lookups[lookup_index(port, order)][131:128];
      lookup_req_addr[port]  <= lookups[lookup_index(port, order)][127:0];
      lookup_req_tag[port]   <= 8'(order);
      do @(posedge clk); while (!lookup_req_ready[port]);
      @(negedge clk);
    end
    lookup_req_valid[port] <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sustained churn
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned  command;
    logic [3:0]   vrf;
    logic [7:0]   length;
    logic [127:0] prefix;
    longint       commit;
  } pending_t;

  logic        [255:0] churn                [MAX_CHURN];
  string               churn_file;
  int unsigned         churn_count = 0;
  int unsigned         churn_period;
  longint              churn_drain_cycles;
  bit                  churning = 1'b0;
  bit                  churn_lookups = 1'b0;
  bit                  churn_waiting = 1'b0;
  logic        [  2:0] churn_code;
  int unsigned         churn_sent = 0;
  int unsigned         churn_refused = 0;
  int unsigned         churn_returned       [NUM_PORTS];
  int unsigned         churn_accepted       [NUM_PORTS];
  longint              churn_stalls         [NUM_PORTS];
  pending_t            churn_pending        [        $];

  logic        [255:0] burst                [BURST_COUNT];
  string               burst_file;
  int unsigned         burst_wait;
  longint              burst_drain_cycles;
  bit                  bursting = 1'b0;
  int unsigned         burst_answered = 0;
  int unsigned         burst_refused = 0;
  longint              burst_commit         [BURST_COUNT];

  // The statuses of the churn come one at a time, so the seq needs no table
  always @(posedge clk) begin
    if (churning && sts_tvalid) begin
      churn_code    <= sts_tdata[18:16] > 3'd3 ? 3'd3 : sts_tdata[18:16];
      churn_waiting <= 1'b0;
      last_progress <= cycle;
    end
  end

  // The burst's commands go back to back, so its statuses are matched by seq
  always @(posedge clk) begin
    automatic int unsigned index;
    if (bursting && sts_tvalid) begin
      index = sts_tdata[15:0];
      if (index >= BURST_COUNT || burst_commit[index] >= 0) begin
        fail($sformatf("burst status for seq %0d that has no command outstanding", index));
      end else begin
        burst_commit[index] = cycle;
        burst_answered++;
        $fdisplay(results, "burst_status %0d %0d %0d %0d %0d", index, burst[index][7:4], burst[index][15:8],
                  sts_tdata[18:16], cycle);
        if (sts_tdata[18:16] == 3'd0) begin
          churn_pending.push_back(pending_t'{index, burst[index][7:4], burst[index][15:8], burst[index][255:128],
                                             cycle});
        end else begin
          burst_refused++;
        end
      end
    end
  end

  // Retirements are watched on the delta buffer itself, because the MERGES counter does not name
  // the entry. A modify of a pending key shares its entry, so one retirement ends every pending
  // command of that key.
  always @(negedge clk) begin
    automatic logic [  3:0] vrf;
    automatic logic [127:0] prefix;
    automatic logic [  7:0] length;
    if (churning && u_dut.u_delta_buf.retire_q) begin
      vrf    = u_dut.u_delta_buf.retire_key_q.vrf;
      prefix = u_dut.u_delta_buf.retire_key_q.prefix;
      length = u_dut.u_delta_buf.retire_key_q.len;
      for (int position = churn_pending.size() - 1; position >= 0; position--) begin
        if (churn_pending[position].vrf == vrf && churn_pending[position].prefix == prefix &&
            churn_pending[position].length == length) begin
          $fdisplay(results, "%s %0d %0d %0d", bursting ? "burst_retire" : "churn_retire",
                    churn_pending[position].command, length, cycle - 1 - churn_pending[position].commit);
          churn_pending.delete(position);
        end
      end
      last_progress <= cycle;
    end
  end

  task automatic churn_lookups_on(input int port);
    int unsigned order = 0;
    @(negedge clk);
    while (churn_lookups) begin
      lookup_req_valid[port] <= 1'b1;
      lookup_req_vrf[port]   <= lookups[order%lookup_count][131:128];
      lookup_req_addr[port]  <= lookups[order%lookup_count][127:0];
      lookup_req_tag[port]   <= 8'(order);
      do @(posedge clk); while (!lookup_req_ready[port]);
      @(negedge clk);
      order++;
    end
    lookup_req_valid[port] <= 1'b0;
  endtask

  task automatic send_churn(input int unsigned index);
    @(negedge clk);
    churn_waiting = 1'b1;
    send_frame(churn[index]);
    while (churn_waiting) @(negedge clk);
    churn_sent++;
    $fdisplay(results, "churn_status %0d %0d %0d %0d", index, churn[index][3:0], churn[index][15:8], churn_code);
    if (churn_code == 3'd0) begin
      churn_pending.push_back(pending_t'{index, churn[index][7:4], churn[index][15:8], churn[index][255:128], cycle});
    end
  endtask

  // Lookups reach every stage before the first command
  task automatic start_phase_lookups();
    for (int port = 0; port < NUM_PORTS; port++) begin
      churn_accepted[port] = 0;
      churn_returned[port] = 0;
      churn_stalls[port]   = 0;
    end
    churning      = 1'b1;
    churn_lookups = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int port_number = port;
      fork
        churn_lookups_on(port_number);
      join_none
    end
    repeat (2 * L6_LATENCY) @(negedge clk);
  endtask

  task automatic end_phase(input string name, input longint drain_cycles);
    longint drain_start = cycle;
    while (churn_pending.size() != 0 && cycle - drain_start < drain_cycles) @(negedge clk);
    churn_lookups = 1'b0;
    wait fork;
    repeat (2 * L6_LATENCY) @(negedge clk);
    churning = 1'b0;

    foreach (churn_pending[position])
      $fdisplay(results, "%s_unretired %0d %0d", name, churn_pending[position].command, churn_pending[position].length);
    for (int port = 0; port < NUM_PORTS; port++)
      $fdisplay(results, "%s_port %0d %0d %0d %0d", name, port, churn_accepted[port], churn_returned[port],
                churn_stalls[port]);
  endtask

  // A refused command goes again in the next period in place of a new one, because the fallbacks
  // of the later deletes count on it
  task automatic run_churn();
    longint slot_start;
    longint begin_cycle;
    int unsigned index = 0;

    start_phase_lookups();
    begin_cycle = cycle;
    while (index < churn_count && churn_sent < 2 * churn_count) begin
      slot_start = cycle;
      send_churn(index);
      if (churn_code == 3'd0) index++;
      else churn_refused++;
      if (churn_sent % 50 == 0) begin
        $display("capacity: %0d churn commands sent at cycle %0d", churn_sent, cycle);
        $fflush();
      end
      while (cycle - slot_start < churn_period) @(negedge clk);
    end
    $fdisplay(results, "cycles churn %0d", cycle - begin_cycle);

    end_phase("churn", churn_drain_cycles);
    $fdisplay(results, "churn_end %0d %0d %0d", churn_sent, churn_refused, cycle - begin_cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Burst behind a long entry
  // ---------------------------------------------------------------------------

  // The long entry commits alone. Once its steps run, a short entry of every VRF follows back to
  // back, so that the last of them to be merged has the other fifteen ahead.
  task automatic run_burst();
    longint begin_cycle;

    churn_pending.delete();
    foreach (burst_commit[index]) burst_commit[index] = -1;
    bursting = 1'b1;
    start_phase_lookups();
    begin_cycle = cycle;

    @(negedge clk);
    send_frame(burst[0]);
    while (burst_answered < 1) @(negedge clk);
    repeat (burst_wait) @(negedge clk);
    for (int unsigned index = 1; index < BURST_COUNT; index++) send_frame(burst[index]);
    while (burst_answered < BURST_COUNT && cycle - begin_cycle < burst_drain_cycles) @(negedge clk);
    $display("capacity: burst of %0d short entries committed by cycle %0d", BURST_COUNT - 1, cycle);
    $fflush();

    end_phase("burst", burst_drain_cycles);
    bursting = 1'b0;
    $fdisplay(results, "burst_end %0d %0d %0d", burst_answered, burst_refused, cycle - begin_cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  // The query data is ready two cycles after the select changes, which the register file covers
  // by holding pready low.
  task automatic report_pools();
    logic [31:0] pages;
    logic [31:0] free;
    logic [31:0] owned;
    logic [31:0] held;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        apb_write(REG_POOL_SELECT, 32'(pool) | (32'(vrf) << 8));
        if (vrf == 0) begin
          apb_read(REG_POOL_PAGES, pages);
          apb_read(REG_POOL_FREE, free);
          $fdisplay(results, "pool %0d %0d %0d", pool, pages[12:0], free[12:0]);
        end
        apb_read(REG_POOL_OWNED, owned);
        apb_read(REG_POOL_HELD, held);
        $fdisplay(results, "owned %0d %0d %0d %0d", pool, vrf, owned[12:0], held[12:0]);
      end
    end
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      apb_read(REG_VRF_ROUTES + 16'(4 * vrf), owned);
      $fdisplay(results, "vrf_routes %0d %0d", vrf, owned[16:0]);
    end
  endtask

  task automatic wait_drained(output logic [31:0] occupancy);
    longint drain_start = cycle;
    do begin
      repeat (64) @(negedge clk);
      apb_read(REG_DELTA_OCC, occupancy);
      last_progress = cycle;
    end while (occupancy[8:0] != 0 && cycle - drain_start < stall_cycles);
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
    longint        lookup_start;

    if (!$value$plusargs("routes=%s", routes_file)) $fatal(1, "capacity: +routes= is missing");
    if (!$value$plusargs("lookups=%s", lookups_file)) $fatal(1, "capacity: +lookups= is missing");
    if (!$value$plusargs("results=%s", results_file)) $fatal(1, "capacity: +results= is missing");
    if (!$value$plusargs("count=%d", route_count)) route_count = 16384;
    if (!$value$plusargs("lookup_count=%d", lookup_count)) lookup_count = 8192;
    if (!$value$plusargs("occupancy=%d", occupancy_limit)) occupancy_limit = 32;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400_000_000;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 2_000_000;
    if (!$value$plusargs("errors=%d", error_limit)) error_limit = 20;
    if ($value$plusargs("churn=%s", churn_file) && !$value$plusargs("churn_count=%d", churn_count)) churn_count = 300;
    if (!$value$plusargs("period=%d", churn_period)) churn_period = 4000;
    if (!$value$plusargs("churn_drain=%d", churn_drain_cycles)) churn_drain_cycles = 400_000;
    if (!$value$plusargs("burst_wait=%d", burst_wait)) burst_wait = 2000;
    if (!$value$plusargs("burst_drain=%d", burst_drain_cycles)) burst_drain_cycles = 4_000_000;
    if (!$value$plusargs("burst=%s", burst_file)) burst_file = sibling_file(routes_file, "burst.hex");
    if (route_count > MAX_ROUTES || lookup_count > MAX_LOOKUPS || churn_count > MAX_CHURN)
      $fatal(1, "capacity: counts above the arrays");

    foreach (routes[index]) routes[index] = 'x;
    foreach (lookups[index]) lookups[index] = 'x;
    $readmemh(routes_file, routes, 0, route_count - 1);
    $readmemh(lookups_file, lookups, 0, lookup_count - 1);
    for (int index = 0; index < route_count; index++)
    if ($isunknown(routes[index])) $fatal(1, "capacity: %s has fewer than %0d routes", routes_file, route_count);
    for (int index = 0; index < lookup_count; index++)
    if ($isunknown(lookups[index])) $fatal(1, "capacity: %s has fewer than %0d lookups", lookups_file, lookup_count);
    if (churn_count != 0) begin
      foreach (churn[index]) churn[index] = 'x;
      $readmemh(churn_file, churn, 0, churn_count - 1);
      for (int index = 0; index < churn_count; index++)
      if ($isunknown(churn[index])) $fatal(1, "capacity: %s has fewer than %0d commands", churn_file, churn_count);
    end
    foreach (burst[index]) burst[index] = 'x;
    $readmemh(burst_file, burst, 0, BURST_COUNT - 1);
    foreach (burst[index])
    if ($isunknown(burst[index])) $fatal(1, "capacity: %s has fewer than %0d commands", burst_file, BURST_COUNT);
    results = $fopen(results_file, "w");
    if (results == 0) $fatal(1, "capacity: cannot write %s", results_file);
    $fdisplay(results, "start %0d %0d %0d", route_count, lookup_count, occupancy_limit);

    // Reset and initialization
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    do apb_read(REG_STATUS, value); while (!value[0]);
    $fdisplay(results, "cycles init %0d", cycle);
    $display("capacity: initialized at cycle %0d", cycle);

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

    // Merge engine drains the delta buffer
    drain_start = cycle;
    wait_drained(value);
    $fdisplay(results, "cycles drain %0d", cycle - drain_start);
    $fdisplay(results, "delta_after_drain %0d", value[8:0]);

    // Replaced pages return to the free lists after the reclaim delay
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
    $fflush(results);

    // Lookups on every port at once
    $display("capacity: %0d lookups from cycle %0d", lookup_count, cycle);
    last_progress = cycle;
    lookup_start  = cycle;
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
    $fdisplay(results, "cycles lookups %0d", cycle - lookup_start);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $fdisplay(results, "lookup_port %0d %0d %0d %0d %0d", port, lookups_issued[port], lookups_returned[port],
                last_accept[port] - first_accept[port] + 1, lookup_stalls[port]);
      report_counter($sformatf("LOOKUPS%0d", port), REG_LOOKUPS + 16'(8 * port), value);
      report_counter($sformatf("HITS%0d", port), REG_HITS + 16'(8 * port), value);
    end

    // Sustained churn on the loaded table
    if (churn_count != 0) begin
      apb_read(REG_DELTA_OCC, value);
      if (value[8:0] == 0) begin
        $fdisplay(results, "churn_start %0d %0d", churn_count, churn_period);
        $display("capacity: churn of %0d commands, one every %0d cycles, from cycle %0d", churn_count, churn_period,
                 cycle);
        last_progress = cycle;
        run_churn();
      end else begin
        $display("capacity: churn skipped, because the delta buffer did not drain after the load");
        $fdisplay(results, "churn_skipped");
      end
    end

    // Burst behind a long entry on the changed table
    wait_drained(value);
    if (value[8:0] == 0) begin
      $fdisplay(results, "burst_start %0d %0d %0d", BURST_COUNT, burst_wait, cycle);
      $display("capacity: burst of %0d commands from cycle %0d", BURST_COUNT, cycle);
      last_progress = cycle;
      run_burst();
    end else begin
      $display("capacity: burst skipped, because the delta buffer did not drain");
      $fdisplay(results, "burst_skipped");
    end

    $fdisplay(results, "cycles total %0d", cycle);
    $fdisplay(results, "end");
    $fclose(results);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
