// =============================================================================
// chn_fe_port.sv : one lookup port's queue and result credits
// =============================================================================

module chn_fe_port #(
    parameter int unsigned WIDTH        = 8,
    parameter int unsigned DEPTH        = 8,
    parameter int unsigned CREDITS      = 32,
    parameter int unsigned COUNT_W      = $clog2(DEPTH + 1),
    parameter int unsigned CREDIT_CNT_W = $clog2(CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Client side
    input  logic             req_valid,
    output logic             req_ready,
    input  logic [WIDTH-1:0] req_data,
    input  logic             credit_return,

    // Arbiter side
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             head_grant,

    output logic [CREDIT_CNT_W-1:0] credit_count,

    // Fill of the input register and queue
    output logic               in_valid,
    output logic [COUNT_W-1:0] held_count,
    output logic               queue_push_ready,
    output logic [COUNT_W-1:0] queue_count
);

  // ===========================================================================
  // Input register and held count
  // ===========================================================================

  logic               req_ready_q;
  logic               req_transfer;
  logic               req_in_valid_q;
  logic [  WIDTH-1:0] req_in_data_q;
  logic [COUNT_W-1:0] port_count_d;
  logic [COUNT_W-1:0] port_count_q;

  assign req_ready    = req_ready_q;
  assign req_transfer = req_valid && req_ready_q;
  assign in_valid     = req_in_valid_q;
  assign held_count   = port_count_q;

  // Requests held by the port, input register included
  always_comb begin
    port_count_d = port_count_q;
    if (req_transfer && !head_grant) begin
      port_count_d = port_count_q + 1'b1;
    end else if (!req_transfer && head_grant) begin
      port_count_d = port_count_q - 1'b1;
    end
  end

  // Ready is registered and counts the input register, so a request it lets in always finds room in the queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q    <= 1'b0;
      req_in_valid_q <= 1'b0;
      port_count_q   <= '0;
    end else begin
      req_ready_q    <= init_done && port_count_d != COUNT_W'(DEPTH);
      req_in_valid_q <= req_transfer;
      port_count_q   <= port_count_d;
    end
  end

  // The data register loads on ready alone to keep the valid input off its enables.
  // A load without a transfer leaves req_in_valid_q low, so nothing reads it.
  always_ff @(posedge clk) begin
    if (req_ready_q) begin
      req_in_data_q <= req_data;
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  chn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_in_valid_q),
      .push_ready(queue_push_ready),
      .push_data (req_in_data_q),
      .pop_valid (head_valid),
      .pop_ready (head_grant),
      .pop_data  (head_data),
      .count     (queue_count)
  );

  // ===========================================================================
  // Result credits
  // ===========================================================================

  logic [CREDIT_CNT_W-1:0] credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_CNT_W'(CREDITS);
    end else if (head_grant && !credit_return) begin
      credit_q <= credit_q - 1'b1;
    end else if (!head_grant && credit_return && credit_q != CREDIT_CNT_W'(CREDITS)) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  assign credit_count = credit_q;

endmodule
