// Read detector driver, never waits for rd_tready

virtual class sam_marker_sink;
  pure virtual task handle_marker(sam_stream_entry entry);
endclass

class sam_rd_driver;
  // edges from the start of a CTRL.FLUSH write to the cycle in which the flush acts
  localparam int FLUSH_LEAD = 3;

  sam_tb_cfg cfg;
  virtual sam_tb_if vif;
  sam_stimulus stimulus;
  sam_marker_sink markers;
  longint unsigned schedule_start;
  longint unsigned rows_sent;
  longint unsigned beats_sent;
  int forms_sent[row_form_e];
  sam_stream_entry pause;

  function new(sam_tb_cfg cfg, virtual sam_tb_if vif, sam_stimulus stimulus,
               sam_marker_sink markers);
    this.cfg = cfg;
    this.vif = vif;
    this.stimulus = stimulus;
    this.markers = markers;
  endfunction

  function void idle();
    vif.rd_tvalid <= 1'b0;
    vif.rd_tdata  <= '0;
    vif.rd_tkeep  <= '0;
    vif.rd_tlast  <= 1'b0;
    vif.rd_tuser  <= '0;
  endfunction

  // cycles between row starts at the chosen share of line rate
  function longint unsigned due_cycle();
    return schedule_start + rows_sent * longint'(BLOCK_PERIOD) * 100 / longint'(NUM_ROWS) / longint'(cfg.rate_pct);
  endfunction

  function void restart_schedule();
    schedule_start = cycle_now;
    rows_sent = 0;
  endfunction

  // beats of one row as the detector would send them
  task drive_row(sam_row_item item, int max_beats);
    int beats;
    logic [TUSER_W-1:0] user;
    sam_stream_entry aimed;
    int lead;
    beats = BEATS_PER_ROW;
    if (forms_sent.exists(item.form)) forms_sent[item.form]++;
    else forms_sent[item.form] = 1;
    if (item.form == FORM_SHORT) beats = item.form_beat + 1;
    if (item.form == FORM_LONG) beats = BEATS_PER_ROW + item.extra_beats;
    if (max_beats > 0 && max_beats < beats) beats = max_beats;
    user = item.tuser();

    // A flush aimed at the cycle of a beat starts its register write FLUSH_LEAD edges ahead of it,
    // before the row when the beat is among the first ones.
    lead = -1;
    if (pause != null && pause.values.size() > 0 && pause.values[0] == 1) begin
      aimed = pause;
      pause = null;
      lead  = aimed.value - FLUSH_LEAD;
      if (lead < 0) begin
        fork
          markers.handle_marker(aimed);
        join_none
        vif.rd_tvalid <= 1'b0;
        repeat (-lead) @(posedge vif.clk);
      end
    end

    for (int beat = 0; beat < beats; beat++) begin
      logic [127:0] data;
      logic [15:0] keep;
      logic last;
      logic [TUSER_W-1:0] beat_user;

      // data and side bands
      data = '0;
      for (int k = 0; k < SLICE_COLS; k++) begin
        int col;
        col = beat * SLICE_COLS + k;
        if (beat < BEATS_PER_ROW && col < NUM_COLS) data[8*k+:8] = item.data[col];
        else data[8*k+:8] = item.pad ^ 8'(col);
      end
      keep = (beat == BEATS_PER_ROW - 1) ? 16'h7FFF : 16'hFFFF;
      last = beat == beats - 1 && max_beats == 0;
      beat_user = user;
      if (item.form == FORM_BAD_KEEP && beat == item.form_beat)
        keep = item.keep_value != '0 ? item.keep_value : ((beat == BEATS_PER_ROW - 1) ? 16'hFFFF : 16'h7FFF);
      if (item.form == FORM_TUSER_CHANGE && beat >= item.form_beat)
        beat_user[TU_FLAG_BIT] = ~user[TU_FLAG_BIT];

      if (aimed != null && beat == lead) begin
        fork
          markers.handle_marker(aimed);
        join_none
      end

      // a marker held for this beat, with the row paused around it
      if (pause != null && beat == pause.value) begin
        vif.rd_tvalid <= 1'b0;
        markers.handle_marker(pause);
        pause = null;
      end

      // random gap inside the row
      if (beat > 0 && !item.packed_beats) begin
        int gap;
        gap = sam_rand::chance(70) ? 0 : sam_rand::range(1, 4);
        if (gap > 0) begin
          vif.rd_tvalid <= 1'b0;
          repeat (gap) @(posedge vif.clk);
        end
      end

      vif.rd_tvalid <= 1'b1;
      vif.rd_tdata  <= data;
      vif.rd_tkeep  <= keep;
      vif.rd_tlast  <= last;
      vif.rd_tuser  <= {item.beat_flags(beat), beat_user};
      @(posedge vif.clk);
      beats_sent++;
    end
    vif.rd_tvalid <= 1'b0;
  endtask

  task run();
    sam_stream_entry entry;
    idle();
    restart_schedule();
    forever begin
      while (stimulus.queue.size() == 0) @(posedge vif.clk);
      entry = stimulus.queue.pop_front();
      if (entry.marker == MARK_FLUSH && entry.value > 0) begin
        pause = entry;
        continue;
      end
      if (entry.marker != MARK_NONE) begin
        markers.handle_marker(entry);
        if (entry.marker == MARK_END) begin
          return;
        end
        if (entry.marker == MARK_RESET) restart_schedule();
        continue;
      end
      // A row placed behind another waits its idle cycles instead of the line-rate schedule.
      if (entry.item.gap_before >= 0) begin
        vif.rd_tvalid <= 1'b0;
        repeat (entry.item.gap_before) @(posedge vif.clk);
      end else begin
        while (cycle_now < due_cycle()) @(posedge vif.clk);
      end
      drive_row(entry.item, entry.item.cut_beats);
      rows_sent++;
    end
  endtask
endclass
