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
        ingest.late_row(int'(first_user[TU_BLOCK_LSB+:16]), row, first_user[TU_FLAG_BIT], row_ok, bytes, flags);
      else ingest.row_end(rec, row, track, first_user[TU_FLAG_BIT], row_ok, bytes, flags);
      rows_seen++;
      in_row = 1'b0;
    end else begin
      beat_index++;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        in_row = 1'b0;
      end else if (vif.rd_tvalid && vif.rd_tready) begin
        beats_seen++;
        take_beat(vif.rd_tdata, vif.rd_tkeep, vif.rd_tlast, vif.rd_tuser);
      end
    end
  endtask
endclass
