// Syndrome pass assertions

module sam_csyn_pass_checker
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic done,
    input logic copy_phase,
    input logic buf_valid,
    input logic buf_write,
    input logic done_redo,
    input logic replaced_any,
    input logic rows_done,
    input logic start_fire,
    input logic start_redo,
    input logic start_combine,
    input slot_t start_slot,
    input slot_t start_src_slot,
    input logic read_start,
    input logic combine,
    input slot_t slot,
    input slot_t source_slot,
    input row_map_t taken,
    input row_map_t missing,
    input slot_t buf_slot,
    input slice_t buf_slice,
    input row_t buf_row,
    input logic cmb_valid,
    input logic cmb_ready,
    input slot_t cmb_slot,
    input slice_t cmb_slice,
    input row_t cmb_row,
    input logic flag_rd_valid,
    input slot_t flag_rd_slot,
    input row_t flag_rd_row,
    input logic flag_wr_valid,
    input logic flag_wr_ready,
    input slot_t flag_wr_slot,
    input row_t flag_wr_row,
    input flag_idx_t flag_wr_word,
    input logic copy_phase_flag,
    input logic yielded,
    input logic yield_go,
    input logic resume,
    input logic quiet,
    input slot_t saved_slot,
    input logic saved_combine,
    input logic read_phase,
    input logic copy_done,
    input logic hand_phase,
    input logic sparse_phase,
    input logic first_accum,
    input logic buf_ready,
    input logic buf_zero,
    input flag_idx_t flag_rd_word,
    input logic accho_start,
    input logic accho_rd_valid,
    input logic accho_finish,
    input logic [FLAG_WORDS-1:0] accho_mask[NUM_ROWS]
);

  localparam int WORDS_W = $clog2(BLOCK_WORDS + 1);

  logic     [NUM_SLICES-1:0] words_written[NUM_ROWS];
  logic     [   WORDS_W-1:0] word_writes;
  logic     [FLAG_WORDS-1:0] flags_written[NUM_ROWS];
  row_map_t                  flag_rows;
  logic                      cmb_fire;
  logic                      flag_fire;
  logic     [FLAG_WORDS-1:0] mask_seen    [NUM_ROWS];
  logic     [   WORDS_W-1:0] zero_writes;
  logic                      hand_yield;

  // done pulses once at the end of a pass
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  // the copy only writes
  a_copy_writes :
  assert property (@(posedge clk) disable iff (!rst_n) copy_phase && buf_valid |-> buf_write);

  // a re-pass that replaced rows ends after every row syndrome is written back
  a_done_rows :
  assert property (@(posedge clk) disable iff (!rst_n) done && done_redo && replaced_any |->
      rows_done);

  // a combine is a re-pass of read 2's slot, with the retained slot elsewhere
  a_combine_redo :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire && start_combine |->
      start_redo && start_src_slot != start_slot && start_src_slot < slot_t'(NUM_SLOTS));

  // a taken row is never missing
  a_taken_present :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & missing) == '0);

  a_taken_combine :
  assert property (@(posedge clk) disable iff (!rst_n) taken != '0 |-> combine);

  // the retained slot is only read, and only at taken rows
  a_source_read :
  assert property (@(posedge clk) disable iff (!rst_n) combine && buf_valid &&
      buf_slot == source_slot |-> !buf_write && !copy_phase && taken[buf_row]);

  a_source_flag_read :
  assert property (@(posedge clk) disable iff (!rst_n) combine && flag_rd_valid &&
      flag_rd_slot == source_slot |-> taken[flag_rd_row]);

  a_source_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) combine |->
      !(cmb_valid && cmb_slot == source_slot) && !(flag_wr_valid && flag_wr_slot == source_slot));

  // taken words go to read 2's slot, never beside a request of the pass on the same macro
  a_combine_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_valid |->
      combine && cmb_slot == slot && !copy_phase);

  a_combine_macro :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_valid && buf_valid |->
      !(buf_slot == cmb_slot && buf_slice == cmb_slice));

  a_combine_flag_table :
  assert property (@(posedge clk) disable iff (!rst_n) flag_wr_valid && flag_rd_valid |->
      flag_wr_slot != flag_rd_slot);

  // A first pass in a yield touches neither slot of the re-pass, and the re-pass writes nothing
  // meanwhile, so no word of a combine is split by the yield.
  a_yield_slots :
  assert property (@(posedge clk) disable iff (!rst_n) yielded && buf_valid |->
      buf_slot != saved_slot && !(saved_combine && buf_slot == source_slot));

  a_yield_flag_slots :
  assert property (@(posedge clk) disable iff (!rst_n) yielded && flag_rd_valid |->
      flag_rd_slot != saved_slot && !(saved_combine && flag_rd_slot == source_slot));

  a_yield_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) yielded |-> !cmb_valid && !flag_wr_valid);

  // the re-pass hands over with nothing of its own in flight
  a_yield_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) yield_go && read_phase |-> quiet);

  // the copy and the reads of the re-pass stay put during a yield
  a_yield_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n) yielded |-> !copy_done && !read_start);

  a_yield_once :
  assert property (@(posedge clk) disable iff (!rst_n) yield_go |-> !yielded && done_redo);

  a_resume_done :
  assert property (@(posedge clk) disable iff (!rst_n) resume |-> yielded && !done_redo);

  // every taken buffer word and flag word is written exactly once
  assign cmb_fire  = cmb_valid && cmb_ready;
  assign flag_fire = flag_wr_valid && flag_wr_ready && !copy_phase_flag;

  always_ff @(posedge clk) begin
    if (!rst_n || read_start) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        words_written[row] <= '0;
        flags_written[row] <= '0;
      end
      word_writes <= '0;
    end else begin
      if (cmb_fire) begin
        words_written[cmb_row][cmb_slice] <= 1'b1;
        word_writes <= word_writes + 1'b1;
      end
      if (flag_fire) begin
        flags_written[flag_wr_row][flag_wr_word] <= 1'b1;
      end
    end
  end

  a_word_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_fire |->
      taken[cmb_row] && cmb_slice < slice_t'(NUM_SLICES) && !words_written[cmb_row][cmb_slice]);

  a_flag_once :
  assert property (@(posedge clk) disable iff (!rst_n) flag_fire |->
      taken[flag_wr_row] && flag_wr_word < flag_idx_t'(FLAG_WORDS) &&
      !flags_written[flag_wr_row][flag_wr_word]);

  always_comb begin
    for (int row = 0; row < NUM_ROWS; row++) begin
      flag_rows[row] = &flags_written[row];
    end
  end

  a_words_all :
  assert property (@(posedge clk) disable iff (!rst_n) done && combine |->
      word_writes == WORDS_W'(NUM_SLICES * $countones(
      taken
  )) && flag_rows == taken);

  // The hand-over reads only the accumulator, and nothing else touches it.
  a_hand_no_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) hand_phase |-> !buf_valid && !flag_rd_valid);

  a_accho_hand :
  assert property (@(posedge clk) disable iff (!rst_n) accho_start || accho_rd_valid ||
      accho_finish |-> hand_phase);

  // the sparse pass writes zeros into missing rows of its slot and reads no word of the buffer
  a_sparse_zeros :
  assert property (@(posedge clk) disable iff (!rst_n) sparse_phase && buf_valid |->
      buf_write && buf_zero && buf_slot == slot && missing[buf_row]);

  // it reads the row flag store only at words of arrived rows that the mask names
  always_ff @(posedge clk) begin
    if (accho_finish) begin
      mask_seen <= accho_mask;
    end
  end

  a_sparse_flag_mask :
  assert property (@(posedge clk) disable iff (!rst_n) sparse_phase && flag_rd_valid |->
      flag_rd_slot == slot && flag_rd_word < flag_idx_t'(FLAG_WORDS) && !missing[flag_rd_row] &&
      mask_seen[flag_rd_row][flag_rd_word]);

  // done only once every zero write was accepted, and a hand-over alone only without missing rows
  always_ff @(posedge clk) begin
    if (!rst_n || accho_finish) begin
      zero_writes <= '0;
    end else if (sparse_phase && buf_valid && buf_ready) begin
      zero_writes <= zero_writes + 1'b1;
    end
  end

  a_sparse_done :
  assert property (@(posedge clk) disable iff (!rst_n) done && sparse_phase |->
      !buf_valid && zero_writes == WORDS_W'(NUM_SLICES * $countones(
      missing
  )));

  a_hand_done :
  assert property (@(posedge clk) disable iff (!rst_n) done && hand_phase |-> missing == '0);

  // a yield into a hand-over lasts until its done and resumes once
  always_ff @(posedge clk) begin
    if (!rst_n || resume) begin
      hand_yield <= 1'b0;
    end else if (yield_go && first_accum) begin
      hand_yield <= 1'b1;
    end
  end

  a_hand_yield_phase :
  assert property (@(posedge clk) disable iff (!rst_n) hand_yield |-> hand_phase || sparse_phase);

  a_hand_yield_resume :
  assert property (@(posedge clk) disable iff (!rst_n) hand_yield && done |-> resume);

  a_hand_resume_once :
  assert property (@(posedge clk) disable iff (!rst_n) hand_yield && resume |=>
      !yielded && !resume && !hand_phase && !sparse_phase);

endmodule

bind sam_csyn_pass sam_csyn_pass_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .done(done),
    .copy_phase(phase == PHASE_COPY),
    .buf_valid(buf_port.req_valid),
    .buf_write(buf_port.req_write),
    .done_redo(done_redo),
    .replaced_any(done_replaced != '0),
    .rows_done(rows_done),
    .start_fire(start_fire),
    .start_redo(start_redo),
    .start_combine(start_combine),
    .start_slot(start_slot),
    .start_src_slot(start_src_slot),
    .read_start(read_start),
    .combine(combine),
    .slot(slot),
    .source_slot(source_slot),
    .taken(taken),
    .missing(missing),
    .buf_slot(buf_port.req_slot),
    .buf_slice(buf_port.req_slice),
    .buf_row(buf_port.req_row),
    .cmb_valid(cmb_port.req_valid),
    .cmb_ready(cmb_port.req_ready),
    .cmb_slot(cmb_port.req_slot),
    .cmb_slice(cmb_port.req_slice),
    .cmb_row(cmb_port.req_row),
    .flag_rd_valid(rflag.rd_valid),
    .flag_rd_slot(rflag.rd_slot),
    .flag_rd_row(rflag.rd_row),
    .flag_wr_valid(rflag.wr_valid),
    .flag_wr_ready(rflag.wr_ready),
    .flag_wr_slot(rflag.wr_slot),
    .flag_wr_row(rflag.wr_row),
    .flag_wr_word(rflag.wr_word),
    .copy_phase_flag(phase == PHASE_COPY),
    .yielded(yielded),
    .yield_go(yield_go),
    .resume(resume),
    .quiet(quiet),
    .saved_slot(saved_slot),
    .saved_combine(saved_combine),
    .read_phase(phase == PHASE_READ),
    .copy_done(copy_done),
    .hand_phase(phase == PHASE_HAND),
    .sparse_phase(phase == PHASE_SPARSE),
    .first_accum(first_accum),
    .buf_ready(buf_port.req_ready),
    .buf_zero(buf_port.req_wdata == '0),
    .flag_rd_word(rflag.rd_word),
    .accho_start(accho.start),
    .accho_rd_valid(accho.rd_valid),
    .accho_finish(accho.finish),
    .accho_mask(accho.mask)
);
