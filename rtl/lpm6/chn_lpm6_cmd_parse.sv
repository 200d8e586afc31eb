// =============================================================================
// chn_lpm6_cmd_parse.sv : two-beat command intake and validation
// =============================================================================

module chn_lpm6_cmd_parse
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_lpm6_delta_pkg::*;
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

    // Checked command, two cycles after the last beat
    output logic          parse_valid,
    output logic          parse_malformed,
    output l6_cmd_t       parse_cmd,
    output logic    [1:0] parse_pending
);

  typedef enum logic [1:0] {
    BEAT_FIRST  = 2'd0,
    BEAT_SECOND = 2'd1,
    BEAT_EXTRA  = 2'd2
  } beat_e;

  // ===========================================================================
  // Frame collection
  // ===========================================================================

  logic                          accept;
  beat_e                         beat_q;
  l6_cmd_beat0_t                 head_q;
  logic          [L6_ADDR_W-1:0] prefix_q;

  assign cmd_tready = parse_room;
  assign accept     = cmd_tvalid && cmd_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= BEAT_FIRST;
    end else if (accept) begin
      if (cmd_tlast) begin
        beat_q <= BEAT_FIRST;
      end else if (beat_q == BEAT_FIRST) begin
        beat_q <= BEAT_SECOND;
      end else begin
        beat_q <= BEAT_EXTRA;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && (beat_q == BEAT_FIRST)) begin
      head_q <= l6_cmd_beat0_t'(cmd_tdata);
    end
    if (accept && (beat_q == BEAT_SECOND)) begin
      prefix_q <= cmd_tdata;
    end
  end

  // ===========================================================================
  // Frame register
  // ===========================================================================

  // The last beat may also be the first or the prefix, so it is taken from the stream
  logic                          frame_valid_q;
  logic                          frame_two_q;
  // Reserved bits of the first beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  l6_cmd_beat0_t                 frame_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [L6_ADDR_W-1:0] frame_prefix_q;
  logic                          frame_end;

  assign frame_end = accept && cmd_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= frame_end;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      frame_two_q    <= (beat_q == BEAT_SECOND);
      frame_head_q   <= (beat_q == BEAT_FIRST) ? l6_cmd_beat0_t'(cmd_tdata) : head_q;
      frame_prefix_q <= (beat_q == BEAT_SECOND) ? cmd_tdata : prefix_q;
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
  logic frame_malformed;

  assign is_delete = (frame_head_q.opcode == OP_DELETE);
  assign opcode_bad = !(frame_head_q.opcode inside {OP_ADD, OP_MODIFY, OP_DELETE});
  assign len_bad = (frame_head_q.len > L6_LEN_W'(L6_MAX_LEN));
  assign prefix_bad = (frame_prefix_q & ~l6_len_mask(frame_head_q.len)) != '0;
  assign vrf_bad = (32'(frame_head_q.vrf) >= NUM_VRF) || !cfg_vrf_enable[frame_head_q.vrf];
  assign fallback_bad = is_delete && frame_head_q.fb_valid && (frame_head_q.fb_len >= frame_head_q.len);

  assign frame_malformed = !frame_two_q || opcode_bad || len_bad || prefix_bad || vrf_bad || fallback_bad;

  // ===========================================================================
  // Command fields
  // ===========================================================================

  l6_cmd_t frame_cmd;

  always_comb begin
    frame_cmd        = '0;
    frame_cmd.del    = is_delete;
    frame_cmd.vrf    = frame_head_q.vrf;
    frame_cmd.prefix = frame_prefix_q;
    frame_cmd.len    = frame_head_q.len;
    frame_cmd.seq    = frame_head_q.seq;
    if (is_delete) begin
      if (frame_head_q.fb_valid) begin
        frame_cmd.fallback.valid = 1'b1;
        frame_cmd.fallback.len   = frame_head_q.fb_len;
        frame_cmd.fallback.nh    = frame_head_q.fb_nh;
      end
    end else begin
      frame_cmd.nh = frame_head_q.nh;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid <= 1'b0;
    end else begin
      parse_valid <= frame_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid_q) begin
      parse_malformed <= frame_malformed;
      parse_cmd       <= frame_cmd;
    end
  end

  assign parse_pending = {1'b0, frame_valid_q} + {1'b0, parse_valid};

endmodule
