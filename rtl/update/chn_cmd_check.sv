// =============================================================================
// chn_cmd_check.sv : command frame validation and output register
// =============================================================================

module chn_cmd_check
  import chn_pkg::MAX_VRF;
  import chn_pkg::OP_ADD;
  import chn_pkg::OP_MODIFY;
  import chn_pkg::OP_DELETE;
#(
    parameter int unsigned NUM_VRF = 16,
    parameter type         head_t  = chn_pkg::cmd_beat_t,
    parameter type         cmd_t   = chn_pkg::cmd_t,
    parameter int unsigned ADDR_W  = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W   = chn_pkg::LEN_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic [MAX_VRF-1:0] cfg_vrf_enable,

    // Frame as collected by the engine's parser
    input logic               frame_valid,
    input logic               frame_whole,
    // Reserved bits of the head beat are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input head_t              frame_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [ADDR_W-1:0] frame_prefix,

    // Checked command, one cycle after the frame
    output logic       parse_valid,
    output logic       parse_malformed,
    output cmd_t       parse_cmd,
    output logic [1:0] parse_pending
);

  // ===========================================================================
  // Validation
  // ===========================================================================

  logic              opcode_bad;
  logic              len_bad;
  logic              prefix_bad;
  logic              vrf_bad;
  logic              fallback_bad;
  logic              is_delete;
  logic              frame_malformed;
  logic [ADDR_W-1:0] len_mask;

  always_comb begin
    for (int position = 0; position < ADDR_W; position++) begin
      len_mask[ADDR_W-1-position] = (frame_head.len > LEN_W'(position));
    end
  end

  assign is_delete       = (frame_head.opcode == OP_DELETE);
  assign opcode_bad      = !(frame_head.opcode inside {OP_ADD, OP_MODIFY, OP_DELETE});
  assign len_bad         = (frame_head.len > LEN_W'(ADDR_W));
  assign prefix_bad      = (frame_prefix & ~len_mask) != '0;
  assign vrf_bad         = (32'(frame_head.vrf) >= NUM_VRF) || !cfg_vrf_enable[frame_head.vrf];
  assign fallback_bad    = is_delete && frame_head.fb_valid && (frame_head.fb_len >= frame_head.len);

  assign frame_malformed = !frame_whole || opcode_bad || len_bad || prefix_bad || vrf_bad || fallback_bad;

  // ===========================================================================
  // Command fields
  // ===========================================================================

  cmd_t frame_cmd;

  always_comb begin
    frame_cmd        = '0;
    frame_cmd.del    = is_delete;
    frame_cmd.vrf    = frame_head.vrf;
    frame_cmd.prefix = frame_prefix;
    frame_cmd.len    = frame_head.len;
    frame_cmd.seq    = frame_head.seq;
    if (is_delete) begin
      if (frame_head.fb_valid) begin
        frame_cmd.fallback.valid = 1'b1;
        frame_cmd.fallback.len   = frame_head.fb_len;
        frame_cmd.fallback.nh    = frame_head.fb_nh;
      end
    end else begin
      frame_cmd.nh = frame_head.nh;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid <= 1'b0;
    end else begin
      parse_valid <= frame_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid) begin
      parse_malformed <= frame_malformed;
      parse_cmd       <= frame_cmd;
    end
  end

  assign parse_pending = {1'b0, frame_valid} + {1'b0, parse_valid};

endmodule
