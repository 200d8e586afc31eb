// =============================================================================
// chn_regs_nhport.sv : indirect access to the next-hop-to-port table
// =============================================================================

module chn_regs_nhport
  import chn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 access_start,
    input  logic                 access_write,
    input  logic [          1:0] access_strobe,
    input  logic [NH_PORT_W-1:0] access_wdata,
    input  logic                 access_phase,
    input  logic [         13:0] table_addr,
    output logic                 access_done,
    output logic [NH_PORT_W-1:0] access_rdata,

    // Table
    output logic                 regs_nhport_req_valid,
    output logic                 regs_nhport_req_write,
    output logic [         13:0] regs_nhport_req_addr,
    output logic [NH_PORT_W-1:0] regs_nhport_req_wdata,
    input  logic                 nhport_regs_rsp_valid,
    input  logic [NH_PORT_W-1:0] nhport_regs_rsp_rdata
);

  typedef enum logic [2:0] {
    NH_IDLE,
    NH_READ,
    NH_MERGE,
    NH_WRITE,
    NH_DONE
  } nh_state_e;

  nh_state_e                 state_q;
  logic                      write_q;
  logic      [          1:0] strobe_q;
  logic      [NH_PORT_W-1:0] wdata_q;
  logic      [NH_PORT_W-1:0] rdata_q;
  logic      [NH_PORT_W-1:0] merged;

  // A write with one of the two lanes reads the entry first to keep the other.
  // The request drops for a cycle between the read and the write, so every
  // response pulse ends exactly one request.
  assign merged = {
    strobe_q[1] ? wdata_q[8] : nhport_regs_rsp_rdata[8], strobe_q[0] ? wdata_q[7:0] : nhport_regs_rsp_rdata[7:0]
  };

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NH_IDLE;
    end else begin
      case (state_q)
        NH_IDLE: begin
          if (access_start) begin
            if (!access_write || access_strobe == 2'b01 || access_strobe == 2'b10) begin
              state_q <= NH_READ;
            end else if (access_strobe == 2'b11) begin
              state_q <= NH_WRITE;
            end else begin
              state_q <= NH_DONE;
            end
          end
        end
        NH_READ: begin
          if (nhport_regs_rsp_valid) begin
            state_q <= write_q ? NH_MERGE : NH_DONE;
          end
        end
        NH_MERGE: begin
          state_q <= NH_WRITE;
        end
        NH_WRITE: begin
          if (nhport_regs_rsp_valid) begin
            state_q <= NH_DONE;
          end
        end
        default: begin
          if (access_phase) begin
            state_q <= NH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q  <= 1'b0;
      strobe_q <= '0;
    end else if (state_q == NH_IDLE && access_start) begin
      write_q  <= access_write;
      strobe_q <= access_strobe;
    end
  end

  // ===========================================================================
  // Data
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (state_q == NH_IDLE && access_start) begin
      wdata_q <= access_wdata;
    end else if (state_q == NH_READ && nhport_regs_rsp_valid) begin
      wdata_q <= merged;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == NH_READ && nhport_regs_rsp_valid) begin
      rdata_q <= nhport_regs_rsp_rdata;
    end
  end

  assign access_done           = state_q == NH_DONE;
  assign access_rdata          = rdata_q;
  assign regs_nhport_req_valid = state_q == NH_READ || state_q == NH_WRITE;
  assign regs_nhport_req_write = state_q == NH_WRITE;
  assign regs_nhport_req_addr  = table_addr;
  assign regs_nhport_req_wdata = wdata_q;

endmodule
