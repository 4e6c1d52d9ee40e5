// Combine writes of taken rows

module sam_csyn_take
  import sam_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  slot_t                start_slot,
    input  logic                 read_valid,
    input  logic                 read_ready,
    input  logic                 read_take,
    input  slot_t                read_slot,
    input  slice_t               read_slice,
    output logic                 word_room,
    input  logic                 word_valid,
    input  slice_t               word_slice,
    input  row_t                 word_row,
    input  word_t                word_data,
           sam_bufport_if.client cmb_port,
    input  logic                 flag_read_valid,
    input  logic                 flag_read_ready,
    input  logic                 flag_read_copy,
    input  slot_t                flag_read_slot,
    output logic                 flag_room,
    input  logic                 flag_valid,
    input  row_t                 flag_row,
    input  flag_idx_t            flag_word,
    input  flag_word_t           flag_data,
    output logic                 write_valid,
    input  logic                 write_ready,
    output row_t                 write_row,
    output flag_idx_t            write_word,
    output flag_word_t           write_flags,
    input  logic                 write_busy,
    output logic                 idle
);

  localparam int WORD_DEPTH = 8;
  localparam int WORD_W = $clog2(WORD_DEPTH);
  localparam int FLAG_DEPTH = 8;
  localparam int FLAG_W = $clog2(FLAG_DEPTH);

  typedef struct packed {
    slice_t slice;
    row_t   row;
    word_t  data;
  } word_item_t;

  typedef struct packed {
    row_t       row;
    flag_idx_t  word;
    flag_word_t flags;
  } flag_item_t;

  slot_t                   slot;

  word_item_t              words       [WORD_DEPTH];
  logic       [WORD_W-1:0] word_head;
  logic       [WORD_W-1:0] word_tail;
  logic       [  WORD_W:0] word_count;
  logic       [  WORD_W:0] word_flight;
  logic                    word_issue;
  logic                    word_pop;
  logic                    word_clash;

  flag_item_t              flags       [FLAG_DEPTH];
  logic       [FLAG_W-1:0] flag_head;
  logic       [FLAG_W-1:0] flag_tail;
  logic       [  FLAG_W:0] flag_count;
  logic       [  FLAG_W:0] flag_flight;
  logic                    flag_issue;
  logic                    flag_pop;
  logic                    flag_clash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (start) begin
      slot <= start_slot;
    end
  end

  // Reserve a place for every taken word before its read goes out, so the queue never refuses
  // a response.
  assign word_issue = read_valid && read_ready && read_take;
  assign word_room  = word_count + word_flight < (WORD_W + 1)'(WORD_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_flight <= '0;
    end else begin
      word_flight <= word_flight + (WORD_W + 1)'(word_issue) - (WORD_W + 1)'(word_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      words[word_tail] <= '{slice: word_slice, row: word_row, data: word_data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_head  <= '0;
      word_tail  <= '0;
      word_count <= '0;
    end else begin
      if (word_valid) begin
        word_tail <= word_tail + 1'b1;
      end
      if (word_pop) begin
        word_head <= word_head + 1'b1;
      end
      word_count <= word_count + (WORD_W + 1)'(word_valid) - (WORD_W + 1)'(word_pop);
    end
  end

  // Write a taken word only in a cycle in which the pass does not request its macro, which is
  // read 2's slot at the word's slice. The buffer refuses such a write anyway, and holding it
  // back keeps the request from flickering.
  assign word_clash = read_valid && read_slot == slot && read_slice == words[word_head].slice;

  assign cmb_port.req_valid = word_count != '0 && !word_clash;
  assign cmb_port.req_write = 1'b1;
  assign cmb_port.req_slot = slot;
  assign cmb_port.req_slice = words[word_head].slice;
  assign cmb_port.req_row = words[word_head].row;
  assign cmb_port.req_wdata = words[word_head].data;
  assign word_pop = cmb_port.req_valid && cmb_port.req_ready;

  // flag copies, reserved at their reads like the words
  assign flag_issue = flag_read_valid && flag_read_ready && flag_read_copy;
  assign flag_room = flag_count + flag_flight < (FLAG_W + 1)'(FLAG_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_flight <= '0;
    end else begin
      flag_flight <= flag_flight + (FLAG_W + 1)'(flag_issue) - (FLAG_W + 1)'(flag_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (flag_valid) begin
      flags[flag_tail] <= '{row: flag_row, word: flag_word, flags: flag_data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_head  <= '0;
      flag_tail  <= '0;
      flag_count <= '0;
    end else begin
      if (flag_valid) begin
        flag_tail <= flag_tail + 1'b1;
      end
      if (flag_pop) begin
        flag_head <= flag_head + 1'b1;
      end
      flag_count <= flag_count + (FLAG_W + 1)'(flag_valid) - (FLAG_W + 1)'(flag_pop);
    end
  end

  // The table of a slot takes one access per cycle, so a flag copy waits for a cycle in which
  // the pass reads another slot or no slot.
  assign flag_clash = flag_read_valid && flag_read_slot == slot;

  assign write_valid = flag_count != '0 && !flag_clash && !write_busy;
  assign write_row = flags[flag_head].row;
  assign write_word = flags[flag_head].word;
  assign write_flags = flags[flag_head].flags;
  assign flag_pop = write_valid && write_ready;

  assign idle = word_count == '0 && word_flight == '0 && flag_count == '0 && flag_flight == '0;

  logic unused_inputs;
  assign unused_inputs = ^{cmb_port.rsp_valid, cmb_port.rsp_rdata};

endmodule
