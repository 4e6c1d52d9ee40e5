// Row syndromes at ingest

module sam_ing_syn
  import sam_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  beat_valid,
    input  logic  beat_first,
    input  word_t beat_data,
    output gf_t   syn1,
    output gf_t   syn2
);

  // Every beat is folded in as 16 bytes. Beat 10 carries a zero in byte 15, so the
  // accumulator ends at alpha * S1 and alpha^2 * S2, which the outputs take back out.
  localparam gf_t STEP1 = gf_pow(SLICE_COLS);
  localparam gf_t STEP2 = gf_pow(2 * SLICE_COLS);
  localparam gf_t UNDO1 = gf_pow(-1);
  localparam gf_t UNDO2 = gf_pow(-2);

  logic part_valid;
  logic part_first;
  gf_t  part1;
  gf_t  part2;
  gf_t  part1_next;
  gf_t  part2_next;
  gf_t  acc1;
  gf_t  acc2;

  // weigh the 16 bytes of a beat
  always_comb begin
    part1_next = '0;
    part2_next = '0;
    for (int k = 0; k < SLICE_COLS; k++) begin
      part1_next ^= gf_mul(beat_data[8*k+:8], gf_pow(SLICE_COLS - 1 - k));
      part2_next ^= gf_mul(beat_data[8*k+:8], gf_pow(2 * (SLICE_COLS - 1 - k)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part_first <= 1'b0;
    end else begin
      part_valid <= beat_valid;
      part_first <= beat_first;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      part1 <= part1_next;
      part2 <= part2_next;
    end
  end

  // Horner step across beats
  always_ff @(posedge clk) begin
    if (part_valid) begin
      acc1 <= (part_first ? '0 : gf_mul(acc1, STEP1)) ^ part1;
      acc2 <= (part_first ? '0 : gf_mul(acc2, STEP2)) ^ part2;
    end
  end

  assign syn1 = gf_mul(acc1, UNDO1);
  assign syn2 = gf_mul(acc2, UNDO2);

endmodule
