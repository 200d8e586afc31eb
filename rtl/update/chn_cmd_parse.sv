// =============================================================================
// chn_cmd_parse.sv : command stream intake and validation
// =============================================================================

module chn_cmd_parse
  import chn_pkg::*;
  import chn_delta_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [MAX_VRF-1:0] cfg_vrf_enable,

    // Command stream
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,
    input  logic                  parse_room,

    // Checked command, two cycles after the transfer
    output logic       parse_valid,
    output logic       parse_malformed,
    output cmd_t       parse_cmd,
    output logic [1:0] parse_pending
);

  // ===========================================================================
  // Frame tracking
  // ===========================================================================

  logic      accept;
  logic      in_frame_q;
  logic      beat_valid_q;
  logic      beat_last_q;
  // Reserved bits of the beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_beat_t beat_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_tready = parse_room;
  assign accept     = cmd_tvalid && cmd_tready;

  // Only the first beat of a frame is answered; the rest is drained to tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        in_frame_q <= !cmd_tlast;
      end
      beat_valid_q <= accept && !in_frame_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !in_frame_q) begin
      beat_q      <= cmd_beat_t'(cmd_tdata);
      beat_last_q <= cmd_tlast;
    end
  end

  // ===========================================================================
  // Validation
  // ===========================================================================

  logic opcode_bad;
  logic len_bad;
  logic prefix_bad;
  logic vrf_bad;
  logic fallback_bad;
  logic is_delete;
  logic beat_malformed;

  assign is_delete      = (beat_q.opcode == OP_DELETE);
  assign opcode_bad     = !(beat_q.opcode inside {OP_ADD, OP_MODIFY, OP_DELETE});
  assign len_bad        = (beat_q.len > LEN_W'(ADDR_W));
  assign prefix_bad     = (beat_q.prefix & ~len_mask(beat_q.len)) != '0;
  assign vrf_bad        = (32'(beat_q.vrf) >= NUM_VRF) || !cfg_vrf_enable[beat_q.vrf];
  assign fallback_bad   = is_delete && beat_q.fb_valid && (beat_q.fb_len >= beat_q.len);

  assign beat_malformed = !beat_last_q || opcode_bad || len_bad || prefix_bad || vrf_bad || fallback_bad;

  // ===========================================================================
  // Command fields
  // ===========================================================================

  cmd_t beat_cmd;

  always_comb begin
    beat_cmd        = '0;
    beat_cmd.del    = is_delete;
    beat_cmd.vrf    = beat_q.vrf;
    beat_cmd.prefix = beat_q.prefix;
    beat_cmd.len    = beat_q.len;
    beat_cmd.seq    = beat_q.seq;
    if (is_delete) begin
      if (beat_q.fb_valid) begin
        beat_cmd.fallback.valid = 1'b1;
        beat_cmd.fallback.len   = beat_q.fb_len;
        beat_cmd.fallback.nh    = beat_q.fb_nh;
      end
    end else begin
      beat_cmd.nh = beat_q.nh;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid <= 1'b0;
    end else begin
      parse_valid <= beat_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q) begin
      parse_malformed <= beat_malformed;
      parse_cmd       <= beat_cmd;
    end
  end

  assign parse_pending = {1'b0, beat_valid_q} + {1'b0, parse_valid};

endmodule
