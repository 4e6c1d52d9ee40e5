// Row syndromes from the syndrome pass

module sam_csyn_rowsyn
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  slot_t              start_slot,
    input  logic               word_valid,
    input  slice_t             word_slice,
    input  row_t               word_row,
    input  word_t              word_data,
           sam_rstwr_if.client rst_wr,
    output logic               done
);

  // Each word is folded in as 16 bytes, as at ingest, so every row ends at alpha * S1 and
  // alpha^2 * S2, which the write-back takes out.
  localparam gf_t STEP1 = gf_pow(SLICE_COLS);
  localparam gf_t STEP2 = gf_pow(2 * SLICE_COLS);
  localparam gf_t UNDO1 = gf_pow(-1);
  localparam gf_t UNDO2 = gf_pow(-2);
  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam int COUNT_W = $clog2(NUM_ROWS) + 1;

  typedef logic [COUNT_W-1:0] count_t;

  logic   held_valid;
  slice_t held_slice;
  row_t   held_row;
  word_t  held_data;
  logic   part_valid;
  logic   part_first;
  logic   part_last;
  row_t   part_row;
  gf_t    part1;
  gf_t    part2;
  gf_t    part1_next;
  gf_t    part2_next;

  gf_t    acc1        [NUM_ROWS];
  gf_t    acc2        [NUM_ROWS];
  gf_t    base1;
  gf_t    base2;

  slot_t  slot;
  count_t final_count;
  count_t back_row;

  // take the word off the buffer's read path first
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      held_valid <= 1'b0;
      part_valid <= 1'b0;
    end else begin
      held_valid <= word_valid;
      part_valid <= held_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      held_slice <= word_slice;
      held_row   <= word_row;
      held_data  <= word_data;
    end
  end

  // weigh the 16 bytes of a word
  always_comb begin
    part1_next = '0;
    part2_next = '0;
    for (int k = 0; k < SLICE_COLS; k++) begin
      part1_next ^= gf_mul(held_data[8*k+:8], gf_pow(SLICE_COLS - 1 - k));
      part2_next ^= gf_mul(held_data[8*k+:8], gf_pow(2 * (SLICE_COLS - 1 - k)));
    end
  end

  always_ff @(posedge clk) begin
    if (held_valid) begin
      part_first <= held_slice == '0;
      part_last  <= held_slice == LAST_SLICE;
      part_row   <= held_row;
      part1      <= part1_next;
      part2      <= part2_next;
    end
  end

  // Horner step of the row across slices
  assign base1 = part_first ? '0 : gf_mul(acc1[part_row], STEP1);
  assign base2 = part_first ? '0 : gf_mul(acc2[part_row], STEP2);

  always_ff @(posedge clk) begin
    if (part_valid) begin
      acc1[part_row] <= base1 ^ part1;
      acc2[part_row] <= base2 ^ part2;
    end
  end

  // rows finish in order during the last slice
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      final_count <= '0;
    end else if (part_valid && part_last) begin
      final_count <= final_count + 1'b1;
    end
  end

  // write back each finished row
  always_ff @(posedge clk) begin
    if (start) begin
      slot <= start_slot;
    end
  end

  assign rst_wr.req_valid = rst_n && !back_row[COUNT_W-1] && back_row < final_count;
  assign rst_wr.req_slot = slot;
  assign rst_wr.req_row = row_t'(back_row);
  assign rst_wr.req_s1 = gf_mul(acc1[row_t'(back_row)], UNDO1);
  assign rst_wr.req_s2 = gf_mul(acc2[row_t'(back_row)], UNDO2);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      back_row <= '0;
    end else if (rst_wr.req_valid && rst_wr.req_ready) begin
      back_row <= back_row + 1'b1;
    end
  end

  assign done = back_row[COUNT_W-1];

endmodule
