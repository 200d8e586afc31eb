// =============================================================================
// chn_ecmp_cmd.sv : group command intake, queue and status
// =============================================================================

module chn_ecmp_cmd
  import chn_ecmp_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
    input logic [MEMBER_W-1:0] cfg_group_base,

    // Command stream
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [ECMP_CMD_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,

    // Status stream
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [ECMP_STS_W-1:0] sts_tdata,
    output logic                  sts_tlast,

    // Engine
    output logic         cmd_engine_valid,
    output ecmp_cmd_t    cmd_engine_cmd,
    input  logic         engine_cmd_done,
    input  ecmp_status_e engine_cmd_code,

    // Status counters
    output logic         cmd_regs_sts_valid,
    output ecmp_status_e cmd_regs_sts_code
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(CMD_QUEUE_DEPTH + 1);

  // ===========================================================================
  // Frame tracking
  // ===========================================================================

  logic ready_en_q;
  logic queue_room;
  logic accept;
  logic in_frame_q;
  logic first_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= init_done;
    end
  end

  assign cmd_tready = ready_en_q && queue_room;
  assign accept     = cmd_tvalid && cmd_tready;
  assign first_beat = accept && !in_frame_q;

  // Beats after the first of a frame are dropped up to tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (accept) begin
      in_frame_q <= !cmd_tlast;
    end
  end

  // ===========================================================================
  // Validation
  // ===========================================================================

  ecmp_cmd_beat_t                                  beat;
  logic                                            opcode_bad;
  logic                                            reserved_bad;
  logic                                            unused_bad;
  logic                                            group_bad;
  logic                                            buckets_bad;
  logic                                            member_bad;
  logic                                            beat_malformed;
  logic           [GROUP_BUCKETS_W-UNIT_SHIFT-1:0] class_onehot;
  logic           [              SIZE_CLASS_W-1:0] beat_class;
  ecmp_cmd_t                                       beat_cmd;

  assign beat         = ecmp_cmd_beat_t'(cmd_tdata);
  assign opcode_bad   = !(beat.opcode inside {ECMP_CREATE, ECMP_DESTROY, ECMP_ADD, ECMP_REMOVE, ECMP_REPLACE});
  assign reserved_bad = (beat.reserved1 != '0) || (beat.reserved2 != '0) || (beat.reserved3 != '0);
  assign group_bad    = beat.group[GROUP_FIELD_W-1:GROUP_W] != '0;

  // Fields an opcode does not use are reserved for it
  always_comb begin
    unused_bad  = 1'b0;
    buckets_bad = 1'b0;
    member_bad  = 1'b0;
    case (beat.opcode)
      ECMP_CREATE: begin
        unused_bad = (beat.member != '0) || (beat.new_member != '0);
        buckets_bad = (beat.buckets[15:GROUP_BUCKETS_W] != '0) || (beat.buckets[UNIT_SHIFT-1:0] != '0) ||
            (class_onehot == '0) || ((class_onehot & (class_onehot - 1'b1)) != '0);
      end
      ECMP_DESTROY: begin
        unused_bad = (beat.buckets != '0) || (beat.member != '0) || (beat.new_member != '0);
      end
      ECMP_ADD: begin
        unused_bad = (beat.buckets != '0) || (beat.new_member != '0);
        member_bad = names_group(beat.member, cfg_group_base);
      end
      ECMP_REMOVE: begin
        unused_bad = (beat.buckets != '0) || (beat.new_member != '0);
      end
      ECMP_REPLACE: begin
        unused_bad = beat.buckets != '0;
        member_bad = names_group(beat.new_member, cfg_group_base);
      end
      default: begin
      end
    endcase
  end

  assign class_onehot = beat.buckets[GROUP_BUCKETS_W-1:UNIT_SHIFT];

  always_comb begin
    beat_class = '0;
    for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
      if (class_onehot[size_class]) begin
        beat_class = SIZE_CLASS_W'(size_class);
      end
    end
  end

  assign beat_malformed = !cmd_tlast || opcode_bad || reserved_bad || unused_bad || group_bad || buckets_bad ||
      member_bad;

  always_comb begin
    beat_cmd            = '0;
    beat_cmd.malformed  = beat_malformed;
    beat_cmd.opcode     = ecmp_opcode_e'(beat.opcode);
    beat_cmd.seq        = beat.seq;
    beat_cmd.group      = beat.group[GROUP_W-1:0];
    beat_cmd.size_class = beat_class;
    beat_cmd.member     = beat.member;
    beat_cmd.new_member = beat.new_member;
  end

  // ===========================================================================
  // Command queue
  // ===========================================================================

  logic                          queue_valid;
  logic                          queue_pop;
  ecmp_cmd_t                     queue_head;
  logic      [QUEUE_COUNT_W-1:0] queue_count;

  chn_fifo #(
      .WIDTH($bits(ecmp_cmd_t)),
      .DEPTH(CMD_QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(first_beat),
      .push_ready(queue_room),
      .push_data (beat_cmd),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  logic           sts_pending_q;
  ecmp_sts_beat_t sts_beat_q;
  logic           sts_xfer;

  assign sts_xfer = sts_tvalid && sts_tready;
  assign queue_pop = sts_xfer;

  // The head stays queued until its status transfers, so the engine sees the
  // next command only after that
  assign cmd_engine_valid = queue_valid && !sts_pending_q;
  assign cmd_engine_cmd = queue_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_pending_q <= 1'b0;
    end else begin
      if (engine_cmd_done) begin
        sts_pending_q <= 1'b1;
      end else if (sts_xfer) begin
        sts_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_cmd_done) begin
      sts_beat_q      <= '0;
      sts_beat_q.seq  <= queue_head.seq;
      sts_beat_q.code <= engine_cmd_code;
    end
  end

  assign sts_tvalid         = sts_pending_q;
  assign sts_tdata          = sts_beat_q;
  assign sts_tlast          = 1'b1;

  assign cmd_regs_sts_valid = sts_xfer;
  assign cmd_regs_sts_code  = sts_beat_q.code;

  // Fill level is needed only by the checker
  logic unused_count;

  assign unused_count = ^queue_count;

endmodule
