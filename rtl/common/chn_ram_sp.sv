// =============================================================================
// chn_ram_sp.sv : single-port RAM wrapper, two-cycle read
// =============================================================================

module chn_ram_sp #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Reset reaches only the simulation check of unwritten reads
    input  logic              rst_n,
    input  logic              req_en,
    input  logic              req_write,
    input  logic [ADDR_W-1:0] req_addr,
    input  logic [ WIDTH-1:0] req_wdata,
    output logic [ WIDTH-1:0] rsp_rdata
);

  // ===========================================================================
  // Macro tiling
  // ===========================================================================

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

  logic [WIDTH-1:0] array_rdata_s1;

  if (USE_MACRO) begin : g_macro

    logic [   PAD_WIDTH-1:0]                wdata_pad;
    logic [MACRO_ADDR_W-1:0]                macro_addr;
    logic [       ROW_W-1:0]                row_sel;
    logic [        ROWS-1:0][PAD_WIDTH-1:0] row_rdata_s1;

    assign wdata_pad  = PAD_WIDTH'(req_wdata);
    assign macro_addr = MACRO_ADDR_W'(req_addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(req_addr >> MACRO_ADDR_W);
    end else begin : g_row_zero
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = req_en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (req_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata_s1[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_sel_s1;

      // Row select follows the macro output by one cycle
      always_ff @(posedge clk) begin
        if (req_en && !req_write) begin
          row_sel_s1 <= row_sel;
        end
      end

      assign array_rdata_s1 = WIDTH'(row_rdata_s1[row_sel_s1]);
    end else begin : g_row_single
      assign array_rdata_s1 = WIDTH'(row_rdata_s1[0]);
    end

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_s1;

    always_ff @(posedge clk) begin
      if (req_en && req_write) begin
        mem[req_addr] <= req_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req_en && !req_write) begin
        rdata_s1 <= mem[req_addr];
      end
    end

`ifndef SYNTHESIS
    // Contents start random, as a macro's would
    initial begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          mem[word][bit_index] = 1'($urandom);
        end
      end
    end
`endif

    assign array_rdata_s1 = rdata_s1;

  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic read_s1;

  always_ff @(posedge clk) begin
    read_s1 <= req_en && !req_write;
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      rsp_rdata <= array_rdata_s1;
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Reads of unwritten words
  // ===========================================================================

  // Owners allowed to read a word not written since reset, with the reason.
  // Their own checkers assert rsp_unwritten low wherever the data is used.
  function automatic string discard_reason(string path);
    string owner;

    owner = "u_pool.u_prev_ram";
    if (path.len() >= owner.len() && path.substr(path.len() - owner.len(), path.len() - 1) == owner) begin
      return "a free reads the buddy's previous link before knowing that the buddy is listed";
    end
    return "";
  endfunction

  bit          written         [DEPTH];
  bit          reset_seen;
  bit          unwritten_s1;
  bit          rsp_unwritten;
  string       discard;
  int unsigned discarded_reads;

  initial begin
    discard = discard_reason($sformatf("%m"));
  end

  // A word written before a reset counts as unwritten after it, because the
  // owners' pointers and lists restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (written[word]) begin
        written[word] <= 1'b0;
      end
      reset_seen   <= 1'b1;
      unwritten_s1 <= 1'b0;
    end else begin
      if (read_s1) begin
        rsp_unwritten <= unwritten_s1;
      end
      unwritten_s1 <= req_en && !req_write && reset_seen && !written[req_addr];

      if (req_en && req_write) begin
        written[req_addr] <= 1'b1;
      end else if (req_en && reset_seen && !written[req_addr]) begin
        if (discard.len() == 0) begin
          $error("%m: word %0d read, not written since reset", req_addr);
        end else begin
          discarded_reads <= discarded_reads + 1;
        end
      end
    end
  end

  final begin
    if (!reset_seen) begin
      $error("%m: no reset seen, so reads of unwritten words went unchecked");
    end
    if (discarded_reads != 0) begin
      $display("%m: %0d reads of unwritten words allowed (%s)", discarded_reads, discard);
    end
  end
`endif

endmodule
