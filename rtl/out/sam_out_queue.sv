// Descriptor queue of the drain

module sam_out_queue
  import sam_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    output logic          in_ready,
    input  logic          in_is_drop,
    input  slot_t         in_slot,
    input  desc_t         in_desc,
    output logic          head_valid,
    output logic          head_is_drop,
    output slot_t         head_slot,
    input  logic          pop,
    input  logic          read_valid,
    input  logic  [  1:0] read_word,
    output logic          read_ready,
    output logic  [255:0] read_data
);

  localparam int DEPTH = 16;
  localparam int WORDS = DESC_W / 256;
  localparam int PW = $clog2(DEPTH);

  logic                 in_fire;
  logic                 stage_busy;
  logic  [         1:0] stage_word;
  logic  [DESC_W-257:0] stage_data;
  logic  [      PW-1:0] write_ptr;
  logic  [      PW-1:0] read_ptr;
  logic  [        PW:0] count;
  logic                 commit;
  logic                 drop_flag  [DEPTH];
  slot_t                slot_entry [DEPTH];

  logic                 ram_ce;
  logic                 ram_we;
  logic  [         5:0] ram_addr;
  logic  [       255:0] ram_wdata;

  // take a descriptor while no other one is being written
  assign in_ready = rst_n && !stage_busy && (count < (PW + 1)'(DEPTH));
  assign in_fire  = in_valid && in_ready;
  assign commit   = stage_busy && (stage_word == 2'(WORDS - 1));

  // Word 0 goes to the RAM in the handshake cycle, so only words 1 to 3 are staged.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_busy <= 1'b0;
      stage_word <= '0;
    end else if (in_fire) begin
      stage_busy <= 1'b1;
      stage_word <= 2'd1;
    end else if (stage_busy) begin
      stage_busy <= !commit;
      stage_word <= stage_word + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      stage_data <= in_desc[DESC_W-1:256];
    end else if (stage_busy) begin
      stage_data <= stage_data >> 256;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      drop_flag[write_ptr]  <= in_is_drop;
      slot_entry[write_ptr] <= in_slot;
    end
  end

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (commit) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PW + 1)'(commit) - (PW + 1)'(pop);
    end
  end

  assign head_valid   = (count != '0);
  assign head_is_drop = drop_flag[read_ptr];
  assign head_slot    = slot_entry[read_ptr];

  // RAM port, writes first
  assign read_ready   = !in_fire && !stage_busy;
  assign ram_we       = in_fire || stage_busy;
  assign ram_ce       = ram_we || read_valid;
  assign ram_addr     = ram_we ? {write_ptr, in_fire ? 2'd0 : stage_word} : {read_ptr, read_word};
  assign ram_wdata    = stage_busy ? stage_data[255:0] : in_desc[255:0];

  sam_ram_sp #(
      .DEPTH(DEPTH * WORDS),
      .WIDTH(256)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(read_data)
  );

endmodule
