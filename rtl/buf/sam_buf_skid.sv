// Correction head and skid register

module sam_buf_skid #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    // correction stream
    input  logic             arrival_valid,
    output logic             arrival_ready,
    input  logic [WIDTH-1:0] arrival,
    // head register towards the banks
    output logic             head_valid,
    output logic [WIDTH-1:0] head,
    input  logic             head_take,
    // second register, for the pending state
    output logic             skid_valid,
    output logic [WIDTH-1:0] skid
);

  logic             accept;
  logic             advance;

  // The port is ready while the skid register is empty, so its ready is a register and no path
  // runs from the sender into the bank queues.
  assign arrival_ready = rst_n && !skid_valid;
  assign accept = arrival_valid && arrival_ready;
  assign advance = !head_valid || head_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (advance) begin
      head_valid <= skid_valid || accept;
      skid_valid <= 1'b0;
    end else if (accept) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      head <= skid_valid ? skid : arrival;
    end
    if (!skid_valid) begin
      skid <= arrival;
    end
  end

endmodule
