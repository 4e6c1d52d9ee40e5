// Read detector monitor, rebuilds rows by the well-formed rules

class sam_rd_monitor;
  virtual sam_tb_if vif;
  sam_ingest_model ingest;
  bit in_row;
  int beat_index;
  bit row_ok;
  logic [TUSER_W-1:0] first_user;
  sam_block_rec rec;
  byte unsigned bytes[NUM_COLS];
  flag_map_t flags;
  longint unsigned beats_seen;
  longint unsigned rows_seen;

  // CTRL.FLUSH writes whose acting cycle the monitor follows on the APB, and the beat of the row in
  // flight at which the last one acted (-1 between rows)
  bit flush_armed;
  bit flush_next;
  int cut_beat;

  // cycle of the last beat of the previous row, and the start of the row in flight
  longint unsigned t_last_beat;
  longint unsigned t_row_start;
  int idle_before;

  function new(virtual sam_tb_if vif, sam_ingest_model ingest);
    this.vif = vif;
    this.ingest = ingest;
  endfunction

  function void drop_row();
    in_row = 1'b0;
  endfunction

  // The row in flight is cut by a flush and its block closes with it.
  function void cut_by_flush();
    if (in_row && rec != null) ingest.row_cut(rec, int'(first_user[TU_ROW_LSB+:8]));
  endfunction

  // a flush acting before the beat of its cycle
  function void flush_now();
    cut_beat = in_row ? beat_index : -1;
    cut_by_flush();
    ingest.flush();
  endfunction

  // The byte flags sit above bits [29:0] and may change from beat to beat. Lanes past column 174
  // are ignored.
  function void take_beat(logic [127:0] data, logic [15:0] keep, logic last,
                          logic [RD_TUSER_W-1:0] beat_user);
    logic [TUSER_W-1:0] user;
    int row;
    int track;
    user = beat_user[TUSER_W-1:0];

    // first beat decides the row and its block
    if (!in_row) begin
      in_row = 1'b1;
      beat_index = 0;
      row_ok = 1'b1;
      first_user = user;
      t_row_start = cycle_now;
      idle_before = int'(cycle_now - t_last_beat) - 1;
      rec = ingest.row_begin(int'(user[TU_BLOCK_LSB+:16]));
    end

    // well-formed checks
    if (beat_index < BEATS_PER_ROW) begin
      if (keep != ((beat_index == BEATS_PER_ROW - 1) ? 16'h7FFF : 16'hFFFF)) row_ok = 1'b0;
      if (last != (beat_index == BEATS_PER_ROW - 1)) row_ok = 1'b0;
      for (int k = 0; k < SLICE_COLS; k++) begin
        if (beat_index * SLICE_COLS + k < NUM_COLS) begin
          bytes[beat_index*SLICE_COLS+k] = data[8*k+:8];
          flags[beat_index*SLICE_COLS+k] = beat_user[TU_BYTE_FLAG_LSB+k];
        end
      end
    end else begin
      row_ok = 1'b0;
    end
    if (user != first_user) row_ok = 1'b0;

    // row end at TLAST
    if (last) begin
      row   = int'(first_user[TU_ROW_LSB+:8]);
      track = int'(first_user[TU_TRACK_LSB+:5]);
      if (beat_index != BEATS_PER_ROW - 1 || track != row % NUM_TRACKS) row_ok = 1'b0;
      if (rec == null)
        ingest.late_row(int'(first_user[TU_BLOCK_LSB+:16]), row, first_user[TU_FLAG_BIT], row_ok, bytes, flags,
                        t_row_start, idle_before);
      else ingest.row_end(rec, row, track, first_user[TU_FLAG_BIT], row_ok, bytes, flags);
      rows_seen++;
      in_row = 1'b0;
      t_last_beat = cycle_now;
    end else begin
      beat_index++;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        in_row = 1'b0;
      end else begin
        if (flush_next) begin
          flush_next  = 1'b0;
          flush_armed = 1'b0;
          flush_now();
        end
        if (flush_armed && vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == REG_CTRL
            && vif.pstrb[1] && vif.pwdata[CTRL_FLUSH_BIT])
          flush_next = 1'b1;
        if (vif.rd_tvalid && vif.rd_tready) begin
          beats_seen++;
          take_beat(vif.rd_tdata, vif.rd_tkeep, vif.rd_tlast, vif.rd_tuser);
        end
      end
    end
  endtask
endclass
