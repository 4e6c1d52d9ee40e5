// Single-port RAM wrapper

module sam_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int BITS = DEPTH * WIDTH;

  // macro selection by shape
  if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH > 128 && WIDTH <= 256) begin : g_256x256
    logic [255:0] wide_wdata;
    logic [255:0] wide_rdata;

    assign wide_wdata = 256'(wdata);
    assign rdata = wide_rdata[WIDTH-1:0];

    // pad bits of a narrow array are written as zero and never read
    if (WIDTH < 256) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wide_rdata[255:WIDTH];
    end

    fakeram7_256x256 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wide_wdata),
        .rd_out(wide_rdata)
    );
  end else if (DEPTH == 64 && WIDTH > 64 && WIDTH <= 256) begin : g_64x256
    logic [255:0] wide_wdata;
    logic [255:0] wide_rdata;

    assign wide_wdata = 256'(wdata);
    assign rdata = wide_rdata[WIDTH-1:0];

    // pad bits of a narrow array are written as zero and never read
    if (WIDTH < 256) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wide_rdata[255:WIDTH];
    end

    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wide_wdata),
        .rd_out(wide_rdata)
    );
  end else if (DEPTH == 2048 && WIDTH <= 39) begin : g_2048x39
    logic [38:0] wide_wdata;
    logic [38:0] wide_rdata;

    assign wide_wdata = 39'(wdata);
    assign rdata = wide_rdata[WIDTH-1:0];

    // pad bits of a narrow array are written as zero and never read
    if (WIDTH < 39) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wide_rdata[38:WIDTH];
    end

    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wide_wdata),
        .rd_out(wide_rdata)
    );
  end else if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_unmapped
    $error("sam_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
