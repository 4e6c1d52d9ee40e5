// Row status table

module sam_ing_rst
  import sam_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               write_valid,
    input slot_t              write_slot,
    input row_t               write_row,
    input gf_t                write_s1,
    input gf_t                write_s2,
          sam_rstrd_if.server rd,
          sam_rstwr_if.server wr
);

  localparam int DEPTH = 2048;
  localparam int WIDTH = 16;
  localparam int AW = $clog2(DEPTH);

  logic             read_fire;
  logic             back_fire;
  logic             read_pending;
  logic             ram_ce;
  logic [   AW-1:0] ram_addr;
  logic             ram_we;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  // ingest writes win the port, then row-unit reads, then write-backs of the syndrome pass
  assign rd.req_ready = !write_valid;
  assign read_fire = rd.req_valid && !write_valid;
  assign wr.req_ready = rst_n && !write_valid && !rd.req_valid;
  assign back_fire = wr.req_valid && wr.req_ready;

  always_comb begin
    if (write_valid) begin
      ram_addr  = {write_slot, write_row};
      ram_wdata = {write_s2, write_s1};
    end else if (back_fire) begin
      ram_addr  = {wr.req_slot, wr.req_row};
      ram_wdata = {wr.req_s2, wr.req_s1};
    end else begin
      ram_addr  = {rd.req_slot, rd.req_row};
      ram_wdata = {write_s2, write_s1};
    end
  end

  assign ram_ce = write_valid || read_fire || back_fire;
  assign ram_we = write_valid || back_fire;

  sam_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // answer two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      rd.rsp_valid <= 1'b0;
    end else begin
      read_pending <= read_fire;
      rd.rsp_valid <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      {rd.rsp_s2, rd.rsp_s1} <= ram_rdata;
    end
  end

endmodule
