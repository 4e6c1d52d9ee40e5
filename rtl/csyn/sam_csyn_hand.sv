// Accumulator hand-over of the syndrome pass

module sam_csyn_hand
  import sam_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  slot_t            slot,
           sam_accho_if.pass accho,
    output logic             load,
    output slice_t           load_slice,
    output csyn_vec_t        load_data [SLICE_COLS],
    output logic             finish
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam lane_t LAST_LANE = lane_t'(SLICE_COLS - 1);

  logic   reading;
  slice_t read_slice;
  lane_t  gap;

  // Name the slot a cycle after the start, and read from the cycle after that, so that the
  // accumulators select their holder from registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accho.start <= 1'b0;
    end else begin
      accho.start <= start;
    end
  end

  assign accho.start_slot = slot;

  // Read one slice every 16 cycles, so that each slice reaches the shadow in the cycle in which
  // the previous one writes its last column.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reading    <= 1'b0;
      read_slice <= '0;
      gap        <= '0;
    end else if (accho.start) begin
      reading <= 1'b1;
    end else if (accho.rd_valid) begin
      read_slice <= read_slice + 1'b1;
      gap        <= LAST_LANE;
      reading    <= read_slice != LAST_SLICE;
    end else if (reading) begin
      gap <= gap - 1'b1;
    end
  end

  assign accho.rd_valid = reading && gap == '0;
  assign accho.rd_slice = read_slice;

  // take each slice the cycle after its read
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      load <= 1'b0;
    end else begin
      load <= accho.rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accho.rd_valid) begin
      load_slice <= read_slice;
    end
  end

  assign load_data = accho.rd_data;
  assign finish = load && load_slice == LAST_SLICE;
  assign accho.finish = finish;

endmodule
