// Dead-track reports and block close

module sam_ing_walk
  import sam_pkg::*;
#(
    parameter int NUM_ENTRIES = 4,
    parameter int ENTRY_W = $clog2(NUM_ENTRIES),
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // events in stream order
    input  logic                     push_valid,
    input  logic                     push_report,
    input  track_t                   push_track,
    input  logic                     push_exact,
    input  logic                     push_close_a,
    input  logic       [ENTRY_W-1:0] push_entry_a,
    input  logic                     push_close_b,
    input  logic       [ENTRY_W-1:0] push_entry_b,
    // block records
    output logic       [ENTRY_W-1:0] read_index,
    input  row_map_t                 read_arrived,
    input  row_map_t                 read_exact,
    input  blk_t                     read_block,
    input  slot_t                    read_slot,
    input  logic                     read_store,
    output logic                     release_valid,
    output logic       [ENTRY_W-1:0] release_index,
    // detector
    output logic                     row_valid,
    output track_t                   row_track,
    output logic                     row_exact,
    output logic                     miss_valid,
    output track_map_t               miss_tracks,
    input  track_map_t               dead,
    // close event
    output logic                     close_valid,
    output slot_t                    close_slot,
    output blk_t                     close_block,
    output row_map_t                 close_arrived,
    output row_map_t                 close_exact,
    output track_map_t               close_mask,
    output logic                     close_erase_off,
    output logic                     active
);

  localparam int QW = $clog2(QUEUE_DEPTH);
  localparam int WALK_STEPS = NUM_ROWS / NUM_TRACKS;
  localparam int SW = $clog2(WALK_STEPS);

  typedef struct packed {
    logic               report;
    track_t             track;
    logic               exact;
    logic               close_a;
    logic [ENTRY_W-1:0] entry_a;
    logic               close_b;
    logic [ENTRY_W-1:0] entry_b;
  } item_t;

  item_t               queue_mem    [QUEUE_DEPTH];
  logic  [     QW-1:0] queue_head;
  logic  [     QW-1:0] queue_tail;
  logic  [       QW:0] queue_count;
  item_t               head;
  logic                head_valid;
  logic                pop;

  logic                report_done;
  logic                close_a_done;
  logic                start_report;
  logic                start_walk;
  logic  [ENTRY_W-1:0] start_entry;

  logic                walk_busy;
  logic  [     SW-1:0] walk_step;
  logic  [ENTRY_W-1:0] walk_entry;
  logic                miss_first;
  logic                walk_last;

  // event queue
  assign head = queue_mem[queue_head];
  assign head_valid = queue_count != '0;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      queue_mem[queue_tail] <= '{
          report: push_report,
          track: push_track,
          exact: push_exact,
          close_a: push_close_a,
          entry_a: push_entry_a,
          close_b: push_close_b,
          entry_b: push_entry_b
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (push_valid) begin
        queue_tail <= queue_tail + QW'(1);
      end
      if (pop) begin
        queue_head <= queue_head + QW'(1);
      end
      queue_count <= queue_count + (QW + 1)'(push_valid) - (QW + 1)'(pop);
    end
  end

  // serve the head item, its row report first and then its closes
  always_comb begin
    start_report = 1'b0;
    start_walk   = 1'b0;
    start_entry  = head.entry_a;
    pop          = 1'b0;
    if (head_valid && !walk_busy) begin
      if (head.report && !report_done) begin
        start_report = 1'b1;
        pop          = !head.close_a;
      end else if (head.close_a && !close_a_done) begin
        start_walk = 1'b1;
        pop        = !head.close_b;
      end else begin
        start_walk  = 1'b1;
        start_entry = head.entry_b;
        pop         = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_done  <= 1'b0;
      close_a_done <= 1'b0;
    end else if (pop) begin
      report_done  <= 1'b0;
      close_a_done <= 1'b0;
    end else begin
      report_done  <= report_done || start_report;
      close_a_done <= close_a_done || start_walk;
    end
  end

  // missing-row walk, rows 32k to 32k+31 in step k
  assign walk_last = walk_step == SW'(WALK_STEPS - 1);
  assign read_index = walk_busy ? walk_entry : start_entry;
  assign release_valid = walk_busy && walk_last;
  assign release_index = walk_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_step <= '0;
    end else if (start_walk) begin
      walk_busy <= 1'b1;
      walk_step <= SW'(1);
    end else if (walk_busy) begin
      walk_busy <= !walk_last;
      walk_step <= walk_step + SW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start_walk) begin
      walk_entry <= start_entry;
    end
  end

  // reports to the detector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid  <= 1'b0;
      miss_valid <= 1'b0;
      miss_first <= 1'b0;
    end else begin
      row_valid  <= start_report;
      miss_valid <= start_walk || walk_busy;
      miss_first <= start_walk;
    end
  end

  always_ff @(posedge clk) begin
    if (start_report) begin
      row_track <= head.track;
      row_exact <= head.exact;
    end
    if (start_walk) begin
      miss_tracks <= ~read_arrived[NUM_TRACKS-1:0];
    end else if (walk_busy) begin
      miss_tracks <= ~read_arrived[int'(walk_step)*NUM_TRACKS+:NUM_TRACKS];
    end
  end

  // Freeze the mask while the first miss vector is on the port, so that every earlier
  // report has reached the detector state and none of this block's own rows has.
  function automatic logic over_limit(input track_map_t mask);
    logic [5:0] ones;
    ones = '0;
    for (int t = 0; t < NUM_TRACKS; t++) begin
      ones += 6'(mask[t]);
    end
    return ones > 6'(MAX_DEAD_TRACKS);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid <= 1'b0;
    end else begin
      close_valid <= miss_valid && miss_first && read_store;
    end
  end

  always_ff @(posedge clk) begin
    if (miss_valid && miss_first) begin
      close_mask      <= dead;
      close_erase_off <= over_limit(dead);
    end
  end

  // events still queued, walked or on their way out
  assign active = head_valid || walk_busy || row_valid || miss_valid || close_valid;

  assign close_slot    = read_slot;
  assign close_block   = read_block;
  assign close_arrived = read_arrived;
  assign close_exact   = read_exact;

endmodule
