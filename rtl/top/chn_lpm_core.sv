// =============================================================================
// chn_lpm_core.sv : lookup engine core shared by both builds
// =============================================================================

module chn_lpm_core
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned CREDITS   = DEFAULT_CREDITS,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384
) (
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic [NUM_PORTS-1:0]                lookup_req_valid,
    output logic [NUM_PORTS-1:0]                lookup_req_ready,
    input  logic [NUM_PORTS-1:0][    VRF_W-1:0] lookup_req_vrf,
    input  logic [NUM_PORTS-1:0][   ADDR_W-1:0] lookup_req_addr,
    input  logic [NUM_PORTS-1:0][   ADDR_W-1:0] lookup_req_src,
    input  logic [NUM_PORTS-1:0][IN_PORT_W-1:0] lookup_req_in_port,
    input  logic [NUM_PORTS-1:0][    TAG_W-1:0] lookup_req_tag,

    // Lookup results and credits
    output logic [NUM_PORTS-1:0]            lookup_rsp_valid,
    output logic [NUM_PORTS-1:0]            lookup_rsp_hit,
    output logic [NUM_PORTS-1:0][ NH_W-1:0] lookup_rsp_nh,
    output logic [NUM_PORTS-1:0][LEN_W-1:0] lookup_rsp_len,
    output logic [NUM_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag,
    output logic [NUM_PORTS-1:0]            lookup_rsp_rpf_pass,
    input  logic [NUM_PORTS-1:0]            lookup_credit_return,

    // Route commands
    input  logic                  cmd_tvalid,
    output logic                  cmd_tready,
    input  logic [CMD_DATA_W-1:0] cmd_tdata,
    input  logic                  cmd_tlast,

    // Command status
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [STS_DATA_W-1:0] sts_tdata,
    output logic                  sts_tlast,

    // Registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr
);

  // ===========================================================================
  // Reset and initialization
  // ===========================================================================

  logic rst_n_sync;
  logic init_done;
  logic l1_init_done;
  logic alloc_init_done;
  logic resolve_init_done;

  chn_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  assign init_done = l1_init_done && alloc_init_done && resolve_init_done;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  config_t                                                    cfg;

  // Pipeline
  slot_t                                                      fe_slot_s1;
  level_t                                                     l1_level;
  level_t                                                     l2_level;
  level_t                                                     l3_level;
  delta_hit_t                                                 delta_hit_out;
  delta_hit_t                                                 delta_hit_resolve;

  // Merge token and trie RAM queues
  logic                                                       merge_fe_want;
  logic                                                       fe_merge_grant;
  ram_req_t     [   NUM_RAMS-1:0]                             merge_ram_req;
  logic         [   NUM_RAMS-1:0]                             ram_merge_pop;
  ram_rsp_t     [   NUM_RAMS-1:0]                             ram_merge_rsp;

  // Update processor and delta buffer
  logic                                                       upd_delta_dec_valid;
  cmd_t                                                       upd_delta_dec_cmd;
  logic                                                       delta_upd_dec_done;
  logic                                                       delta_upd_dec_ok;
  logic                                                       delta_upd_dec_charge;
  logic                                                       upd_delta_commit;
  logic                                                       upd_delta_commit_charged;
  logic                                                       upd_delta_cancel;

  // Delta buffer and merge engine
  logic                                                       delta_merge_valid;
  logic         [DELTA_IDX_W-1:0]                             delta_merge_idx;
  delta_route_t                                               delta_merge_route;
  logic                                                       merge_delta_take;
  logic                                                       merge_delta_retire;
  logic         [DELTA_IDX_W-1:0]                             merge_delta_retire_idx;

  // Allocator
  logic                                                       upd_alloc_charge_valid;
  logic         [      VRF_W-1:0]                             upd_alloc_charge_vrf;
  logic         [      LEN_W-1:0]                             upd_alloc_charge_len;
  logic                                                       alloc_upd_charge_done;
  status_e                                                    alloc_upd_charge_code;
  logic                                                       delta_merge_charged;
  logic                                                       merge_delta_round_start;
  logic                                                       merge_delta_long_held;
  logic                                                       delta_merge_round_done;
  logic                                                       merge_alloc_release_valid;
  logic         [      VRF_W-1:0]                             merge_alloc_release_vrf;
  pool_pages_t                                                merge_alloc_release_pages;
  logic         [  NUM_POOLS-1:0]                             merge_alloc_credit_valid;
  logic         [      VRF_W-1:0]                             merge_alloc_credit_vrf;
  logic         [  NUM_POOLS-1:0]                             alloc_merge_credit;
  logic                                                       alloc_merge_rsp_page;
  logic                                                       alloc_merge_rsp_lent;
  logic         [  NUM_POOLS-1:0]                             alloc_merge_lent;
  logic                                                       alloc_merge_quiet;
  logic                                                       merge_alloc_req_valid;
  logic                                                       alloc_merge_req_ready;
  alloc_req_t                                                 merge_alloc_req;
  logic                                                       alloc_merge_rsp_valid;
  logic         [POOL_ADDR_W-1:0]                             alloc_merge_rsp_addr;
  logic                                                       merge_alloc_free_valid;
  logic                                                       alloc_merge_free_ready;
  free_req_t                                                  merge_alloc_free;

  // Next-hop-to-port table access from the registers
  logic                                                       regs_nhport_req_valid;
  logic                                                       regs_nhport_req_write;
  logic         [           13:0]                             regs_nhport_req_addr;
  logic         [  NH_PORT_W-1:0]                             regs_nhport_req_wdata;
  logic                                                       nhport_regs_rsp_valid;
  logic         [  NH_PORT_W-1:0]                             nhport_regs_rsp_rdata;

  // Counter events and status
  logic         [  MAX_PORTS-1:0]                             fe_regs_accept;
  logic         [  MAX_PORTS-1:0]                             resolve_regs_hit;
  logic                                                       resolve_regs_rpf_fail;
  logic                                                       upd_regs_sts_valid;
  status_e                                                    upd_regs_sts_code;
  logic                                                       merge_regs_done;
  logic         [  DELTA_IDX_W:0]                             delta_regs_occupancy;
  logic         [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_live;
  logic         [    MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_charged;
  pool_words_t                                                alloc_regs_pool_free;
  pool_words_t                                                alloc_regs_pool_live;
  pool_words_t                                                alloc_regs_pool_charged;

  // ===========================================================================
  // Front end
  // ===========================================================================

  chn_fe #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF),
      .CREDITS  (CREDITS)
  ) u_fe (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .init_done           (init_done),
      .cfg_vrf_enable      (cfg.vrf_enable),
      .cfg_rpf_strict      (cfg.rpf_strict),
      .cfg_port_weight     (cfg.port_weight),
      .cfg_merge_share     (cfg.merge_share),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_src      (lookup_req_src),
      .lookup_req_in_port  (lookup_req_in_port),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_credit_return(lookup_credit_return),
      .merge_fe_want       (merge_fe_want),
      .fe_merge_grant      (fe_merge_grant),
      .fe_slot_s1          (fe_slot_s1),
      .fe_regs_accept      (fe_regs_accept)
  );

  // ===========================================================================
  // Trie levels
  // ===========================================================================

  chn_l1_stage #(
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS)
  ) u_l1_stage (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .init_done    (l1_init_done),
      .slot_s1      (fe_slot_s1),
      .level_out    (l1_level),
      .merge_g1_req (merge_ram_req[RAM_G1]),
      .g1_merge_pop (ram_merge_pop[RAM_G1]),
      .g1_merge_rsp (ram_merge_rsp[RAM_G1]),
      .merge_lf1_req(merge_ram_req[RAM_LF1]),
      .lf1_merge_pop(ram_merge_pop[RAM_LF1]),
      .lf1_merge_rsp(ram_merge_rsp[RAM_LF1])
  );

  chn_chunk_stage #(
      .LEVEL      (2),
      .CHUNK_WORDS(C2_WORDS),
      .LEAF_WORDS (LF2_WORDS)
  ) u_l2_stage (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .level_in       (l1_level),
      .level_out      (l2_level),
      .merge_chunk_req(merge_ram_req[RAM_C2]),
      .chunk_merge_pop(ram_merge_pop[RAM_C2]),
      .chunk_merge_rsp(ram_merge_rsp[RAM_C2]),
      .merge_cover_req(merge_ram_req[RAM_COV2]),
      .cover_merge_pop(ram_merge_pop[RAM_COV2]),
      .cover_merge_rsp(ram_merge_rsp[RAM_COV2]),
      .merge_leaf_req (merge_ram_req[RAM_LF2]),
      .leaf_merge_pop (ram_merge_pop[RAM_LF2]),
      .leaf_merge_rsp (ram_merge_rsp[RAM_LF2])
  );

  chn_chunk_stage #(
      .LEVEL      (3),
      .CHUNK_WORDS(C3_WORDS),
      .LEAF_WORDS (LF3_WORDS)
  ) u_l3_stage (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .level_in       (l2_level),
      .level_out      (l3_level),
      .merge_chunk_req(merge_ram_req[RAM_C3]),
      .chunk_merge_pop(ram_merge_pop[RAM_C3]),
      .chunk_merge_rsp(ram_merge_rsp[RAM_C3]),
      .merge_cover_req(merge_ram_req[RAM_COV3]),
      .cover_merge_pop(ram_merge_pop[RAM_COV3]),
      .cover_merge_rsp(ram_merge_rsp[RAM_COV3]),
      .merge_leaf_req (merge_ram_req[RAM_LF3]),
      .leaf_merge_pop (ram_merge_pop[RAM_LF3]),
      .leaf_merge_rsp (ram_merge_rsp[RAM_LF3])
  );

  // ===========================================================================
  // Delta match and resolution
  // ===========================================================================

  chn_delay #(
      .WIDTH   ($bits(delta_hit_t)),
      .CYCLES  (CYC_RESOLVE - CYC_DELTA_OUT),
      .RESET_EN(1'b0)
  ) u_delta_hit_delay (
      .clk     (clk),
      .rst_n   (rst_n_sync),
      .in_data (delta_hit_out),
      .out_data(delta_hit_resolve)
  );

  chn_resolve #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF)
  ) u_resolve (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .init_done            (resolve_init_done),
      .level_in             (l3_level),
      .delta_hit            (delta_hit_resolve),
      .merge_def_req        (merge_ram_req[RAM_DEF]),
      .def_merge_pop        (ram_merge_pop[RAM_DEF]),
      .def_merge_rsp        (ram_merge_rsp[RAM_DEF]),
      .regs_nhport_req_valid(regs_nhport_req_valid),
      .regs_nhport_req_write(regs_nhport_req_write),
      .regs_nhport_req_addr (regs_nhport_req_addr),
      .regs_nhport_req_wdata(regs_nhport_req_wdata),
      .nhport_regs_rsp_valid(nhport_regs_rsp_valid),
      .nhport_regs_rsp_rdata(nhport_regs_rsp_rdata),
      .lookup_rsp_valid     (lookup_rsp_valid),
      .lookup_rsp_hit       (lookup_rsp_hit),
      .lookup_rsp_nh        (lookup_rsp_nh),
      .lookup_rsp_len       (lookup_rsp_len),
      .lookup_rsp_tag       (lookup_rsp_tag),
      .lookup_rsp_rpf_pass  (lookup_rsp_rpf_pass),
      .resolve_regs_hit     (resolve_regs_hit),
      .resolve_regs_rpf_fail(resolve_regs_rpf_fail)
  );

  // ===========================================================================
  // Update path
  // ===========================================================================

  chn_upd_proc #(
      .NUM_VRF(NUM_VRF)
  ) u_upd_proc (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .init_done               (init_done),
      .cfg_vrf_enable          (cfg.vrf_enable),
      .cmd_tvalid              (cmd_tvalid),
      .cmd_tready              (cmd_tready),
      .cmd_tdata               (cmd_tdata),
      .cmd_tlast               (cmd_tlast),
      .sts_tvalid              (sts_tvalid),
      .sts_tready              (sts_tready),
      .sts_tdata               (sts_tdata),
      .sts_tlast               (sts_tlast),
      .upd_delta_dec_valid     (upd_delta_dec_valid),
      .upd_delta_dec_cmd       (upd_delta_dec_cmd),
      .delta_upd_dec_done      (delta_upd_dec_done),
      .delta_upd_dec_ok        (delta_upd_dec_ok),
      .delta_upd_dec_charge    (delta_upd_dec_charge),
      .upd_delta_commit        (upd_delta_commit),
      .upd_delta_commit_charged(upd_delta_commit_charged),
      .upd_delta_cancel        (upd_delta_cancel),
      .upd_alloc_charge_valid  (upd_alloc_charge_valid),
      .upd_alloc_charge_vrf    (upd_alloc_charge_vrf),
      .upd_alloc_charge_len    (upd_alloc_charge_len),
      .alloc_upd_charge_done   (alloc_upd_charge_done),
      .alloc_upd_charge_code   (alloc_upd_charge_code),
      .upd_regs_sts_valid      (upd_regs_sts_valid),
      .upd_regs_sts_code       (upd_regs_sts_code)
  );

  chn_delta_buf #(
      .NUM_VRF(NUM_VRF)
  ) u_delta_buf (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .slot_s1                 (fe_slot_s1),
      .delta_hit               (delta_hit_out),
      .upd_delta_dec_valid     (upd_delta_dec_valid),
      .upd_delta_dec_cmd       (upd_delta_dec_cmd),
      .delta_upd_dec_done      (delta_upd_dec_done),
      .delta_upd_dec_ok        (delta_upd_dec_ok),
      .delta_upd_dec_charge    (delta_upd_dec_charge),
      .upd_delta_commit        (upd_delta_commit),
      .upd_delta_commit_charged(upd_delta_commit_charged),
      .upd_delta_cancel        (upd_delta_cancel),
      .delta_merge_valid       (delta_merge_valid),
      .delta_merge_idx         (delta_merge_idx),
      .delta_merge_route       (delta_merge_route),
      .delta_merge_charged     (delta_merge_charged),
      .merge_delta_take        (merge_delta_take),
      .merge_delta_retire      (merge_delta_retire),
      .merge_delta_retire_idx  (merge_delta_retire_idx),
      .merge_delta_round_start (merge_delta_round_start),
      .merge_delta_long_held   (merge_delta_long_held),
      .delta_merge_round_done  (delta_merge_round_done),
      .delta_regs_occupancy    (delta_regs_occupancy)
  );

  // ===========================================================================
  // Merge engine and allocator
  // ===========================================================================

  chn_merge #(
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) u_merge (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .init_done                (init_done),
      .merge_fe_want            (merge_fe_want),
      .fe_merge_grant           (fe_merge_grant),
      .delta_merge_valid        (delta_merge_valid),
      .delta_merge_idx          (delta_merge_idx),
      .delta_merge_route        (delta_merge_route),
      .delta_merge_charged      (delta_merge_charged),
      .merge_delta_take         (merge_delta_take),
      .merge_delta_retire       (merge_delta_retire),
      .merge_delta_retire_idx   (merge_delta_retire_idx),
      .merge_delta_round_start  (merge_delta_round_start),
      .merge_delta_long_held    (merge_delta_long_held),
      .delta_merge_round_done   (delta_merge_round_done),
      .merge_ram_req            (merge_ram_req),
      .ram_merge_pop            (ram_merge_pop),
      .ram_merge_rsp            (ram_merge_rsp),
      .merge_alloc_req_valid    (merge_alloc_req_valid),
      .alloc_merge_req_ready    (alloc_merge_req_ready),
      .merge_alloc_req          (merge_alloc_req),
      .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .alloc_merge_rsp_page     (alloc_merge_rsp_page),
      .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
      .alloc_merge_lent         (alloc_merge_lent),
      .alloc_merge_quiet        (alloc_merge_quiet),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (alloc_merge_free_ready),
      .merge_alloc_free         (merge_alloc_free),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .alloc_merge_credit       (alloc_merge_credit),
      .merge_regs_done          (merge_regs_done)
  );

  chn_alloc #(
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .init_done                (alloc_init_done),
      .cfg_pool_min             (cfg.pool_min),
      .cfg_pool_max             (cfg.pool_max),
      .upd_alloc_charge_valid   (upd_alloc_charge_valid),
      .upd_alloc_charge_vrf     (upd_alloc_charge_vrf),
      .upd_alloc_charge_len     (upd_alloc_charge_len),
      .alloc_upd_charge_done    (alloc_upd_charge_done),
      .alloc_upd_charge_code    (alloc_upd_charge_code),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_req_valid    (merge_alloc_req_valid),
      .alloc_merge_req_ready    (alloc_merge_req_ready),
      .merge_alloc_req          (merge_alloc_req),
      .alloc_merge_rsp_valid    (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .alloc_merge_rsp_page     (alloc_merge_rsp_page),
      .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
      .alloc_merge_lent         (alloc_merge_lent),
      .alloc_merge_quiet        (alloc_merge_quiet),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .alloc_merge_credit       (alloc_merge_credit),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (alloc_merge_free_ready),
      .merge_alloc_free         (merge_alloc_free),
      .alloc_regs_vrf_live      (alloc_regs_vrf_live),
      .alloc_regs_vrf_charged   (alloc_regs_vrf_charged),
      .alloc_regs_pool_free     (alloc_regs_pool_free),
      .alloc_regs_pool_live     (alloc_regs_pool_live),
      .alloc_regs_pool_charged  (alloc_regs_pool_charged)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  chn_regs #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .cfg                    (cfg),
      .init_done              (init_done),
      .regs_nhport_req_valid  (regs_nhport_req_valid),
      .regs_nhport_req_write  (regs_nhport_req_write),
      .regs_nhport_req_addr   (regs_nhport_req_addr),
      .regs_nhport_req_wdata  (regs_nhport_req_wdata),
      .nhport_regs_rsp_valid  (nhport_regs_rsp_valid),
      .nhport_regs_rsp_rdata  (nhport_regs_rsp_rdata),
      .fe_regs_accept         (fe_regs_accept),
      .resolve_regs_hit       (resolve_regs_hit),
      .resolve_regs_rpf_fail  (resolve_regs_rpf_fail),
      .upd_regs_sts_valid     (upd_regs_sts_valid),
      .upd_regs_sts_code      (upd_regs_sts_code),
      .merge_regs_done        (merge_regs_done),
      .delta_regs_occupancy   (delta_regs_occupancy),
      .alloc_regs_vrf_live    (alloc_regs_vrf_live),
      .alloc_regs_vrf_charged (alloc_regs_vrf_charged),
      .alloc_regs_pool_free   (alloc_regs_pool_free),
      .alloc_regs_pool_live   (alloc_regs_pool_live),
      .alloc_regs_pool_charged(alloc_regs_pool_charged)
  );

endmodule
