// =============================================================================
// chn_lpm6_cmd_parse.sv : two-beat command frame intake
// =============================================================================

module chn_lpm6_cmd_parse
  import chn_pkg::CMD_DATA_W;
  import chn_lpm6_pkg::L6_ADDR_W;
  import chn_lpm6_pkg::l6_cmd_beat0_t;
(
    input logic clk,
    input logic rst_n,

    // Command stream
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,
    input  logic                  parse_room,

    // Frame, one cycle after its last beat
    output logic                          frame_valid,
    output logic                          frame_whole,
    output l6_cmd_beat0_t                 frame_head,
    output logic          [L6_ADDR_W-1:0] frame_prefix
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
  l6_cmd_beat0_t                 frame_head_q;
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

  assign frame_valid  = frame_valid_q;
  assign frame_whole  = frame_two_q;
  assign frame_head   = frame_head_q;
  assign frame_prefix = frame_prefix_q;

endmodule
