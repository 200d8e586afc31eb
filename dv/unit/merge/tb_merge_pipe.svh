// =============================================================================
// tb_merge_pipe.svh : lookup pipeline RTL option of the merge testbench
// =============================================================================

`ifdef MERGE_REAL_LOOKUP
  // ===========================================================================
  // Lookup pipeline RTL in place of the RAM model's timing
  // ===========================================================================

  typedef struct {
    int     tag;
    route_t want;
    int     vrf;
    int     addr;
  } probe_t;

  slot_t       slot_s1;
  level_t      l1_level;
  level_t      l2_level;
  level_t      l3_level;
  logic        l1_init_done;
  logic        resolve_init_done;
  logic [3:0]  rsp_valid;
  logic [3:0]  rsp_hit;
  logic [3:0][NH_W-1:0]  rsp_nh;
  logic [3:0][LEN_W-1:0] rsp_len;
  logic [3:0][TAG_W-1:0] rsp_tag;
  probe_t      probe_queue [$];
  probe_t      probe_flight [$];
  int unsigned probe_tag;
  int unsigned probe_count;

  assign lookup_init = l1_init_done && resolve_init_done;

  // Tokens first, then pending probes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
    end else begin
      slot_s1 <= '0;
      if (fe_merge_grant) begin
        slot_s1.token <= 1'b1;
      end else if (lookup_init && (probe_queue.size() > 0)) begin
        slot_s1.valid  <= 1'b1;
        slot_s1.vrf    <= VRF_W'(probe_queue[0].vrf);
        slot_s1.vrf_en <= 1'b1;
        slot_s1.addr   <= probe_queue[0].addr;
        slot_s1.tag    <= TAG_W'(probe_queue[0].tag);
        probe_flight.push_back(probe_queue.pop_front());
      end
    end
  end

  chn_l1_stage #(
    .NUM_VRF   (NUM_VRF),
    .LF1_WORDS (POOL_WORDS[POOL_LF1])
  ) u_l1_stage (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (l1_init_done),
    .slot_s1       (slot_s1),
    .level_out     (l1_level),
    .merge_g1_req  (merge_ram_req[RAM_G1]),
    .g1_merge_pop  (ram_merge_pop[RAM_G1]),
    .g1_merge_rsp  (ram_merge_rsp[RAM_G1]),
    .merge_lf1_req (merge_ram_req[RAM_LF1]),
    .lf1_merge_pop (ram_merge_pop[RAM_LF1]),
    .lf1_merge_rsp (ram_merge_rsp[RAM_LF1])
  );

  chn_chunk_stage #(
    .LEVEL       (2),
    .CHUNK_WORDS (POOL_WORDS[POOL_C2]),
    .LEAF_WORDS  (POOL_WORDS[POOL_LF2])
  ) u_l2_stage (
    .clk             (clk),
    .rst_n           (rst_n),
    .level_in        (l1_level),
    .level_out       (l2_level),
    .merge_chunk_req (merge_ram_req[RAM_C2]),
    .chunk_merge_pop (ram_merge_pop[RAM_C2]),
    .chunk_merge_rsp (ram_merge_rsp[RAM_C2]),
    .merge_cover_req (merge_ram_req[RAM_COV2]),
    .cover_merge_pop (ram_merge_pop[RAM_COV2]),
    .cover_merge_rsp (ram_merge_rsp[RAM_COV2]),
    .merge_leaf_req  (merge_ram_req[RAM_LF2]),
    .leaf_merge_pop  (ram_merge_pop[RAM_LF2]),
    .leaf_merge_rsp  (ram_merge_rsp[RAM_LF2])
  );

  chn_chunk_stage #(
    .LEVEL       (3),
    .CHUNK_WORDS (POOL_WORDS[POOL_C3]),
    .LEAF_WORDS  (POOL_WORDS[POOL_LF3])
  ) u_l3_stage (
    .clk             (clk),
    .rst_n           (rst_n),
    .level_in        (l2_level),
    .level_out       (l3_level),
    .merge_chunk_req (merge_ram_req[RAM_C3]),
    .chunk_merge_pop (ram_merge_pop[RAM_C3]),
    .chunk_merge_rsp (ram_merge_rsp[RAM_C3]),
    .merge_cover_req (merge_ram_req[RAM_COV3]),
    .cover_merge_pop (ram_merge_pop[RAM_COV3]),
    .cover_merge_rsp (ram_merge_rsp[RAM_COV3]),
    .merge_leaf_req  (merge_ram_req[RAM_LF3]),
    .leaf_merge_pop  (ram_merge_pop[RAM_LF3]),
    .leaf_merge_rsp  (ram_merge_rsp[RAM_LF3])
  );

  chn_resolve #(
    .NUM_PORTS (4),
    .RPF       (1'b0),
    .NUM_VRF   (NUM_VRF)
  ) u_resolve (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (resolve_init_done),
    .level_in              (l3_level),
    .delta_hit             ('0),
    .merge_def_req         (merge_ram_req[RAM_DEF]),
    .def_merge_pop         (ram_merge_pop[RAM_DEF]),
    .def_merge_rsp         (ram_merge_rsp[RAM_DEF]),
    .regs_nhport_req_valid (1'b0),
    .regs_nhport_req_write (1'b0),
    .regs_nhport_req_addr  ('0),
    .regs_nhport_req_wdata ('0),
    .nhport_regs_rsp_valid (),
    .nhport_regs_rsp_rdata (),
    .lookup_rsp_valid      (rsp_valid),
    .lookup_rsp_hit        (rsp_hit),
    .lookup_rsp_nh         (rsp_nh),
    .lookup_rsp_len        (rsp_len),
    .lookup_rsp_tag        (rsp_tag),
    .lookup_rsp_rpf_pass   (),
    .resolve_regs_hit      (),
    .resolve_regs_rpf_fail ()
  );

  // Pops follow the pipeline's token timing, and read data agrees with the model
  always @(posedge clk) begin
    if (rst_n && lookup_init) begin
      if (ram_merge_pop != model_pop) begin
        fail($sformatf("pipeline pops %b, token model %b", ram_merge_pop, model_pop));
      end
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_merge_rsp[r].valid != model_rsp[r].valid) begin
          fail($sformatf("RAM %0d read response timing differs from the model", r));
        end else if (ram_merge_rsp[r].valid && (ram_merge_rsp[r].rdata != model_rsp[r].rdata)) begin
          fail($sformatf("RAM %0d read data %h, model %h", r, ram_merge_rsp[r].rdata, model_rsp[r].rdata));
        end
      end
    end
    if (rst_n && rsp_valid[0]) begin
      if (probe_flight.size() == 0) begin
        fail("lookup result without a probe");
      end else begin
        automatic probe_t probe = probe_flight.pop_front();
        if ((rsp_tag[0] != TAG_W'(probe.tag)) || (rsp_hit[0] != probe.want.valid) ||
            (probe.want.valid && ((rsp_len[0] != probe.want.len) || (rsp_nh[0] != probe.want.nh)))) begin
          fail($sformatf("pipeline lookup vrf %0d %h: hit %0d /%0d nh %0d, expected %0d /%0d nh %0d", probe.vrf,
                         probe.addr, rsp_hit[0], rsp_len[0], rsp_nh[0], probe.want.valid, probe.want.len,
                         probe.want.nh));
        end
        probe_count++;
      end
    end
  end

  function automatic void probe(input int vrf, input bit [31:0] addr);
    int     best;
    route_t want;
    best = lpm(vrf, addr, 0, 32);
    want = '0;
    if (best >= 0) begin
      want = '{valid: 1'b1, len: LEN_W'(table_q[vrf][best].len), nh: NH_W'(table_q[vrf][best].nh)};
    end
    probe_queue.push_back('{tag: probe_tag % 256, want: want, vrf: vrf, addr: addr});
    probe_tag++;
  endfunction
`else
  assign lookup_init = 1'b1;

  function automatic void probe(input int vrf, input bit [31:0] addr);
  endfunction
`endif
