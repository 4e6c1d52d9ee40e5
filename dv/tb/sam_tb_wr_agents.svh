// Write-path drivers, sinks and monitors

// a row on its way back through the verify head
class sam_vfy_item;
  int number;
  int row;
  int index;
  bit rewrite;
  byte unsigned bytes[NUM_COLS];
  longint unsigned due;
  vfy_fault_e fault;
  int malform_kind;
  int flip_col;
  int flip_bit;
endclass

// a row seen on wr, held until its block has been framed
class sam_wr_row;
  int index;
  int number;
  int row;
  bit rewrite;
  byte unsigned bytes[NUM_COLS];
endclass

// model messages to the report
function automatic void sam_wr_drain_model();
  while (sm_wr_messages() > 0) sam_report::fail(sm_wr_message());
endfunction

// Host driver on hin. A block is planned as beats with TLAST and TKEEP, so framing errors are
// made by the plan and judged by the framing model on the beats that were taken.
class sam_wr_host;
  virtual sam_tb_if vif;
  sam_wr_cfg wcfg;
  bit abort;
  bit paused;
  int pause_before = -1;
  bit done;
  int block_now;
  int beat_now;
  int blocks_sent;
  longint unsigned beats_offered;

  function new(virtual sam_tb_if vif, sam_wr_cfg wcfg);
    this.vif  = vif;
    this.wcfg = wcfg;
  endfunction

  function void idle();
    vif.hin_tvalid <= 1'b0;
    vif.hin_tdata  <= '0;
    vif.hin_tkeep  <= '0;
    vif.hin_tlast  <= 1'b0;
  endfunction

  function int beats_of(int index);
    if (index == wcfg.short_block) return wcfg.short_beats;
    if (index == wcfg.long_block) return HOST_BEATS + wcfg.long_extra;
    return HOST_BEATS;
  endfunction

  // one planned block; 0 when a reset cut it
  task send_block(int index);
    int beats;
    beats = beats_of(index);
    block_now = index;
    if (index == pause_before) paused = 1'b1;
    for (int beat = 0; beat < beats; beat++) begin
      logic [127:0] data;
      logic [15:0] keep;
      beat_now = beat;

      // idle cycles between beats
      while (paused || (wcfg.gap_pct > 0 && sam_rand::chance(wcfg.gap_pct))) begin
        vif.hin_tvalid <= 1'b0;
        @(posedge vif.clk);
        if (abort) return;
      end
      data = {sam_rand::next(), sam_rand::next()};
      keep = 16'hFFFF;
      if (index == wcfg.keep_block && beat == wcfg.keep_beat) keep = 16'h00FF;
      vif.hin_tvalid <= 1'b1;
      vif.hin_tdata  <= data;
      vif.hin_tkeep  <= keep;
      vif.hin_tlast  <= beat == beats - 1;
      beats_offered++;
      do begin
        @(posedge vif.clk);
        if (abort) return;
      end while (!(vif.rst_n && vif.hin_tready));
      vif.hin_tvalid <= 1'b0;
    end
    blocks_sent++;
  endtask

  task run();
    int index;
    index = 0;
    while (index < wcfg.blocks) begin
      send_block(index);
      if (abort) begin
        // a reset cut the block, which is sent again in full
        idle();
        wait (!abort);
        continue;
      end
      index++;
    end
    idle();
    done = 1'b1;
  endtask
endclass

// Sink of wr with its pacing, and the verify head that plays the written rows back on vfy
class sam_wr_channel;
  virtual sam_tb_if vif;
  sam_wr_cfg wcfg;
  longint credit;
  longint unsigned hold_until;
  int skew[NUM_TRACKS];
  sam_vfy_item pending[$];
  bit abort;
  bit busy;
  int faults_sent[vfy_fault_e];
  int rows_played;
  int rows_deferred;
  int dead_rows;
  longint unsigned ovf_release;

  // last beat of row 255 of one block, held until an action's cycle
  bit edge_armed;
  bit edge_hold;
  int edge_number;
  int edge_beats;
  longint unsigned edge_taken;

  // phases of the toggling pace
  int phase_kind;
  int phase_left;
  bit phase_bit;
  int toggle_cycles;
  int low_phases;

  // fault rows of the first copy, by block index
  int fault_of[int][int];

  function new(virtual sam_tb_if vif, sam_wr_cfg wcfg);
    this.vif  = vif;
    this.wcfg = wcfg;
    for (int t = 0; t < NUM_TRACKS; t++) skew[t] = sam_rand::range(0, wcfg.vfy_skew);
  endfunction

  function void idle();
    vif.vfy_tvalid <= 1'b0;
    vif.vfy_tdata  <= '0;
    vif.vfy_tkeep  <= '0;
    vif.vfy_tlast  <= 1'b0;
    vif.vfy_tuser  <= '0;
  endfunction

  function void clear();
    pending.delete();
    fault_of.delete();
    ovf_release = 0;
    hold_until = 0;
    edge_armed = 1'b0;
    edge_hold = 1'b0;
  endfunction

  // hold the last beat of row 255 of this block
  function void arm_edge(int number);
    edge_number = number;
    edge_beats = 0;
    edge_hold = 1'b0;
    edge_armed = 1'b1;
  endfunction

  function void edge_sample();
    if (!(edge_armed && vif.rst_n && vif.wr_tvalid && vif.wr_tready)) return;
    if (vif.wr_tuser[TU_FLAG_BIT] || int'(vif.wr_tuser[TU_ROW_LSB+:8]) != EXT_ROW
        || int'(vif.wr_tuser[TU_BLOCK_LSB+:16]) != edge_number)
      return;
    edge_beats++;
    if (vif.wr_tlast) begin
      edge_armed = 1'b0;
      edge_hold = 1'b0;
      edge_taken = cycle_now;
    end else if (edge_beats == BEATS_PER_ROW - 1) begin
      edge_hold = 1'b1;
    end
  endfunction

  // Toggling pace: ready toggling every cycle, long stretches low, stretches high and random
  // stretches, each of a drawn length
  function bit toggle_ready();
    if (phase_left <= 0) begin
      int pick;
      pick = sam_rand::range(0, 99);
      phase_bit = sam_rand::chance(50);
      if (pick < 40) begin
        phase_kind = 0;
        phase_left = sam_rand::range(20, 400);
      end else if (pick < 55) begin
        phase_kind = 1;
        phase_left = sam_rand::range(100, 3000);
        low_phases++;
      end else if (pick < 85) begin
        phase_kind = 2;
        phase_left = sam_rand::range(10, 300);
      end else begin
        phase_kind = 3;
        phase_left = sam_rand::range(20, 300);
      end
    end
    phase_left--;
    case (phase_kind)
      0: begin
        toggle_cycles++;
        return 1'(phase_left) ^ phase_bit;
      end
      1: return 1'b0;
      2: return 1'b1;
      default: return sam_rand::chance(50);
    endcase
  endfunction

  // pacing of wr_tready for the next cycle
  task pace();
    forever begin
      @(posedge vif.clk);
      if (vif.wr_tvalid && vif.wr_tready) credit -= longint'($countones(vif.wr_tkeep)) * TAPE_CYCLES;
      credit += TAPE_BYTES;
      if (credit > 64 * TAPE_CYCLES) credit = 64 * TAPE_CYCLES;
      edge_sample();
      if (edge_hold) vif.wr_tready <= 1'b0;
      else if (cycle_now < hold_until) vif.wr_tready <= 1'b0;
      else begin
        case (wcfg.pace)
          WR_FREE: vif.wr_tready <= 1'b1;
          WR_RANDOM: vif.wr_tready <= !sam_rand::chance(wcfg.stall_pct);
          WR_TAPE: vif.wr_tready <= credit >= 16 * TAPE_CYCLES;
          WR_TOGGLE: vif.wr_tready <= toggle_ready();
        endcase
      end
    end
  endtask

  // faults of a block's first copies, drawn when its row 0 leaves
  function void plan_block(int index, bit last_block);
    int rows[$];
    int flips;
    int syncs;
    int malformed;
    int lost;
    if (index < wcfg.fault_first || index > wcfg.fault_last) return;
    flips = wcfg.flip_rows;
    syncs = wcfg.sync_rows;
    malformed = wcfg.malformed_rows;
    lost = wcfg.lost_rows;

    // draw this block's counts when they are random
    if (wcfg.fault_rand) begin
      flips = sam_rand::range(0, flips);
      syncs = sam_rand::range(0, syncs);
      malformed = sam_rand::range(0, malformed);
      lost = sam_rand::range(0, lost);
    end
    lost += last_block ? wcfg.lost_last_block : 0;
    sam_rand::pick_rows(flips + syncs + malformed + lost, 32, NUM_ROWS - 1, 0, rows);
    foreach (rows[i]) begin
      if (i < flips) fault_of[index][rows[i]] = VFY_FLIP;
      else if (i < flips + syncs) fault_of[index][rows[i]] = VFY_SYNC;
      else if (i < flips + syncs + malformed) fault_of[index][rows[i]] = VFY_MALFORMED;
      else fault_of[index][rows[i]] = VFY_LOST;
    end
    if (last_block && wcfg.tail_flip) fault_of[index][250] = VFY_FLIP;
    foreach (wcfg.flip_list[i]) fault_of[index][wcfg.flip_list[i]] = VFY_FLIP;
    for (int r = 32; r < 32 + wcfg.ovf_rows_of(index) && r < NUM_ROWS; r++) fault_of[index][r] = VFY_FLIP;
  endfunction

  // a written row goes back to the verify head
  function void written(sam_wr_row item);
    sam_vfy_item v;
    int track;
    int at;
    v = new();
    v.number = item.number;
    v.row = item.row;
    v.index = item.index;
    v.rewrite = item.rewrite;
    v.bytes = item.bytes;
    track = item.row % NUM_TRACKS;
    v.due = cycle_now + longint'(wcfg.vfy_delay + skew[track]);
    v.fault = VFY_EXACT;
    if (!item.rewrite && fault_of.exists(item.index) && fault_of[item.index].exists(item.row))
      v.fault = vfy_fault_e'(fault_of[item.index][item.row]);
    if (track == wcfg.dead_track) begin
      v.fault = VFY_FLIP;
      dead_rows++;
    end
    v.malform_kind = sam_rand::range(0, 3);
    v.flip_col = sam_rand::range(0, NUM_COLS - 1);
    v.flip_bit = sam_rand::range(0, 7);
    if (item.index == wcfg.delay_block && !item.rewrite && item.row >= NUM_ROWS - wcfg.delay_rows)
      v.due += longint'(wcfg.delay_cycles);
    if (wcfg.vfy_jitter > 0) v.due += longint'(sam_rand::range(0, wcfg.vfy_jitter));

    // a burst block comes back in one burst while wr is held
    if (wcfg.ovf_rows_of(item.index) > 0 && !item.rewrite) begin
      v.due = 64'hFFFF_FFFF_FFFF;
      if (item.row == EXT_ROW) begin
        ovf_release = cycle_now + 100;
        hold_until  = ovf_release + NUM_ROWS * BEATS_PER_ROW + 600;
        v.due = ovf_release;
        begin
          sam_vfy_item all[$];
          all = pending;
          pending.delete();
          foreach (all[i]) begin
            if (all[i].index == item.index && !all[i].rewrite) all[i].due = ovf_release;
            insert(all[i]);
          end
        end
        sam_report::note($sformatf(
                         "block %0d: all rows sent, verify burst at %0d with wr held until %0d",
                         item.number, ovf_release, hold_until));
      end
    end
    if (v.fault == VFY_LOST) begin
      faults_sent[VFY_LOST]++;
      return;
    end
    insert(v);
  endfunction

  function void insert(sam_vfy_item v);
    int at;
    at = pending.size();
    while (at > 0 && pending[at-1].due > v.due) at--;
    pending.insert(at, v);
  endfunction

  // one verify row, 11 beats or a malformed form
  task play(sam_vfy_item v);
    logic [TUSER_W-1:0] user;
    int beats;
    int kind;
    longint unsigned t_first;
    byte unsigned bytes[NUM_COLS];
    bytes = v.bytes;
    user = '0;
    user[TU_TRACK_LSB+:5] = 5'(v.row % NUM_TRACKS);
    user[TU_ROW_LSB+:8] = 8'(v.row);
    user[TU_BLOCK_LSB+:16] = 16'(v.number);
    beats = BEATS_PER_ROW;
    if (v.fault == VFY_FLIP) bytes[v.flip_col] ^= 8'(1 << v.flip_bit);
    if (v.fault == VFY_SYNC) user[TU_FLAG_BIT] = 1'b1;
    if (v.fault == VFY_MALFORMED) begin
      if (v.malform_kind == 1) beats = 6;
      if (v.malform_kind == 2) user[TU_TRACK_LSB+:5] = 5'((v.row + 1) % NUM_TRACKS);
    end
    busy = 1'b1;
    for (int b = 0; b < beats; b++) begin
      logic [127:0] data;
      logic [15:0] keep;
      logic [TUSER_W-1:0] beat_user;
      data = '0;
      for (int k = 0; k < SLICE_COLS; k++) if (16 * b + k < NUM_COLS) data[8*k+:8] = bytes[16*b+k];
      keep = b == BEATS_PER_ROW - 1 ? 16'h7FFF : 16'hFFFF;
      beat_user = user;
      if (v.fault == VFY_MALFORMED && v.malform_kind == 0 && b == 4) keep = 16'h0FFF;
      if (v.fault == VFY_MALFORMED && v.malform_kind == 3 && b >= 6) beat_user[TU_ROW_LSB+:8] = 8'(v.row + 1);
      vif.vfy_tvalid <= 1'b1;
      vif.vfy_tdata  <= data;
      vif.vfy_tkeep  <= keep;
      vif.vfy_tlast  <= b == beats - 1;
      vif.vfy_tuser  <= {beat_flags(b), beat_user};
      do begin
        @(posedge vif.clk);
        if (abort) begin
          busy = 1'b0;
          return;
        end
      end while (!(vif.rst_n && vif.vfy_tready));
      if (b == 0) begin
        t_first = cycle_now;
        sm_wr_vfy_first(v.number, longint'(t_first));
        sam_wr_drain_model();
      end
    end
    vif.vfy_tvalid <= 1'b0;
    busy = 1'b0;
    kind = v.fault == VFY_EXACT ? 0 : (v.fault == VFY_MALFORMED ? 2 : 1);
    void'(sm_wr_vfy_row(v.number, v.row, kind, longint'(t_first), longint'(cycle_now)));
    sam_wr_drain_model();
    faults_sent[v.fault]++;
    rows_played++;
  endtask

  // Byte flags of a verify beat, which the checker ignores. Lane 15 of beat 10, outside TKEEP, is
  // always set when flags are asked for.
  function logic [SLICE_COLS-1:0] beat_flags(int beat);
    logic [SLICE_COLS-1:0] value;
    value = '0;
    if (wcfg.vfy_flag_pct <= 0) return value;
    for (int k = 0; k < SLICE_COLS; k++) value[k] = sam_rand::chance(wcfg.vfy_flag_pct);
    if (beat == BEATS_PER_ROW - 1) value[SLICE_COLS-1] = 1'b1;
    return value;
  endfunction

  // rows in order of their due cycle, none across a timer edge of its block
  task verify_head();
    forever begin
      @(posedge vif.clk);
      if (abort || busy || pending.size() == 0 || pending[0].due > cycle_now) continue;
      if (!sm_wr_quiet(pending[0].number, longint'(cycle_now + 2 * BEATS_PER_ROW))) begin
        rows_deferred++;
        continue;
      end
      play(pending.pop_front());
    end
  endtask
endclass
