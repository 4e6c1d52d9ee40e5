// Copy of staged rows into a slot

module sam_csyn_copy
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               hold,
    input  slot_t              start_slot,
    input  row_map_t           start_exact,
           sam_stage_if.client stage,
    output logic               write_valid,
    input  logic               write_ready,
    output slice_t             write_slice,
    output row_t               write_row,
    output word_t              write_data,
    output logic               flag_valid,
    input  logic               flag_ready,
    output row_t               flag_row,
    output flag_idx_t          flag_word,
    output flag_word_t         flag_data,
    input  logic               flag_busy,
    output logic               done,
    output row_map_t           replaced
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int FLAG_DEPTH = 4;
  localparam int FLAG_PTR_W = $clog2(FLAG_DEPTH);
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

  typedef struct packed {
    stage_idx_t index;
    row_t       row;
  } entry_t;

  typedef struct packed {
    row_t       row;
    flag_idx_t  word;
    flag_word_t data;
  } flag_item_t;

  logic                          active;
  slot_t                         slot;
  row_map_t                      exact;

  logic                          scan_going;
  logic                          scan_step;
  stage_idx_t                    scan_index;
  logic                          look_valid;
  logic                          look_match;
  entry_t                        look;
  logic                          qualify;

  entry_t                        queue        [ QUEUE_DEPTH];
  logic       [     QUEUE_W-1:0] queue_head;
  logic       [     QUEUE_W-1:0] queue_tail;
  logic       [       QUEUE_W:0] queue_count;
  logic                          queue_pop;
  entry_t                        current;
  slice_t                        read_slice;
  logic                          read_fire;
  logic                          read_wait;
  logic                          credit_ok;

  logic       [STAGE_RD_LAT-1:0] flight_valid;
  place_t                        flight_place [STAGE_RD_LAT];
  logic       [    FLAG_PTR_W:0] flight_words;
  logic                          flag_credit;
  logic       [        FIFO_W:0] flight_count;

  item_t                         fifo         [  FIFO_DEPTH];
  logic       [      FIFO_W-1:0] fifo_head;
  logic       [      FIFO_W-1:0] fifo_tail;
  logic       [        FIFO_W:0] fifo_count;
  logic                          push;
  logic                          pop;

  flag_item_t                    flag_fifo    [  FLAG_DEPTH];
  logic       [  FLAG_PTR_W-1:0] flag_head;
  logic       [  FLAG_PTR_W-1:0] flag_tail;
  logic       [    FLAG_PTR_W:0] flag_count;
  logic                          flag_push;
  logic                          flag_pop;

  // Scan one entry per cycle in two steps, the tag first and the exact map next. An entry
  // enters the scan only when the row queue has room for it whatever it turns out to be.
  assign scan_step = active && scan_going && !hold &&
      queue_count + (QUEUE_W + 1)'(look_valid) < (QUEUE_W + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      scan_going <= 1'b0;
      look_valid <= 1'b0;
    end else if (start) begin
      active     <= 1'b1;
      scan_going <= 1'b1;
      look_valid <= 1'b0;
    end else begin
      look_valid <= scan_step;
      if (scan_step && scan_index == LAST_ENTRY) begin
        scan_going <= 1'b0;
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
    end else if (scan_step) begin
      scan_index <= scan_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_step) begin
      look_match <= stage.tag_valid[scan_index] && stage.tag_slot[scan_index] == slot;
      look       <= '{index: scan_index, row: stage.tag_row[scan_index]};
    end
  end

  // a staged row of this slot replaces its stored row unless that was exact at arrival
  assign qualify = look_valid && look_match && !exact[look.row];

  always_ff @(posedge clk) begin
    if (qualify) begin
      queue[queue_tail] <= look;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (qualify) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(qualify) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  // Eleven reads per queued row. Reads go out only while the words in flight and queued fit
  // the word queue, so a stalled buffer port never loses a response. A read of an even slice
  // brings a flag word and also needs room in the flag queue.
  assign current = queue[queue_head];
  assign flight_count = (FIFO_W + 1)'($countones(flight_valid));
  assign credit_ok = fifo_count + flight_count < (FIFO_W + 1)'(FIFO_DEPTH);

  // A hold stops new staging reads but keeps a read that is already waiting for the store.
  assign stage.rd_valid = (!hold || read_wait) && queue_count != '0 && credit_ok &&
      (read_slice[0] || flag_credit);
  assign stage.rd_index = current.index;
  assign stage.rd_slice = read_slice;
  assign read_fire = stage.rd_valid && stage.rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait <= 1'b0;
    end else begin
      read_wait <= stage.rd_valid && !stage.rd_ready;
    end
  end
  assign queue_pop = read_fire && read_slice == LAST_SLICE;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      read_slice <= '0;
    end else if (read_fire) begin
      read_slice <= queue_pop ? '0 : read_slice + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      replaced <= '0;
    end else if (queue_pop) begin
      replaced[current.row] <= 1'b1;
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
    flight_place[0] <= '{slice: read_slice, row: current.row};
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

  // Take the flag word that comes with each even slice, slice 2k carrying word k. The words
  // wait in their own queue, so a busy table slows the copy but loses nothing.
  always_comb begin
    flight_words = '0;
    for (int i = 0; i < STAGE_RD_LAT; i++) begin
      flight_words += (FLAG_PTR_W + 1)'(flight_valid[i] && !flight_place[i].slice[0]);
    end
  end

  assign flag_credit = flag_count + flight_words < (FLAG_PTR_W + 1)'(FLAG_DEPTH);
  assign flag_push = push && !flight_place[STAGE_RD_LAT-1].slice[0];
  assign flag_pop = flag_valid && flag_ready;

  always_ff @(posedge clk) begin
    if (flag_push) begin
      flag_fifo[flag_tail] <= '{
          row: flight_place[STAGE_RD_LAT-1].row,
          word: flight_place[STAGE_RD_LAT-1].slice[$bits(slice_t)-1:1],
          data: stage.rsp_flags
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      flag_head  <= '0;
      flag_tail  <= '0;
      flag_count <= '0;
    end else begin
      if (flag_push) begin
        flag_tail <= flag_tail + 1'b1;
      end
      if (flag_pop) begin
        flag_head <= flag_head + 1'b1;
      end
      flag_count <= flag_count + (FLAG_PTR_W + 1)'(flag_push) - (FLAG_PTR_W + 1)'(flag_pop);
    end
  end

  assign flag_valid = flag_count != '0 && !flag_busy;
  assign flag_row   = flag_fifo[flag_head].row;
  assign flag_word  = flag_fifo[flag_head].word;
  assign flag_data  = flag_fifo[flag_head].data;

  // done once every word and flag word has been written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= active && !done && !hold && !scan_going && !look_valid && queue_count == '0 &&
          flight_valid == '0 && fifo_count == '0 && !push && flag_count == '0;
    end
  end

endmodule
