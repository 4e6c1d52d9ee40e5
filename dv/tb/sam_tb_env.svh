// Top-level test environment

class sam_env extends sam_marker_sink;
  sam_tb_cfg cfg;
  virtual sam_tb_if vif;
  sam_stimulus stimulus;
  sam_rd_driver driver;
  sam_rd_monitor monitor;
  sam_ingest_model ingest;
  sam_apb_driver apb;
  sam_host_sink host;
  sam_scoreboard board;
  int window;
  int dead_thr;
  int live_thr;
  int resets;
  int resets_in_ingest;
  int resets_in_syndromes;
  int resets_in_decode;
  int resets_in_drain;
  int dtd_writes;
  int flush_kinds[2][3];
  int corr_resets;
  int corr_flushes;
  longint unsigned rewrite_start[int unsigned];
  int rewrites_inside;
  int mode_changes;
  bit stream_done;
  longint unsigned last_progress;
  int records_before_reset;
  int firmware_steps;
  int combining_hits;
  int desc_log;

  // DEADLINE lowered while one block waits for the decoder
  bit deadwait_written;
  longint unsigned deadwait_count;

  // longest lead of STATUS.CTX_BUSY over the probe's decode start that the watch accepts
  localparam int WATCH_LEAD = 256;

  // cycles from a pass end to the offer of its re-decode, in which a first decode may still enter
  localparam int ENTRY_OFFER_LAG = 2;
  // ACCUM.ENABLE in force, its writes, and the read descriptors with ACCUMULATED since the last reset
  int accum_now = ACCUM_ENABLE_DEFAULT;
  int accum_writes;
  int accumulated_seen;
  int accum_descriptors;

  // DECODE.CONTEXTS in force and the STATUS watch of the contexts
  int contexts_now = DECODE_CONTEXTS_DEFAULT;
  longint unsigned contexts_written;
  int contexts_writes;
  bit single_drained;
  bit single_empty;
  longint enter_delays[$];
  bit watch_stop;
  bit watch_pause;
  bit watch_in_access;
  int watch_samples;
  int watch_both;
  int watch_full_both;
  int watch_single;
  int watch_mismatches;
  int watch_rule_failures;
  int watch_during_single;
  longint unsigned watch_setup[$];
  int watch_count[$];
  longint watch_lead_max;
  longint unsigned t_desc_of[int unsigned];

  // Every decode the probe reported, kept here because the scoreboard takes them from the hub as
  // it scores each block. Those before seen_from came before the last reset.
  sam_decode_info seen_decodes[$];
  int seen_from;

  function new(sam_tb_cfg cfg, virtual sam_tb_if vif);
    this.cfg = cfg;
    this.vif = vif;
    sm_init(cfg.seed);
    sam_rand::seed(cfg.seed);
    stimulus = new(cfg, vif);
    ingest = new(cfg, stimulus);
    monitor = new(vif, ingest);
    driver = new(cfg, vif, stimulus, this);
    apb = new(vif);
    corr_aim.vif = vif;
    corr_aim.apb = apb;
    host = new(vif, cfg);
    board = new(cfg, ingest, host);
    window = cfg.dtd_window > 0 ? (cfg.dtd_window > DTD_WINDOW_MAX ? DTD_WINDOW_MAX : cfg.dtd_window) :
        (cfg.dtd_window == 0 ? 1 : DTD_WINDOW_DEFAULT);
    dead_thr = cfg.dtd_dead >= 0 ? cfg.dtd_dead : DTD_DEAD_DEFAULT;
    live_thr = cfg.dtd_live >= 0 ? cfg.dtd_live : DTD_LIVE_DEFAULT;
  endfunction

  // idle inputs
  function void quiet_ports();
    driver.idle();
    apb.idle();
    vif.vfy_tvalid <= 1'b0;
    vif.vfy_tdata  <= '0;
    vif.vfy_tkeep  <= '0;
    vif.vfy_tlast  <= 1'b0;
    vif.vfy_tuser  <= '0;
    vif.wr_tready  <= 1'b1;
    vif.hin_tvalid <= 1'b0;
    vif.hin_tdata  <= '0;
    vif.hin_tkeep  <= '0;
    vif.hin_tlast  <= 1'b0;
  endfunction

  // every reference state back to its reset value
  function void reset_references();
    monitor.drop_row();
    ingest.reset();
    ingest.dtd_reset(DTD_WINDOW_DEFAULT, DTD_DEAD_DEFAULT, DTD_LIVE_DEFAULT);
    ingest.cap  = CAP_DEFAULT;
    ingest.vote = VOTE_DEFAULT;
    board.reset();
    hub.reset();
    host.flush();
    contexts_now = DECODE_CONTEXTS_DEFAULT;
    accum_now = ACCUM_ENABLE_DEFAULT;
    accumulated_seen = 0;
    accum_descriptors = 0;
    single_drained = 1'b0;
    single_empty = 1'b0;
    foreach (seen_decodes[i]) begin
      if (seen_decodes[i].ended) continue;
      seen_decodes[i].ended = 1'b1;
      seen_decodes[i].t_end = cycle_now;
    end
    seen_from = seen_decodes.size();
  endfunction

  // synchronous reset, released at an edge so that the caller can act in the first cycle after it
  task pulse_reset(int cycles);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    @(posedge vif.clk);
    reset_references();
    repeat (cycles > 1 ? cycles - 1 : 0) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  // registers of the test, the dead-track windows only before traffic
  task configure(bit before_traffic);
    if (cfg.cap >= 0) begin
      apb.write(REG_CAP, cfg.cap);
      ingest.cap = cfg.cap == 0 ? 1 : cfg.cap;
    end
    if (cfg.vote >= 0) begin
      apb.write(REG_VOTE, cfg.vote);
      ingest.vote = cfg.vote == 0 ? 1 : cfg.vote;
    end
    if (cfg.deadline >= 0) apb.write(REG_DEADLINE, cfg.deadline);
    if (cfg.hold >= 0) apb.write(REG_HOLD, cfg.hold);
    if (cfg.retain_enable >= 0) apb.write(REG_RETAIN, cfg.retain_enable);
    if (cfg.contexts >= 0) write_contexts(cfg.contexts);
    if (cfg.accum_enable >= 0) write_accum(cfg.accum_enable);
    if (cfg.flag_limit >= 0) begin
      apb.write(REG_FLAG_LIMIT, cfg.flag_limit);
      board.note_limit(cfg.flag_limit & 8'hFF);
    end
    if (before_traffic) begin
      if (cfg.dtd_window >= 0) apb.write(REG_DTD_WINDOW, cfg.dtd_window);
      if (cfg.dtd_dead >= 0 || cfg.dtd_live >= 0) begin
        apb.write(REG_DTD_THRESH, {3'b000, 13'(live_thr), 3'b000, 13'(dead_thr)});
      end
      ingest.dtd_config(window, dead_thr, live_thr);
    end
    apb.write(REG_IRQ_EN, (1 << IRQ_BITS) - 1);
  endtask

  // stream markers, called by the driver between rows
  virtual task handle_marker(sam_stream_entry entry);
    case (entry.marker)
      MARK_FLUSH: begin
        if (entry.values.size() > 0 && entry.values[0] == 1) begin
          flush_in_beat(entry.value);
          return;
        end
        if (cfg.corr_flush.size() > 0 && entry.value == 0) begin
          flush_kinds[0][ingest.open_blocks.size()]++;
          flush_at_correction(cfg.corr_flush[corr_flushes%cfg.corr_flush.size()]);
          corr_flushes++;
          return;
        end
        repeat (20) @(posedge vif.clk);
        sam_report::note($sformatf(
                         "flush with %0d open blocks%s",
                         ingest.open_blocks.size(),
                         entry.value > 0 ? $sformatf(
                             ", a row paused at beat %0d", entry.value
                         ) : ""
                         ));
        flush_kinds[entry.value>0][ingest.open_blocks.size()]++;
        flush();
      end
      MARK_DTD: dtd_settings(entry.values[0], entry.values[1], entry.values[2]);
      MARK_RESET: mid_traffic_reset();
      MARK_DEADLINE: begin
        fork
          apb.write(REG_DEADLINE, entry.value);
        join_none
      end
      MARK_HOST_STALL: begin
        host.hold_until = cycle_now + longint'(entry.value);
        sam_report::note($sformatf("host stalls for %0d cycles", entry.value));
      end
      MARK_WAIT_EVENT: wait_block_event(entry.value, entry.values[0]);
      MARK_REWRITE_SENT: rewrites_sent(entry.value, entry.values[0]);
      MARK_MODE: mode_round_trip(entry.value);
      MARK_FIRMWARE: begin
        firmware(entry.value, entry.text);
        driver.restart_schedule();
      end
      MARK_FLAG_LIMIT: begin
        apb.write(REG_FLAG_LIMIT, entry.value);
        board.note_limit(entry.value & 8'hFF);
        sam_report::note($sformatf("FLAG_LIMIT written with %0d", entry.value));
      end
      MARK_BLOCK_START: begin
        if (cfg.verbose > 0 || entry.value % 8 == 0)
          sam_report::note($sformatf("stream: block %0d of %0d starts", entry.value, cfg.blocks));
      end
      default: ;
    endcase
  endtask

  // One firmware step before the rows of a stream entry
  task firmware(int index, string step);
    string name;
    int value;
    bit has_value;
    logic [31:0] word;
    longint unsigned since;
    bit error;
    name = step;
    value = 0;
    has_value = 1'b0;
    for (int k = 0; k < step.len(); k++) begin
      if (step[k] == "=") begin
        name = step.substr(0, k - 1);
        value = step.substr(k + 1, step.len() - 1).atoi();
        has_value = 1'b1;
        break;
      end
    end
    firmware_steps++;
    if (cfg.verbose > 0 || name != "gap")
      sam_report::note($sformatf("firmware before read %0d: %s", index, step));
    since = cycle_now;
    case (name)
      "flush": flush();
      "arm": begin
        if (cfg.retain_enable != 0) apb.write(REG_CTRL, 32'(1) << CTRL_RETAIN_ARM_BIT);
      end
      "release": apb.write(REG_CTRL, 32'(1) << CTRL_RETAIN_RELEASE_BIT);
      "armrelease": apb.write(REG_CTRL, (32'(1) << CTRL_RETAIN_ARM_BIT) | (32'(1) << CTRL_RETAIN_RELEASE_BIT));
      "retain": apb.write(REG_RETAIN, value);
      "deadline": apb.write(REG_DEADLINE, value);
      "hold": begin
        apb.write(REG_HOLD, value);
        board.hold = value;
      end
      "stall": begin
        host.hold_until = cycle_now + longint'(value);
        sam_report::note($sformatf("host stalls for %0d cycles", value));
      end
      "gap": repeat (value) @(posedge vif.clk);
      "mode": mode_round_trip(index);
      "reset": mid_traffic_reset();
      "decode": write_contexts(value);
      "accum": write_accum(value);
      "busy": wait_ctx_busy(value);
      "waitpass": wait_event_of(value, 1);
      "waitdecode": wait_event_of(value, 2);
      "waitend": wait_event_of(value, 3);
      "flaglimit": begin
        apb.write(REG_FLAG_LIMIT, value);
        board.note_limit(value & 8'hFF);
      end

      // the retained copy is the block of a stream entry
      "wait": begin
        if (cfg.retain_enable != 0) begin
          do begin
            repeat (16) @(posedge vif.clk);
            apb.read(REG_RETAIN_STATUS, word);
          end while (!(word[0] && (!has_value || word[31:16] == 16'(stimulus.number_of(value))))
                     && cycle_now - since < longint'(cfg.idle_limit));
          sam_report::check(word[0] && (!has_value || word[31:16] == 16'(stimulus.number_of(value))), $sformatf(
                            "RETAIN_STATUS %08h after %0d cycles, waiting for block %0d retained", word,
                            cycle_now - since, has_value ? int'(stimulus.number_of(value)) : -1));
        end else begin
          wait_decode_end(has_value ? value : (cfg.reread_src.exists(index) ? cfg.reread_src[index] : index - 1),
                          since);
        end
      end
      "waitfree": begin
        do begin
          repeat (16) @(posedge vif.clk);
          apb.read(REG_RETAIN_STATUS, word);
        end while (word[0] && cycle_now - since < longint'(cfg.idle_limit));
        sam_report::check(!word[0], $sformatf("RETAIN_STATUS %08h, waiting for the slot freed", word));
      end

      // Poll back to back so that the next step lands inside the combine pass
      "combining": begin
        do begin
          apb.access(1'b0, REG_RETAIN_STATUS, 32'h0, 4'h0, word, error, 1'b1);
        end while (!word[2] && cycle_now - since < longint'(cfg.idle_limit));
        sam_report::check(word[2], $sformatf("RETAIN_STATUS %08h, waiting for COMBINING", word));
        if (word[2]) combining_hits++;
      end

      // descriptors of every block opened so far
      "drain": begin
        while ((board.pending() > 0 || host.descriptors.size() > 0) && cycle_now - since < longint'(cfg.idle_limit))
          @(posedge vif.clk);
        sam_report::check(board.pending() == 0, $sformatf("drained before read %0d", index));
      end

      // blocks opened by their row 0 alone, numbered on from the newest
      "open": begin
        for (int k = 0; k < value; k++) begin
          int unsigned number;
          int handle;
          sam_row_item item;
          number = ingest.newest_valid ? (ingest.newest_number + 1) % 65536 : stimulus.number_of(index);
          handle = sm_block_new(int'(number));
          stimulus.add_read_handle(number, handle);
          item = new(number, 0);
          for (int c = 0; c < NUM_COLS; c++) item.data[c] = 8'(sm_get_byte(handle, 0, c));
          item.packed_beats = 1'b1;
          driver.drive_row(item, 0);
          repeat (2) @(posedge vif.clk);
        end
      end

      // IDLE with a block retained: every slot counts as free
      "idle": begin
        do begin
          repeat (16) @(posedge vif.clk);
          apb.read(REG_STATUS, word);
        end while (!word[3] && cycle_now - since < longint'(cfg.idle_limit));
        sam_report::check(word[3] && word[2:0] == 3'(NUM_SLOTS), $sformatf("STATUS %08h idle", word));
        apb.read(REG_RETAIN_STATUS, word);
        sam_report::check(word[0] == hub.retain.valid, $sformatf("RETAIN_STATUS %08h while idle", word));
      end
      default: $fatal(1, "unknown firmware step '%s'", step);
    endcase
  endtask

  // With retention off, end the wait step where the block would have been retained, at the end of
  // its first decode. Skipping the step moves the next DEADLINE write ahead of the decode, so the
  // run would not see the stimulus of the run with retention on.
  task wait_decode_end(int entry, longint unsigned since);
    int unsigned number;
    logic [31:0] word;
    number = stimulus.number_of(entry);
    do begin
      repeat (16) @(posedge vif.clk);
      apb.read(REG_RETAIN_STATUS, word);
    end while (!(hub.events.exists(number) && hub.events[number].decode_ended)
               && cycle_now - since < longint'(cfg.idle_limit));
    sam_report::check(hub.events.exists(number) && hub.events[number].decode_ended, $sformatf(
                      "block %0d: first decode ended within %0d cycles, retention off", number, cycle_now - since));
  endtask

  // Wait for a moment of a block inside sam_top: 0 at once, 1 its syndrome pass started, 2 its
  // first decode started, 3 its first decode ended.
  task wait_block_event(int index, int moment);
    int unsigned number;
    longint unsigned since;
    string names[4] = '{"its close", "its syndrome pass", "its first decode", "the end of its first decode"};
    number = stimulus.number_of(index);
    since = cycle_now;
    while (moment > 0) begin
      // a read of a number read before: wait for this read's own close
      if (hub.events.exists(number) && (!cfg.reread_src.exists(index) || hub.events[number].t_close + 2000 > since)) begin
        if (moment == 1 && hub.events[number].pass_started) break;
        if (moment == 2 && hub.events[number].decode_started) break;
        if (moment == 3 && hub.events[number].decode_ended) break;
      end
      if (cycle_now - since > longint'(cfg.idle_limit)) begin
        sam_report::fail($sformatf("block %0d: %s not seen within %0d cycles", number, names[moment],
                                   cfg.idle_limit));
        break;
      end
      @(posedge vif.clk);
    end
    sam_report::note($sformatf("block %0d: rewritten rows start after %s", number, names[moment]));
    rewrite_start[number] = cycle_now;
  endtask

  // the rewritten rows arrived within the moment they were aimed at
  function void rewrites_sent(int index, int moment);
    int unsigned number;
    bit aimed;
    sam_block_events item;
    number = stimulus.number_of(index);
    if (!hub.events.exists(number)) begin
      sam_report::fail($sformatf("block %0d: rewritten rows sent before the block closed", number));
      return;
    end
    item = hub.events[number];
    case (moment)
      1: aimed = item.pass_started && item.t_pass_done == 0;
      2: aimed = item.decode_started && !item.decode_ended;
      3: aimed = item.decode_ended && !item.end_clean;
      default: aimed = 1'b1;
    endcase
    rewrites_inside += int'(aimed);
    sam_report::check(aimed, $sformatf(
                      "block %0d: rewritten rows sent from %0d to %0d, inside the aimed moment %0d",
                      number,
                      rewrite_start[number],
                      cycle_now,
                      moment
                      ));
  endfunction

  // Write mode asked for while a block may be held, back to read mode once it took effect
  task mode_round_trip(int index);
    logic [31:0] status;
    longint unsigned since;
    repeat (20) @(posedge vif.clk);
    apb.write(REG_CTRL, 32'h0000_0001);
    ingest.end_windows(0, 1'b1);
    sam_report::note("mode: write mode asked for");
    since = cycle_now;
    do begin
      repeat (50) @(posedge vif.clk);
      apb.read(REG_STATUS, status);
      if (status[4] && status[STATUS_CTX_BUSY_LSB+:2] != 2'b00)
        sam_report::fail($sformatf("write mode active with a context busy (STATUS %08h)", status));
    end while (!status[4] && cycle_now - since < longint'(cfg.idle_limit));
    sam_report::check(status[4], $sformatf(
                      "write mode took effect %0d cycles after it was asked for (STATUS %08h)",
                      cycle_now - since,
                      status
                      ));
    mode_changes++;
    apb.write(REG_CTRL, 32'h0000_0000);
    since = cycle_now;
    do begin
      repeat (10) @(posedge vif.clk);
      apb.read(REG_STATUS, status);
    end while (status[4] && cycle_now - since < 10000);
    sam_report::check(!status[4], $sformatf("read mode back (STATUS %08h)", status));
  endtask

  // Wait for the aimed cycle, or give up after the limit. A reset aim pulls rst_n low in that
  // cycle, and a flush aim drives the whole CTRL write itself while it holds the bus.
  task aim_at_correction(aim_kind_e kind, int count);
    longint unsigned start;
    start = cycle_now;
    corr_aim.arm(kind, count);
    while (!corr_aim.done && cycle_now - start < longint'(cfg.corr_aim_limit)) @(posedge vif.clk);
    if (!corr_aim.done) begin
      corr_aim.disarm();
      sam_report::fail($sformatf("%s aim: fewer than %0d row corrections offered to the syndrome store in %0d cycles",
                                 kind.name(), count, cfg.corr_aim_limit));
      return;
    end
    sam_report::note($sformatf(
                     "%s at cycle %0d, %0d cycles after its stream position: row correction %s%s (offer %0d)",
                     kind == AIM_RESET ? "reset edge" : "flush action",
                     corr_aim.act_cycle,
                     corr_aim.act_cycle - start,
                     corr_aim.act_offered ? "offered" : "not offered",
                     corr_aim.act_offered ? (corr_aim.act_ready ? " and taken" : ", syndrome store not ready") : "",
                     corr_aim.offered
                     ));
    sam_report::check(corr_aim.act_offered, $sformatf(
                      "%s at cycle %0d lands on a row correction offered to the syndrome store",
                      kind == AIM_RESET ? "reset edge" : "flush action", corr_aim.act_cycle));
  endtask

  // CTRL.FLUSH acting in a cycle in which a row correction is offered
  task flush_at_correction(int count);
    apb.lock.get(1);
    aim_at_correction(AIM_FLUSH, count);
    if (corr_aim.done) begin
      sam_report::check(corr_aim.access_ready, "PREADY high in the access phase of the aimed flush");
      apb.accesses++;
    end else begin
      logic [31:0] rdata;
      bit error;
      apb.lock.put(1);
      apb.access(1'b1, REG_CTRL, 32'h0000_0100, 4'hF, rdata, error);
      apb.lock.get(1);
    end
    apb.lock.put(1);
    monitor.cut_by_flush();
    ingest.flush();
    repeat (4) @(posedge vif.clk);
  endtask

  task flush();
    logic [31:0] rdata;
    bit error;
    apb.access(1'b1, REG_CTRL, 32'h0000_0100, 4'hF, rdata, error);
    monitor.cut_by_flush();
    ingest.flush();
    if (error) sam_report::fail("apb: flush answered PSLVERR");

    // let the close reach ingest before the next beat
    repeat (4) @(posedge vif.clk);
  endtask

  // CTRL.FLUSH written while a row streams on, so that it acts in the cycle of one of its beats.
  // The monitor closes the reference blocks in that cycle, ahead of the beat.
  task flush_in_beat(int beat);
    logic [31:0] rdata;
    bit error;
    int open;
    open = ingest.open_blocks.size();
    flush_kinds[1][open]++;
    monitor.flush_armed = 1'b1;
    apb.access(1'b1, REG_CTRL, 32'h0000_0100, 4'hF, rdata, error);
    if (error) sam_report::fail("apb: flush answered PSLVERR");
    while (monitor.flush_armed) @(posedge vif.clk);
    sam_report::note($sformatf("flush acted in the cycle of beat %0d of a row", monitor.cut_beat));
    sam_report::check(monitor.cut_beat == beat, $sformatf(
                      "flush acted in the cycle of beat %0d of the row in flight, aimed at beat %0d",
                      monitor.cut_beat, beat));
  endtask

  // Detector settings in mid-stream, -1 keeps a field. Each write restarts every window and
  // keeps the dead or live states, and the reference replay restarts with it.
  task dtd_settings(int new_window, int new_dead, int new_live);
    logic [31:0] value;
    repeat (20) @(posedge vif.clk);
    if (new_window >= 0) begin
      apb.write(REG_DTD_WINDOW, new_window);
      window = new_window == 0 ? 1 : (new_window > DTD_WINDOW_MAX ? DTD_WINDOW_MAX : new_window);
    end
    if (new_dead >= 0 || new_live >= 0) begin
      if (new_dead >= 0) dead_thr = new_dead;
      if (new_live >= 0) live_thr = new_live;
      apb.write(REG_DTD_THRESH, {3'b000, 13'(live_thr), 3'b000, 13'(dead_thr)});
    end
    ingest.dtd_config(window, dead_thr, live_thr);
    dtd_writes++;
    sam_report::note($sformatf(
                     "detector settings: window %0d, dead at %0d, live at %0d, dead tracks %08h",
                     window,
                     dead_thr,
                     live_thr,
                     sm_dtd_mask()
                     ));
    repeat (8) @(posedge vif.clk);
    apb.read(REG_DEAD_TRACKS, value);
    sam_report::check(value == sm_dtd_mask(), $sformatf(
                      "DEAD_TRACKS %08h after the settings write, model %08h", value, sm_dtd_mask()
                      ));
  endtask

  // reset in mid-traffic, with a row beat and an APB access right behind it
  task mid_traffic_reset();
    logic [31:0] rdata;
    bit error;
    bit syndromes;
    bit decoding;
    bit draining;

    if (cfg.corr_reset.size() > 0) begin
      aim_at_correction(AIM_RESET, cfg.corr_reset[corr_resets%cfg.corr_reset.size()]);
      corr_resets++;
    end

    // the decoder context covers the syndrome pass too, passes begin with the first job
    syndromes = hub.current != null && hub.current.col_jobs == 0 && hub.current.row_jobs == 0;
    decoding  = hub.current != null && !syndromes;
    draining  = host.building != null || vif.hout_tvalid;
    sam_report::note($sformatf(
                     "reset in mid-traffic: %0d blocks open, %0d awaiting descriptors, syndrome pass %s, decoder %s, drain %s",
                     ingest.open_blocks.size(),
                     board.pending(),
                     syndromes ? "busy" : "idle",
                     decoding ? "busy" : "idle",
                     draining ? "busy" : "idle"
                     ));
    resets++;
    if (ingest.open_blocks.size() > 0) resets_in_ingest++;
    if (syndromes) resets_in_syndromes++;
    if (decoding) resets_in_decode++;
    if (draining) resets_in_drain++;
    host.force_ready_until = cycle_now + longint'(cfg.reset_cycles) + 8;

    // hold the STATUS watch off the bus, so that the ID read below starts in the first cycle
    watch_pause = 1'b1;
    while (watch_in_access) @(posedge vif.clk);
    judge_samples(1'b1);

    // an aimed reset is already low, and this is its first edge
    if (!vif.rst_n) begin
      reset_references();
      repeat (cfg.reset_cycles > 1 ? cfg.reset_cycles - 1 : 0) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    end else begin
      pulse_reset(cfg.reset_cycles);
    end
    host.hold_until = 0;
    vif.hout_tready <= 1'b1;
    vif.sts_tready  <= 1'b1;
    fork
      begin
        if (cfg.first_accum) begin
          apb.access(1'b0, REG_ACCUM, 32'h0, 4'h0, rdata, error, 1'b1);
          sam_report::check(rdata == ACCUM_ENABLE_DEFAULT && !error, $sformatf(
                            "first access after reset reads ACCUM %08h", rdata));
        end
        apb.access(1'b0, REG_ID, 32'h0, 4'h0, rdata, error, 1'b1);
        sam_report::check(rdata == ID_VALUE && !error, $sformatf(
                          "first access after reset reads ID %08h", rdata));
        check_contexts_after_reset();
        check_accum_after_reset();
        configure(1'b0);
        watch_pause = 1'b0;
      end

      // every port in the first cycle after reset
      begin
        @(posedge vif.clk);
        sam_report::check(
            vif.rst_n && vif.rd_tvalid && vif.rd_tready && vif.psel && !vif.penable
            && vif.hout_tready && vif.sts_tready && vif.wr_tready,
            $sformatf(
            "first cycle after reset: row beat %0d/%0d, APB setup %0d, hout and sts ready %0d%0d",
            vif.rd_tvalid,
            vif.rd_tready,
            vif.psel,
            vif.hout_tready,
            vif.sts_tready
            ));
      end
    join_none
  endtask

  // register file after reset
  task check_reset_values();
    logic [31:0] value;
    logic [31:0] want[logic [11:0]];
    bit error;
    want[REG_ID] = ID_VALUE;
    want[REG_CTRL] = 0;
    want[REG_CAP] = CAP_DEFAULT;
    want[REG_DEADLINE] = DEADLINE_DEFAULT;
    want[REG_VOTE] = VOTE_DEFAULT;
    want[REG_DTD_WINDOW] = DTD_WINDOW_DEFAULT;
    want[REG_DTD_THRESH] = {16'(DTD_LIVE_DEFAULT), 16'(DTD_DEAD_DEFAULT)};
    want[REG_IRQ_EN] = 0;
    want[REG_IRQ_STATUS] = 0;
    want[REG_STATUS] = 32'h0000_000E;
    for (logic [11:0] addr = REG_BSQ_DATA0; addr < REG_BSQ_POP; addr += 4) want[addr] = 0;
    for (logic [11:0] addr = REG_DEAD_TRACKS; addr < REG_END; addr += 4) want[addr] = 0;
    want[REG_FLAG_LIMIT] = FLAG_LIMIT_DEFAULT;
    want[REG_RETRY] = RETRY_DEFAULT;
    want[REG_VFY_TIMEOUT] = VFY_TIMEOUT_DEFAULT;
    want[REG_HOLD] = HOLD_DEFAULT;
    want[REG_RETAIN] = RETAIN_ENABLE_DEFAULT;
    want[REG_DECODE] = 2;
    want[REG_ACCUM] = ACCUM_ENABLE_DEFAULT;
    foreach (want[addr]) begin
      apb.read(addr, value);
      sam_report::check(value == want[addr], $sformatf(
                        "register %03h resets to %08h, reads %08h", addr, want[addr], value));
    end

    // error responses
    apb.access(1'b0, REG_END, 0, 0, value, error);
    sam_report::check(error, "PSLVERR for a read past the register map");
    apb.access(1'b0, REG_CNT_ACC_FB_OVF, 0, 0, value, error);
    sam_report::check(!error, "no PSLVERR for a read of CNT_ACC_FB_OVF, the last register");
    apb.access(1'b1, REG_END, 32'hFFFF_FFFF, 4'hF, value, error);
    sam_report::check(error, "PSLVERR for a write at 0x0F4");
    apb.access(1'b1, 12'hFFC, 0, 4'hF, value, error);
    sam_report::check(error, "PSLVERR for a write past the register map");
    apb.access(1'b0, REG_CAP + 2, 0, 0, value, error);
    sam_report::check(error, "PSLVERR for an unaligned read");

    // write rules
    apb.write(REG_CAP, 0);
    apb.read(REG_CAP, value);
    sam_report::check(value == 1, $sformatf("CAP write of 0 stores 1, reads %0d", value));
    apb.write(REG_VOTE, 0);
    apb.read(REG_VOTE, value);
    sam_report::check(value == 1, $sformatf("VOTE write of 0 stores 1, reads %0d", value));
    apb.write(REG_DTD_WINDOW, 5000);
    apb.read(REG_DTD_WINDOW, value);
    sam_report::check(value == DTD_WINDOW_MAX, $sformatf(
                      "DTD_WINDOW write of 5000 stores 4096, reads %0d", value));
    apb.write(REG_DEADLINE, 32'h00AB_CDEF, 4'b0010);
    apb.read(REG_DEADLINE, value);
    sam_report::check(value == ((DEADLINE_DEFAULT & 32'hFFFF_00FF) | 32'h0000_CD00), $sformatf(
                      "PSTRB selects DEADLINE byte 1, reads %08h", value));
    apb.write(REG_ID, 32'h1234_5678);
    apb.read(REG_ID, value);
    sam_report::check(value == ID_VALUE, "writes to ID are ignored");
    if (cfg.flags_on) check_flag_limit_writes();
    check_retain_writes();
    check_decode_writes();
    check_accum_writes();

    // write mode takes effect at once when every slot is free
    apb.write(REG_CTRL, 32'h0000_0001);
    repeat (4) @(posedge vif.clk);
    apb.read(REG_STATUS, value);
    sam_report::check(value[4] == 1'b1 && vif.hin_tready == 1'b1, $sformatf(
                      "write mode active when idle (STATUS %08h), host data taken", value));
    apb.write(REG_CTRL, 32'h0000_0000);
    repeat (4) @(posedge vif.clk);
    apb.read(REG_STATUS, value);
    sam_report::check(value == 32'h0000_000E, $sformatf("read mode back, STATUS %08h", value));

    // pop on an empty queue
    apb.write(REG_BSQ_POP, 0);
    apb.read(REG_STATUS, value);
    sam_report::check(value[12:8] == 0, $sformatf(
                      "pop of an empty queue leaves level %0d", value[12:8]));

    // back to the defaults
    apb.write(REG_CAP, CAP_DEFAULT);
    apb.write(REG_VOTE, VOTE_DEFAULT);
    apb.write(REG_DTD_WINDOW, DTD_WINDOW_DEFAULT);
    apb.write(REG_DEADLINE, DEADLINE_DEFAULT);
  endtask

  // RETAIN keeps bit 0, PSTRB selects it, the command bits read 0 and do nothing with no block retained
  task check_retain_writes();
    logic [31:0] value;
    apb.write(REG_RETAIN, 32'hFFFF_FFFE);
    apb.read(REG_RETAIN, value);
    sam_report::check(value == 0, $sformatf("RETAIN write of FFFFFFFE reads %08h", value));
    apb.write(REG_RETAIN, 32'h0000_0001, 4'b0000);
    apb.read(REG_RETAIN, value);
    sam_report::check(value == 0, $sformatf("RETAIN write without PSTRB ignored, reads %08h", value));
    apb.write(REG_RETAIN, 32'hFFFF_FFFF);
    apb.read(REG_RETAIN, value);
    sam_report::check(value == 1, $sformatf("RETAIN write of FFFFFFFF reads %08h", value));
    apb.write(REG_CTRL, (32'(1) << CTRL_RETAIN_ARM_BIT) | (32'(1) << CTRL_RETAIN_RELEASE_BIT));
    apb.read(REG_CTRL, value);
    sam_report::check(value == 0, $sformatf("CTRL reads %08h after RETAIN_ARM and RETAIN_RELEASE", value));
    apb.read(REG_RETAIN_STATUS, value);
    sam_report::check(value == 0, $sformatf("RETAIN_STATUS %08h after arming with no block retained", value));
    apb.write(REG_RETAIN_STATUS, 32'hFFFF_FFFF);
    apb.read(REG_RETAIN_STATUS, value);
    sam_report::check(value == 0, $sformatf("RETAIN_STATUS ignores writes, reads %08h", value));
  endtask

  // FLAG_LIMIT stores bits [7:0] of a write, 31 for anything above, and reads bits [4:0]
  task check_flag_limit_writes();
    logic [31:0] value;
    int written[6] = '{32, 31, 32'h1FF, 32'h105, 0, 7};
    int stored[6] = '{31, 31, 31, 5, 0, 7};
    foreach (written[i]) begin
      apb.write(REG_FLAG_LIMIT, written[i]);
      apb.read(REG_FLAG_LIMIT, value);
      sam_report::check(value == stored[i], $sformatf(
                        "FLAG_LIMIT write of %0d stores %0d, reads %0d", written[i], stored[i], value));
    end
    apb.write(REG_FLAG_LIMIT, 32'h0000_001E, 4'b0000);
    apb.read(REG_FLAG_LIMIT, value);
    sam_report::check(value == 7, $sformatf("FLAG_LIMIT write without PSTRB ignored, reads %0d", value));
    apb.write(REG_FLAG_LIMIT, FLAG_LIMIT_DEFAULT);
  endtask

  // wait for every opened block to be accounted for
  task wait_drained();
    longint unsigned idle_since;
    int last_descriptors;
    idle_since = cycle_now;
    last_descriptors = board.descriptors;
    while (board.pending() > 0 || ingest.open_blocks.size() > 0 || host.descriptors.size() > 0) begin
      @(posedge vif.clk);
      if (board.descriptors != last_descriptors) begin
        last_descriptors = board.descriptors;
        idle_since = cycle_now;
      end
      if (cycle_now - idle_since > longint'(cfg.idle_limit)) begin
        sam_report::fail($sformatf(
                         "no descriptor for %0d cycles, %0d blocks still awaited (next block %0d)",
                         cfg.idle_limit,
                         board.pending(),
                         board.pending() > 0 ? int'(ingest.opened[board.next_open].number) : -1
                         ));
        return;
      end
    end
  endtask

  task score();
    forever begin
      @(posedge vif.clk);
      while (host.descriptors.size() > 0) begin
        t_desc_of[int'(host.descriptors[0][DB_BLOCK_LSB+:16])] = host.desc_times[0];
        accum_descriptors++;
        if (host.descriptors[0][DB_ACCUMULATED]) accumulated_seen++;
        board.take_descriptor(host.descriptors.pop_front(), host.desc_times.pop_front());
      end
    end
  endtask

  task watchdog();
    while (cycle_now < cfg.timeout_cycles) @(posedge vif.clk);
    sam_report::fail($sformatf("watchdog: test ran past %0d cycles", cfg.timeout_cycles));
    finish_test();
  endtask

  // registers and queues once the stream has drained
  task final_checks();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] irq_want;
    logic [31:0] words[4];
    logic [127:0] queued[$];
    int records;
    int level;

    // statistics counters
    check_counter(REG_CNT_BLOCKS, "CNT_BLOCKS", board.reg_blocks);
    check_counter(REG_CNT_CLEAN, "CNT_CLEAN", board.reg_clean);
    check_counter(REG_CNT_FAILED, "CNT_FAILED", board.reg_failed);
    check_counter(REG_CNT_EARLY, "CNT_EARLY", board.reg_early);
    check_counter(REG_CNT_DROPPED, "CNT_DROPPED", board.reg_dropped);
    check_counter(REG_CNT_LATE, "CNT_LATE", ingest.late_rows);
    check_counter(REG_CNT_DUP, "CNT_DUP", ingest.dup_rows);
    check_counter(REG_CNT_MALFORMED, "CNT_MALFORMED", ingest.malformed_rows);
    check_counter(REG_CNT_STAGED, "CNT_STAGED", board.reg_staged);
    check_counter(REG_CNT_REDECODED, "CNT_REDECODED", board.reg_redecoded);
    check_counter(REG_CNT_FLAGGED, "CNT_FLAGGED", int'(board.reg_flagged));
    check_counter(REG_CNT_FLAG_DROP, "CNT_FLAG_DROP", int'(board.reg_flag_drop));
    check_counter(REG_CNT_RETAINED, "CNT_RETAINED", hub.retain.cnt_retained);
    check_counter(REG_CNT_COMBINED, "CNT_COMBINED", hub.retain.cnt_combined);
    check_counter(REG_CNT_COMBINED_CLEAN, "CNT_COMBINED_CLEAN", hub.retain.cnt_combined_clean);
    check_counter(REG_CNT_RETAIN_FREED, "CNT_RETAIN_FREED", hub.retain.cnt_freed);
    apb.read(REG_CNT_OVERLAP, value);
    board.overlap_register = int'(value);
    sam_report::check(value == hub.overlap_since_clear, $sformatf(
                      "CNT_OVERLAP %0d, expected %0d takes beside a busy context", value, hub.overlap_since_clear));
    check_accum_counters();
    apb.read(REG_RETAIN_STATUS, value);
    sam_report::check(value == hub.retain.status_word(), $sformatf(
                      "RETAIN_STATUS %08h at the end, reference %08h", value, hub.retain.status_word()));
    sam_report::figure($sformatf("retention: %s", hub.retain.summary()));
    if (board.combined_blocks > 0) begin
      sam_report::figure($sformatf(
                         "combine pass less its yields: longest %0d and mean %0d cycles, plain re-pass longest %0d, window close or decode end to combine pass start longest %0d cycles",
                         board.combine_pass_max, board.combine_pass_sum / board.combined_blocks,
                         board.plain_repass_max, board.combine_start_max));
    end
    if (board.comparing()) begin
      sam_report::figure($sformatf(
                         "%0d descriptors, %0d drained blocks and %0d drop records equal to the first run, %0d combined blocks left out",
                         board.compared_blocks, board.compared_data, board.compared_drops, board.compare_skipped));
      sam_report::check(board.compared_blocks > 0, "descriptors compared with the first run");
      board.check_other_seen();
    end
    if (board.desc_file != 0) $fclose(board.desc_file);
    check_counter(REG_CNT_BUF_READS, "CNT_BUF_READS",
                  int'(hub.syn_read_total + hub.drain_read_total));
    sam_report::note($sformatf(
                     "buffer reads: %0d by the syndrome pass (last at %0d, %0d of a retained copy), %0d by the drain (last at %0d), %0d counted by the buffer (last at %0d)",
                     hub.syn_read_total,
                     hub.last_syn_read,
                     hub.handed_slot_reads,
                     hub.drain_read_total,
                     hub.last_drain_read,
                     hub.buf_rd_events,
                     hub.last_buf_rd
                     ));
    check_counter(REG_CNT_ROW_CORR, "CNT_ROW_CORR", int'(board.reg_row_corr));
    check_counter(REG_CNT_COL_CORR, "CNT_COL_CORR", int'(board.reg_col_corr));
    sam_report::check(
        board.reg_row_corr == longint'(hub.row_corr_total)
        && board.reg_col_corr == longint'(hub.col_corr_total),
        $sformatf(
        "corrections counted by the sequencer: %0d by rows, %0d by columns, model %0d and %0d",
        hub.row_corr_total,
        hub.col_corr_total,
        board.reg_row_corr,
        board.reg_col_corr
        ));
    records = board.records.size();
    check_counter(REG_CNT_QUEUE_OVF, "CNT_QUEUE_OVF", hub.queue_ovf_count);
    if (cfg.ctx_watch) check_counter(REG_CNT_OVERLAP, "CNT_OVERLAP", overlap_expected());
    accum_checks();
    if (!cfg.irq_storm) begin
      sam_report::check(
          hub.queue_ovf_count == (records > BSQ_DEPTH ? records - BSQ_DEPTH : 0), $sformatf(
          "%0d records lost to a full queue, %0d descriptors sent", hub.queue_ovf_count, records));
    end
    apb.read(REG_DEAD_TRACKS, value);
    sam_report::check(value == sm_dtd_mask(), $sformatf(
                      "DEAD_TRACKS %08h, model %08h", value, sm_dtd_mask()));

    // status
    level = hub.bsq.size();
    if (!cfg.irq_storm) begin
      sam_report::check(level == (records > BSQ_DEPTH ? BSQ_DEPTH : records), $sformatf(
                        "%0d records queued for %0d descriptors", level, records));
    end
    apb.read(REG_STATUS, status);
    sam_report::check(status == {19'h0, 5'(level), 3'b000, 1'b0, 1'b1, 3'(NUM_SLOTS)}, $sformatf(
                      "STATUS %08h when idle with %0d records queued", status, level));

    // interrupt status, from the outcomes unless register traffic cleared bits on the way
    irq_want = '0;
    irq_want[IRQ_RECORD] = records > 0;
    irq_want[IRQ_QUEUE_OVF] = records > BSQ_DEPTH;
    irq_want[IRQ_DROPPED] = board.reg_dropped > 0;
    irq_want[IRQ_PREEMPT] = board.reg_preempt > 0;
    irq_want[IRQ_DEADLINE] = board.reg_deadline > 0;
    irq_want[IRQ_ERASE_OFF] = board.reg_erase_off > 0 || board.erase_off_decodes > 0;
    irq_want[IRQ_FAILED] = board.reg_failed > 0;
    irq_want[IRQ_REDECODED] = board.reg_redecoded > 0;
    if (cfg.irq_storm) irq_want = 32'(hub.irq_status);
    apb.write(REG_IRQ_EN, (1 << IRQ_BITS) - 1);
    apb.read(REG_IRQ_STATUS, value);
    sam_report::check(value == irq_want, $sformatf("IRQ_STATUS %08h, expected %08h", value, irq_want
                      ));
    sam_report::check(vif.irq == (value[IRQ_BITS-1:0] != 0), $sformatf(
                      "irq %0d with IRQ_STATUS %08h enabled", vif.irq, value));
    apb.write(REG_IRQ_STATUS, value);
    apb.read(REG_IRQ_STATUS, value);
    @(posedge vif.clk);
    sam_report::check(value == 0 && vif.irq == 1'b0, $sformatf(
                      "IRQ_STATUS %08h and irq %0d after clearing", value, vif.irq));

    // block-status queue in block order, the oldest records when nothing popped them
    queued = hub.bsq;
    for (int i = 0; i < level; i++) begin
      logic [127:0] want;
      want = cfg.irq_storm ? queued[i] : board.records[i][127:0];
      for (int w = 0; w < 4; w++) apb.read(REG_BSQ_DATA0 + 12'(4 * w), words[w]);
      sam_report::check({words[3], words[2], words[1], words[0]} == want, $sformatf(
                        "status record %0d: %032h, expected %032h",
                        i,
                        {
                          words[3], words[2], words[1], words[0]
                        },
                        want
                        ));
      apb.write(REG_BSQ_POP, 0);
    end
    apb.read(REG_STATUS, status);
    sam_report::check(status[12:8] == 0, $sformatf(
                      "queue level %0d after popping every record", status[12:8]));

    sam_report::figure($sformatf(
                       "registers: %0d reads checked by the shadow, %0d clears met a set, %0d pops met a push (%0d when full), %0d records lost, irq masked %0d and high %0d cycles",
                       hub.shadow_reads,
                       hub.w1c_collision_total(),
                       hub.pop_push_same_cycle,
                       hub.pop_push_full,
                       hub.queue_overflows,
                       hub.irq_masked_cycles,
                       hub.irq_high_cycles
                       ));

    // counters clear together, command bits read as zero
    apb.write(REG_CTRL, 32'h0000_0200);
    apb.read(REG_CTRL, value);
    sam_report::check(value == 0, $sformatf("CTRL reads %08h after STATS_CLR", value));
    for (logic [11:0] addr = REG_CNT_BLOCKS; addr < REG_END; addr += 4) begin
      if ((addr >= REG_WR_BLOCK && addr < REG_CNT_WR_BLOCKS) || addr == REG_FLAG_LIMIT || addr == REG_RETAIN
          || addr == REG_RETAIN_STATUS || addr == REG_DECODE || addr == REG_ACCUM)
        continue;
      apb.read(addr, value);
      sam_report::check(value == 0, $sformatf("counter %03h reads %0d after STATS_CLR", addr, value
                        ));
    end
  endtask

  // Accumulation counters: the causes that follow from the stream equal the model's counts, and the
  // two timing causes add up to the blocks that fell back although the model lets them accumulate.
  task check_accum_counters();
    logic [31:0] none;
    logic [31:0] overflow;
    check_counter(REG_CNT_ACCUM, "CNT_ACCUM", board.reg_accum);
    check_counter(REG_CNT_ACC_FB_DISABLED, "CNT_ACC_FB_DISABLED", board.acc_model_disabled);
    check_counter(REG_CNT_ACC_FB_DUP, "CNT_ACC_FB_DUP", board.acc_model_dup);
    apb.read(REG_CNT_ACC_FB_NONE, none);
    apb.read(REG_CNT_ACC_FB_OVF, overflow);
    sam_report::check(int'(none + overflow) == board.acc_timing, $sformatf(
                      "CNT_ACC_FB_NONE %0d plus CNT_ACC_FB_OVF %0d, expected %0d blocks that fell back on timing",
                      none, overflow, board.acc_timing));
    if (cfg.acc_timing_fallbacks >= 0) begin
      sam_report::check(board.acc_timing == cfg.acc_timing_fallbacks, $sformatf(
                        "%0d blocks fell back on timing, the test allows %0d", board.acc_timing,
                        cfg.acc_timing_fallbacks));
    end
    sam_report::figure($sformatf("accumulation: %s (CNT_ACC_FB_NONE %0d, CNT_ACC_FB_OVF %0d)",
                                 board.accumulation_summary(), none, overflow));
  endtask

  task check_counter(logic [11:0] addr, string name, int want);
    logic [31:0] value;
    apb.read(addr, value);
    sam_report::check(value == want, $sformatf("%s %0d, expected %0d", name, value, want));
  endtask

  // target measurements
  task figures();
    logic [31:0] reads;
    logic [31:0] solver;
    logic [31:0] chien;
    logic [31:0] row_corr;
    logic [31:0] col_corr;
    real blocks;
    real activity;
    real period;
    if (corr_resets + corr_flushes > 0) begin
      sam_report::figure($sformatf(
                         "aims: %0d resets and %0d flushes, %0d on an offered row correction (%0d taken at that edge, %0d waiting), %0d missed, %0d offer cycles in all",
                         corr_resets, corr_flushes, corr_aim.hits, corr_aim.hits_taken, corr_aim.hits_stalled,
                         corr_aim.misses, corr_aim.offers));
    end
    apb.read(REG_CNT_BUF_READS, reads);
    apb.read(REG_CNT_SOLVER, solver);
    apb.read(REG_CNT_CHIEN, chien);
    apb.read(REG_CNT_ROW_CORR, row_corr);
    apb.read(REG_CNT_COL_CORR, col_corr);
    blocks = board.reg_blocks > 0 ? real'(board.reg_blocks) : 1.0;

    sam_report::figure($sformatf(
                       "blocks %0d decoded, %0d dropped in %0d records, %0d clean, %0d failed, %0d ended early, %0d at the cap, %0d post-processed, %0d clean with wrong bytes",
                       board.data_blocks,
                       board.dropped_blocks,
                       board.drop_records,
                       board.clean_blocks,
                       board.failed_blocks,
                       board.early_blocks,
                       board.cap_blocks,
                       board.pp_blocks,
                       board.wrong_clean_blocks
                       ));
    sam_report::figure($sformatf(
                       "rows: %0d late, %0d duplicate, %0d malformed, %0d missing at close",
                       ingest.late_rows,
                       ingest.dup_rows,
                       ingest.malformed_rows,
                       ingest.missing_rows
                       ));
    sam_report::figure($sformatf(
                       "half-iterations: highest %0d, mean %.2f",
                       board.max_h,
                       board.data_blocks > 0 ? real'(board.sum_h) / real'(board.data_blocks) : 0.0
                       ));
    sam_report::figure($sformatf(
                       "buffer word reads per block %.1f (two full-block reads are %0d, clean channel %0d)",
                       real'(reads) / blocks,
                       2 * BLOCK_WORDS,
                       CLEAN_BUF_READS
                       ));
    activity = 100.0 * (real'(solver) + real'(chien)) / (blocks * real'(BLOCK_PERIOD));
    sam_report::figure($sformatf(
                       "solver cycles per block %.1f, Chien cycles per block %.1f, activity %.2f%% of block time",
                       real'(solver) / blocks,
                       real'(chien) / blocks,
                       activity
                       ));
    sam_report::figure($sformatf(
                       "corrected bytes: %0d by rows, %0d by columns, checked per block in %0d blocks",
                       row_corr,
                       col_corr,
                       board.corr_blocks_checked
                       ));
    sam_report::figure($sformatf(
                       "stream: %0d flushes (%0d with two open blocks, %0d rows cut), %0d detector writes, %0d resets (%0d with open blocks, %0d in a syndrome pass, %0d in a decode, %0d in a drain)",
                       ingest.flushes,
                       ingest.flushes_two_open,
                       ingest.rows_cut_by_flush,
                       dtd_writes,
                       resets,
                       resets_in_ingest,
                       resets_in_syndromes,
                       resets_in_decode,
                       resets_in_drain
                       ));
    sam_report::figure($sformatf(
                       "syndrome invariant: %0d checks at column pass starts, %0d at row pass starts, %0d at decode ends, %0d failed, %0d corrections taken out, %0d checks spanning a later boundary",
                       hub.syn_checks[SYN_CHECK_COLUMN],
                       hub.syn_checks[SYN_CHECK_ROW],
                       hub.syn_checks[SYN_CHECK_END],
                       hub.syn_check_failures,
                       hub.syn_check_corrections,
                       hub.syn_checks_deferred
                       ));
    sam_report::figure($sformatf(
                       "trailing corrections: %0d blocks taken by the decoder with corrections of another block in the buffer, longest trail %0d cycles past the take, mean %0d",
                       hub.trail_starts, hub.trail_longest,
                       hub.trail_starts > 0 ? hub.trail_total / longint'(hub.trail_starts) : 0));
    sam_report::figure(board.first_job_summary(cfg.name));
    sam_report::figure($sformatf(
                       "buffer words per decoded block (make test-top-%s): %.1f read by syndrome passes, %.1f read by the drain, %.1f zero-fill and re-pass writes",
                       cfg.name, real'(hub.syn_read_total) / blocks, real'(hub.drain_read_total) / blocks,
                       real'(hub.syn_write_total) / blocks));
    sam_report::figure($sformatf(
                       "missing rows read back as zero at the first decode: %0d checks over %0d rows, %0d failed; %0d column flag maps of first-pass jobs checked",
                       hub.zero_checks, hub.zero_rows_checked, hub.zero_check_bad, board.flag_maps_checked));
    sam_report::figure(board.context_summary());
    sam_report::figure({"cover points: ", hub.cover_summary()});
    sam_report::figure($sformatf("solver erasure choices: %0d checked against the model, %0d differ",
                                 board.choices_checked, board.choices_bad));
    sam_report::figure($sformatf(
                       "solver cycles per column job %.1f over %0d jobs",
                       hub.col_jobs_total > 0 ? real'(solver) / real'(hub.col_jobs_total) : 0.0,
                       hub.col_jobs_total
                       ));
    if (cfg.flags_on) begin
      sam_report::figure($sformatf(
                         "byte flags (make test-top-%s): %0d flagged bytes, %0d dropped columns in %0d blocks, %0d blocks decoded with flags, %0d of %0d blocks clean with the data written, limit %0d at the end",
                         cfg.name,
                         board.flagged_total,
                         board.dropped_total,
                         board.drop_blocks,
                         board.flag_blocks,
                         board.exact_clean_blocks,
                         board.data_blocks,
                         board.limit_at(cycle_now)
                         ));
      sam_report::figure($sformatf(
                         "dead-track detector under flagged bursts: lowest exact count of a filled window of a live track %0d of %0d rows, tracks ever dead %08h",
                         ingest.lowest_window_exact,
                         ingest.dtd_window,
                         ingest.dead_ever
                         ));
    end
    if (ingest.late_rows > 0 || board.redecoded_blocks > 0 || board.held_blocks > 0) begin
      sam_report::figure($sformatf(
                         "rewritten rows: %0d late rows, %0d staged, %0d discarded, %0d found the store full, %0d blocks re-decoded (%0d clean), %0d failed blocks held without a re-decode",
                         ingest.late_rows,
                         board.staged_rows,
                         board.late_discarded,
                         board.store_full_rows,
                         board.redecoded_blocks,
                         board.redecoded_clean,
                         board.held_blocks
                         ));
    end
    foreach (driver.forms_sent[form]) begin
      if (form != FORM_WELL)
        sam_report::figure($sformatf("%0d rows sent as %s", driver.forms_sent[form], form.name()));
    end
    if (board.h2_count > 0) begin
      sam_report::figure($sformatf(
                         "block close to end of half-iteration 2: highest %0d, mean %.0f cycles (target 10000)",
                         board.h2_latency_max,
                         real'(board.h2_latency_sum) / real'(board.h2_count)
                         ));
      sam_report::figure($sformatf(
                         "decode cycles per block: highest %0d, mean %.0f",
                         board.decode_max,
                         real'(board.decode_sum) / real'(board.decode_count)
                         ));
    end
    if (board.data_blocks > 1) begin
      period = real'(board.last_desc_time - board.first_desc_time) / real'(board.data_blocks - 1);
      sam_report::figure($sformatf(
                         "block throughput: %.0f cycles per block (target %0d), %.0f MB/s of user data",
                         period,
                         BLOCK_PERIOD,
                         real'(USER_BYTES) * 450.0 / period
                         ));
      // The descriptor spacing carries the latency difference of the first and
      // last block, so the target is judged on the decoder, the slowest stage.
      if ($test$plusargs("target_throughput")) begin
        sam_report::check(
            board.decode_max <= BLOCK_PERIOD && board.early_blocks == 0 && board.dropped_blocks == 0,
            $sformatf(
            "throughput target: decode %0d cycles per block at most, %0d early ends, %0d drops",
            board.decode_max,
            board.early_blocks,
            board.dropped_blocks
            ));
      end
    end
    // A block of the sync-loss stream closes on the first row of the block two numbers later, about
    // a block period after its last row arrived. Its 10,000 cycles count from that last row.
    if ($test$plusargs("target_syncloss")) begin
      real mean;
      mean = board.h2_row_count > 0 ? real'(board.h2_row_sum) / real'(board.h2_row_count) : 0.0;
      sam_report::check(
          board.data_blocks > 0 && board.max_h == 2 && board.sum_h == 2 * longint'(board.data_blocks)
          && board.dropped_blocks == 0 && board.early_blocks == 0 && board.undecoded_blocks == 0, $sformatf(
          "sync-loss target: %0d blocks with h highest %0d and sum %0d, %0d dropped, %0d early, %0d undecoded",
          board.data_blocks, board.max_h, board.sum_h, board.dropped_blocks, board.early_blocks,
          board.undecoded_blocks));
      sam_report::figure($sformatf(
                         "sync-loss stream (make test-top-%s): last row to end of half-iteration 2 highest %0d, mean %.0f cycles (target 10000), %0d of %0d blocks past it",
                         cfg.name, board.h2_row_max, mean, board.h2_row_over, board.h2_row_count));
      sam_report::check(
          board.h2_row_count == board.data_blocks && board.h2_row_count > 0 && board.h2_row_over == 0, $sformatf(
          "sync-loss latency target: last row to h 2 highest %0d, mean %.0f cycles, %0d of %0d blocks past 10000, %0d measured",
          board.h2_row_max, mean, board.h2_row_over, board.data_blocks, board.h2_row_count));
    end
    if ($test$plusargs("target_h2")) begin
      sam_report::check(board.h2_count > 0 && board.h2_over == 0, $sformatf(
                        "half-iteration 2 target: %0d of %0d blocks past 10000 cycles",
                        board.h2_over,
                        board.h2_count
                        ));
    end
    if ($test$plusargs("target_reads")) begin
      sam_report::check(
          real'(reads) / blocks <= real'(2 * BLOCK_WORDS) && solver == 0 && chien == 0, $sformatf(
          "clean channel target: %.1f reads per block, %0d solver and %0d Chien cycles",
          real'(reads) / blocks,
          solver,
          chien
          ));
    end
    if ($test$plusargs("target_activity")) begin
      sam_report::check(activity <= 5.0, $sformatf(
                        "solver activity target: %.2f%% of block time", activity));
    end
    for (int t = 0; t < NUM_TRACKS; t++) begin
      int rows;
      if (!cfg.dead_tracks[t] || stimulus.dead_rows_before[t] < 0) continue;
      rows = ingest.track_dead_at[t] - stimulus.dead_rows_before[t];
      sam_report::figure($sformatf(
                         "track %0d declared dead %0d of its rows after it failed", t, rows));
      if ($test$plusargs("target_detect")) begin
        sam_report::check(ingest.track_dead_at[t] >= 0 && rows <= 64, $sformatf(
                          "detection target: track %0d dead after %0d rows", t, rows));
      end
    end
  endtask

  // Background register traffic. Until storm_pop descriptors have been sent it writes IRQ_STATUS,
  // BSQ_POP and IRQ_EN back to back, and aims a clear or a pop at the cycle of the next record push,
  // taken from the hub's prediction. Then it stops popping so that the queue overflows.
  task irq_storm();
    logic [31:0] rdata;
    logic [31:0] data;
    logic [11:0] addr;
    bit write;
    bit error;
    int choice;
    int aimed;
    int aimed_full;
    bit full;
    longint unsigned target;
    while (!stream_done) begin
      bit popping;
      logic [11:0] check_addr;
      popping = board.descriptors < cfg.storm_pop_descriptors;

      // The push time is known to a cycle or so, so the aim steps through three offsets. Once the
      // queue is full a few pops are aimed too.
      target = hub.next_push_time();
      full = hub.bsq.size() == BSQ_DEPTH && aimed_full < 6;
      if ((popping || full) && target > cycle_now + 4 && target < cycle_now + 40) begin
        target = target + longint'((full ? aimed_full : aimed) % 3) - 1;
        addr   = full || (aimed / 3) % 2 == 0 ? REG_BSQ_POP : REG_IRQ_STATUS;
        if (full) aimed_full++;
        else aimed++;
        while (cycle_now + 2 < target) @(posedge vif.clk);
        apb.access(1'b1, addr, 32'h7F, 4'hF, rdata, error, 1'b1);
        apb.access(1'b0, addr == REG_BSQ_POP ? REG_STATUS : REG_IRQ_STATUS, 32'h0, 4'h0, rdata,
                   error, 1'b1);
        continue;
      end
      if (!popping && !sam_rand::chance(5)) begin
        @(posedge vif.clk);
        continue;
      end

      // a clear or a pop is read back at once, so that the shadow sees its outcome
      choice = sam_rand::range(0, 99);
      write = 1'b1;
      data = 32'(sam_rand::next());
      check_addr = '1;
      if (choice < 40) begin
        addr = REG_IRQ_STATUS;
        if (sam_rand::chance(80)) data[IRQ_RECORD] = 1'b1;
        check_addr = REG_IRQ_STATUS;
      end else if (choice < 75) begin
        addr  = popping ? REG_BSQ_POP : REG_STATUS;
        write = popping;
        if (popping) check_addr = REG_STATUS;
      end else if (choice < 85) begin
        addr = REG_IRQ_EN;
      end else begin
        addr  = REG_BSQ_DATA0 + 12'(4 * sam_rand::range(0, 3));
        write = 1'b0;
      end
      apb.access(write, addr, data, 4'hF, rdata, error, sam_rand::chance(80));
      if (error) sam_report::fail($sformatf("apb: access to %03h answered PSLVERR", addr));
      if (check_addr != '1) apb.access(1'b0, check_addr, 32'h0, 4'h0, rdata, error, 1'b1);
    end
    sam_report::figure($sformatf("storm: %0d clears and pops aimed at predicted record pushes, %0d pops with the queue full",
                                 aimed, aimed_full));
  endtask

  // Every exact copy placed behind its block's close came at its gap, was staged, and its block was
  // decoded again clean with the data written.
  function void behind_outcome();
    int wanted;
    wanted = cfg.behind_at.size() / 3;
    for (int i = 0; i + 2 < cfg.behind_at.size(); i += 3) begin
      int unsigned number;
      bit found;
      number = stimulus.number_of(cfg.behind_at[i]);
      found = 1'b0;
      foreach (ingest.opened[k]) begin
        if (ingest.opened[k].number != number) continue;
        foreach (ingest.opened[k].late[m]) begin
          if (ingest.opened[k].late[m].row != cfg.behind_at[i+1]) continue;
          found = 1'b1;
          sam_report::check(ingest.opened[k].late[m].idle_before == cfg.behind_at[i+2], $sformatf(
                            "block %0d: copy of row %0d sent %0d idle cycles behind the previous row, aimed at %0d",
                            number, cfg.behind_at[i+1], ingest.opened[k].late[m].idle_before, cfg.behind_at[i+2]));
        end
      end
      sam_report::check(found, $sformatf("block %0d: copy of row %0d seen late", number, cfg.behind_at[i+1]));
    end
    sam_report::check(board.staged_rows == wanted && board.redecoded_clean == wanted && board.wrong_clean_blocks == 0,
                      $sformatf("%0d of %0d copies staged, %0d blocks re-decoded clean, %0d clean with wrong bytes",
                                board.staged_rows, wanted, board.redecoded_clean, board.wrong_clean_blocks));
  endfunction

  // named expectations at the end, separated by commas
  function void end_expectations();
    string names[$];
    int start;
    start = 0;
    for (int i = 0; i <= cfg.expect_kind.len(); i++) begin
      if (i == cfg.expect_kind.len() || cfg.expect_kind[i] == ",") begin
        if (i > start) names.push_back(cfg.expect_kind.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (names[n]) end_expectation(names[n]);

    // every choice of the solvers compared, save those of decodes a reset dropped
    sam_report::check(
        hub.choices_recorded == board.choices_checked + hub.choices_reset,
        $sformatf(
        "solver erasure choices: %0d recorded, %0d compared with the model, %0d dropped by resets",
        hub.choices_recorded,
        board.choices_checked,
        hub.choices_reset
        ));
    sam_report::check(
        board.data_blocks + board.dropped_blocks >= cfg.blocks - 2 * resets,
        $sformatf(
        "%0d blocks generated, %0d decoded and %0d dropped",
        cfg.blocks,
        board.data_blocks,
        board.dropped_blocks
        ));
  endfunction

  function void end_expectation(string name);
    case (name)
      "cap": sam_report::check(board.cap_blocks > 0, "at least one block ends at the cap");
      "twopass":
      sam_report::check(hub.most_dropped_passes() >= 2, $sformatf(
                        "a column dropped by the solvers in %0d passes of one decode at most",
                        hub.most_dropped_passes()));
      "flags_inside":
      sam_report::check(hub.choice_hits(FRONT_INSIDE) > 0, $sformatf(
                        "%0d column jobs with flags on rows of E in the solvers", hub.choice_hits(FRONT_INSIDE)));
      "ext_flagged":
      sam_report::check(hub.choice_hits(FRONT_EXTENSION) > 0, $sformatf(
                        "%0d column jobs with the extension row flagged in the solvers",
                        hub.choice_hits(FRONT_EXTENSION)));
      "drops": sam_report::check(board.drop_records > 0, "host stall leads to a drop record");
      "trail":
      sam_report::check(hub.trail_starts > 0 && hub.trail_longest > 0, $sformatf(
                        "%0d blocks taken by the decoder with corrections of the previous block still in the buffer",
                        hub.trail_starts));
      "early": sam_report::check(board.early_blocks > 0, "at least one block ends early");
      "preempt":
      sam_report::check(board.preempt_blocks > 0,
                        "taking the last slot preempts the decoding block");
      "live":
      sam_report::check(ingest.dead_ever == 0, $sformatf(
                        "no live track declared dead (ever %08h)", ingest.dead_ever));
      "deadline":
      sam_report::check(
          board.deadline_blocks > 0 && board.max_early_h >= 2 && board.preempt_blocks == 0,
          $sformatf(
          "%0d blocks end at the deadline, the latest after h %0d, %0d preempted",
          board.deadline_blocks,
          board.max_early_h,
          board.preempt_blocks
          ));
      "erase_off":
      sam_report::check(board.erase_off_blocks > 0, $sformatf(
                        "%0d blocks decoded with track erasures off", board.erase_off_blocks));
      "undecoded":
      sam_report::check(board.undecoded_blocks > 0, $sformatf(
                        "%0d blocks left undecoded", board.undecoded_blocks));
      "flush": begin
        for (int mid = 0; mid < 2; mid++) begin
          for (int open = 1; open <= 2; open++) begin
            sam_report::check(flush_kinds[mid][open] > 0, $sformatf(
                              "%0d flushes %s with %0d open blocks",
                              flush_kinds[mid][open],
                              mid != 0 ? "in mid-row" : "between rows",
                              open
                              ));
          end
        end
        sam_report::check(ingest.rows_cut_by_flush > 0, $sformatf(
                          "%0d rows cut by a flush", ingest.rows_cut_by_flush));
      end
      "forms": begin
        row_form_e forms[4] = '{FORM_BAD_KEEP, FORM_SHORT, FORM_LONG, FORM_BAD_TRACK};
        foreach (forms[f]) begin
          sam_report::check(driver.forms_sent.exists(forms[f]), $sformatf(
                            "a %s row was sent", forms[f].name()));
        end
      end
      "dtd":
      sam_report::check(
          dtd_writes > 0 && ingest.dead_ever != 0, $sformatf(
          "%0d detector settings writes, tracks ever dead %08h", dtd_writes, ingest.dead_ever));
      "corr_reset":
      sam_report::check(corr_resets > 0 && corr_aim.hits == corr_resets + corr_flushes && corr_aim.misses == 0,
                        $sformatf("%0d resets aimed at row corrections, %0d landed on one, %0d missed",
                                  corr_resets, corr_aim.hits, corr_aim.misses));
      "corr_flush":
      sam_report::check(corr_flushes > 0 && corr_aim.hits == corr_resets + corr_flushes && corr_aim.misses == 0,
                        $sformatf("%0d flushes aimed at row corrections, %0d landed on one, %0d missed",
                                  corr_flushes, corr_aim.hits, corr_aim.misses));
      "resets":
      sam_report::check(
          resets_in_ingest > 0 && resets_in_syndromes > 0 && resets_in_decode > 0 && resets_in_drain > 0,
          $sformatf(
          "resets: %0d with open blocks, %0d in a syndrome pass, %0d in a decode, %0d in a drain",
          resets_in_ingest,
          resets_in_syndromes,
          resets_in_decode,
          resets_in_drain
          ));
      "storm": begin
        sam_report::check(hub.w1c_verified > 0, $sformatf(
                          "%0d IRQ_STATUS clears met a set of the same bit (RECORD %0d), %0d read back set",
                          hub.w1c_collision_total(),
                          hub.w1c_collisions[IRQ_RECORD],
                          hub.w1c_verified
                          ));
        sam_report::check(hub.pop_push_verified > 0, $sformatf(
                          "%0d pops in the cycle of a push, %0d read back with the level of both",
                          hub.pop_push_same_cycle,
                          hub.pop_push_verified
                          ));
        sam_report::check(hub.queue_overflows > 0 && hub.irq_masked_cycles > 0, $sformatf(
                          "%0d records lost to a full queue, %0d cycles with a masked status bit",
                          hub.queue_overflows,
                          hub.irq_masked_cycles
                          ));
      end
      "rewrite": begin
        int count;
        int wanted;
        wanted = 0;
        for (int i = 0; i < cfg.blocks; i++) if (cfg.rewrite_moment(i, count) >= 0) wanted++;
        sam_report::check(board.redecoded_clean == wanted && rewrites_inside == wanted, $sformatf(
                          "%0d of %0d blocks with rewritten rows re-decoded clean, %0d sent inside their moment",
                          board.redecoded_clean,
                          wanted,
                          rewrites_inside
                          ));
      end
      "no_redecode":
      sam_report::check(
          board.redecoded_blocks == 0 && ingest.late_rows > 0
          && (board.hold == 0 ? board.staged_rows == 0 : board.staged_rows > 0),
          $sformatf(
          "%0d late rows, %0d staged with HOLD %0d, %0d blocks re-decoded",
          ingest.late_rows,
          board.staged_rows,
          board.hold,
          board.redecoded_blocks
          ));
      "staged":
      sam_report::check(board.staged_rows > 0, $sformatf("%0d late rows staged", board.staged_rows));
      "mode":
      sam_report::check(mode_changes > 0, $sformatf("%0d mode round trips", mode_changes));
      "cut": begin
        int wanted;
        wanted = cfg.cut_at.size() / 4;
        sam_report::check(ingest.cut_copies == wanted && ingest.rows_cut_by_flush >= wanted, $sformatf(
                          "%0d of %0d second copies cut by a flush, %0d rows cut in all",
                          ingest.cut_copies, wanted, ingest.rows_cut_by_flush));
      end
      "behind": behind_outcome();
      "close_malformed": begin
        int wanted;
        wanted = cfg.close_malformed_at.size() / 3;
        sam_report::check(ingest.malformed_rows >= wanted && ingest.late_rows == wanted, $sformatf(
                          "%0d blocks closed by a malformed row: %0d malformed rows, %0d late copies",
                          wanted, ingest.malformed_rows, ingest.late_rows));
      end
      "exact_clean": begin
        sam_report::figure($sformatf(
                           "line-rate correction run (make test-top-%s): %0d of %0d blocks clean with the data written, close to end of h 2 highest %0d and mean %.0f cycles, decoder cycles per block highest %0d and mean %.0f",
                           cfg.name,
                           board.exact_clean_blocks,
                           board.data_blocks,
                           board.h2_latency_max,
                           board.h2_count > 0 ? real'(board.h2_latency_sum) / real'(board.h2_count) : 0.0,
                           board.decode_max,
                           board.decode_count > 0 ? real'(board.decode_sum) / real'(board.decode_count) : 0.0
                           ));
        sam_report::check(board.exact_clean_blocks == board.data_blocks && board.data_blocks == cfg.blocks,
                          $sformatf("%0d of %0d blocks clean with the data written", board.exact_clean_blocks,
                                    cfg.blocks));
      end
      "combine_benefit": begin
        int rereads;
        rereads = cfg.reread_src.size();
        sam_report::figure($sformatf(
                           "combine run (make test-top-%s, RETAIN.ENABLE %0d): %0d of %0d re-reads combined, %0d of them clean with the data written, %0d failed alone, %0d blocks retained",
                           cfg.name, cfg.retain_enable != 0, board.combined_blocks, rereads,
                           board.combined_exact_clean, board.reread_failed_alone, board.retained_blocks));
        if (cfg.retain_enable == 0) begin
          sam_report::check(board.combined_blocks == 0 && board.clean_blocks == 0, $sformatf(
                            "retention off: no block combined, %0d of %0d reads end clean", board.clean_blocks,
                            board.data_blocks));
        end else begin
          sam_report::check(board.combined_blocks == rereads && board.combined_exact_clean == rereads, $sformatf(
                            "%0d of %0d re-reads combined and clean with the data written",
                            board.combined_exact_clean, rereads));
          sam_report::check(board.clean_blocks == board.combined_clean, $sformatf(
                            "every read alone fails: %0d clean blocks, %0d of them combined", board.clean_blocks,
                            board.combined_clean));
        end
      end
      "combined":
      sam_report::check(board.combined_blocks > 0, $sformatf("%0d blocks combined", board.combined_blocks));
      "retained_taken":
      sam_report::check(hub.retain.releases.exists("a block took the retained slot"), "a block took the retained slot");
      "preempt_retained":
      sam_report::check(hub.retain.preempts_by_take > 0 && board.preempt_blocks > 0, $sformatf(
                        "%0d preemptions predicted where a block took the retained slot, %0d blocks preempted",
                        hub.retain.preempts_by_take, board.preempt_blocks));
      "no_preempt":
      sam_report::check(hub.retain.preempts_predicted == 0 && board.preempt_blocks == 0, $sformatf(
                        "%0d preemptions predicted, %0d blocks preempted", hub.retain.preempts_predicted,
                        board.preempt_blocks));
      "hold_slots":
      sam_report::check(board.hold_ends_by_slots > 0, $sformatf(
                        "%0d holds ended by the two-free-slot rule", board.hold_ends_by_slots));
      "not_staged":
      sam_report::check(board.staged_rows == 0 && board.redecoded_blocks == 0 && ingest.late_rows > 0, $sformatf(
                        "%0d late rows, %0d staged, %0d blocks re-decoded", ingest.late_rows, board.staged_rows,
                        board.redecoded_blocks));
      "yield":
      sam_report::check(hub.pass_yields > 0, $sformatf("%0d first passes begun in a yield of a re-pass",
                                                       hub.pass_yields));
      "not_combined":
      sam_report::check(board.combined_blocks == 0 && board.retained_blocks > 0, $sformatf(
                        "%0d blocks retained, none combined", board.retained_blocks));
      "combining":
      sam_report::check(combining_hits > 0, $sformatf("%0d firmware steps taken inside the combine pass",
                                                      combining_hits));
      "dropped":
      sam_report::check(board.dropped_total > 0, $sformatf(
                        "%0d dropped columns in %0d blocks", board.dropped_total, board.drop_blocks));
      "flagged":
      sam_report::check(board.flagged_total > 0 && board.flag_blocks > 0, $sformatf(
                        "%0d flagged bytes, %0d blocks decoded with flags", board.flagged_total, board.flag_blocks));
      "longdec": begin
        long_block_figures(1'b1);
        sam_report::check(board.exact_clean_blocks == board.data_blocks && board.data_blocks == cfg.blocks,
                          $sformatf("%0d of %0d blocks clean with the data written", board.exact_clean_blocks,
                                    cfg.blocks));
      end
      "concurrent": begin
        long_block_figures(1'b0);
        stream_figure();
        board.context_figure(cfg.name);
        sam_report::check(board.dropped_blocks == 0 && board.drop_records == 0, $sformatf(
                          "no drop: %0d blocks dropped in %0d records", board.dropped_blocks, board.drop_records));
        sam_report::check(board.early_blocks == 0, $sformatf(
                          "no early end: %0d preempted, %0d at the deadline", board.preempt_blocks,
                          board.deadline_blocks));
        sam_report::check(board.h2_row_count == cfg.blocks && board.h2_row_over == 0, $sformatf(
                          "h 2 within 10000 cycles of the last row: %0d of %0d blocks past it, %0d measured",
                          board.h2_row_over, cfg.blocks, board.h2_row_count));
        sam_report::check(board.data_blocks == cfg.blocks, $sformatf(
                          "%0d of %0d blocks decoded and matched to the model", board.data_blocks, cfg.blocks));
      end
      "concurrent1": begin
        long_block_figures(1'b0);
        stream_figure();
        board.context_figure(cfg.name);
      end
      "deadchain": begin
        long_block_figures(1'b0);
        deadline_chain();
      end
      "deadwait": begin
        long_block_figures(1'b0);
        deadline_wait();
      end
      "preempt_two": begin
        decode_lines();
        preempt_two();
      end
      "deadline_two": begin
        decode_lines();
        deadline_two();
      end
      "contexts": begin
        decode_lines();
        sam_report::check(contexts_writes >= 2 && watch_during_single > 0 && enter_delays.size() > 0, $sformatf(
                          "%0d DECODE writes, %0d reads with one context, %0d blocks entered context 1 on a write of 2",
                          contexts_writes, watch_during_single, enter_delays.size()));
        all_matched();
      end
      "ctx_both": sam_report::check(watch_both > 0, $sformatf("%0d STATUS reads with both contexts busy", watch_both));
      "redecode_busy": begin
        decode_lines();
        redecode_busy();
      end
      "entry_order": begin
        decode_lines();
        entry_order();
      end
      "flags_two": begin
        decode_lines();
        flags_two();
      end
      "dead4_eps0": begin
        decode_lines();
        dead4_eps0();
      end
      "stall_two":
      sam_report::check(watch_full_both > 0 && board.preempt_blocks == 0, $sformatf(
                        "%0d STATUS reads with every slot held and both contexts busy, %0d blocks preempted",
                        watch_full_both, board.preempt_blocks));
      "long_beside": begin
        decode_lines();
        long_beside();
      end
      "matched": all_matched();
      "no_early":
      sam_report::check(board.early_blocks == 0, $sformatf("no early end: %0d preempted, %0d at the deadline",
                                                           board.preempt_blocks, board.deadline_blocks));
      "clean", "combined_safe", "stall_clears", "stall_fails", "vote", "eps32", "no_drop", "limit0",
          "not_wrong_clean":
      ;
      default: if (!board.context_expectation(name)) $fatal(1, "unknown expectation '%s'", name);
    endcase
  endfunction

  // Lower DEADLINE below the count of a block that waits for the decoder, and put it back once that
  // block's decode has ended. The block in the decoder has the larger count, so it ends by DEADLINE
  // too unless it ends by itself first.
  task deadline_while_waiting();
    int unsigned number;
    sam_block_events item;
    int restored;

    // wait for the end of its syndrome pass
    wait (vif.rst_n === 1'b1);
    number = stimulus.number_of(cfg.deadwait_entry);
    while (!(hub.events.exists(number) && hub.events[number].t_pass_done != 0)) @(posedge vif.clk);
    item = hub.events[number];
    sam_report::note($sformatf("block %0d: syndrome pass ended, DEADLINE %0d is written %0d cycles later",
                               number, cfg.deadwait_value, cfg.deadwait_delay));

    // lower DEADLINE while the block still waits
    while (cycle_now < item.t_pass_done + longint'(cfg.deadwait_delay) && !item.decode_started)
      @(posedge vif.clk);
    sam_report::check(!item.decode_started, $sformatf(
                      "block %0d: still waits for the decoder %0d cycles after its syndrome pass", number,
                      cycle_now - item.t_pass_done));
    apb.write(REG_DEADLINE, cfg.deadwait_value);
    deadwait_written = 1'b1;
    deadwait_count = cycle_now - item.t_pass_done;
    sam_report::note($sformatf("DEADLINE written with %0d, block %0d has waited %0d cycles", cfg.deadwait_value,
                               number, deadwait_count));

    // put the value back after its decode
    while (!item.decode_ended) @(posedge vif.clk);
    restored = cfg.deadline >= 0 ? cfg.deadline : DEADLINE_DEFAULT;
    apb.write(REG_DEADLINE, restored);
    sam_report::note($sformatf("block %0d: decode ended, DEADLINE written back with %0d", number, restored));
  endtask

  // Cycles from the end of a block's syndrome pass to its decode start, -1 when not seen. The
  // decoder takes an idle block at the start of its syndrome pass, which counts as no wait.
  function longint wait_of(int unsigned number);
    if (!hub.events.exists(number) || !hub.events[number].decode_started || hub.events[number].t_pass_done == 0)
      return -1;
    if (hub.events[number].t_decode_start <= hub.events[number].t_pass_done) return 0;
    return longint'(hub.events[number].t_decode_start - hub.events[number].t_pass_done);
  endfunction

  // cycles from the end of a block's syndrome pass to its decode end, -1 when not seen
  function longint count_at_end(int unsigned number);
    if (!hub.events.exists(number) || !hub.events[number].decode_ended || hub.events[number].t_pass_done == 0)
      return -1;
    return longint'(hub.events[number].t_decode_end) - longint'(hub.events[number].t_pass_done);
  endfunction

  // cycles from a block's last row to the end of its half-iteration 2, -1 when it ended below h 2
  function longint h2_after_last_row(int unsigned number);
    if (!board.end_desc.exists(number) || !board.h2_from_last_row.exists(number)) return -1;
    if (board.end_desc[number][DB_H_LSB+:HW] < 2) return -1;
    return board.h2_from_last_row[number];
  endfunction

  function string end_name(int unsigned number);
    desc_t got;
    if (!board.end_desc.exists(number)) return "no descriptor";
    got = board.end_desc[number];
    if (got[DB_PREEMPT]) return "PREEMPT";
    if (got[DB_DEADLINE]) return "DEADLINE";
    if (got[DB_CLEAN]) return "clean";
    if (got[DB_FAILED]) return "failed";
    return "undecoded";
  endfunction

  // One line per block: its wait, its time to h 2, its end and h. Check the early-end rules of the
  // specification, which hold with one decode context. A block may end one column pass after its
  // deadline, and 6,000 cycles cover a column pass with four dead tracks.
  function void deadline_block_lines(output int over_h2, output int deadline_ends);
    int deadline;
    int lowest;
    deadline = cfg.deadline >= 0 ? cfg.deadline : DEADLINE_DEFAULT;
    lowest = deadwait_written && cfg.deadwait_value < deadline ? cfg.deadwait_value : deadline;
    over_h2 = 0;
    deadline_ends = 0;
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned number;
      longint waited;
      longint to_h2;
      longint count;
      int h;
      bit flagged;

      number = stimulus.number_of(index);
      waited = wait_of(number);
      to_h2 = h2_after_last_row(number);
      count = count_at_end(number);
      h = board.end_desc.exists(number) ? int'(board.end_desc[number][DB_H_LSB+:HW]) : -1;
      flagged = board.end_desc.exists(number) && board.end_desc[number][DB_DEADLINE];
      sam_report::figure($sformatf(
                         "block %0d (%s): wait %0d cycles, last row to h 2 %s, decode end %0d cycles after its syndrome pass, ends %s at h %0d",
                         number, cfg.long_block(index) ? string'("long") : string'("four dead tracks"), waited,
                         to_h2 >= 0 ? $sformatf("%0d cycles", to_h2) : string'("not reached"), count,
                         end_name(number), h));
      sam_report::check(board.end_desc.exists(number) && waited >= 0 && count >= 0, $sformatf(
                        "block %0d: descriptor, decode start and decode end seen", number));
      if (flagged) deadline_ends++;
      if (!cfg.long_block(index) && (to_h2 < 0 || to_h2 > 10000)) over_h2++;

      // DEADLINE only past the count, and never later than one column pass after it
      if (board.end_desc.exists(number) && count >= 0) begin
        sam_report::check(!flagged || count >= longint'(lowest), $sformatf(
                          "block %0d: DEADLINE only once its count has reached %0d (%0d cycles at its end)",
                          number, lowest, count));
        sam_report::check(flagged || count < longint'(deadline) + 6000, $sformatf(
                          "block %0d: no decode runs more than one column pass past its deadline (%0d cycles at its end)",
                          number, count));
        sam_report::check(!board.end_desc[number][DB_PREEMPT], $sformatf("block %0d: not preempted", number));
      end
    end
  endfunction

  // A run of deadline-bound long-decode blocks ahead of four-dead-track blocks
  function void deadline_chain();
    int over_h2;
    int deadline_ends;
    int long_count;
    int dead4_count;
    deadline_block_lines(over_h2, deadline_ends);
    long_count = 0;
    for (int index = 0; index < cfg.blocks; index++) long_count += cfg.long_block(index);
    dead4_count = cfg.blocks - long_count;
    sam_report::figure($sformatf(
                       "deadline chain (make test-top-%s): %0d long-decode blocks of %0d links, %0d four-dead-track blocks, %0d ended by DEADLINE, %0d four-dead-track blocks past 10000 cycles to h 2",
                       cfg.name, long_count, cfg.long_links, dead4_count, deadline_ends, over_h2));
    sam_report::check(board.data_blocks == cfg.blocks && board.dropped_blocks == 0, $sformatf(
                      "%0d of %0d blocks decoded and matched to the model, %0d dropped", board.data_blocks,
                      cfg.blocks, board.dropped_blocks));

    // the two-context target, failing with one decode context
    sam_report::check(over_h2 == 0, $sformatf(
                      "h 2 within 10000 cycles of the last row: %0d of %0d four-dead-track blocks past it",
                      over_h2, dead4_count));
  endfunction

  // A block whose deadline passed while it waited ends after its first column pass
  function void deadline_wait();
    int over_h2;
    int deadline_ends;
    int unsigned number;
    desc_t got;
    deadline_block_lines(over_h2, deadline_ends);
    number = stimulus.number_of(cfg.deadwait_entry);
    sam_report::check(deadwait_written && deadwait_count > longint'(cfg.deadwait_value), $sformatf(
                      "block %0d: DEADLINE %0d written after %0d cycles of wait", number, cfg.deadwait_value,
                      deadwait_count));
    sam_report::check(board.end_desc.exists(number), $sformatf("block %0d: descriptor scored", number));
    if (board.end_desc.exists(number)) begin
      got = board.end_desc[number];
      sam_report::check(got[DB_DEADLINE] && got[DB_REREAD] && !got[DB_PREEMPT] && got[DB_H_LSB+:HW] == 1,
                        $sformatf("block %0d: ends at h 1 flagged DEADLINE and REREAD (h %0d, DEADLINE %0d, REREAD %0d)",
                                  number, got[DB_H_LSB+:HW], got[DB_DEADLINE], got[DB_REREAD]));
    end

    // every block before it ends clean or by DEADLINE, every block after it decodes normally
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned other;
      if (index == cfg.deadwait_entry) continue;
      other = stimulus.number_of(index);
      if (!board.end_desc.exists(other)) continue;
      got = board.end_desc[other];
      if (index < cfg.deadwait_entry) begin
        sam_report::check(got[DB_CLEAN] || got[DB_DEADLINE], $sformatf(
                          "block %0d ahead of the waiting block: ends %s", other, end_name(other)));
      end else begin
        sam_report::check(!got[DB_DEADLINE] && !got[DB_PREEMPT] && got[DB_H_LSB+:HW] >= 2, $sformatf(
                          "block %0d after the waiting block: ends %s at h %0d", other, end_name(other),
                          got[DB_H_LSB+:HW]));
      end
    end
    sam_report::check(board.data_blocks == cfg.blocks && board.dropped_blocks == 0, $sformatf(
                      "%0d of %0d blocks decoded and matched to the model, %0d dropped", board.data_blocks,
                      cfg.blocks, board.dropped_blocks));
  endfunction

  // Decode length and h of each long-decode block. The length runs from the start of the first pass
  // to the end, and the construction is tuned to 1.2 to 1.5 block periods of it.
  function void long_block_figures(bit check_length);
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned number;
      int h;
      bit early;
      longint unsigned length;
      if (!cfg.long_block(index)) continue;
      number = stimulus.number_of(index);
      if (!hub.events.exists(number) || !hub.events[number].decode_ended) begin
        sam_report::fail($sformatf("long block %0d: no decode end seen", number));
        continue;
      end
      if (!board.long_end_h.exists(number)) begin
        sam_report::fail($sformatf("long block %0d: no descriptor scored", number));
        continue;
      end
      h = board.long_end_h[number];
      early = board.long_end_early[number];
      length = hub.events[number].t_decode_end - hub.events[number].t_decode_start;
      sam_report::figure($sformatf(
                         "long block %0d (make test-top-%s): decode %0d cycles (%.2f block periods), h %0d, %0d links built for h %0d%s",
                         number, cfg.name, length, real'(length) / real'(BLOCK_PERIOD),
                         h, cfg.long_links, stimulus.long_h[index],
                         early ? string'(", ended early") : string'("")));
      if (check_length) begin
        sam_report::check(!early && h == stimulus.long_h[index], $sformatf(
                          "long block %0d: ends at h %0d, built for h %0d", number, h, stimulus.long_h[index]));
        sam_report::check(length * 5 >= 6 * BLOCK_PERIOD && length * 2 <= 3 * BLOCK_PERIOD, $sformatf(
                          "long block %0d: decode %0d cycles, %0d to %0d wanted", number, length,
                          6 * BLOCK_PERIOD / 5, 3 * BLOCK_PERIOD / 2));
      end
    end
  endfunction

  // the figures that the second decode context is meant to improve
  function void stream_figure();
    int long_count;
    int behind_long;
    string late;
    long_count = 0;
    behind_long = 0;
    late = "";
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned number;
      long_count += cfg.long_block(index);
      number = stimulus.number_of(index);
      if (!board.h2_latency_of.exists(number) || board.h2_latency_of[number] <= 10000) continue;
      late = {late, $sformatf(" %0d (%0d)", number, board.h2_latency_of[number])};
      if (index > 0 && cfg.long_block(index - 1)) behind_long++;
    end
    if (late != "") begin
      sam_report::figure($sformatf("blocks past 10000 cycles to h 2 (cycles):%s, %0d of them right behind a long block",
                                   late, behind_long));
    end
    sam_report::figure($sformatf(
                       "long-decode stream (make test-top-%s): %0d blocks, %0d long, %0d past 10000 cycles to h 2 (highest %0d, mean %.0f), %0d preempted, %0d at the deadline, %0d dropped in %0d records",
                       cfg.name, cfg.blocks, long_count, board.h2_over, board.h2_latency_max,
                       board.h2_count > 0 ? real'(board.h2_latency_sum) / real'(board.h2_count) : 0.0,
                       board.preempt_blocks, board.deadline_blocks, board.dropped_blocks, board.drop_records));
  endfunction

  // Write DECODE.CONTEXTS and read it back. A write from 1 to 2 lets a block that waits for a
  // context enter at once, so its binding is timed from the end of the access phase.
  task write_contexts(int value);
    logic [31:0] word;
    int stored;
    int unsigned waiting;
    bit has_waiting;
    longint unsigned written;
    stored = value[1:0] == 2'd0 ? 1 : (value[1:0] == 2'd3 ? 2 : int'(value[1:0]));
    has_waiting = 1'b0;
    if (stored == 2 && contexts_now == 1) has_waiting = waiting_block(waiting);
    apb.write(REG_DECODE, value);
    written = cycle_now;
    contexts_now = stored;
    contexts_written = written;
    contexts_writes++;
    single_drained = 1'b0;
    single_empty = 1'b0;
    apb.read(REG_DECODE, word);
    sam_report::check(word == 32'(stored), $sformatf("DECODE write of %0d stores %0d, reads %0d", value, stored,
                                                     word));
    sam_report::note($sformatf("DECODE.CONTEXTS written with %0d", value));
    if (!has_waiting) return;

    // the block waiting with context 0 busy enters context 1
    while (!hub.events[waiting].decode_started && cycle_now - written < 200) @(posedge vif.clk);
    if (hub.events[waiting].decode_started) begin
      enter_delays.push_back(longint'(hub.events[waiting].t_decode_start) - longint'(written));
      sam_report::check(hub.events[waiting].t_decode_start <= written + longint'(cfg.ctx_enter_max), $sformatf(
                        "block %0d: enters decode %0d cycles after DECODE.CONTEXTS became 2 (at most %0d)",
                        waiting, longint'(hub.events[waiting].t_decode_start) - longint'(written),
                        cfg.ctx_enter_max));
    end else begin
      sam_report::fail($sformatf("block %0d: no decode start within 200 cycles of DECODE.CONTEXTS becoming 2",
                                 waiting));
    end
  endtask

  // oldest block whose syndrome pass has started and that no context has taken
  function bit waiting_block(output int unsigned number);
    bit found;
    found = 1'b0;
    foreach (hub.events[n]) begin
      if (!hub.events[n].pass_started || hub.events[n].decode_started) continue;
      if (!found || older(n, number)) number = n;
      found = 1'b1;
    end
    return found;
  endfunction

  static function bit older(int unsigned a, int unsigned b);
    return a != b && 16'(b - a) < 16'h8000;
  endfunction

  // DECODE stores 1 for a write of 0 and 2 for a write of 3, PSTRB selects byte 0
  task check_decode_writes();
    logic [31:0] value;
    int written[6] = '{0, 3, 1, 2, 32'hFFFF_FFFD, 32'h0000_0107};
    int stored[6] = '{1, 2, 1, 2, 1, 2};
    foreach (written[i]) begin
      apb.write(REG_DECODE, written[i]);
      apb.read(REG_DECODE, value);
      sam_report::check(value == stored[i], $sformatf(
                        "DECODE write of %08h stores %0d, reads %08h", written[i], stored[i], value));
    end
    apb.write(REG_DECODE, 1, 4'b0000);
    apb.read(REG_DECODE, value);
    sam_report::check(value == 2, $sformatf("DECODE write without PSTRB ignored, reads %08h", value));
    apb.write(REG_DECODE, DECODE_CONTEXTS_DEFAULT);
  endtask

  // ACCUM keeps bit 0 and PSTRB selects it, the accumulation counters ignore writes
  task check_accum_writes();
    logic [31:0] value;
    apb.write(REG_ACCUM, 32'hFFFF_FFFE);
    apb.read(REG_ACCUM, value);
    sam_report::check(value == 0, $sformatf("ACCUM write of FFFFFFFE reads %08h", value));
    apb.write(REG_ACCUM, 32'h0000_0001, 4'b0000);
    apb.read(REG_ACCUM, value);
    sam_report::check(value == 0, $sformatf("ACCUM write without PSTRB ignored, reads %08h", value));
    apb.write(REG_ACCUM, 32'hFFFF_FFFF);
    apb.read(REG_ACCUM, value);
    sam_report::check(value == 1, $sformatf("ACCUM write of FFFFFFFF reads %08h", value));
    for (logic [11:0] addr = REG_CNT_ACCUM; addr < REG_END; addr += 4) begin
      apb.write(addr, 32'hFFFF_FFFF);
      apb.read(addr, value);
      sam_report::check(value == 0, $sformatf("counter %03h ignores writes, reads %0d", addr, value));
    end
    apb.write(REG_ACCUM, accum_now);
  endtask

  // ACCUM.ENABLE for blocks that open from now on
  task write_accum(int value);
    apb.write(REG_ACCUM, value);
    accum_now = value & 1;
    accum_writes++;
    sam_report::note($sformatf("ACCUM.ENABLE written with %0d", value & 1));
  endtask

  // CNT_ACCUM against the descriptors seen, and the counters against the ranges of the test
  task accum_checks();
    logic [31:0] counts[5];
    string names[5] = '{"CNT_ACCUM", "CNT_ACC_FB_DISABLED", "CNT_ACC_FB_NONE", "CNT_ACC_FB_DUP", "CNT_ACC_FB_OVF"};
    for (int k = 0; k < 5; k++) apb.read(REG_CNT_ACCUM + 12'(4 * k), counts[k]);
    sam_report::figure($sformatf(
                       "accumulation: %0d of %0d read descriptors ACCUMULATED, CNT_ACCUM %0d, fallbacks disabled %0d, none %0d, duplicate %0d, overflow %0d, %0d ACCUM writes",
                       accumulated_seen, accum_descriptors, counts[0], counts[1], counts[2], counts[3], counts[4],
                       accum_writes));
    sam_report::check(counts[0] == accumulated_seen, $sformatf(
                      "CNT_ACCUM %0d, %0d read descriptors with ACCUMULATED", counts[0], accumulated_seen));
    for (int k = 0; k < 5; k++) begin
      if (cfg.acc_lo[k] < 0) continue;
      sam_report::check(int'(counts[k]) >= cfg.acc_lo[k] && int'(counts[k]) <= cfg.acc_hi[k], $sformatf(
                        "%s reads %0d, test expects %0d to %0d", names[k], counts[k], cfg.acc_lo[k], cfg.acc_hi[k]));
    end
  endtask

  // ACCUM and its counters back at their reset values
  task check_accum_after_reset();
    logic [31:0] value;
    apb.read(REG_ACCUM, value);
    sam_report::check(value == ACCUM_ENABLE_DEFAULT, $sformatf("ACCUM %08h after reset", value));
    for (logic [11:0] addr = REG_CNT_ACCUM; addr < REG_END; addr += 4) begin
      apb.read(addr, value);
      sam_report::check(value == 0, $sformatf("counter %03h reads %0d after reset", addr, value));
    end
  endtask

  // both contexts free and the reset values back
  task check_contexts_after_reset();
    logic [31:0] value;
    if (!cfg.ctx_watch) return;
    apb.read(REG_STATUS, value);
    sam_report::check(value[STATUS_CTX_BUSY_LSB+:2] == 2'b00, $sformatf(
                      "STATUS %08h after reset: no context busy", value));
    apb.read(REG_DECODE, value);
    sam_report::check(value == DECODE_CONTEXTS_DEFAULT, $sformatf("DECODE %08h after reset", value));
    apb.read(REG_CNT_OVERLAP, value);
    sam_report::check(value == 0, $sformatf("CNT_OVERLAP %0d after reset", value));
  endtask

  // poll STATUS until CTX_BUSY equals the mask
  task wait_ctx_busy(int mask);
    logic [31:0] value;
    longint unsigned since;
    since = cycle_now;
    do begin
      repeat (8) @(posedge vif.clk);
      apb.read(REG_STATUS, value);
    end while (value[STATUS_CTX_BUSY_LSB+:2] != 2'(mask) && cycle_now - since < longint'(cfg.idle_limit));
    sam_report::check(value[STATUS_CTX_BUSY_LSB+:2] == 2'(mask), $sformatf(
                      "STATUS.CTX_BUSY %0b after %0d cycles, waiting for %0b", value[STATUS_CTX_BUSY_LSB+:2],
                      cycle_now - since, 2'(mask)));
  endtask

  // wait for a stream entry's block: 1 pass started, 2 decode started, 3 decode ended
  task wait_event_of(int index, int moment);
    int unsigned number;
    longint unsigned since;
    bit seen;
    number = stimulus.number_of(index);
    since = cycle_now;
    do begin
      @(posedge vif.clk);
      seen = hub.events.exists(number) && (moment == 1 ? hub.events[number].pass_started :
          (moment == 2 ? hub.events[number].decode_started : hub.events[number].decode_ended));
    end while (!seen && cycle_now - since < longint'(cfg.idle_limit));
    sam_report::check(seen, $sformatf("block %0d: event %0d seen after %0d cycles", number, moment,
                                      cycle_now - since));
  endtask

  // Read STATUS every few cycles and check the context bits against the decodes seen inside
  // sam_top and against DECODE.CONTEXTS. STATUS lags by up to two cycles, so a count is matched
  // against the decodes of the last five cycles.
  task ctx_watch();
    logic [31:0] value;
    wait (vif.rst_n === 1'b1);
    while (!watch_stop) begin
      repeat (6) @(posedge vif.clk);
      if (watch_pause || watch_stop || vif.rst_n !== 1'b1) continue;
      watch_in_access = 1'b1;
      apb.read(REG_STATUS, value);
      watch_in_access = 1'b0;
      ctx_sample(value, cycle_now - 2);
      judge_samples(1'b0);
    end
  endtask

  function void ctx_sample(logic [31:0] status, longint unsigned setup);
    logic [1:0] busy;
    int count;
    busy = status[STATUS_CTX_BUSY_LSB+:2];
    count = int'(busy[0]) + int'(busy[1]);
    watch_samples++;
    if (busy == 2'b11) watch_both++;
    if (busy == 2'b11 && status[2:0] == 0) watch_full_both++;
    if (status[4] && busy != 2'b00) begin
      watch_rule_failures++;
      sam_report::fail($sformatf("STATUS %08h at %0d: write mode active with a context busy", status, setup));
    end

    // One context: once fewer than two are busy, never two again, and once both were free only
    // context 0 is taken.
    if (contexts_now == 1 && setup > contexts_written + 2) begin
      watch_during_single++;
      if (busy != 2'b11) single_drained = 1'b1;
      else if (single_drained) begin
        watch_rule_failures++;
        sam_report::fail($sformatf("STATUS %08h at %0d: both contexts busy with DECODE.CONTEXTS 1", status, setup));
      end
      if (busy == 2'b00) single_empty = 1'b1;
      else if (single_empty && busy[1]) begin
        watch_rule_failures++;
        sam_report::fail($sformatf("STATUS %08h at %0d: context 1 taken with DECODE.CONTEXTS 1", status, setup));
      end
      if (busy != 2'b00) watch_single++;
    end

    watch_setup.push_back(setup);
    watch_count.push_back(count);
  endfunction

  // A context is busy from its take, which comes before the probe sees the decode start, and its
  // busy bit falls with the record write, about when the probe sees the end. A count is matched
  // against the decodes from five cycles before the read to WATCH_LEAD after it.
  // Samples are judged once that span has passed, and all of them before a reset.
  function void judge_samples(bit all);
    while (watch_setup.size() > 0 && (all || watch_setup[0] + WATCH_LEAD < cycle_now)) begin
      longint unsigned setup;
      int count;
      bit matched;
      setup = watch_setup.pop_front();
      count = watch_count.pop_front();
      matched = 1'b0;
      for (int back = 0; back < 5; back++) if (active_at(setup - longint'(back)) == count) matched = 1'b1;
      if (!matched) begin
        for (int ahead = 1; ahead <= WATCH_LEAD && !matched; ahead++) begin
          if (active_at(setup + longint'(ahead)) == count) begin
            matched = 1'b1;
            if (longint'(ahead) > watch_lead_max) watch_lead_max = ahead;
          end
        end
      end
      if (!matched) begin
        watch_mismatches++;
        if (watch_mismatches <= 5)
          sam_report::note($sformatf("STATUS.CTX_BUSY shows %0d busy at %0d, %0d decodes active inside sam_top",
                                     count, setup, active_at(setup)));
      end
    end
  endfunction

  // decodes bound to a context in a cycle
  function int active_at(longint unsigned when);
    int count;
    count = 0;
    for (int i = seen_from; i < seen_decodes.size(); i++) begin
      if (seen_decodes[i].t_start <= when && (!seen_decodes[i].ended || seen_decodes[i].t_end > when)) count++;
    end
    return count;
  endfunction

  // one decode starts in a cycle at most
  task track_decodes();
    sam_decode_info last;
    forever begin
      @(posedge vif.clk);
      if (hub.last_decode != null && hub.last_decode != last) seen_decodes.push_back(hub.last_decode);
      last = hub.last_decode;
    end
  endtask

  // first decode of a block, null when none was seen
  function sam_decode_info first_decode(int unsigned number);
    foreach (seen_decodes[i]) if (seen_decodes[i].number == number) return seen_decodes[i];
    return null;
  endfunction

  // decodes of a block before this one
  function int decode_order(sam_decode_info item);
    int order;
    order = 0;
    foreach (seen_decodes[i]) begin
      if (seen_decodes[i] == item) break;
      if (seen_decodes[i].number == item.number) order++;
    end
    return order;
  endfunction

  // decodes that started while another decode held a context
  function int overlap_expected();
    int count;
    count = 0;
    for (int i = seen_from; i < seen_decodes.size(); i++) count += overlapped(seen_decodes[i]);
    return count;
  endfunction

  function bit overlapped(sam_decode_info item);
    foreach (seen_decodes[i]) begin
      sam_decode_info other;
      other = seen_decodes[i];
      if (other == item) continue;
      if (other.t_start < item.t_start && (!other.ended || other.t_end > item.t_start)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // decodes whose intervals overlap a given one
  function void beside(sam_decode_info item, ref sam_decode_info found[$]);
    found.delete();
    foreach (seen_decodes[i]) begin
      sam_decode_info other;
      other = seen_decodes[i];
      if (other == item) continue;
      if (other.t_start < (item.ended ? item.t_end : cycle_now) && (!other.ended || other.t_end > item.t_start))
        found.push_back(other);
    end
  endfunction

  function void ctx_watch_figures();
    judge_samples(1'b1);
    sam_report::figure($sformatf(
                       "contexts (make test-top-%s): %0d STATUS reads, %0d with both contexts busy, %0d of them with no free slot, %0d with DECODE.CONTEXTS 1 and a context busy, %0d DECODE writes, %0d decodes overlapped",
                       cfg.name, watch_samples, watch_both, watch_full_both, watch_single, contexts_writes,
                       overlap_expected()));
    sam_report::check(watch_mismatches == 0, $sformatf(
                      "STATUS.CTX_BUSY matches the decodes inside sam_top in %0d of %0d reads",
                      watch_samples - watch_mismatches, watch_samples));
    sam_report::figure($sformatf("STATUS.CTX_BUSY ahead of the decode start inside sam_top by %0d cycles at most",
                                 watch_lead_max));
    foreach (enter_delays[i])
      sam_report::figure($sformatf("block entered context 1 %0d cycles after DECODE.CONTEXTS became 2",
                                   enter_delays[i]));
  endfunction

  // one line per decode: block, interval, eps, early end and descriptor
  function void decode_lines();
    foreach (seen_decodes[i]) begin
      sam_decode_info item;
      bit last;
      item = seen_decodes[i];
      last = 1'b1;
      for (int k = i + 1; k < seen_decodes.size(); k++) if (seen_decodes[k].number == item.number) last = 1'b0;
      sam_report::figure($sformatf("decode of block %0d%s: %0d to %0d, eps %0d, %s, %s", item.number,
                                   decode_order(item) > 0 ? string'(" again") : string'(""), item.t_start,
                                   item.ended ? longint'(item.t_end) : -1, item.eps,
                                   overlapped(item) ? string'("overlapped") : string'("alone"),
                                   last ? end_name(item.number) : string'("decoded again later")));
    end
  endfunction

  // The oldest block is preempted while a younger one decodes beside it at its end, and the younger
  // one is not ended by the same take. A younger block can be preempted only after the descriptor of the older
  // one has left, which frees its slot.
  function void preempt_two();
    int pairs;
    pairs = 0;
    foreach (seen_decodes[i]) begin
      sam_decode_info item;
      sam_decode_info others[$];
      int unsigned number;
      item = seen_decodes[i];
      number = item.number;
      if (!item.early || !board.end_desc.exists(number) || !board.end_desc[number][DB_PREEMPT]) continue;
      beside(item, others);
      foreach (others[k]) begin
        int unsigned other;
        other = others[k].number;
        if (others[k].ended && others[k].t_end <= item.t_end) continue;
        pairs++;
        sam_report::check(older(number, other), $sformatf(
                          "block %0d preempted while block %0d decodes: it is the older", number, other));
        if (others[k].early && board.end_desc.exists(other) && board.end_desc[other][DB_PREEMPT]) begin
          sam_report::check(t_desc_of.exists(number) && others[k].t_end > t_desc_of[number], $sformatf(
                            "block %0d preempted at %0d, after the descriptor of block %0d left at %0d", other,
                            others[k].t_end, number, t_desc_of.exists(number) ? longint'(t_desc_of[number]) : -1));
        end
      end
    end
    sam_report::check(pairs > 0, $sformatf("%0d preemptions with a younger block decoding beside the oldest", pairs));
  endfunction

  // Long-decode blocks end by DEADLINE in both contexts at once. The count runs from the end of
  // the syndrome pass and a block may end one column pass after it.
  function void deadline_two();
    int ends;
    int pairs;
    int limit;
    limit = cfg.deadline >= 0 ? cfg.deadline : DEADLINE_DEFAULT;
    ends = 0;
    pairs = 0;
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned number;
      sam_decode_info item;
      sam_decode_info others[$];
      longint count;
      if (!cfg.long_block(index)) continue;
      number = stimulus.number_of(index);
      item = first_decode(number);
      if (item == null || !board.end_desc.exists(number)) begin
        sam_report::fail($sformatf("long block %0d: no decode or no descriptor", number));
        continue;
      end
      count = count_at_end(number);
      sam_report::check(board.end_desc[number][DB_DEADLINE] && !board.end_desc[number][DB_PREEMPT], $sformatf(
                        "long block %0d: ends %s at h %0d, %0d cycles after its syndrome pass", number,
                        end_name(number), board.end_desc[number][DB_H_LSB+:HW], count));
      sam_report::check(count >= longint'(limit) && count < longint'(limit) + 6000, $sformatf(
                        "long block %0d: decode end %0d cycles after its syndrome pass, DEADLINE %0d", number, count,
                        limit));
      if (board.end_desc[number][DB_DEADLINE]) ends++;
      beside(item, others);
      foreach (others[k]) if (cfg.long_block(index_of(others[k].number))) pairs++;
    end
    sam_report::check(ends >= 2 && pairs > 0, $sformatf(
                      "%0d long blocks end by DEADLINE, %0d pairs of them decode at once", ends, pairs / 2));
  endfunction

  function int index_of(int unsigned number);
    for (int index = 0; index < cfg.blocks; index++) if (stimulus.number_of(index) == number) return index;
    return -1;
  endfunction

  // every block decoded and matched, none ended early
  function void all_matched();
    sam_report::check(board.data_blocks == cfg.blocks && board.dropped_blocks == 0, $sformatf(
                      "%0d of %0d blocks decoded and matched to the model, %0d dropped", board.data_blocks,
                      cfg.blocks, board.dropped_blocks));
    sam_report::check(board.early_blocks == 0, $sformatf("no early end: %0d preempted, %0d at the deadline",
                                                         board.preempt_blocks, board.deadline_blocks));
  endfunction

  // A re-decode that became ready while both contexts were busy, and the first decodes waiting
  // with it, which must enter after it
  function void redecode_busy();
    int seen;
    seen = 0;
    foreach (seen_decodes[i]) begin
      sam_decode_info item;
      int unsigned number;
      longint unsigned ready;
      item = seen_decodes[i];
      number = item.number;
      if (decode_order(item) == 0 || !hub.events.exists(number)) continue;

      // a re-read's own first decode comes before its combine pass
      if (!hub.events[number].redo_done || hub.events[number].t_redo_done > item.t_start) continue;
      ready = hub.events[number].t_redo_done;
      sam_report::figure($sformatf(
                         "block %0d: decoded again from %0d, its pass ended at %0d with %0d decodes active",
                         number, item.t_start, ready, active_at(ready)));
      if (active_at(ready) == 2) seen++;
      foreach (hub.events[m]) begin
        if (m == number || !hub.events[m].pass_started || hub.events[m].t_pass_start > ready) continue;
        if (!hub.events[m].decode_started || hub.events[m].t_decode_start <= ready) continue;
        sam_report::check(hub.events[m].t_decode_start > item.t_start, $sformatf(
                          "block %0d, waiting with the re-decode of block %0d, enters after it (%0d, %0d)", m,
                          number, hub.events[m].t_decode_start, item.t_start));
      end
    end
    sam_report::check(seen > 0, $sformatf("%0d re-decodes ready while both contexts were busy", seen));
  endfunction

  // Blocks enter decode in block order, with a re-decode whose pass has ended offered ahead of
  // every first decode. Entries are ordered by the take of a context.
  function void entry_order();
    sam_decode_info entries[$];
    sam_decode_info last_first;
    string order;
    string drained;
    int unsigned closed[$];
    int redos;
    int firsts;
    for (int i = seen_from; i < seen_decodes.size(); i++) begin
      if (hub.events.exists(seen_decodes[i].number)) entries.push_back(seen_decodes[i]);
    end
    entries.sort(item) with (item.t_bind);

    // first decodes by the close of their blocks
    last_first = null;
    redos = 0;
    firsts = 0;
    order = "";
    foreach (entries[i]) begin
      sam_decode_info item;
      item = entries[i];
      order = {order, $sformatf(" %0d%s", item.number, decode_order(item) > 0 ? string'(" again") : string'(""))};
      if (decode_order(item) > 0) continue;
      sam_report::figure($sformatf("block %0d: first pass started at %0d, context taken at %0d", item.number,
                                   hub.events[item.number].t_pass_start, item.t_bind));
      firsts++;
      if (last_first != null) begin
        sam_report::check(hub.events[item.number].t_close > hub.events[last_first.number].t_close, $sformatf(
                          "block %0d enters decode at %0d after block %0d, which closed later", item.number,
                          item.t_bind, last_first.number));
      end
      last_first = item;
    end

    // no first decode taken while a re-decode waited with its pass ended
    foreach (entries[i]) begin
      sam_decode_info item;
      longint unsigned ready;
      item = entries[i];
      if (decode_order(item) == 0 || !hub.events[item.number].redo_done) continue;
      ready = hub.events[item.number].t_redo_done;
      if (ready > item.t_bind) continue;
      redos++;
      sam_report::figure($sformatf("block %0d: pass ended at %0d, taken again at %0d with %0d decodes active",
                                   item.number, ready, item.t_bind, active_at(ready)));
      foreach (entries[k]) begin
        if (decode_order(entries[k]) > 0) continue;
        sam_report::check(!(entries[k].t_bind > ready + ENTRY_OFFER_LAG && entries[k].t_bind < item.t_bind), $sformatf(
                          "block %0d enters decode at %0d, while the re-decode of block %0d waited from %0d to %0d",
                          entries[k].number, entries[k].t_bind, item.number, ready, item.t_bind));
      end
    end

    // descriptors as they left on sts, in the close order of the blocks
    drained = "";
    foreach (board.records[i]) drained = {drained, $sformatf(" %0d", int'(board.records[i][15:0]))};
    closed.delete();
    foreach (hub.events[number]) closed.push_back(number);
    closed.sort(number) with (hub.events[number].t_close);
    sam_report::check(board.records.size() == closed.size(), $sformatf(
                      "%0d descriptors for %0d closed blocks", board.records.size(), closed.size()));
    foreach (board.records[i]) begin
      if (i >= closed.size()) break;
      sam_report::check(int'(board.records[i][15:0]) == int'(closed[i]), $sformatf(
                        "descriptor %0d is of block %0d, block %0d closed next", i, int'(board.records[i][15:0]),
                        closed[i]));
    end
    sam_report::figure($sformatf("entry order:%s", order));
    sam_report::figure($sformatf("drain order:%s", drained));
    sam_report::check(redos > 0 && firsts == cfg.blocks, $sformatf(
                      "%0d first decodes of %0d blocks and %0d re-decodes checked for entry order", firsts,
                      cfg.blocks, redos));
  endfunction

  // two flagged blocks decoding at once with a FLAG_LIMIT write between their decode starts
  function void flags_two();
    int pairs;
    pairs = 0;
    foreach (seen_decodes[i]) begin
      sam_decode_info item;
      sam_decode_info others[$];
      item = seen_decodes[i];
      beside(item, others);
      foreach (others[k]) begin
        if (others[k].t_start <= item.t_start) continue;
        if (board.limit_at(item.t_start) == board.limit_at(others[k].t_start)) continue;
        pairs++;
        sam_report::figure($sformatf("blocks %0d and %0d decode at once with FLAG_LIMIT %0d and %0d", item.number,
                                     others[k].number, board.limit_at(item.t_start),
                                     board.limit_at(others[k].t_start)));
      end
    end
    sam_report::check(pairs > 0, $sformatf("%0d pairs of blocks decoding at once with different FLAG_LIMIT", pairs));
    sam_report::check(board.flagged_total > 0 && board.dropped_total > 0, $sformatf(
                      "%0d flagged bytes, %0d dropped columns", board.flagged_total, board.dropped_total));
  endfunction

  // a block at eps 0 decodes beside a four-dead-track block
  function void dead4_eps0();
    int pairs;
    pairs = 0;
    foreach (seen_decodes[i]) begin
      sam_decode_info others[$];
      if (seen_decodes[i].eps != 0) continue;
      beside(seen_decodes[i], others);
      foreach (others[k]) if (others[k].eps >= 24) pairs++;
    end
    sam_report::check(pairs > 0, $sformatf("%0d eps 0 decodes beside a four-dead-track decode", pairs));
    all_matched();
  endfunction

  // A long-decode block floods the solvers while four-dead-track blocks decode beside it. Each of
  // those must reach h 2 within 10,000 cycles of its last row.
  function void long_beside();
    int over;
    int pairs;
    over = 0;
    pairs = 0;
    for (int index = 0; index < cfg.blocks; index++) begin
      int unsigned number;
      longint to_h2;
      sam_decode_info item;
      sam_decode_info others[$];
      number = stimulus.number_of(index);
      item = first_decode(number);
      if (item == null) continue;
      if (cfg.long_block(index)) begin
        sam_report::figure($sformatf("long block %0d: decode %0d cycles, ends %s at h %0d", number,
                                     item.ended ? longint'(item.t_end - item.t_start) : -1, end_name(number),
                                     board.end_desc.exists(number) ? int'(board.end_desc[number][DB_H_LSB+:HW]) : -1));
        continue;
      end
      to_h2 = h2_after_last_row(number);
      sam_report::figure($sformatf("block %0d: last row to h 2 %0d cycles, ends %s", number, to_h2, end_name(number)));
      if (to_h2 < 0 || to_h2 > 10000) over++;
      beside(item, others);
      foreach (others[k]) if (cfg.long_block(index_of(others[k].number))) pairs++;
    end
    sam_report::check(over == 0, $sformatf("%0d four-dead-track blocks past 10000 cycles from last row to h 2", over));
    sam_report::check(pairs > 0, $sformatf("%0d four-dead-track decodes beside a long decode", pairs));
    all_matched();
  endfunction

  function void finish_test();
    int failures;
    failures = sam_report::failed + sam_check_pkg::failures;
    sam_report::note($sformatf(
                     "checkers saw %0d descriptors and %0d row corrections, %0d assertions failed",
                     sam_check_pkg::descriptors_checked,
                     sam_check_pkg::corrections_checked,
                     sam_check_pkg::failures
                     ));
    $display("%s: %0d passed, %0d failed", cfg.name, sam_report::passed, failures);
    stimulus.free_all();
    if (failures > 0) $fatal(1, "%s failed", cfg.name);
    $finish;
  endfunction

  // Clear each write-mode interrupt cause once, after it was first raised. The test must raise
  // every cause again later, because its final check expects the bits set.
  task clear_write_irqs();
    logic [31:0] causes;
    logic [31:0] cleared;
    logic [31:0] status;
    causes = (1 << IRQ_RECORD) | (1 << IRQ_FULL_REWRITE) | (1 << IRQ_HOST_ERR);
    cleared = '0;
    wait (vif.rst_n === 1'b1);
    while (cleared != causes) begin
      repeat (500) @(posedge vif.clk);
      apb.read(REG_IRQ_STATUS, status);
      status &= causes & ~cleared;
      if (status != 0) begin
        apb.write(REG_IRQ_STATUS, status);
        cleared |= status;
        sam_report::note($sformatf("interrupt causes %03h cleared once", status));
      end
    end
  endtask

  // whole test
  task run();
    if ($test$plusargs("write")) begin
      sam_wr_env write_env = new(cfg, vif, apb);
      if ($test$plusargs("irq_clear")) begin
        fork
          clear_write_irqs();
        join_none
      end
      write_env.run();
      return;
    end
    cfg.show();
    quiet_ports();
    host.hold = 1'b1;
    vif.rst_n <= 1'b0;
    reset_references();
    pulse_reset($test$plusargs("short_reset") ? 1 : 10);
    host.hold = 1'b0;

    fork
      host.run();
      monitor.run();
      score();
      watchdog();
    join_none
    if ($test$plusargs("regs")) check_reset_values();
    configure(1'b1);

    sam_report::note("stream starts");
    fork
      stimulus.run();
    join_none
    if (cfg.irq_storm) begin
      fork
        irq_storm();
      join_none
    end
    if (cfg.deadwait_entry >= 0) begin
      fork
        deadline_while_waiting();
      join_none
    end
    if (cfg.ctx_watch) begin
      fork
        ctx_watch();
        track_decodes();
      join_none
    end
    driver.run();
    stream_done = 1'b1;
    sam_report::note($sformatf(
                     "stream sent: %0d rows, %0d beats", driver.rows_sent, driver.beats_sent));
    repeat (50) @(posedge vif.clk);
    if (cfg.end_flush) flush();
    wait_drained();
    repeat (200) @(posedge vif.clk);
    watch_stop = 1'b1;
    while (watch_in_access) @(posedge vif.clk);
    if (cfg.ctx_watch) ctx_watch_figures();
    sam_report::note("stream drained, reading the registers");
    figures();
    final_checks();
    end_expectations();
    finish_test();
  endtask
endclass
