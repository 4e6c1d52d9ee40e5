// Copy of staged rows into a slot

module sam_csyn_copy
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  slot_t              start_slot,
    input  row_map_t           start_exact,
           sam_stage_if.client stage,
    output logic               write_valid,
    input  logic               write_ready,
    output slice_t             write_slice,
    output row_t               write_row,
    output word_t              write_data,
    output logic               done,
    output row_map_t           replaced
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam stage_idx_t LAST_ENTRY = stage_idx_t'(STAGE_ROWS - 1);

  typedef struct packed {
    slice_t slice;
    row_t   row;
  } place_t;

  typedef struct packed {
    place_t place;
    word_t  data;
  } item_t;

  logic                                active;
  logic                                scan_end;
  slot_t                               slot;
  row_map_t                            exact;
  stage_idx_t                          scan_index;
  slice_t                              scan_slice;
  row_t                                scan_row;
  logic                                qualify;
  logic                                read_fire;
  logic                                credit_ok;

  logic       [STAGE_RD_LAT-1:0]       flight_valid;
  place_t                              flight_place [STAGE_RD_LAT];
  logic       [FIFO_W:0]               flight_count;

  item_t                               fifo         [FIFO_DEPTH];
  logic       [FIFO_W-1:0]             fifo_head;
  logic       [FIFO_W-1:0]             fifo_tail;
  logic       [FIFO_W:0]               fifo_count;
  logic                                push;
  logic                                pop;

  // a staged row of this slot replaces its stored row unless that was exact at arrival
  assign scan_row = stage.tag_row[scan_index];
  assign qualify = stage.tag_valid[scan_index] && stage.tag_slot[scan_index] == slot &&
      !exact[scan_row];

  // Reads go out only while the words in flight and queued fit the queue, so a stalled
  // buffer port never loses a response.
  assign flight_count = (FIFO_W + 1)'($countones(flight_valid));
  assign credit_ok = fifo_count + flight_count < (FIFO_W + 1)'(FIFO_DEPTH);

  assign stage.rd_valid = active && !scan_end && qualify && credit_ok;
  assign stage.rd_index = scan_index;
  assign stage.rd_slice = scan_slice;
  assign read_fire = stage.rd_valid && stage.rd_ready;

  // walk the entries, eleven reads for each one that qualifies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      scan_end <= 1'b0;
    end else if (start) begin
      active   <= 1'b1;
      scan_end <= 1'b0;
    end else if (active) begin
      if (!scan_end && (!qualify || (read_fire && scan_slice == LAST_SLICE))) begin
        scan_end <= scan_index == LAST_ENTRY;
      end
      if (done) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot       <= start_slot;
      exact      <= start_exact;
      scan_index <= '0;
      scan_slice <= '0;
      replaced   <= '0;
    end else if (active && !scan_end) begin
      if (!qualify) begin
        scan_index <= scan_index + 1'b1;
      end else if (read_fire) begin
        scan_slice <= (scan_slice == LAST_SLICE) ? '0 : scan_slice + 1'b1;
        if (scan_slice == LAST_SLICE) begin
          scan_index <= scan_index + 1'b1;
          replaced[scan_row] <= 1'b1;
        end
      end
    end
  end

  // place of each word in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[STAGE_RD_LAT-2:0], read_fire};
    end
  end

  always_ff @(posedge clk) begin
    flight_place[0] <= '{slice: scan_slice, row: scan_row};
    for (int i = 1; i < STAGE_RD_LAT; i++) begin
      flight_place[i] <= flight_place[i-1];
    end
  end

  // words wait here for the buffer port
  assign push = stage.rsp_valid;
  assign pop  = write_valid && write_ready;

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[fifo_tail] <= '{place: flight_place[STAGE_RD_LAT-1], data: stage.rsp_data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head  <= '0;
      fifo_tail  <= '0;
      fifo_count <= '0;
    end else begin
      if (push) begin
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (pop) begin
        fifo_head <= fifo_head + 1'b1;
      end
      fifo_count <= fifo_count + (FIFO_W + 1)'(push) - (FIFO_W + 1)'(pop);
    end
  end

  assign write_valid = fifo_count != '0;
  assign write_slice = fifo[fifo_head].place.slice;
  assign write_row   = fifo[fifo_head].place.row;
  assign write_data  = fifo[fifo_head].data;

  // done once every word has been written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= active && !done && scan_end && flight_valid == '0 && fifo_count == '0 && !push;
    end
  end

endmodule
