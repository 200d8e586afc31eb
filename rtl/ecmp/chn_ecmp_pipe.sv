// =============================================================================
// chn_ecmp_pipe.sv : group and bucket reads, result ports
// =============================================================================

module chn_ecmp_pipe
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [MEMBER_W-1:0] cfg_group_base,

    // Slots from the front end and the engine
    input ecmp_slot_t fe_pipe_slot_s1,
    input logic       fe_maint_grant,
    input maint_req_t maint_fe_req,

    // Engine read data
    output logic                    pipe_maint_rsp_valid,
    output logic [GROUP_WORD_W-1:0] pipe_maint_rsp_data,

    // Lookup results
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_valid,
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_resolved,
    output logic [ECMP_PORTS-1:0]                 lookup_rsp_group,
    output logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_rsp_nh,
    output logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_rsp_tag,

    // Counter events
    output logic pipe_regs_resolved,
    output logic pipe_regs_unresolved
);

  // ===========================================================================
  // Stages
  // ===========================================================================

  // Cycle of each step after the accept cycle 0
  localparam int unsigned CYC_GROUP_ADDR = 2;
  localparam int unsigned CYC_GROUP_DATA = 4;
  localparam int unsigned CYC_BUCKET_DATA = 7;
  localparam int unsigned CYC_RESULT = 8;
  localparam int unsigned CYC_PORT = ECMP_LATENCY;

  // Lookup and access state that travels with the slot
  typedef struct packed {
    logic valid;
    logic group;
  } lookup_ctrl_t;

  typedef struct packed {
    logic      valid;
    maint_op_e op;
  } access_ctrl_t;

  typedef struct packed {
    logic [ECMP_PORT_W-1:0] port;
    logic [MEMBER_W-1:0]    nh;
    logic [ECMP_TAG_W-1:0]  tag;
  } lookup_data_t;

  typedef struct packed {
    logic                   resolved;
    logic                   group;
    logic [MEMBER_W-1:0]    nh;
    logic [ECMP_TAG_W-1:0]  tag;
    logic [ECMP_PORT_W-1:0] port;
  } result_t;

  function automatic logic is_group_op(input maint_op_e op);
    return op == MAINT_GROUP_READ || op == MAINT_GROUP_WRITE;
  endfunction

  function automatic logic is_write_op(input maint_op_e op);
    return op == MAINT_GROUP_WRITE || op == MAINT_BUCKET_WRITE;
  endfunction

  // ===========================================================================
  // Slot register of the engine's access
  // ===========================================================================

  logic       access_valid_s1;
  maint_req_t access_req_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_s1 <= 1'b0;
    end else begin
      access_valid_s1 <= fe_maint_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_maint_grant) begin
      access_req_s1 <= maint_fe_req;
    end
  end

  // ===========================================================================
  // Range check and group table address
  // ===========================================================================

  lookup_ctrl_t                    lookup_ctrl_s1;
  lookup_ctrl_t                    lookup_ctrl_s2;
  access_ctrl_t                    access_ctrl_s1;
  access_ctrl_t                    access_ctrl_s2;
  logic                            group_en_s2;
  logic                            group_write_s2;
  logic         [     GROUP_W-1:0] group_addr_s2;
  logic         [GROUP_WORD_W-1:0] group_wdata_s2;

  assign lookup_ctrl_s1.valid = fe_pipe_slot_s1.valid;
  assign lookup_ctrl_s1.group = fe_pipe_slot_s1.valid && names_group(fe_pipe_slot_s1.nh, cfg_group_base);
  assign access_ctrl_s1.valid = access_valid_s1;
  assign access_ctrl_s1.op    = access_req_s1.op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ctrl_s2 <= '0;
      access_ctrl_s2 <= '0;
      group_en_s2    <= 1'b0;
    end else begin
      lookup_ctrl_s2 <= lookup_ctrl_s1;
      access_ctrl_s2 <= access_ctrl_s1;
      group_en_s2    <= lookup_ctrl_s1.group || (access_valid_s1 && is_group_op(access_req_s1.op));
    end
  end

  // A slot holds a lookup or an access, never both
  always_ff @(posedge clk) begin
    if (lookup_ctrl_s1.group) begin
      group_write_s2 <= 1'b0;
      group_addr_s2  <= fe_pipe_slot_s1.nh[GROUP_W-1:0];
    end else if (access_valid_s1) begin
      group_write_s2 <= is_write_op(access_req_s1.op);
      group_addr_s2  <= access_req_s1.addr[GROUP_W-1:0];
      group_wdata_s2 <= access_req_s1.wdata;
    end
  end

  // ===========================================================================
  // Group table
  // ===========================================================================

  group_word_t group_word_s4;

  chn_ram_sp #(
      .DEPTH(GROUPS),
      .WIDTH(GROUP_WORD_W)
  ) u_group_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_en   (group_en_s2),
      .req_write(group_write_s2),
      .req_addr (group_addr_s2),
      .req_wdata(group_wdata_s2),
      .rsp_rdata(group_word_s4)
  );

  // ===========================================================================
  // Slot state to the bucket stage
  // ===========================================================================

  lookup_ctrl_t                     lookup_ctrl_s4;
  access_ctrl_t                     access_ctrl_s4;
  logic         [       HASH_W-1:0] hash_s4;
  logic         [     BUCKET_W-1:0] access_addr_s4;
  logic         [BUCKET_WORD_W-1:0] access_wdata_s4;

  chn_delay #(
      .WIDTH   ($bits(lookup_ctrl_t) + $bits(access_ctrl_t)),
      .CYCLES  (CYC_GROUP_DATA - CYC_GROUP_ADDR),
      .RESET_EN(1'b1)
  ) u_ctrl_s4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({lookup_ctrl_s2, access_ctrl_s2}),
      .out_data({lookup_ctrl_s4, access_ctrl_s4})
  );

  chn_delay #(
      .WIDTH   (HASH_W + BUCKET_W + BUCKET_WORD_W),
      .CYCLES  (CYC_GROUP_DATA - 1),
      .RESET_EN(1'b0)
  ) u_data_s4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({fe_pipe_slot_s1.hash, access_req_s1.addr, access_req_s1.wdata[BUCKET_WORD_W-1:0]}),
      .out_data({hash_s4, access_addr_s4, access_wdata_s4})
  );

  // ===========================================================================
  // Bucket index and bucket table address
  // ===========================================================================

  // Regions are aligned to their size, so the hash bits below log2(B) are ORed
  // into the region's first bucket.
  logic [BUCKET_W-1:0] hash_mask_s4;
  logic [BUCKET_W-1:0] bucket_index_s4;
  logic                bucket_read_s4;

  assign hash_mask_s4    = ~({BUCKET_W{1'b1}} << (UNIT_SHIFT + 32'(group_word_s4.size_class)));
  assign bucket_index_s4 = {group_word_s4.base, UNIT_SHIFT'(0)} | (hash_s4 & hash_mask_s4);
  assign bucket_read_s4  = lookup_ctrl_s4.group && group_word_s4.active;

  logic                     bucket_en_s5;
  logic                     bucket_write_s5;
  logic [     BUCKET_W-1:0] bucket_addr_s5;
  logic [BUCKET_WORD_W-1:0] bucket_wdata_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_en_s5 <= 1'b0;
    end else begin
      bucket_en_s5 <= bucket_read_s4 || (access_ctrl_s4.valid && !is_group_op(access_ctrl_s4.op));
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_read_s4) begin
      bucket_write_s5 <= 1'b0;
      bucket_addr_s5  <= bucket_index_s4;
    end else if (access_ctrl_s4.valid) begin
      bucket_write_s5 <= is_write_op(access_ctrl_s4.op);
      bucket_addr_s5  <= access_addr_s4;
      bucket_wdata_s5 <= access_wdata_s4;
    end
  end

  // ===========================================================================
  // Bucket table
  // ===========================================================================

  bucket_word_t bucket_word_s7;

  chn_ram_sp #(
      .DEPTH(BUCKETS),
      .WIDTH(BUCKET_WORD_W)
  ) u_bucket_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_en   (bucket_en_s5),
      .req_write(bucket_write_s5),
      .req_addr (bucket_addr_s5),
      .req_wdata(bucket_wdata_s5),
      .rsp_rdata(bucket_word_s7)
  );

  // ===========================================================================
  // Slot state to the result stage
  // ===========================================================================

  lookup_ctrl_t lookup_ctrl_s7;
  access_ctrl_t access_ctrl_s7;
  logic         group_active_s7;
  group_word_t  group_word_s7;
  lookup_data_t lookup_data_s1;
  lookup_data_t lookup_data_s7;

  chn_delay #(
      .WIDTH   ($bits(lookup_ctrl_t) + $bits(access_ctrl_t)),
      .CYCLES  (CYC_BUCKET_DATA - CYC_GROUP_DATA),
      .RESET_EN(1'b1)
  ) u_ctrl_s7 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({lookup_ctrl_s4, access_ctrl_s4}),
      .out_data({lookup_ctrl_s7, access_ctrl_s7})
  );

  chn_delay #(
      .WIDTH   (GROUP_WORD_W),
      .CYCLES  (CYC_BUCKET_DATA - CYC_GROUP_DATA),
      .RESET_EN(1'b0)
  ) u_group_word_s7 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (group_word_s4),
      .out_data(group_word_s7)
  );

  assign lookup_data_s1.port = fe_pipe_slot_s1.port;
  assign lookup_data_s1.nh   = fe_pipe_slot_s1.nh;
  assign lookup_data_s1.tag  = fe_pipe_slot_s1.tag;

  chn_delay #(
      .WIDTH   ($bits(lookup_data_t)),
      .CYCLES  (CYC_BUCKET_DATA - 1),
      .RESET_EN(1'b0)
  ) u_data_s7 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (lookup_data_s1),
      .out_data(lookup_data_s7)
  );

  assign group_active_s7 = group_word_s7.active;

  // ===========================================================================
  // Result select and engine read data
  // ===========================================================================

  logic                       result_valid_s8;
  result_t                    result_s7;
  result_t                    result_s8;
  logic                       maint_rsp_valid_q;
  logic    [GROUP_WORD_W-1:0] maint_rsp_data_q;

  always_comb begin
    result_s7.group    = lookup_ctrl_s7.group;
    result_s7.port     = lookup_data_s7.port;
    result_s7.tag      = lookup_data_s7.tag;
    result_s7.resolved = 1'b1;
    result_s7.nh       = lookup_data_s7.nh;
    if (lookup_ctrl_s7.group) begin
      result_s7.resolved = group_active_s7 && bucket_word_s7.valid;
      result_s7.nh       = result_s7.resolved ? bucket_word_s7.member : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s8   <= 1'b0;
      maint_rsp_valid_q <= 1'b0;
    end else begin
      result_valid_s8   <= lookup_ctrl_s7.valid;
      maint_rsp_valid_q <= access_ctrl_s7.valid && !is_write_op(access_ctrl_s7.op);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_ctrl_s7.valid) begin
      result_s8 <= result_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (access_ctrl_s7.valid) begin
      maint_rsp_data_q <= is_group_op(access_ctrl_s7.op) ? group_word_s7 : GROUP_WORD_W'(bucket_word_s7);
    end
  end

  assign pipe_maint_rsp_valid = maint_rsp_valid_q;
  assign pipe_maint_rsp_data  = maint_rsp_data_q;

  // ===========================================================================
  // Result delay and port registers
  // ===========================================================================

  logic    result_valid_last;
  result_t result_last;

  chn_delay #(
      .WIDTH   (1),
      .CYCLES  (CYC_PORT - 1 - CYC_RESULT),
      .RESET_EN(1'b1)
  ) u_result_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (result_valid_s8),
      .out_data(result_valid_last)
  );

  chn_delay #(
      .WIDTH   ($bits(result_t)),
      .CYCLES  (CYC_PORT - 1 - CYC_RESULT),
      .RESET_EN(1'b0)
  ) u_result_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (result_s8),
      .out_data(result_last)
  );

  logic event_resolved_q;
  logic event_unresolved_q;

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_port
    logic port_hit;

    assign port_hit = result_valid_last && result_last.port == ECMP_PORT_W'(p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_rsp_valid[p] <= 1'b0;
      end else begin
        lookup_rsp_valid[p] <= port_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (port_hit) begin
        lookup_rsp_resolved[p] <= result_last.resolved;
        lookup_rsp_group[p]    <= result_last.group;
        lookup_rsp_nh[p]       <= result_last.nh;
        lookup_rsp_tag[p]      <= result_last.tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_resolved_q   <= 1'b0;
      event_unresolved_q <= 1'b0;
    end else begin
      event_resolved_q   <= result_valid_last && result_last.group && result_last.resolved;
      event_unresolved_q <= result_valid_last && result_last.group && !result_last.resolved;
    end
  end

  assign pipe_regs_resolved   = event_resolved_q;
  assign pipe_regs_unresolved = event_unresolved_q;

endmodule
