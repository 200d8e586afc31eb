// =============================================================================
// chn_cmd_parse.sv : one-beat command frame intake
// =============================================================================

module chn_cmd_parse
  import chn_pkg::ADDR_W;
  import chn_pkg::CMD_DATA_W;
  import chn_pkg::cmd_beat_t;
(
    input logic clk,
    input logic rst_n,

    // Command stream
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,
    input  logic                  parse_room,

    // Frame, one cycle after its first beat
    output logic                   frame_valid,
    output logic                   frame_whole,
    output cmd_beat_t              frame_head,
    output logic      [ADDR_W-1:0] frame_prefix
);

  // ===========================================================================
  // Frame tracking
  // ===========================================================================

  logic      accept;
  logic      in_frame_q;
  logic      beat_valid_q;
  logic      beat_last_q;
  cmd_beat_t beat_q;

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

  assign frame_valid  = beat_valid_q;
  assign frame_whole  = beat_last_q;
  assign frame_head   = beat_q;
  assign frame_prefix = beat_q.prefix;

endmodule
