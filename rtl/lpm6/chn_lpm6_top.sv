// =============================================================================
// chn_lpm6_top.sv : IPv6 longest-prefix-match engine
// =============================================================================

module chn_lpm6_top
  import chn_pkg::VRF_W;
  import chn_pkg::NH_W;
  import chn_pkg::TAG_W;
  import chn_pkg::POOL_ADDR_W;
  import chn_pkg::CMD_DATA_W;
  import chn_pkg::STS_DATA_W;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::status_e;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned CREDITS    = 128,
    parameter int unsigned POOL_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic [3:0]                lookup_req_valid,
    output logic [3:0]                lookup_req_ready,
    input  logic [3:0][    VRF_W-1:0] lookup_req_vrf,
    input  logic [3:0][L6_ADDR_W-1:0] lookup_req_addr,
    input  logic [3:0][    TAG_W-1:0] lookup_req_tag,

    // Lookup results and credits
    output logic [3:0]               lookup_rsp_valid,
    output logic [3:0]               lookup_rsp_hit,
    output logic [3:0][    NH_W-1:0] lookup_rsp_nh,
    output logic [3:0][L6_LEN_W-1:0] lookup_rsp_len,
    output logic [3:0][   TAG_W-1:0] lookup_rsp_tag,
    input  logic [3:0]               lookup_credit_return,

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

  localparam int unsigned LF1_WORDS = l6_pool_words(L6_POOL_LF1, POOL_SHIFT);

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

  l6_config_t                         cfg;

  // Pipeline
  l6_slot_t                           fe_slot_s1;
  l6_level_t       [     L6_STAGES:1] stage_level;
  l6_delta_hit_t                      delta_hit;

  // Merge token and trie RAM queues
  logic                               merge_fe_want;
  logic                               fe_merge_grant;
  l6_ram_req_t     [ L6_NUM_RAMS-1:0] merge_ram_req;
  logic            [ L6_NUM_RAMS-1:0] ram_merge_pop;
  l6_ram_rsp_t     [ L6_NUM_RAMS-1:0] ram_merge_rsp;

  // Update processor and delta buffer
  logic                               upd_delta_dec_valid;
  l6_cmd_t                            upd_delta_dec_cmd;
  logic                               delta_upd_dec_done;
  logic                               delta_upd_dec_ok;
  logic                               delta_upd_dec_charge;
  logic                               upd_delta_commit;
  logic                               upd_delta_commit_charged;
  logic                               upd_delta_cancel;

  // Update processor and allocator
  logic                               upd_alloc_charge_valid;
  logic            [       VRF_W-1:0] upd_alloc_charge_vrf;
  logic            [    L6_LEN_W-1:0] upd_alloc_charge_len;
  logic                               alloc_upd_charge_done;
  status_e                            alloc_upd_charge_code;

  // Delta buffer and merge engine
  logic                               delta_merge_valid;
  logic            [ DELTA_IDX_W-1:0] delta_merge_idx;
  l6_delta_route_t                    delta_merge_route;
  logic                               delta_merge_charged;
  logic                               merge_delta_take;
  logic                               merge_delta_retire;
  logic            [ DELTA_IDX_W-1:0] merge_delta_retire_idx;
  logic                               merge_delta_round_start;
  logic                               merge_delta_long_held;
  logic                               delta_merge_round_done;

  // Merge engine and allocator
  logic                               merge_alloc_req_valid;
  logic                               alloc_merge_req_ready;
  l6_alloc_req_t                      merge_alloc_req;
  logic                               alloc_merge_rsp_valid;
  logic            [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr;
  logic                               alloc_merge_rsp_page;
  logic                               alloc_merge_rsp_lent;
  logic            [L6_NUM_POOLS-1:0] alloc_merge_lent;
  logic                               alloc_merge_quiet;
  logic                               merge_alloc_free_valid;
  logic                               alloc_merge_free_ready;
  l6_free_req_t                       merge_alloc_free;
  logic                               merge_alloc_release_valid;
  logic            [       VRF_W-1:0] merge_alloc_release_vrf;
  l6_pool_pages_t                     merge_alloc_release_pages;
  logic            [L6_NUM_POOLS-1:0] merge_alloc_credit_valid;
  logic            [       VRF_W-1:0] merge_alloc_credit_vrf;
  logic            [L6_NUM_POOLS-1:0] alloc_merge_credit;

  // Counter events, route counts and pool query
  logic            [    L6_PORTS-1:0] fe_regs_accept;
  logic            [    L6_PORTS-1:0] resolve_regs_hit;
  logic                               upd_regs_sts_valid;
  status_e                            upd_regs_sts_code;
  logic                               merge_regs_done;
  logic            [   DELTA_IDX_W:0] delta_regs_occupancy;
  logic                               merge_regs_route_valid;
  logic            [       VRF_W-1:0] merge_regs_route_vrf;
  logic                               merge_regs_route_add;
  l6_pool_t                           regs_alloc_query_pool;
  logic            [       VRF_W-1:0] regs_alloc_query_vrf;
  logic            [  L6_PAGES_W-1:0] alloc_regs_pool_free_pages;
  logic            [  L6_PAGES_W-1:0] alloc_regs_pool_owned_pages;
  logic            [  L6_PAGES_W-1:0] alloc_regs_pool_held_pages;

  // ===========================================================================
  // Front end
  // ===========================================================================

  chn_fe #(
      .NUM_PORTS    (L6_PORTS),
      .NUM_VRF      (NUM_VRF),
      .CREDITS      (CREDITS),
      .LOOKUP_ADDR_W(L6_ADDR_W),
      .MERGE_SHARE_W(L6_SHARE_W),
      .fe_slot_t    (l6_slot_t),
      .SOURCE_FIELDS(1'b0)
  ) u_fe (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .init_done           (init_done),
      .cfg_vrf_enable      (cfg.vrf_enable),
      .cfg_rpf_strict      ('0),
      .cfg_port_weight     (cfg.port_weight),
      .cfg_merge_share     (cfg.merge_share),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_src      ('0),
      .lookup_req_in_port  ('0),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_credit_return(lookup_credit_return),
      .merge_fe_want       (merge_fe_want),
      .fe_merge_grant      (fe_merge_grant),
      .fe_slot_s1          (fe_slot_s1),
      .fe_regs_accept      (fe_regs_accept)
  );

  // ===========================================================================
  // Trie stages
  // ===========================================================================

  chn_l1_stage #(
      .NUM_VRF   (NUM_VRF),
      .LF1_WORDS (LF1_WORDS),
      .ADDR_W    (L6_ADDR_W),
      .LEN_W     (L6_LEN_W),
      .RAM_DATA_W(L6_RAM_DATA_W),
      .slot_t    (l6_slot_t),
      .level_t   (l6_level_t),
      .leaf_t    (l6_leaf_t),
      .ram_req_t (l6_ram_req_t),
      .ram_rsp_t (l6_ram_rsp_t)
  ) u_l1_stage (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .init_done    (l1_init_done),
      .slot_s1      (fe_slot_s1),
      .level_out    (stage_level[1]),
      .merge_g1_req (merge_ram_req[L6_RAM_G1]),
      .g1_merge_pop (ram_merge_pop[L6_RAM_G1]),
      .g1_merge_rsp (ram_merge_rsp[L6_RAM_G1]),
      .merge_lf1_req(merge_ram_req[L6_RAM_LF1]),
      .lf1_merge_pop(ram_merge_pop[L6_RAM_LF1]),
      .lf1_merge_rsp(ram_merge_rsp[L6_RAM_LF1])
  );

  for (genvar k = L6_FIRST_CHUNK; k <= L6_STAGES; k++) begin : g_stage
    chn_chunk_stage #(
        .LEVEL      (k),
        .CHUNK_WORDS(l6_pool_words(2 * k - 3, POOL_SHIFT)),
        .LEAF_WORDS (l6_pool_words(2 * k - 2, POOL_SHIFT)),
        .LAST_LEVEL (L6_STAGES),
        .ADDR_W     (L6_ADDR_W),
        .LEN_W      (L6_LEN_W),
        .RAM_DATA_W (L6_RAM_DATA_W),
        .STAGE_W    (L6_STAGE_W),
        .PATH_W     (L6_PATH_W),
        .level_t    (l6_level_t),
        .route_t    (l6_route_t),
        .cover_t    (l6_cover_t),
        .leaf_t     (l6_leaf_t),
        .ram_req_t  (l6_ram_req_t),
        .ram_rsp_t  (l6_ram_rsp_t)
    ) u_chunk_stage (
        .clk            (clk),
        .rst_n          (rst_n_sync),
        .level_in       (stage_level[k-1]),
        .level_out      (stage_level[k]),
        .merge_chunk_req(merge_ram_req[3*k-4]),
        .chunk_merge_pop(ram_merge_pop[3*k-4]),
        .chunk_merge_rsp(ram_merge_rsp[3*k-4]),
        .merge_cover_req(merge_ram_req[3*k-3]),
        .cover_merge_pop(ram_merge_pop[3*k-3]),
        .cover_merge_rsp(ram_merge_rsp[3*k-3]),
        .merge_leaf_req (merge_ram_req[3*k-2]),
        .leaf_merge_pop (ram_merge_pop[3*k-2]),
        .leaf_merge_rsp (ram_merge_rsp[3*k-2])
    );
  end

  // ===========================================================================
  // Resolution
  // ===========================================================================

  // The IPv6 engine has no RPF verdict and no next-hop-to-port table
  chn_resolve #(
      .NUM_PORTS  (L6_PORTS),
      .RPF        (1'b0),
      .NUM_VRF    (NUM_VRF),
      .LEN_W      (L6_LEN_W),
      .RAM_DATA_W (L6_RAM_DATA_W),
      .slot_t     (l6_slot_t),
      .level_t    (l6_level_t),
      .route_t    (l6_route_t),
      .delta_hit_t(l6_delta_hit_t),
      .ram_req_t  (l6_ram_req_t),
      .ram_rsp_t  (l6_ram_rsp_t)
  ) u_resolve (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .init_done            (resolve_init_done),
      .level_in             (stage_level[L6_STAGES]),
      .delta_hit            (delta_hit),
      .merge_def_req        (merge_ram_req[L6_RAM_DEF]),
      .def_merge_pop        (ram_merge_pop[L6_RAM_DEF]),
      .def_merge_rsp        (ram_merge_rsp[L6_RAM_DEF]),
      .regs_nhport_req_valid(1'b0),
      .regs_nhport_req_write(1'b0),
      .regs_nhport_req_addr ('0),
      .regs_nhport_req_wdata('0),
      .lookup_rsp_valid     (lookup_rsp_valid),
      .lookup_rsp_hit       (lookup_rsp_hit),
      .lookup_rsp_nh        (lookup_rsp_nh),
      .lookup_rsp_len       (lookup_rsp_len),
      .lookup_rsp_tag       (lookup_rsp_tag),
      .resolve_regs_hit     (resolve_regs_hit),
      /* verilator lint_off PINCONNECTEMPTY */
      .nhport_regs_rsp_valid(),
      .nhport_regs_rsp_rdata(),
      .lookup_rsp_rpf_pass  (),
      .resolve_regs_rpf_fail()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Update path
  // ===========================================================================

  chn_upd_proc #(
      .NUM_VRF   (NUM_VRF),
      .cmd_t     (l6_cmd_t),
      .cmd_head_t(l6_cmd_beat0_t),
      .ADDR_W    (L6_ADDR_W),
      .LEN_W     (L6_LEN_W),
      .CMD_BEATS (L6_CMD_BEATS)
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
      .NUM_VRF      (NUM_VRF),
      .slot_t       (l6_slot_t),
      .cmd_t        (l6_cmd_t),
      .delta_route_t(l6_delta_route_t),
      .delta_hit_t  (l6_delta_hit_t),
      .route_t      (l6_route_t),
      .ADDR_W       (L6_ADDR_W),
      .LEN_W        (L6_LEN_W),
      .HIT_CYCLES   (L6_CYC_RESOLVE - L6_CYC_ISSUE)
  ) u_delta_buf (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .slot_s1                 (fe_slot_s1),
      .delta_hit               (delta_hit),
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
  // Merge engine
  // ===========================================================================

  chn_lpm6_merge #(
      .NUM_VRF   (NUM_VRF),
      .POOL_SHIFT(POOL_SHIFT)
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
      .alloc_merge_credit       (alloc_merge_credit),
      .merge_alloc_free_valid   (merge_alloc_free_valid),
      .alloc_merge_free_ready   (alloc_merge_free_ready),
      .merge_alloc_free         (merge_alloc_free),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .merge_regs_done          (merge_regs_done),
      .merge_regs_route_valid   (merge_regs_route_valid),
      .merge_regs_route_vrf     (merge_regs_route_vrf),
      .merge_regs_route_add     (merge_regs_route_add)
  );

  // ===========================================================================
  // Allocator
  // ===========================================================================

  // Pool layout, LF1 first
  function automatic logic [L6_NUM_POOLS-1:0][31:0] alloc_pool_words();
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      alloc_pool_words[pool] = 32'(l6_pool_words(pool, POOL_SHIFT));
    end
  endfunction

  function automatic logic [L6_NUM_POOLS-1:0][chn_pkg::CLASS_W-1:0] alloc_pool_class();
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      alloc_pool_class[pool] = l6_pool_top(pool);
    end
  endfunction

  localparam logic [L6_NUM_POOLS-1:0][31:0] ALLOC_POOL_WORDS = alloc_pool_words();
  localparam logic [L6_NUM_POOLS-1:0][chn_pkg::CLASS_W-1:0] ALLOC_POOL_CLASS = alloc_pool_class();

  // Counts of every pool in pages, for the pool query
  logic [chn_pkg::MAX_VRF-1:0][    L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] alloc_query_vrf_owned;
  logic [chn_pkg::MAX_VRF-1:0][    L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] alloc_query_vrf_held;
  logic [    L6_NUM_POOLS-1:0][      L6_PAGES_W-1:0]                 alloc_query_pool_free;

  // The IPv6 registers report no live words and no pool sums of the holds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    L6_NUM_POOLS-1:0][chn_pkg::WORDS_W-1:0]                 alloc_pool_live;
  logic [    L6_NUM_POOLS-1:0][      L6_PAGES_W-1:0]                 alloc_pool_held;
  /* verilator lint_on UNUSEDSIGNAL */

  chn_alloc #(
      .NUM_VRF       (NUM_VRF),
      .POOLS         (L6_NUM_POOLS),
      .POOL_WORDS    (ALLOC_POOL_WORDS),
      .POOL_CLASS    (ALLOC_POOL_CLASS),
      .POOL_SEL_W    (L6_POOL_ID_W),
      .RECLAIM_CYCLES(L6_RECLAIM_DELAY),
      .PAGE_QUOTA    (1'b1),
      .CHARGE_LEN_W  (L6_LEN_W),
      .HOLD_PAGES_W  (L6_HOLD_W),
      .PAGES_W       (L6_PAGES_W),
      .limit_t       (logic [L6_FRAC_W-1:0]),
      .request_t     (l6_alloc_req_t),
      .free_t        (l6_free_req_t)
  ) u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .init_done                (alloc_init_done),
      .cfg_pool_min             (cfg.vrf_min),
      .cfg_pool_max             (cfg.vrf_max),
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
      .alloc_regs_vrf_live      (alloc_query_vrf_owned),
      .alloc_regs_vrf_charged   (alloc_query_vrf_held),
      .alloc_regs_pool_free     (alloc_query_pool_free),
      .alloc_regs_pool_live     (alloc_pool_live),
      .alloc_regs_pool_charged  (alloc_pool_held)
  );

  chn_alloc_query #(
      .NUM_VRF   (NUM_VRF),
      .POOLS     (L6_NUM_POOLS),
      .POOL_SEL_W(L6_POOL_ID_W),
      .COUNT_W   (L6_PAGES_W)
  ) u_alloc_query (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .vrf_owned  (alloc_query_vrf_owned),
      .vrf_held   (alloc_query_vrf_held),
      .pool_free  (alloc_query_pool_free),
      .query_pool (regs_alloc_query_pool),
      .query_vrf  (regs_alloc_query_vrf),
      .query_free (alloc_regs_pool_free_pages),
      .query_owned(alloc_regs_pool_owned_pages),
      .query_held (alloc_regs_pool_held_pages)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  chn_lpm6_regs #(
      .NUM_VRF   (NUM_VRF),
      .POOL_SHIFT(POOL_SHIFT)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_paddr                  (apb_paddr),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .cfg                        (cfg),
      .init_done                  (init_done),
      .fe_regs_accept             (fe_regs_accept),
      .resolve_regs_hit           (resolve_regs_hit),
      .upd_regs_sts_valid         (upd_regs_sts_valid),
      .upd_regs_sts_code          (upd_regs_sts_code),
      .merge_regs_done            (merge_regs_done),
      .delta_regs_occupancy       (delta_regs_occupancy),
      .merge_regs_route_valid     (merge_regs_route_valid),
      .merge_regs_route_vrf       (merge_regs_route_vrf),
      .merge_regs_route_add       (merge_regs_route_add),
      .regs_alloc_query_pool      (regs_alloc_query_pool),
      .regs_alloc_query_vrf       (regs_alloc_query_vrf),
      .alloc_regs_pool_free_pages (alloc_regs_pool_free_pages),
      .alloc_regs_pool_owned_pages(alloc_regs_pool_owned_pages),
      .alloc_regs_pool_held_pages (alloc_regs_pool_held_pages)
  );

endmodule
