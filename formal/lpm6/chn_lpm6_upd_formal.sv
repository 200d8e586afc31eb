// =============================================================================
// chn_lpm6_upd_formal.sv : IPv6 update processor round robin proof harness
// =============================================================================

module chn_lpm6_upd_formal
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_delta_pkg::DECIDE_LATENCY;
  import chn_lpm6_formal_pkg::*;
#(
    parameter int unsigned NUM_VRF = 2
) (
    input logic       clk,
    input logic       env_cmd_valid,
    input logic       env_cmd_last,
    input logic [1:0] env_cmd_opcode,
    input logic [1:0] env_cmd_vrf,
    input logic       env_cmd_long,
    input logic       env_sts_ready,
    input logic       env_dec_ok,
    input logic       env_dec_charge,
    input logic [1:0] env_charge_code
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WAIT_BOUND = wait_bound(NUM_VRF);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int unsigned PICKS_W = $clog2(NUM_VRF + 1);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Update processor with the IPv6 frame and command types
  // ===========================================================================

  logic                           cmd_tready;
  logic          [CMD_DATA_W-1:0] cmd_tdata;
  logic                           sts_tvalid;
  logic          [STS_DATA_W-1:0] sts_tdata;
  logic                           sts_tlast;
  logic                           dec_valid;
  l6_cmd_t                        dec_cmd;
  logic                           dec_done;
  logic                           commit;
  logic                           commit_charged;
  logic                           cancel;
  logic                           charge_valid;
  logic          [     VRF_W-1:0] charge_vrf;
  logic          [  L6_LEN_W-1:0] charge_len;
  logic                           charge_done;
  logic                           sts_valid;
  status_e                        sts_code;
  l6_cmd_beat0_t                  head;

  // Only the fields that steer a command are free, so the queues hold little
  // that the solver must carry. A long frame is a malformed one.
  always_comb begin
    head        = '0;
    head.opcode = {2'b00, env_cmd_opcode};
    head.vrf    = VRF_W'(env_cmd_vrf);
    head.len    = env_cmd_long ? L6_LEN_W'(L6_MAX_LEN) : L6_LEN_W'(0);
    cmd_tdata   = CMD_DATA_W'(head);
  end

  chn_upd_proc #(
      .NUM_VRF   (NUM_VRF),
      .cmd_t     (l6_cmd_t),
      .cmd_head_t(l6_cmd_beat0_t),
      .ADDR_W    (L6_ADDR_W),
      .LEN_W     (L6_LEN_W),
      .CMD_BEATS (L6_CMD_BEATS)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (1'b1),
      .cfg_vrf_enable          (MAX_VRF'((1 << NUM_VRF) - 1)),
      .cmd_tvalid              (env_cmd_valid),
      .cmd_tready              (cmd_tready),
      .cmd_tdata               (cmd_tdata),
      .cmd_tlast               (env_cmd_last),
      .sts_tvalid              (sts_tvalid),
      .sts_tready              (env_sts_ready),
      .sts_tdata               (sts_tdata),
      .sts_tlast               (sts_tlast),
      .upd_delta_dec_valid     (dec_valid),
      .upd_delta_dec_cmd       (dec_cmd),
      .delta_upd_dec_done      (dec_done),
      .delta_upd_dec_ok        (env_dec_ok),
      .delta_upd_dec_charge    (env_dec_charge),
      .upd_delta_commit        (commit),
      .upd_delta_commit_charged(commit_charged),
      .upd_delta_cancel        (cancel),
      .upd_alloc_charge_valid  (charge_valid),
      .upd_alloc_charge_vrf    (charge_vrf),
      .upd_alloc_charge_len    (charge_len),
      .alloc_upd_charge_done   (charge_done),
      .alloc_upd_charge_code   (status_e'({1'b0, env_charge_code})),
      .upd_regs_sts_valid      (sts_valid),
      .upd_regs_sts_code       (sts_code)
  );

  // ===========================================================================
  // Delta buffer and allocator at their fixed latencies
  // ===========================================================================

  logic [DECIDE_LATENCY-1:0] dec_pipe;
  logic [CHARGE_LATENCY-1:0] charge_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_pipe    <= '0;
      charge_pipe <= '0;
    end else begin
      dec_pipe    <= {dec_pipe[DECIDE_LATENCY-2:0], dec_valid};
      charge_pipe <= {charge_pipe[CHARGE_LATENCY-2:0], charge_valid};
    end
  end

  assign dec_done    = dec_pipe[DECIDE_LATENCY-1];
  assign charge_done = charge_pipe[CHARGE_LATENCY-1];

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic          past_valid = 1'b0;
  logic          past_cmd_valid;
  logic          past_cmd_ready;
  logic          past_cmd_last;
  l6_cmd_beat0_t past_head;

  always_ff @(posedge clk) begin
    past_valid     <= 1'b1;
    past_cmd_valid <= env_cmd_valid;
    past_cmd_ready <= cmd_tready;
    past_cmd_last  <= env_cmd_last;
    past_head      <= head;
  end

  always_comb begin
    assume (env_charge_code <= 2'd2);

    if (past_valid && past_cmd_valid && !past_cmd_ready) begin
      assume (env_cmd_valid && env_cmd_last == past_cmd_last && head == past_head);
    end
  end

  // ===========================================================================
  // Waits of every VRF
  // ===========================================================================

  logic [NUM_VRF-1:0]              queue_valid;
  logic [NUM_VRF-1:0][ WAIT_W-1:0] wait_cycles;
  logic [NUM_VRF-1:0][PICKS_W-1:0] other_picks;

  assign queue_valid = dut.queue_valid;

  // A status held by the client stalls every VRF alike, so its cycles are
  // not counted
  chn_lpm6_rr_count #(
      .NUM_VRF   (NUM_VRF),
      .WAIT_BOUND(WAIT_BOUND)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(queue_valid),
      .pick       (dut.pick),
      .pick_vrf   (dut.pick_vrf),
      .stalled    (sts_tvalid && !env_sts_ready),
      .wait_cycles(wait_cycles),
      .other_picks(other_picks)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        // A waiting VRF is picked before any other VRF is picked twice
        assert (other_picks[vrf] <= PICKS_W'(NUM_VRF - 1));

        // and within one decision of every VRF, stalls aside
        assert (wait_cycles[vrf] <= WAIT_W'(WAIT_BOUND));
      end
    end
  end

endmodule
