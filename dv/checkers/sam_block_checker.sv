// Decoder invariants seen at the top and on the row unit boundary

module sam_block_checker
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // status stream and cap
    input logic           sts_tvalid,
    input logic           sts_tready,
    input logic    [63:0] sts_tdata,
    input logic           sts_tlast,
    input hcount_t        cap,

    // block of the row job
    input slot_t    ctx_slot,
    input logic     ctx_four_track,
    input row_map_t ctx_erase_map,

    // row jobs and their pass-static inputs
    input logic            job_valid,
    input logic            job_ready,
    input row_t            job_row,
    input row_mode_e       job_mode,
    input col_map_t        job_anchor,
    input col_map_t        job_judged,
    input logic      [1:0] job_stall_num,
    input col_t            job_stall_col0,
    input col_t            job_stall_col1,

    // row corrections to the buffer
    input logic  corr_valid,
    input logic  corr_ready,
    input slot_t corr_slot,
    input row_t  corr_row,
    input col_t  corr_col
);
  import sam_check_pkg::*;

  localparam int DROP_LSB = DB_DROP_COLS_LSB - 8 * 64;

  // descriptor beat position and the flags of its beat 0
  logic          sts_transfer;
  logic    [3:0] sts_beat;
  logic          desc_clean;
  logic          desc_drop;
  logic          beat0;
  logic          beat0_drop;
  logic          beat0_clean;
  logic          beat0_failed;
  hcount_t       beat0_h;

  assign sts_transfer = sts_tvalid && sts_tready;
  // write descriptors share the stream but not these fields
  assign beat0 = sts_transfer && sts_beat == 4'd0 && !sts_tdata[DB_WRITE];
  assign beat0_drop = sts_tdata[DB_DROPPED];
  assign beat0_clean = sts_tdata[DB_CLEAN];
  assign beat0_failed = sts_tdata[DB_FAILED];
  assign beat0_h = sts_tdata[DB_H_LSB+:HW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts_beat   <= '0;
      desc_clean <= 1'b0;
      desc_drop  <= 1'b0;
    end else if (sts_transfer) begin
      sts_beat <= sts_tlast ? 4'd0 : sts_beat + 4'd1;
      if (sts_beat == 4'd0) begin
        desc_clean <= beat0_clean && !sts_tdata[DB_WRITE];
        desc_drop  <= beat0_drop && !sts_tdata[DB_WRITE];
      end
    end
  end

  // every block terminates within the cap
  a_h_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) beat0 && !beat0_drop |-> beat0_h <= cap)
  else
    fail($sformatf("%m: block %0d reports h %0d above the cap %0d", sts_tdata[15:0], beat0_h, cap));

  // a decoded block is either clean or failed
  a_clean_or_failed :
  assert property (@(posedge clk) disable iff (!rst_n) beat0 && !beat0_drop |-> beat0_clean != beat0_failed)
  else
    fail($sformatf(
         "%m: block %0d has CLEAN %0d and FAILED %0d", sts_tdata[15:0], beat0_clean, beat0_failed));

  // a block reported clean has no failing row or column, and beat 8 also carries the dropped-column count
  a_clean_has_no_failing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_transfer && desc_clean && !desc_drop && sts_beat >= 4'd2 && sts_beat <= 4'd8
      |-> (sts_beat == 4'd8 ? sts_tdata[NUM_COLS-129:0] : sts_tdata) == '0)
  else fail($sformatf("%m: clean block with failing bits in descriptor beat %0d", sts_beat));

  // column maps stop at column 174
  a_column_maps_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_transfer && sts_beat == 4'd11 |-> sts_tdata[47:NUM_COLS-128] == '0 && sts_tdata[63:57] == '0)
  else fail($sformatf("%m: bits past column 174 or past the taken-row count set in descriptor beat %0d", sts_beat));

  a_beat8_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_transfer && sts_beat == 4'd8 |-> sts_tdata[63:DROP_LSB+DROP_COUNT_W] == '0
      && sts_tdata[DROP_LSB-1:NUM_COLS-128] == '0)
  else fail($sformatf("%m: bits past column 174 or past the dropped-column count set in descriptor beat 8"));

  // a drop record carries only its block, count, DROPPED and REREAD
  a_drop_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat0 && beat0_drop |-> sts_tdata[47:16] == ((1 << (DB_DROPPED - 16)) | (1 << (DB_REREAD - 16))))
  else fail($sformatf("%m: drop record of block %0d with other flags or h set", sts_tdata[15:0]));

  a_drop_record_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sts_transfer && desc_drop && sts_beat != 4'd0 |-> sts_tdata == '0)
  else fail($sformatf("%m: drop record with data in beat %0d", sts_beat));

  // row job inputs kept per slot and row, for the corrections that trail them
  col_map_t        job_anchor_of    [NUM_SLOTS][NUM_ROWS];
  col_map_t        job_judged_of    [NUM_SLOTS][NUM_ROWS];
  row_mode_e       job_mode_of      [NUM_SLOTS][NUM_ROWS];
  logic      [1:0] job_stall_num_of [NUM_SLOTS][NUM_ROWS];
  col_t            job_stall_col0_of[NUM_SLOTS][NUM_ROWS];
  col_t            job_stall_col1_of[NUM_SLOTS][NUM_ROWS];
  logic            job_erased_of    [NUM_SLOTS][NUM_ROWS];

  always_ff @(posedge clk) begin
    if (job_valid && job_ready && int'(ctx_slot) < NUM_SLOTS) begin
      job_anchor_of[ctx_slot][job_row] <= job_anchor;
      job_judged_of[ctx_slot][job_row] <= job_judged;
      job_mode_of[ctx_slot][job_row] <= job_mode;
      job_stall_num_of[ctx_slot][job_row] <= job_stall_num;
      job_stall_col0_of[ctx_slot][job_row] <= job_stall_col0;
      job_stall_col1_of[ctx_slot][job_row] <= job_stall_col1;
      job_erased_of[ctx_slot][job_row] <= ctx_four_track && ctx_erase_map[job_row];
    end
  end

  logic      corr_transfer;
  logic      corr_known;
  logic      corr_anchored;
  logic      corr_released;
  row_mode_e corr_mode;
  logic      corr_on_stall_column;
  logic      corr_erased;

  assign corr_transfer = corr_valid && corr_ready;
  assign corr_known = int'(corr_slot) < NUM_SLOTS && int'(corr_col) < NUM_COLS;

  always_comb begin
    corr_anchored = 1'b0;
    corr_released = 1'b0;
    corr_mode = ROW_SOLVE;
    corr_on_stall_column = 1'b0;
    corr_erased = 1'b0;
    if (corr_known) begin
      corr_anchored = job_anchor_of[corr_slot][corr_row][corr_col];
      corr_released = job_judged_of[corr_slot][corr_row][corr_col];
      corr_mode = job_mode_of[corr_slot][corr_row];
      corr_on_stall_column = corr_col == job_stall_col0_of[corr_slot][corr_row] ||
          (job_stall_num_of[corr_slot][corr_row] == 2'd2 && corr_col == job_stall_col1_of[corr_slot][corr_row]);
      corr_erased = job_erased_of[corr_slot][corr_row];
    end
  end

  // count what the assertions saw
  always_ff @(posedge clk) begin
    if (rst_n && corr_transfer) corrections_checked++;
    if (rst_n && beat0) descriptors_checked++;
  end

  a_correction_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) corr_transfer |-> corr_known)
  else fail($sformatf("%m: row correction at slot %0d column %0d", corr_slot, corr_col));

  // an anchored column changes only through anchor release
  a_anchor_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_transfer && corr_known |-> !corr_anchored || (corr_mode == ROW_FORCE && corr_released))
  else
    fail($sformatf(
         "%m: row %0d corrected at anchored column %0d (mode %s)",
         corr_row,
         corr_col,
         corr_mode.name()
         ));

  a_vote_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) corr_transfer && corr_known |-> corr_mode != ROW_VOTE)
  else fail($sformatf("%m: row %0d corrected by a vote job", corr_row));

  a_stall_on_its_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_transfer && corr_known && corr_mode == ROW_STALL |-> corr_on_stall_column)
  else fail($sformatf("%m: stall solve of row %0d corrected column %0d", corr_row, corr_col));

  // rows of four dead tracks are set by column fills alone
  a_erased_rows_not_row_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) corr_transfer && corr_known |-> !corr_erased)
  else fail($sformatf("%m: erased row %0d corrected by a row solve at eps 32", corr_row));
endmodule
