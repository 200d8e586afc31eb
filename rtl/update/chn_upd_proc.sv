// =============================================================================
// chn_upd_proc.sv : route command queues, decisions and status
// =============================================================================

module chn_upd_proc
  import chn_pkg::MAX_VRF;
  import chn_pkg::VRF_W;
  import chn_pkg::CMD_DATA_W;
  import chn_pkg::STS_DATA_W;
  import chn_pkg::VRF_QUEUE_DEPTH;
  import chn_pkg::STS_OK;
  import chn_pkg::STS_FULL;
  import chn_pkg::STS_MALFORMED;
  import chn_pkg::status_e;
  import chn_pkg::sts_beat_t;
  import chn_delta_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter type         cmd_t      = chn_pkg::cmd_t,
    parameter type         cmd_head_t = chn_pkg::cmd_beat_t,
    parameter int unsigned ADDR_W     = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W      = chn_pkg::LEN_W,
    parameter int unsigned CMD_BEATS  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic [MAX_VRF-1:0] cfg_vrf_enable,

    // Command stream
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,

    // Status stream
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [STS_DATA_W-1:0] sts_tdata,
    output logic                  sts_tlast,

    // Delta buffer decisions
    output logic upd_delta_dec_valid,
    output cmd_t upd_delta_dec_cmd,
    input  logic delta_upd_dec_done,
    input  logic delta_upd_dec_ok,
    input  logic delta_upd_dec_charge,
    output logic upd_delta_commit,
    output logic upd_delta_commit_charged,
    output logic upd_delta_cancel,

    // Allocator charge
    output logic                upd_alloc_charge_valid,
    output logic    [VRF_W-1:0] upd_alloc_charge_vrf,
    output logic    [LEN_W-1:0] upd_alloc_charge_len,
    input  logic                alloc_upd_charge_done,
    input  status_e             alloc_upd_charge_code,

    // Status counters
    output logic    upd_regs_sts_valid,
    output status_e upd_regs_sts_code
);

  localparam int unsigned IMM_DEPTH = 4;
  localparam int unsigned IMM_COUNT_W = $clog2(IMM_DEPTH + 1);

  typedef enum logic [2:0] {
    DEC_IDLE   = 3'd0,
    DEC_LOAD   = 3'd1,
    DEC_DECIDE = 3'd2,
    DEC_CHARGE = 3'd3,
    DEC_STATUS = 3'd4,
    DEC_XFER   = 3'd5
  } dec_state_e;

  // ===========================================================================
  // Intake and validation
  // ===========================================================================

  logic                   ready_en_q;
  logic                   parse_room;
  logic                   parse_valid;
  logic                   parse_malformed;
  cmd_t                   parse_cmd;
  logic [            1:0] parse_pending;
  logic [IMM_COUNT_W-1:0] imm_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= init_done;
    end
  end

  // Room for an answer to every beat in the intake and to one more
  assign parse_room = ready_en_q && ((32'(imm_count) + 32'(parse_pending)) < IMM_DEPTH);

  logic                   frame_valid;
  logic                   frame_whole;
  cmd_head_t              frame_head;
  logic      [ADDR_W-1:0] frame_prefix;

  // Frame format of the engine's command stream
  if (CMD_BEATS == 1) begin : g_parse
    chn_cmd_parse u_parse (
        .clk         (clk),
        .rst_n       (rst_n),
        .cmd_tvalid  (cmd_tvalid),
        .cmd_tready  (cmd_tready),
        .cmd_tdata   (cmd_tdata),
        .cmd_tlast   (cmd_tlast),
        .parse_room  (parse_room),
        .frame_valid (frame_valid),
        .frame_whole (frame_whole),
        .frame_head  (frame_head),
        .frame_prefix(frame_prefix)
    );
  end else begin : g_parse
    chn_lpm6_cmd_parse u_parse (
        .clk         (clk),
        .rst_n       (rst_n),
        .cmd_tvalid  (cmd_tvalid),
        .cmd_tready  (cmd_tready),
        .cmd_tdata   (cmd_tdata),
        .cmd_tlast   (cmd_tlast),
        .parse_room  (parse_room),
        .frame_valid (frame_valid),
        .frame_whole (frame_whole),
        .frame_head  (frame_head),
        .frame_prefix(frame_prefix)
    );
  end

  chn_cmd_check #(
      .NUM_VRF(NUM_VRF),
      .head_t (cmd_head_t),
      .cmd_t  (cmd_t),
      .ADDR_W (ADDR_W),
      .LEN_W  (LEN_W)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_vrf_enable (cfg_vrf_enable),
      .frame_valid    (frame_valid),
      .frame_whole    (frame_whole),
      .frame_head     (frame_head),
      .frame_prefix   (frame_prefix),
      .parse_valid    (parse_valid),
      .parse_malformed(parse_malformed),
      .parse_cmd      (parse_cmd),
      .parse_pending  (parse_pending)
  );

  // ===========================================================================
  // Per-VRF queues
  // ===========================================================================

  logic [NUM_VRF-1:0] queue_push;
  logic [NUM_VRF-1:0] queue_room;
  logic [NUM_VRF-1:0] queue_valid;
  logic [NUM_VRF-1:0] queue_pop;
  cmd_t [NUM_VRF-1:0] queue_head;
  logic               cmd_room;

  always_comb begin
    cmd_room = 1'b0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      queue_push[vrf] = parse_valid && !parse_malformed && (parse_cmd.vrf == VRF_W'(vrf)) && queue_room[vrf];
      if (parse_cmd.vrf == VRF_W'(vrf)) begin
        cmd_room = queue_room[vrf];
      end
    end
  end

  for (genvar vrf = 0; vrf < NUM_VRF; vrf++) begin : g_queue
    chn_fifo #(
        .WIDTH($bits(cmd_t)),
        .DEPTH(VRF_QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(queue_push[vrf]),
        .push_ready(queue_room[vrf]),
        .push_data (parse_cmd),
        .pop_valid (queue_valid[vrf]),
        .pop_ready (queue_pop[vrf]),
        .pop_data  (queue_head[vrf]),
        // Fill level is not needed beyond push_ready
        /* verilator lint_off PINCONNECTEMPTY */
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ===========================================================================
  // Immediate answers
  // ===========================================================================

  logic      imm_push;
  sts_beat_t imm_push_beat;
  logic      imm_valid;
  logic      imm_pop;
  sts_beat_t imm_head;

  assign imm_push = parse_valid && (parse_malformed || !cmd_room);

  always_comb begin
    imm_push_beat      = '0;
    imm_push_beat.seq  = parse_cmd.seq;
    imm_push_beat.code = parse_malformed ? STS_MALFORMED : STS_FULL;
  end

  chn_fifo #(
      .WIDTH($bits(sts_beat_t)),
      .DEPTH(IMM_DEPTH)
  ) u_imm_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(imm_push),
      // Room is set aside before the beat is accepted
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (imm_push_beat),
      .pop_valid (imm_valid),
      .pop_ready (imm_pop),
      .pop_data  (imm_head),
      .count     (imm_count)
  );

  // ===========================================================================
  // Decision sequencing
  // ===========================================================================

  dec_state_e             dec_state_q;
  logic       [VRF_W-1:0] last_vrf_q;
  logic       [VRF_W-1:0] pick_vrf;
  logic       [VRF_W-1:0] load_vrf_q;
  cmd_t                   load_cmd;
  logic                   pick_valid;
  logic                   pick;
  status_e                dec_code_q;
  logic                   dec_charged_q;
  logic                   dec_grant;
  logic                   out_dec_ok_q;
  logic                   sts_xfer;

  // Next non-empty queue after the last one served
  always_comb begin
    logic      [MAX_VRF-1:0] requests;
    vrf_pick_t               choice;
    requests              = '0;
    requests[NUM_VRF-1:0] = queue_valid;
    choice                = pick_after(requests, last_vrf_q);
    pick_vrf              = choice.vrf;
    pick_valid            = choice.valid;
  end

  assign pick     = (dec_state_q == DEC_IDLE) && pick_valid;
  assign sts_xfer = sts_tvalid && sts_tready;

  always_comb begin
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      queue_pop[vrf] = (dec_state_q == DEC_LOAD) && (load_vrf_q == VRF_W'(vrf));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_state_q              <= DEC_IDLE;
      last_vrf_q               <= '0;
      load_vrf_q               <= '0;
      dec_code_q               <= STS_OK;
      dec_charged_q            <= 1'b0;
      upd_delta_dec_valid      <= 1'b0;
      upd_alloc_charge_valid   <= 1'b0;
      upd_delta_commit         <= 1'b0;
      upd_delta_commit_charged <= 1'b0;
      upd_delta_cancel         <= 1'b0;
    end else begin
      upd_delta_dec_valid    <= (dec_state_q == DEC_LOAD);
      upd_alloc_charge_valid <= 1'b0;
      upd_delta_commit       <= 1'b0;
      upd_delta_cancel       <= 1'b0;

      case (dec_state_q)
        DEC_IDLE: begin
          if (pick) begin
            last_vrf_q  <= pick_vrf;
            load_vrf_q  <= pick_vrf;
            dec_state_q <= DEC_LOAD;
          end
        end

        DEC_LOAD: begin
          dec_state_q <= DEC_DECIDE;
        end

        DEC_DECIDE: begin
          if (delta_upd_dec_done) begin
            dec_charged_q <= 1'b0;
            if (!delta_upd_dec_ok) begin
              dec_code_q  <= STS_FULL;
              dec_state_q <= DEC_STATUS;
            end else if (delta_upd_dec_charge) begin
              upd_alloc_charge_valid <= 1'b1;
              dec_state_q            <= DEC_CHARGE;
            end else begin
              dec_code_q  <= STS_OK;
              dec_state_q <= DEC_STATUS;
            end
          end
        end

        DEC_CHARGE: begin
          if (alloc_upd_charge_done) begin
            dec_code_q  <= alloc_upd_charge_code;
            dec_state_q <= DEC_STATUS;
            if (alloc_upd_charge_code == STS_OK) begin
              dec_charged_q <= 1'b1;
            end else begin
              upd_delta_cancel <= 1'b1;
            end
          end
        end

        DEC_STATUS: begin
          if (dec_grant) begin
            dec_state_q <= (dec_code_q == STS_OK) ? DEC_XFER : DEC_IDLE;
          end
        end

        DEC_XFER: begin
          if (sts_xfer && out_dec_ok_q) begin
            upd_delta_commit         <= 1'b1;
            upd_delta_commit_charged <= dec_charged_q;
            dec_state_q              <= DEC_IDLE;
          end
        end

        default: begin
          dec_state_q <= DEC_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    load_cmd = '0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      if (load_vrf_q == VRF_W'(vrf)) begin
        load_cmd = queue_head[vrf];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_state_q == DEC_LOAD) begin
      upd_delta_dec_cmd <= load_cmd;
    end
  end

  assign upd_alloc_charge_vrf = upd_delta_dec_cmd.vrf;
  assign upd_alloc_charge_len = upd_delta_dec_cmd.len;

  // ===========================================================================
  // Status output
  // ===========================================================================

  logic      dec_request;
  logic      out_free;
  logic      imm_first_q;
  sts_beat_t dec_beat;
  sts_beat_t out_beat_q;

  assign dec_request = (dec_state_q == DEC_STATUS);
  assign out_free    = !sts_tvalid || sts_tready;

  // Alternate between the two sources when both wait
  assign imm_pop   = out_free && imm_valid && (!dec_request || imm_first_q);
  assign dec_grant = out_free && dec_request && (!imm_valid || !imm_first_q);

  always_comb begin
    dec_beat      = '0;
    dec_beat.seq  = upd_delta_dec_cmd.seq;
    dec_beat.code = dec_code_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_tvalid   <= 1'b0;
      out_dec_ok_q <= 1'b0;
      imm_first_q  <= 1'b0;
    end else begin
      if (imm_pop || dec_grant) begin
        sts_tvalid   <= 1'b1;
        out_dec_ok_q <= dec_grant && (dec_code_q == STS_OK);
        imm_first_q  <= dec_grant;
      end else if (sts_tready) begin
        sts_tvalid   <= 1'b0;
        out_dec_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (imm_pop) begin
      out_beat_q <= imm_head;
    end else if (dec_grant) begin
      out_beat_q <= dec_beat;
    end
  end

  assign sts_tdata = out_beat_q;
  assign sts_tlast = 1'b1;

  // ===========================================================================
  // Status counters
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_regs_sts_valid <= 1'b0;
      upd_regs_sts_code  <= STS_OK;
    end else begin
      upd_regs_sts_valid <= sts_xfer;
      if (sts_xfer) begin
        upd_regs_sts_code <= out_beat_q.code;
      end
    end
  end

endmodule
