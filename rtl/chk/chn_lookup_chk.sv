// =============================================================================
// chn_lookup_chk.sv : end-to-end lookup latency and merge token checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lookup_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input slot_t                               slot_s1,
    input ram_req_t [ NUM_RAMS-1:0]            merge_ram_req,
    input logic     [ NUM_RAMS-1:0]            ram_merge_pop,
    input ram_rsp_t [ NUM_RAMS-1:0]            ram_merge_rsp,
    input logic     [NUM_PORTS-1:0]            lookup_rsp_valid,
    input logic     [NUM_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag
);

  // Address cycle of each trie RAM, in ram_e order
  localparam int unsigned RAM_CYCLE[NUM_RAMS] = '{
      CYC_G1_ADDR,
      CYC_LF1_ADDR,
      CYC_L2_IN,
      CYC_L2_IN,
      CYC_L2_IN + CHUNK_LEAF_OFS,
      CYC_L3_IN,
      CYC_L3_IN,
      CYC_L3_IN + CHUNK_LEAF_OFS,
      CYC_RESOLVE
  };

  // The result belongs to the request; in rpf2 that is the source slot
  localparam int unsigned RESULT_DELAY = LATENCY - CYC_ISSUE;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned HISTORY = CYC_RESOLVE - CYC_ISSUE + 1;

  logic               request_s1;
  logic [HISTORY-1:0] token_history;
  logic [HISTORY-1:1] token_past;

  assign request_s1    = slot_s1.valid && (!RPF || slot_s1.src);
  assign token_history = {token_past, slot_s1.token};

  // Token bit of the slot k cycles behind cycle 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_past <= '0;
    end else begin
      token_past <= token_history[HISTORY-2:0];
    end
  end

  // ===========================================================================
  // Initialization
  // ===========================================================================

  a_no_slot_before_init :
  assert property (!init_done |-> !slot_s1.valid && !slot_s1.token)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("slot issued before initialization finished");
  end

  a_no_pop_before_init :
  assert property (!init_done |-> ram_merge_pop == '0)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("merge request performed before initialization finished");
  end

  // ===========================================================================
  // Merge tokens at each RAM's address cycle
  // ===========================================================================

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    a_pop_on_token :
    assert property (ram_merge_pop[ram] == (token_history[RAM_CYCLE[ram]-CYC_ISSUE] && merge_ram_req[ram].valid))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("RAM %0d pop without a token at cycle %0d and a request, or a request skipped", ram, RAM_CYCLE[ram]);
    end

    a_read_response :
    assert property (ram_merge_pop[ram] && !merge_ram_req[ram].write |-> ##RAM_LATENCY ram_merge_rsp[ram].valid)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("RAM %0d read response missing", ram);
    end

    a_response_after_read :
    assert property (ram_merge_rsp[ram].valid |-> $past(ram_merge_pop[ram] && !merge_ram_req[ram].write, RAM_LATENCY))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("RAM %0d response without a read", ram);
    end
  end

  // ===========================================================================
  // Result latency
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
  } request_t;

  request_t                  request_now;
  request_t [RESULT_DELAY:1] request_past;
  request_t                  request_due;

  assign request_now = '{valid: request_s1, port: slot_s1.port, tag: slot_s1.tag};
  assign request_due = request_past[RESULT_DELAY];

  // Request accepted k cycles ago, so no long $past is needed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_past <= '0;
    end else begin
      request_past <= {request_past[RESULT_DELAY-1:1], request_now};
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_result_latency :
    assert property (request_due.valid && request_due.port == PORT_W'(port) |->
                     lookup_rsp_valid[port] && lookup_rsp_tag[port] == request_due.tag)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("port %0d result not exactly %0d cycles after acceptance", port, LATENCY);
    end

    a_result_has_request :
    assert property (lookup_rsp_valid[port] |-> request_due.valid && request_due.port == PORT_W'(port))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("port %0d result without a request accepted %0d cycles before", port, LATENCY);
    end
  end

  a_one_result_per_cycle :
  assert property ($onehot0(lookup_rsp_valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("more than one result in a cycle");
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
