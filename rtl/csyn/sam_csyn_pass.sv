// Column syndrome pass

module sam_csyn_pass
  import sam_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_valid,
    output logic                 start_ready,
    input  slot_t                start_slot,
    input  bank_t                start_bank,
    input  row_map_t             start_missing,
    input  logic                 start_redo,
    input  row_map_t             start_exact,
    input  logic                 start_combine,
    input  slot_t                start_src_slot,
    input  row_map_t             start_take,
    input  logic                 start_accum,
           sam_bufport_if.client buf_port,
           sam_bufport_if.client cmb_port,
           sam_stage_if.client   stage,
           sam_rstwr_if.client   rst_wr,
           sam_rflag_if.client   rflag,
           sam_accho_if.pass     accho,
    output logic                 clear_valid,
    output bank_t                clear_bank,
    output logic                 write_valid,
    output bank_t                write_bank,
    output col_t                 write_col,
    output csyn_vec_t            write_data,
    output logic                 flag_write_valid,
    output col_t                 flag_write_col,
    output row_map_t             flag_write_data,
    output logic                 done,
    output bank_t                done_bank,
    output logic                 done_redo,
    output row_map_t             done_replaced,
    output row_map_t             done_taken,
    output flag_count_t          done_flagged
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);

  typedef struct packed {
    logic   missing;
    logic   take;
    slice_t slice;
    row_t   row;
  } tag_t;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_COPY,
    PHASE_READ,
    PHASE_HAND,
    PHASE_SPARSE
  } phase_e;

  phase_e                       phase;
  logic                         busy;
  logic                         start_fire;
  logic                         fresh_fire;
  logic                         fresh_accum;
  logic                         queue_fire;
  logic                         accept_first;
  logic                         copy_start;
  logic                         copy_write;
  slice_t                       copy_slice;
  row_t                         copy_row;
  word_t                        copy_data;
  logic                         copy_done;
  row_map_t                     copy_replaced;
  logic                         copy_empty;
  logic                         read_start;
  row_map_t                     read_missing;
  logic                         rows_done;
  logic                         columns_end;
  logic                         columns_done;
  logic                         finish;
  slot_t                        slot;
  row_map_t                     missing;
  slice_t                       issue_slice;
  row_t                         issue_row;
  logic                         issue_done;
  logic                         issue_missing;
  row_t                         next_row;
  logic                         request_fire;

  logic                         combine;
  slot_t                        source_slot;
  row_map_t                     take;
  row_map_t                     read_taken;
  row_map_t                     taken;
  logic                         issue_take;
  logic                         empty_end;
  logic                         word_room;
  logic                         flag_room;
  logic                         flag_hold;
  logic                         flag_take;
  flag_idx_t                    flag_rd_word;
  logic                         flag_copy_read;
  logic                         flag_copy_valid;
  row_t                         flag_copy_row;
  flag_idx_t                    flag_copy_word;
  logic                         take_write;
  row_t                         take_row;
  flag_idx_t                    take_word;
  flag_word_t                   take_flags;
  logic                         take_idle;
  logic                         copy_flag_valid;
  row_t                         copy_flag_row;
  flag_idx_t                    copy_flag_word;
  flag_word_t                   copy_flag_data;

  // first pass waiting for, or running in, a yield of the re-pass
  logic                         first_pending;
  slot_t                        first_slot;
  bank_t                        first_bank;
  row_map_t                     first_missing;
  logic                         first_accum;
  logic                         yielded;
  logic                         yield_go;
  logic                         plain_go;
  logic                         launch;
  logic                         launch_read;
  logic                         resume;
  logic                         req_wait;
  logic                         copy_hold;
  logic                         lock;
  logic                         buf_pause;
  logic                         flag_pause;
  logic                         quiet;
  logic                         at_copy_boundary;
  logic                         at_read_boundary;
  row_t                         flag_row;
  slice_t                       flag_slice;
  logic                         flag_going;
  logic                         flag_quiet;
  logic                         flag_start;
  logic                         flag_start_missing;
  logic                         flag_start_take;

  // re-pass kept over a yield
  phase_e                       saved_phase;
  slot_t                        saved_slot;
  bank_t                        saved_bank;
  row_map_t                     saved_missing;
  row_map_t                     saved_taken;
  row_map_t                     saved_replaced;
  logic                         saved_combine;
  slice_t                       saved_slice;
  flag_count_t                  saved_count;

  logic        [BUF_RD_LAT-1:0] tag_valid;
  tag_t                         tag                 [BUF_RD_LAT];
  logic                         arrival_valid;
  tag_t                         arrival;
  word_t                        word;

  logic                         drain_active;

  flag_count_t                  slot_count;
  logic                         slot_busy;
  logic                         source_busy;
  logic                         flags_end;
  logic                         flags_written;
  flag_count_t                  flag_count;
  flag_count_t                  slot_flagged        [ NUM_SLOTS];
  flag_count_t                  pass_count;

  // hand-over and sparse pass
  logic                         hand_start;
  logic                         hand_load;
  slice_t                       hand_slice;
  csyn_vec_t                    hand_data           [SLICE_COLS];
  logic                         hand_finish;
  logic                         sparse_need;
  logic                         sparse_start;
  logic                         sparse_phase;
  logic                         zero_valid;
  slice_t                       zero_slice;
  row_t                         zero_row;
  logic                         sparse_rd_valid;
  row_t                         sparse_rd_row;
  flag_idx_t                    sparse_rd_word;
  logic                         sparse_write_valid;
  col_t                         sparse_write_col;
  row_map_t                     sparse_write_data;
  logic                         sparse_done;
  flag_count_t                  sparse_count;
  logic                         flagmap_rd_valid;
  logic                         flagmap_write_valid;
  col_t                         flagmap_write_col;
  row_map_t                     flagmap_write_data;

  // One pass at a time, except that a first pass is taken while a re-pass still has a slice
  // boundary ahead, and then runs in a yield of the re-pass.
  assign busy = phase != PHASE_IDLE;
  assign accept_first = busy && done_redo && !yielded && !first_pending && !start_redo &&
      (phase == PHASE_COPY || (phase == PHASE_READ && !issue_done &&
      issue_slice < LAST_SLICE && flag_slice < LAST_SLICE));
  assign start_ready = rst_n && ((!busy && !first_pending) || accept_first);
  assign start_fire = start_valid && start_ready;
  assign fresh_fire = start_fire && !busy;
  assign fresh_accum = start_accum && !start_redo;
  assign queue_fire = start_fire && busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
    end else if (queue_fire) begin
      first_pending <= 1'b1;
    end else if (launch) begin
      first_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_fire) begin
      first_slot    <= start_slot;
      first_bank    <= start_bank;
      first_missing <= start_missing;
      first_accum   <= start_accum;
    end
  end

  // Yield at the next slice boundary that both the word reads and the flag reads have reached,
  // once every word of the slice is in the bank, or at once during the copy of staged rows. A
  // first pass taken in the last cycles of a re-pass that then ends starts as a plain pass.
  assign quiet = tag_valid == '0 && !drain_active && flag_quiet && take_idle;
  assign at_copy_boundary = phase == PHASE_COPY && !copy_done && !buf_port.req_valid;
  assign at_read_boundary = phase == PHASE_READ && !issue_done && issue_row == '0 && !req_wait &&
      flag_going && flag_row == '0 && flag_slice == issue_slice && quiet;
  assign yield_go = first_pending && !yielded && !finish && !done &&
      (at_copy_boundary || at_read_boundary);
  assign plain_go = first_pending && !busy;
  assign launch = yield_go || plain_go;
  assign launch_read = launch && !first_accum;
  assign resume = done && yielded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yielded <= 1'b0;
    end else if (yield_go) begin
      yielded <= 1'b1;
    end else if (resume) begin
      yielded <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (yield_go) begin
      saved_phase    <= phase;
      saved_slot     <= slot;
      saved_bank     <= write_bank;
      saved_missing  <= missing;
      saved_taken    <= taken;
      saved_replaced <= done_replaced;
      saved_combine  <= combine;
      saved_slice    <= issue_slice;
      saved_count    <= flag_count;
    end
  end

  // In a re-pass the word and flag reads begin each slice together, so that a yield waits for at
  // most one slice of either. For a yield each side then stops at the first row of the next
  // slice. A request already waiting for the buffer is never withdrawn.
  assign lock = done_redo && phase == PHASE_READ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait <= 1'b0;
    end else begin
      req_wait <= buf_port.req_valid && !buf_port.req_ready;
    end
  end

  assign buf_pause = issue_row == '0 && !req_wait && ((lock && issue_slice > flag_slice) ||
      (first_pending && issue_slice >= flag_slice));
  assign flag_pause = flag_row == '0 && ((lock && flag_slice > issue_slice) ||
      (first_pending && flag_slice >= issue_slice));
  // The copy stays held through the whole yield, or its end could come in the first pass.
  assign copy_hold = yielded || (first_pending && !req_wait);

  // A re-pass first copies the staged rows. With none to copy it ends at once and leaves the
  // bank as it was, otherwise the replaced rows leave the missing set. A combine always reads,
  // and a staged row that replaces its stored row is never taken from the retained slot.
  assign copy_start = fresh_fire && start_redo;
  assign copy_empty = copy_replaced == '0;
  assign empty_end = copy_done && copy_empty && !combine;
  assign read_start = (fresh_fire && !start_redo && !fresh_accum) ||
      (copy_done && (!copy_empty || combine));
  assign read_missing = fresh_fire ? start_missing : missing & ~copy_replaced;
  assign read_taken = (fresh_fire || !combine) ? '0 : take & ~copy_replaced & ~missing;

  sam_csyn_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .start(copy_start),
      .hold(copy_hold),
      .start_slot(start_slot),
      .start_exact(start_exact),
      .stage(stage),
      .write_valid(copy_write),
      .write_ready(buf_port.req_ready && phase == PHASE_COPY && !copy_hold),
      .write_slice(copy_slice),
      .write_row(copy_row),
      .write_data(copy_data),
      .flag_valid(copy_flag_valid),
      .flag_ready(rflag.wr_ready && phase == PHASE_COPY && !copy_hold),
      .flag_row(copy_flag_row),
      .flag_word(copy_flag_word),
      .flag_data(copy_flag_data),
      .flag_busy(slot_busy),
      .done(copy_done),
      .replaced(copy_replaced)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
    end else if (launch) begin
      phase <= first_accum ? PHASE_HAND : PHASE_READ;
    end else if (resume) begin
      phase <= saved_phase;
    end else if (fresh_fire) begin
      phase <= start_redo ? PHASE_COPY : (fresh_accum ? PHASE_HAND : PHASE_READ);
    end else if (copy_done && (!copy_empty || combine)) begin
      phase <= PHASE_READ;
    end else if (sparse_start) begin
      phase <= PHASE_SPARSE;
    end else if (done) begin
      phase <= PHASE_IDLE;
    end
  end

  // the bank's flags clear when its reads begin
  assign clear_valid = read_start || launch || hand_start;
  assign clear_bank  = fresh_fire ? start_bank : (launch ? first_bank : write_bank);

  // requests, copy writes first, then slice-major reads with zero writes for missing rows, or
  // zero writes alone in a sparse pass
  always_comb begin
    if (phase == PHASE_COPY) begin
      buf_port.req_valid = copy_write && !copy_hold;
      buf_port.req_write = 1'b1;
      buf_port.req_slice = copy_slice;
      buf_port.req_row   = copy_row;
      buf_port.req_wdata = copy_data;
    end else if (sparse_phase) begin
      buf_port.req_valid = zero_valid;
      buf_port.req_write = 1'b1;
      buf_port.req_slice = zero_slice;
      buf_port.req_row   = zero_row;
      buf_port.req_wdata = '0;
    end else begin
      buf_port.req_valid = phase == PHASE_READ && !issue_done && word_room && !buf_pause;
      buf_port.req_write = issue_missing;
      buf_port.req_slice = issue_slice;
      buf_port.req_row   = issue_row;
      buf_port.req_wdata = '0;
    end
  end

  assign buf_port.req_slot = (phase == PHASE_READ && issue_take) ? source_slot : slot;
  assign request_fire = buf_port.req_valid && buf_port.req_ready && phase == PHASE_READ;
  assign next_row = issue_row + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_done  <= 1'b0;
      issue_slice <= '0;
      issue_row   <= '0;
    end else begin
      if (read_start || launch) begin
        issue_done  <= 1'b0;
        issue_slice <= '0;
        issue_row   <= '0;
      end else if (resume) begin
        issue_done  <= 1'b0;
        issue_slice <= saved_slice;
        issue_row   <= '0;
      end else if (request_fire) begin
        issue_row <= next_row;
        if (issue_row == row_t'(EXT_ROW)) begin
          issue_slice <= issue_slice + 1'b1;
          issue_done  <= issue_slice == LAST_SLICE;
        end
      end
    end
  end

  // look up the next row's missing bit a cycle ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot          <= '0;
      write_bank    <= '0;
      missing       <= '0;
      issue_missing <= 1'b0;
      issue_take    <= 1'b0;
    end else begin
      if (fresh_fire) begin
        slot <= start_slot;
        write_bank <= start_bank;
        missing <= start_missing;
      end
      if (launch) begin
        slot <= first_slot;
        write_bank <= first_bank;
        missing <= first_missing;
        issue_missing <= first_missing[0];
        issue_take <= 1'b0;
      end else if (resume) begin
        slot <= saved_slot;
        write_bank <= saved_bank;
        missing <= saved_missing;
        issue_missing <= saved_missing[0];
        issue_take <= saved_taken[0];
      end else if (read_start) begin
        missing <= read_missing;
        issue_missing <= read_missing[0];
        issue_take <= read_taken[0];
      end else if (request_fire) begin
        issue_missing <= missing[next_row];
        issue_take <= taken[next_row];
      end
    end
  end

  // combine request, with the rows really taken fixed when the reads begin
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine <= 1'b0;
    end else if (launch) begin
      combine <= 1'b0;
    end else if (resume) begin
      combine <= saved_combine;
    end else if (fresh_fire) begin
      combine <= start_combine;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_slot <= '0;
      take        <= '0;
    end else if (fresh_fire) begin
      source_slot <= start_src_slot;
      take        <= start_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || fresh_fire || launch) begin
      taken <= '0;
    end else if (resume) begin
      taken <= saved_taken;
    end else if (read_start) begin
      taken <= read_taken;
    end
  end

  assign done_taken = taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_redo     <= 1'b0;
      done_replaced <= '0;
    end else if (fresh_fire) begin
      done_redo     <= start_redo;
      done_replaced <= '0;
    end else if (launch) begin
      done_redo     <= 1'b0;
      done_replaced <= '0;
    end else if (resume) begin
      done_redo     <= 1'b1;
      done_replaced <= saved_replaced;
    end else if (copy_done) begin
      done_replaced <= copy_replaced;
    end
  end

  // track each request until its word is due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[BUF_RD_LAT-2:0], request_fire};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= '{
        missing: buf_port.req_write,
        take: issue_take,
        slice: issue_slice,
        row: issue_row
    };
    for (int i = 1; i < BUF_RD_LAT; i++) begin
      tag[i] <= tag[i-1];
    end
  end

  assign arrival_valid = tag_valid[BUF_RD_LAT-1];
  assign arrival = tag[BUF_RD_LAT-1];
  assign word = arrival.missing ? '0 : buf_port.rsp_rdata;

  // column syndromes from the words, or from the accumulator in a hand-over
  sam_csyn_columns u_columns (
      .clk(clk),
      .rst_n(rst_n),
      .restart(fresh_fire || launch || resume),
      .word_valid(arrival_valid),
      .word_slice(arrival.slice),
      .word_row(arrival.row),
      .word_data(word),
      .load(hand_load),
      .load_slice(hand_slice),
      .load_data(hand_data),
      .write_valid(write_valid),
      .write_col(write_col),
      .write_data(write_data),
      .busy(drain_active),
      .last_write(columns_end),
      .written(columns_done)
  );

  // row syndromes of a re-pass, written back into the row status table
  sam_csyn_rowsyn u_rowsyn (
      .clk(clk),
      .rst_n(rst_n),
      .start(copy_start),
      .start_slot(start_slot),
      .word_valid(arrival_valid && done_redo),
      .word_slice(arrival.slice),
      .word_row(arrival.row),
      .word_data(word),
      .rst_wr(rst_wr),
      .done(rows_done)
  );

  // build the column flag maps beside the syndromes, a taken row's from the retained slot
  assign flag_start = read_start || launch_read;
  assign flag_start_missing = launch ? first_missing[0] :
      (resume ? saved_missing[0] : read_missing[0]);
  assign flag_start_take = launch ? 1'b0 : (resume ? saved_taken[0] : read_taken[0]);

  sam_csyn_flagmap u_flagmap (
      .clk(clk),
      .rst_n(rst_n),
      .start(flag_start),
      .resume(resume && saved_phase == PHASE_READ),
      .resume_slice(saved_slice),
      .resume_count(saved_count),
      .pause(flag_pause || phase == PHASE_HAND || sparse_phase),
      .start_missing(flag_start_missing),
      .missing(missing),
      .start_take(flag_start_take),
      .take(taken),
      .rd_valid(flagmap_rd_valid),
      .rd_ready(rflag.rd_ready),
      .rd_row(flag_row),
      .rd_slice(flag_slice),
      .rd_going(flag_going),
      .rd_word(flag_rd_word),
      .rd_take(flag_take),
      .copy_read(flag_copy_read),
      .rsp_valid(rflag.rsp_valid && !sparse_phase),
      .rsp_flags(rflag.rsp_flags),
      .busy(flag_hold),
      .copy_valid(flag_copy_valid),
      .copy_row(flag_copy_row),
      .copy_word(flag_copy_word),
      .write_valid(flagmap_write_valid),
      .write_col(flagmap_write_col),
      .write_data(flagmap_write_data),
      .last_write(flags_end),
      .written(flags_written),
      .count(flag_count),
      .quiet(flag_quiet)
  );

  // one flag read port and one flag macro write, the sparse pass's in its own phase
  assign rflag.rd_valid = sparse_phase ? sparse_rd_valid : flagmap_rd_valid;
  assign rflag.rd_row = sparse_phase ? sparse_rd_row : flag_row;
  assign rflag.rd_word = sparse_phase ? sparse_rd_word : flag_rd_word;
  assign rflag.rd_slot = (flag_take && !sparse_phase) ? source_slot : slot;
  assign flag_write_valid = sparse_phase ? sparse_write_valid : flagmap_write_valid;
  assign flag_write_col = sparse_phase ? sparse_write_col : flagmap_write_col;
  assign flag_write_data = sparse_phase ? sparse_write_data : flagmap_write_data;

  // write taken words and flags into read 2's slot while the reads go on
  sam_csyn_take u_take (
      .clk(clk),
      .rst_n(rst_n),
      .start(fresh_fire),
      .start_slot(start_slot),
      .read_valid(buf_port.req_valid),
      .read_ready(buf_port.req_ready),
      .read_take(phase == PHASE_READ && issue_take),
      .read_slot(buf_port.req_slot),
      .read_slice(buf_port.req_slice),
      .word_room(word_room),
      .word_valid(arrival_valid && arrival.take),
      .word_slice(arrival.slice),
      .word_row(arrival.row),
      .word_data(buf_port.rsp_rdata),
      .cmb_port(cmb_port),
      .flag_read_valid(rflag.rd_valid),
      .flag_read_ready(rflag.rd_ready),
      .flag_read_copy(flag_copy_read),
      .flag_read_slot(rflag.rd_slot),
      .flag_room(flag_room),
      .flag_valid(flag_copy_valid),
      .flag_row(flag_copy_row),
      .flag_word(flag_copy_word),
      .flag_data(rflag.rsp_flags),
      .write_valid(take_write),
      .write_ready(rflag.wr_ready),
      .write_row(take_row),
      .write_word(take_word),
      .write_flags(take_flags),
      .write_busy(slot_busy),
      .idle(take_idle)
  );

  // one flag write port, the staged copy first and the taken rows in the reads
  assign rflag.wr_valid = (phase == PHASE_COPY) ? copy_flag_valid && !copy_hold : take_write;
  assign rflag.wr_slot = slot;
  assign rflag.wr_row = (phase == PHASE_COPY) ? copy_flag_row : take_row;
  assign rflag.wr_word = (phase == PHASE_COPY) ? copy_flag_word : take_word;
  assign rflag.wr_flags = (phase == PHASE_COPY) ? copy_flag_data : take_flags;

  // Select the busy bits and kept count by compare, so that no index passes the sixth slot. A
  // combine waits on both slots, although ingest writes neither once they are closed.
  assign slot_busy = |(rflag.wr_busy & (NUM_SLOTS'(1) << slot));
  assign source_busy = combine && |(rflag.wr_busy & (NUM_SLOTS'(1) << source_slot));
  assign flag_hold = slot_busy || source_busy || !flag_room;

  always_comb begin
    slot_count = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (slot == slot_t'(i)) begin
        slot_count = slot_flagged[i];
      end
    end
  end

  // done once the columns and their flag maps are written and, in a re-pass, every row
  // syndrome is taken
  assign finish = empty_end || (phase == PHASE_READ && !done && (columns_end || columns_done) &&
      (flags_end || flags_written) && (!done_redo || rows_done) && take_idle) ||
      (phase == PHASE_HAND && !done && columns_end) ||
      (sparse_phase && !done && sparse_done && (columns_end || columns_done));

  assign pass_count = (phase == PHASE_READ) ? flag_count : (sparse_phase ? sparse_count : '0);

  // A re-pass that replaced no row rebuilt nothing, so it reports the count of the slot's last
  // pass that did.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_flagged <= '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        slot_flagged[i] <= '0;
      end
    end else if (finish) begin
      if (empty_end) begin
        done_flagged <= slot_count;
      end else begin
        done_flagged <= pass_count;
        for (int i = 0; i < NUM_SLOTS; i++) begin
          if (slot == slot_t'(i)) begin
            slot_flagged[i] <= pass_count;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= finish;
    end
  end

  // Read the accumulator into the shadow, then visit the missing rows and flagged words if the
  // block has any.
  assign hand_start   = (fresh_fire && fresh_accum) || (launch && first_accum);
  assign sparse_phase = phase == PHASE_SPARSE;

  sam_csyn_hand u_hand (
      .clk(clk),
      .rst_n(rst_n),
      .start(hand_start),
      .slot(slot),
      .accho(accho),
      .load(hand_load),
      .load_slice(hand_slice),
      .load_data(hand_data),
      .finish(hand_finish)
  );

  always_comb begin
    sparse_need = missing != '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      sparse_need = sparse_need || accho.mask[row] != '0;
    end
  end

  assign sparse_start = hand_finish && sparse_need;

  sam_csyn_sparse u_sparse (
      .clk(clk),
      .rst_n(rst_n),
      .start(sparse_start),
      .start_missing(missing),
      .start_mask(accho.mask),
      .busy(slot_busy),
      .zero_valid(zero_valid),
      .zero_ready(buf_port.req_ready),
      .zero_slice(zero_slice),
      .zero_row(zero_row),
      .rd_valid(sparse_rd_valid),
      .rd_ready(rflag.rd_ready),
      .rd_row(sparse_rd_row),
      .rd_word(sparse_rd_word),
      .rsp_flags(rflag.rsp_flags),
      .write_valid(sparse_write_valid),
      .write_col(sparse_write_col),
      .write_data(sparse_write_data),
      .done(sparse_done),
      .count(sparse_count)
  );

  assign done_bank = write_bank;

  logic unused_response;
  assign unused_response = buf_port.rsp_valid;

endmodule
