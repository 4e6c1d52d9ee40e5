// Dead-track detector unit testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 8_000_000;
  localparam int LIVE_RUN_ROWS = 65536;
  localparam int DETECT_LIMIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  sam_dtd_if dtd ();
  sam_cfg_if cfg ();

  sam_dtd dut (
      .clk  (clk),
      .rst_n(rst_n),
      .dtd  (dtd.detector),
      .cfg  (cfg.sink)
  );

  always #5 clk = ~clk;

  // reference state
  int ref_rows[NUM_TRACKS];
  int ref_exact[NUM_TRACKS];
  track_map_t ref_dead;
  int live_permille_exact;

  function automatic void ref_reset();
    for (int t = 0; t < NUM_TRACKS; t++) begin
      ref_rows[t]  = 0;
      ref_exact[t] = 0;
    end
    ref_dead = '0;
  endfunction

  function automatic void ref_row(int track, bit exact);
    ref_rows[track]++;
    ref_exact[track] += int'(exact);
    if (ref_rows[track] >= int'(cfg.dtd_window)) begin
      if (!ref_dead[track] && ref_exact[track] <= int'(cfg.dtd_dead_thr)) begin
        ref_dead[track] = 1'b1;
      end else if (ref_dead[track] && ref_exact[track] >= int'(cfg.dtd_live_thr)) begin
        ref_dead[track] = 1'b0;
      end
      ref_rows[track]  = 0;
      ref_exact[track] = 0;
    end
  endfunction

  // apply what the detector sees at each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      watchdog_expired();
    end
    if (!rst_n) begin
      ref_reset();
    end else begin
      if (cfg.dtd_restart) begin
        for (int t = 0; t < NUM_TRACKS; t++) begin
          ref_rows[t]  = 0;
          ref_exact[t] = 0;
        end
      end
      if (dtd.row_valid) begin
        ref_row(int'(dtd.row_track), dtd.row_exact);
      end
      if (dtd.miss_valid) begin
        for (int t = 0; t < NUM_TRACKS; t++) begin
          if (dtd.miss_tracks[t]) begin
            ref_row(t, 1'b0);
          end
        end
      end
    end
  end

  // compare the registered map every cycle
  logic compare_on = 1'b1;
  int   mismatches = 0;

  always @(negedge clk) begin
    if (compare_on) begin
      if (dtd.dead !== ref_dead) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("dtd: cycle %0d dead %h expected %h", cycle, dtd.dead, ref_dead);
        end
      end
    end
  end

  task automatic check_map(input string what);
    check(mismatches == 0, $sformatf("%s: %0d cycles with a wrong map", what, mismatches));
    mismatches = 0;
  endtask

  // drivers, applied after the falling edge
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      dtd.row_valid   = 1'b0;
      dtd.miss_valid  = 1'b0;
      cfg.dtd_restart = 1'b0;
    end
  endtask

  task automatic send_row(input int track, input bit exact);
    @(negedge clk);
    dtd.row_valid   = 1'b1;
    dtd.row_track   = track_t'(track);
    dtd.row_exact   = exact;
    dtd.miss_valid  = 1'b0;
    cfg.dtd_restart = 1'b0;
  endtask

  task automatic send_miss(input track_map_t tracks);
    @(negedge clk);
    dtd.row_valid   = 1'b0;
    dtd.row_exact   = 1'b0;
    dtd.miss_valid  = 1'b1;
    dtd.miss_tracks = tracks;
    cfg.dtd_restart = 1'b0;
  endtask

  task automatic restart(input bit with_row, input int track, input bit exact);
    @(negedge clk);
    dtd.row_valid   = with_row;
    dtd.row_track   = track_t'(track);
    dtd.row_exact   = exact;
    dtd.miss_valid  = 1'b0;
    cfg.dtd_restart = 1'b1;
  endtask

  task automatic configure(input int window, input int dead_thr, input int live_thr);
    @(negedge clk);
    cfg.dtd_window = DTD_W'(window);
    cfg.dtd_dead_thr = DTD_W'(dead_thr);
    cfg.dtd_live_thr = DTD_W'(live_thr);
    dtd.row_valid = 1'b0;
    dtd.miss_valid = 1'b0;
    cfg.dtd_restart = 1'b1;
  endtask

  task automatic reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    dtd.row_valid = 1'b0;
    dtd.miss_valid = 1'b0;
    cfg.dtd_restart = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  function automatic bit live_exact();
    return ($urandom % 1000) < live_permille_exact;
  endfunction

  // a random row is exact only when both syndromes happen to be zero
  function automatic bit random_exact();
    return ($urandom % 65536) == 0;
  endfunction

  // directed window and hysteresis steps
  task automatic test_hysteresis();
    $display("dtd: hysteresis at window 4, dead at 0, live at 2");
    configure(4, 0, 2);
    repeat (3) send_row(3, 1'b0);
    idle(1);
    check(dtd.dead[3] == 1'b0, "track stays live before its window fills");
    send_row(3, 1'b0);
    idle(1);
    check(dtd.dead[3] == 1'b1, "a window with no exact row kills the track");
    send_row(3, 1'b1);
    repeat (3) send_row(3, 1'b0);
    idle(1);
    check(dtd.dead[3] == 1'b1, "one exact row is below the live threshold");
    send_row(3, 1'b1);
    send_row(3, 1'b0);
    send_row(3, 1'b0);
    send_row(3, 1'b1);
    idle(1);
    check(dtd.dead[3] == 1'b0, "two exact rows bring the track back");
    send_row(3, 1'b1);
    repeat (3) send_row(3, 1'b0);
    idle(1);
    check(dtd.dead[3] == 1'b0, "one exact row keeps a live track at dead threshold 0");
    check(dtd.dead == track_map_t'(0), "other tracks untouched");
    check_map("hysteresis");
  endtask

  task automatic test_window_one();
    $display("dtd: window of one row");
    configure(1, 0, 1);
    send_row(7, 1'b0);
    idle(1);
    check(dtd.dead[7] == 1'b1, "window 1 judges every row");
    send_row(7, 1'b1);
    idle(1);
    check(dtd.dead[7] == 1'b0, "window 1 revives on one exact row");
    send_miss(32'h8000_0081);
    idle(1);
    check(dtd.dead == 32'h8000_0081, "a miss vector counts one row on each of its tracks");
    check_map("window one");
  endtask

  task automatic test_restart();
    $display("dtd: restart keeps states and empties windows");
    configure(4, 0, 2);
    repeat (3) send_row(1, 1'b0);
    restart(1'b0, 0, 1'b0);
    repeat (3) send_row(1, 1'b0);
    idle(1);
    check(dtd.dead[1] == 1'b0, "restart dropped the three rows before it");
    send_row(1, 1'b0);
    idle(1);
    check(dtd.dead[1] == 1'b1, "the window after a restart fills at four rows");
    repeat (2) send_row(2, 1'b0);
    restart(1'b1, 2, 1'b0);
    repeat (2) send_row(2, 1'b0);
    idle(1);
    check(dtd.dead[2] == 1'b0, "row in the restart cycle opens the new window");
    send_row(2, 1'b0);
    idle(1);
    check(dtd.dead[2] == 1'b1, "row in the restart cycle counts");
    restart(1'b0, 0, 1'b0);
    idle(1);
    check(dtd.dead[1] && dtd.dead[2], "restart keeps dead states");
    check_map("restart");
  endtask

  task automatic test_long_window();
    $display("dtd: window of 4096 rows");
    configure(DTD_WINDOW_MAX, 5, 10);
    for (int i = 0; i < DTD_WINDOW_MAX - 1; i++) begin
      send_row(9, i < 5);
    end
    idle(1);
    check(dtd.dead[9] == 1'b0, "no judgement before row 4096");
    send_row(9, 1'b0);
    idle(1);
    check(dtd.dead[9] == 1'b1, "five exact rows in 4096 is dead at threshold 5");
    check_map("long window");
  endtask

  // random reports, misses, restarts and settings against the reference
  task automatic test_random(input int steps);
    $display("dtd: %0d random steps", steps);
    for (int i = 0; i < steps; i++) begin
      int pick;
      if (i % 4000 == 0) begin
        int window;
        window = 1 + int'($urandom % 40);
        configure(window, int'($urandom % 4), int'($urandom % 8));
      end
      pick = int'($urandom % 100);
      if (pick < 55) begin
        send_row(int'($urandom % NUM_TRACKS), ($urandom % 3) == 0);
      end else if (pick < 75) begin
        send_miss($urandom & $urandom);
      end else if (pick < 77) begin
        restart(($urandom % 2) == 1, int'($urandom % NUM_TRACKS), ($urandom % 2) == 1);
      end else begin
        idle(1);
      end
    end
    idle(2);
    check_map("random");
  endtask

  // a track replaced by random bytes, at many offsets into its window
  task automatic test_detection(input int trials);
    int worst;
    int late_trials;
    worst = 0;
    late_trials = 0;
    $display("dtd: detection latency over %0d offsets", trials);
    for (int trial = 0; trial < trials; trial++) begin
      int target;
      int warmup;
      int target_rows;
      int row;
      bit found;
      reset(2);
      configure(DTD_WINDOW_DEFAULT, DTD_DEAD_DEFAULT, DTD_LIVE_DEFAULT);
      target = int'($urandom % NUM_TRACKS);
      warmup = NUM_TRACKS * (2 * DTD_WINDOW_DEFAULT + trial % (2 * DTD_WINDOW_DEFAULT));
      target_rows = 0;
      found = 1'b0;
      row = 0;
      while (!found && target_rows <= 4 * DETECT_LIMIT) begin
        int track;
        bit exact;
        track = row % NUM_TRACKS;
        if (track == target && row >= warmup) begin
          exact = random_exact();
          target_rows++;
        end else begin
          exact = live_exact();
        end
        send_row(track, exact);
        idle(1);
        if (dtd.dead[target] && row >= warmup) begin
          found = 1'b1;
        end
        row++;
      end
      if (target_rows > worst) begin
        worst = target_rows;
      end
      if (!found || target_rows > DETECT_LIMIT) begin
        late_trials++;
        $display("dtd: track %0d offset %0d declared after %0d rows", target,
                 (warmup / NUM_TRACKS) % DTD_WINDOW_DEFAULT, target_rows);
      end
    end
    $display("dtd: slowest detection %0d rows of the track", worst);
    check(late_trials == 0, $sformatf("%0d of %0d trials detected late", late_trials, trials));
    check_map("detection");
  endtask

  // every track live at one flipped bit per row over a long run
  task automatic test_live_run(input int rows_per_track);
    int false_dead;
    false_dead = 0;
    $display("dtd: live run of %0d rows per track", rows_per_track);
    reset(2);
    configure(DTD_WINDOW_DEFAULT, DTD_DEAD_DEFAULT, DTD_LIVE_DEFAULT);
    for (int row = 0; row < rows_per_track * NUM_TRACKS; row++) begin
      send_row(row % NUM_TRACKS, live_exact());
      if (dtd.dead != '0) begin
        false_dead++;
      end
      if (row % (NUM_TRACKS * 16384) == 0) begin
        $display("dtd: live run at row %0d", row);
      end
    end
    idle(2);
    check(false_dead == 0 && dtd.dead == '0, $sformatf(
          "live tracks declared dead in %0d cycles", false_dead));
    check_map("live run");
  endtask

  // reset during reports, then a report in the first cycle after reset
  task automatic test_reset();
    $display("dtd: reset in mid-traffic");
    configure(2, 0, 1);
    repeat (2) send_row(4, 1'b0);
    send_row(5, 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    dtd.row_valid = 1'b1;
    dtd.row_track = track_t'(5);
    dtd.row_exact = 1'b0;
    @(negedge clk);
    dtd.row_valid = 1'b0;
    @(negedge clk);
    check(dtd.dead == '0, "reset clears the dead map");
    rst_n = 1'b1;
    dtd.row_valid = 1'b1;
    dtd.row_track = track_t'(5);
    dtd.row_exact = 1'b0;
    send_row(5, 1'b0);
    idle(1);
    check(dtd.dead[5] == 1'b1, "report in the first cycle after reset counts");
    check(dtd.dead[4] == 1'b0, "reset emptied the windows");
    check_map("reset");
  endtask

  initial begin
    real live_probability;
    unit_start("dtd");
    void'($urandom(seed));
    live_probability = (1.0 - 1.0 / 1400.0) ** 1400.0;
    live_permille_exact = int'(live_probability * 1000.0);
    dtd.row_valid = 1'b0;
    dtd.row_track = '0;
    dtd.row_exact = 1'b0;
    dtd.miss_valid = 1'b0;
    dtd.miss_tracks = '0;
    cfg.mode_write = 1'b0;
    cfg.cap = hcount_t'(CAP_DEFAULT);
    cfg.deadline = DEADLINE_W'(DEADLINE_DEFAULT);
    cfg.vote_thr = 9'(VOTE_DEFAULT);
    cfg.dtd_window = DTD_W'(DTD_WINDOW_DEFAULT);
    cfg.dtd_dead_thr = DTD_W'(DTD_DEAD_DEFAULT);
    cfg.dtd_live_thr = DTD_W'(DTD_LIVE_DEFAULT);
    cfg.flush = 1'b0;
    cfg.dtd_restart = 1'b0;
    reset(4);

    test_hysteresis();
    test_window_one();
    test_restart();
    test_long_window();
    test_reset();
    test_random(40000);
    test_detection(96);
    test_live_run(LIVE_RUN_ROWS);

    unit_finish();
  end

endmodule
