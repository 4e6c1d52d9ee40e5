// Finished descriptors per slot

module sam_seq_store
  import sam_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    // decoder side
    input  logic  write_active,
    input  slot_t write_slot,
    input  desc_t write_desc,
    output logic  write_done,
    // drain side
    input  logic  load_request,
    input  logic  load_drop,
    input  slot_t load_slot,
    input  desc_t drop_desc,
    input  logic  taken,
    input  logic  discard,
    output logic  out_valid,
    output logic  out_drop,
    output slot_t out_slot,
    output desc_t out_desc
);

  localparam int WORD_W = 256;
  localparam int WORDS = DESC_W / WORD_W;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int RAM_DEPTH = 64;
  localparam int ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  word_idx_t                  write_word_q;
  logic                       load_busy_q;
  word_idx_t                  read_word_q;
  logic                       read_last_q;
  logic                       resp_valid_q;
  word_idx_t                  resp_word_q;
  logic                       out_valid_q;
  logic                       out_drop_q;
  slot_t                      out_slot_q;
  desc_t                      out_desc_q;

  logic                       read_issue;
  logic                       ram_ce;
  logic      [  ADDR_W-1:0] ram_addr;
  logic      [  WORD_W-1:0] ram_wdata;
  logic      [  WORD_W-1:0] ram_rdata;

  // Write the four words while the decoder waits in its hand-over state, which keeps the
  // descriptor sources still. Writes go first on the single port.
  assign write_done = write_active && (write_word_q == word_idx_t'(WORDS - 1));
  assign read_issue = load_busy_q && !read_last_q && !write_active;

  assign ram_ce = write_active || read_issue;
  assign ram_addr = write_active ? ADDR_W'({write_slot, write_word_q}) :
      ADDR_W'({out_slot_q, read_word_q});
  assign ram_wdata = write_desc[write_word_q*WORD_W+:WORD_W];

  sam_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(write_active),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_word_q <= '0;
      load_busy_q <= 1'b0;
      read_word_q <= '0;
      read_last_q <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_word_q <= '0;
      out_valid_q <= 1'b0;
      out_drop_q <= 1'b0;
      out_slot_q <= '0;
    end else begin
      // step through the words of a write
      if (write_active) begin
        write_word_q <= write_word_q + word_idx_t'(1);
      end else begin
        write_word_q <= '0;
      end

      // take a drop record at once, read a block descriptor word by word
      if (!load_busy_q && !out_valid_q && load_request && load_drop) begin
        out_valid_q <= 1'b1;
        out_drop_q  <= 1'b1;
        out_slot_q  <= '0;
      end else if (!load_busy_q && !out_valid_q && load_request) begin
        load_busy_q <= 1'b1;
        out_drop_q  <= 1'b0;
        out_slot_q  <= load_slot;
        read_word_q <= '0;
        read_last_q <= 1'b0;
      end else if (read_issue) begin
        read_word_q <= read_word_q + word_idx_t'(1);
        read_last_q <= (read_word_q == word_idx_t'(WORDS - 1));
      end

      // collect the read data
      resp_valid_q <= read_issue;
      resp_word_q  <= read_word_q;
      if (resp_valid_q && (resp_word_q == word_idx_t'(WORDS - 1))) begin
        load_busy_q <= 1'b0;
        out_valid_q <= 1'b1;
      end else if (taken || discard) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // read data lands one cycle after its read
  always_ff @(posedge clk) begin
    if (!load_busy_q && !out_valid_q && load_request && load_drop) begin
      out_desc_q <= drop_desc;
    end else if (resp_valid_q) begin
      out_desc_q[resp_word_q*WORD_W+:WORD_W] <= ram_rdata;
    end
  end

  assign out_valid = out_valid_q;
  assign out_drop  = out_drop_q;
  assign out_slot  = out_slot_q;
  assign out_desc  = out_desc_q;

endmodule
