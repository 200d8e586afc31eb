// =============================================================================
// chn_regs_access.sv : APB4 setup decode hand-off and access phase
// =============================================================================

module chn_regs_access #(
    // Register targets of the block's map, the all-zero value being none
    parameter type target_t = logic [3:0]
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    // Byte offset within a register is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Decode in the setup phase
    output logic           access_setup,
    output logic    [15:0] access_word_addr,
    input  target_t        dec_target,
    input  logic           dec_mapped,
    input  logic           dec_writable,
    input  logic           dec_illegal,
    input  logic    [31:0] dec_rdata,

    // Access phase
    output target_t        access_target,
    output logic           access_write,
    input  logic           access_wait,
    input  logic           access_late,
    input  logic    [31:0] access_late_rdata
);

  logic           apb_access;
  logic           dec_error;
  target_t        acc_target_q;
  logic           acc_error_q;
  logic           acc_pslverr_q;
  logic    [31:0] acc_rdata_q;

  assign access_setup     = apb_psel && !apb_penable;
  assign apb_access       = apb_psel && apb_penable;
  assign access_word_addr = {apb_paddr[15:2], 2'b00};

  assign dec_error        = !dec_mapped || (apb_pwrite && (!dec_writable || dec_illegal));

  // ===========================================================================
  // Access phase state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_target_q <= '0;
      acc_error_q  <= 1'b0;
    end else if (access_setup) begin
      acc_target_q <= dec_error ? '0 : dec_target;
      acc_error_q  <= dec_error;
    end
  end

  // Slave error is registered so that no input reaches an output in the same
  // cycle. An errored access has no target, so it never waits and the error is
  // high for exactly the access phase that follows the setup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pslverr_q <= 1'b0;
    end else begin
      acc_pslverr_q <= access_setup && dec_error;
    end
  end

  always_ff @(posedge clk) begin
    if (access_setup) begin
      acc_rdata_q <= dec_error ? '0 : dec_rdata;
    end
  end

  // Ready is held low while the core is in reset, so no transfer completes
  // against registers that are held in reset
  assign apb_pready    = rst_n && !access_wait;
  assign apb_pslverr   = acc_pslverr_q;
  assign apb_prdata    = access_late ? access_late_rdata : acc_rdata_q;
  assign access_target = acc_target_q;

  // Writes land at the end of the access phase
  assign access_write  = apb_access && apb_pwrite && apb_pready && !acc_error_q;

endmodule
