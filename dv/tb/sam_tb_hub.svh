// Observations from inside sam_top, gathered by the bound probe

// longest gap between two records handed to the drain together
localparam int PUSH_GAP_MAX = 256;

// erasure choice of one solver's front stage for a column job
class sam_front_choice;
  int solver;
  int col;
  int choice;
  int count;
  bit dropped;
  bit in_e;
  bit extension;
endclass

class sam_decode_info;
  int unsigned number;
  int ctx;
  int slot;
  int eps;
  longint unsigned t_bind;
  longint unsigned t_start;
  longint unsigned t_end;
  longint unsigned t_h2;
  bit h2_seen;
  bit ended;
  int phase;
  int col_jobs;
  int row_jobs;
  logic [NUM_COLS-1:0] col_nz_end;
  logic [NUM_ROWS-1:0] row_nz_end;
  csyn_vec_t first_syn[int];
  row_map_t first_flags[int];
  sam_front_choice choices[$];
  int row_corr;
  int col_corr;
  bit pushed;
  bit redo;
  bit early;
  int syn_checks;
  int syn_check_bad;
  bit end_checked;
  int end_nonzero;
  bit ext_erased;
  bit ext_error;
  bit younger_first;
endclass

// one scored block for the cover points
class sam_cover_item;
  int eps;
  int ending;
  bit redecoded;
  bit ext_error;
  bit ext_erased;
endclass

// held syndromes of the decoding block at one moment, compared once the buffer has settled
class sam_syn_check;
  int kind;
  int types;
  bit later_boundary;
  int idle_cycles;
  int slot;
  int ctx;
  int bank;
  int unsigned number;
  int h;
  longint unsigned t_snap;
  sam_decode_info decode;
  byte unsigned col_syn[NUM_COLS*NUM_CSYN];
  byte unsigned row_syn[2*NUM_ROWS];
  int corr_row[$];
  int corr_col[$];
  byte unsigned corr_value[$];

  function void add(int row, int col, byte unsigned value);
    corr_row.push_back(row);
    corr_col.push_back(col);
    corr_value.push_back(value);
  endfunction
endclass

// syndrome passes and decode ends of one block, as seen inside sam_top
class sam_block_events;
  int slot;
  longint unsigned t_close;
  longint unsigned t_pass_start;
  longint unsigned t_pass_done;
  longint unsigned t_decode_start;
  longint unsigned t_decode_end;
  longint unsigned t_bind;
  int ctx;
  bit pass_started;
  bit decode_started;
  bit decode_ended;
  bit end_clean;
  int decodes;
  bit redo_started;
  bit redo_done;
  bit pass_waited;
  bit pass_yield;
  longint unsigned t_pass_launch;
  longint unsigned t_redo_start;
  longint unsigned t_redo_done;
  logic [255:0] replaced;
  bit first_job_seen;
  longint unsigned t_first_job;
  longint unsigned t_acc_start;
  bit first_request_seen;
  longint unsigned t_first_request;
  longint unsigned t_request_start;
endclass

class sam_close_info;
  int unsigned number;
  int slot;
  logic [255:0] arrived;
  logic [255:0] exact;
  logic [31:0] mask;
  bit erase_off;
  longint unsigned t_close;
endclass

class sam_probe_hub;
  // slot bookkeeping
  int unsigned slot_block[NUM_SLOTS];
  bit slot_known[NUM_SLOTS];
  sam_close_info closes[int unsigned][$];
  int unsigned dut_opens[$];
  bit dut_open_dropped[$];
  sam_handoff handoffs[$];
  sam_handoff handoffs_now[$];

  // retention of a failed read
  sam_retain_ref retain = new();
  bit mode_active;

  // Decodes by block number, the decode in progress in each context, and the one started last.
  // current is the newest decode still in progress, for the stimulus that looks at one decoder.
  sam_decode_info decodes[int unsigned][$];
  sam_decode_info ctx_decode[NUM_CTX];
  sam_decode_info current;
  sam_decode_info last_decode;
  sam_decode_info last_ended;
  sam_decode_info slot_decode[NUM_SLOTS];

  // binding of blocks to contexts, and the cases of two contexts
  longint unsigned t_take[NUM_CTX];
  // A context is busy from its take until its decode end, and a take beside a busy context counts
  // into CNT_OVERLAP.
  bit ctx_busy[NUM_CTX];
  int takes[NUM_CTX];
  int overlap_pulses;
  int overlap_expected;
  int overlap_since_clear;
  int ctx_ended_slot[NUM_CTX] = '{default: -1};
  int reused_trailing;
  int reused_before_decide;
  int decisions_seen;
  longint unsigned t_ctx_start[NUM_CTX];
  int redo_beside_busy;
  int redo_alone;
  int both_decoding_cycles;
  int ends_together;
  int younger_ends_first;
  int early_unowned;

  // Row passes of a first decode below h 2, followed on the row job stream from the first offer
  // to the last job. A race is such a pass begun while the other context is in the middle of a
  // row pass: it has taken row jobs since its last boundary and still offers one or awaits
  // results. Contests are cycles in which both contexts offer and no offer is held.
  int row_races;
  int row_races_offering;
  int row_races_ahead;
  int row_race_jobs;
  int row_race_other_jobs;
  int row_first_contests;
  int row_first_unheld;
  longint unsigned row_race_wait_max;
  string row_race_list;
  int race_ctx = -1;
  bit race_counted;
  bit race_offering;
  int race_ahead;
  longint unsigned race_offer_time;
  longint unsigned race_first_take;
  int race_jobs;
  int race_other_jobs;
  int race_other_before;
  int row_pass_h[NUM_CTX] = '{default: -1};
  int row_pass_jobs[NUM_CTX];
  int rows_in_flight[NUM_CTX];
  bit row_offer_before[NUM_CTX];
  bit row_held_before;
  int row_held_ctx;
  bit row_race_log = $test$plusargs("row_race_log");
  longint unsigned corr_stream_row;
  longint unsigned corr_stream_col;
  longint unsigned row_corr_total;
  longint unsigned col_corr_total;

  // records pushed into the block-status queue
  logic [127:0] rec_pushes[$];

  // syndrome passes, free slots and the syndrome invariant
  sam_block_events events[int unsigned];
  int pass_slots[$];
  bit pass_redos[$];
  int pass_yields;
  bit redo_fresh[NUM_SLOTS];
  bit slot_handed[NUM_SLOTS];
  int free_slots = NUM_SLOTS;

  // slots held from an opening to its descriptor's send, against STATUS in read mode
  int slots_held;
  longint unsigned slot_event_time;
  bit slot_check_off;
  int slot_count_mismatches;
  longint unsigned free_change_time[$];
  int free_change_value[$];
  int staged_events;
  int redecoded_events;
  bit syn_check_on = !$test$plusargs("no_syn_check");
  int syn_checks[3];
  int syn_check_failures;
  int syn_checks_deferred;
  longint unsigned syn_check_corrections;

  // blocks taken by the decoder with corrections of another still in the buffer, and how long
  // those trail
  int trail_starts;
  longint unsigned trail_longest;
  longint unsigned trail_total;

  // cover points waiting for the probe's covergroups, and their hits
  sam_cover_item cover_items[$];
  int cover_open[$];
  int hits_eps[4];
  int hits_end[6];
  int hits_vote[3];
  int hits_stall[3];
  int hits_ext[2];
  int hits_two_open;
  int hits_redecoded;
  int hits_choice[2][FRONT_CHOICES];
  int front_unowned;
  int choices_recorded;
  int choices_reset;
  int dropped_passes[string];
  longint unsigned col_jobs_total;

  // register shadow of IRQ_STATUS, IRQ_EN and the block-status queue
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_en;
  logic [127:0] bsq[$];
  int queue_ovf_count;

  // shadow as it stood in the previous cycle, which is what a read returns from its setup phase
  logic [IRQ_BITS-1:0] setup_irq_status;
  logic [IRQ_BITS-1:0] setup_irq_en;
  logic [127:0] setup_bsq_head;
  int setup_bsq_size;
  int setup_queue_ovf_count;
  int shadow_reads;
  int w1c_collisions[IRQ_BITS];
  int w1c_verified;
  logic [IRQ_BITS-1:0] w1c_pending;
  longint unsigned push_latency;
  longint unsigned t_last_push;
  longint unsigned push_gap;
  int pop_push_same_cycle;
  int pop_push_verified;
  bit pop_push_pending;
  int pop_push_full;
  int queue_overflows;
  longint unsigned irq_masked_cycles;
  longint unsigned irq_high_cycles;
  int irq_en_writes;
  bit regs_unchecked;

  // ACCUM.ENABLE as written on the register port, which ingest's reference samples at each open
  bit accum_enable = ACCUM_ENABLE_DEFAULT;

  // Start of the 400-cycle rule of a closed block: the later of its close and the first cycle in
  // which a context is free (or its own) and no row table load of another slot runs
  bit acc_waiting[NUM_SLOTS];
  bit acc_start_set[NUM_SLOTS];
  longint unsigned acc_start[NUM_SLOTS];
  bit load_active[NUM_SLOTS];

  // Rows a slot holds at its close, or after its combine pass for a combined block. The others
  // are read back from the buffer at its first decode start.
  logic [255:0] close_arrived[NUM_SLOTS];
  logic [255:0] combine_missing[int unsigned];
  bit zero_check_due[NUM_SLOTS];
  int zero_checks;
  int zero_rows_checked;
  int zero_check_bad;

  // buffer words seen by the syndrome pass and the drain
  word_t syn_word[NUM_SLOTS][NUM_ROWS][NUM_SLICES];
  byte syn_reads[NUM_SLOTS][NUM_ROWS][NUM_SLICES];
  byte syn_writes[NUM_SLOTS][NUM_ROWS][NUM_SLICES];
  int syn_nonzero_writes[NUM_SLOTS];
  word_t drain_word[NUM_SLOTS][NUM_DATA_ROWS][NUM_SLICES];
  byte drain_reads[NUM_SLOTS][NUM_DATA_ROWS][NUM_SLICES];
  int drain_extra[NUM_SLOTS];
  gf_t row_s1[NUM_SLOTS][NUM_ROWS];
  gf_t row_s2[NUM_SLOTS][NUM_ROWS];
  byte row_loads[NUM_SLOTS][NUM_ROWS];
  longint unsigned syn_read_total;
  longint unsigned syn_write_total;
  longint unsigned handed_slot_reads;
  longint unsigned drain_read_total;
  longint unsigned buf_rd_events;
  longint unsigned last_syn_read;
  longint unsigned last_drain_read;
  longint unsigned last_buf_rd;

  function void reset();
    accum_enable = ACCUM_ENABLE_DEFAULT;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      acc_waiting[s] = 1'b0;
      acc_start_set[s] = 1'b0;
      load_active[s] = 1'b0;
      zero_check_due[s] = 1'b0;
      slot_known[s] = 1'b0;
      slot_decode[s] = null;
      clear_syn(s);
      clear_drain(s);
    end
    closes.delete();
    combine_missing.delete();
    dut_opens.delete();
    dut_open_dropped.delete();
    handoffs.delete();
    handoffs_now.delete();
    retain.reset();
    foreach (decodes[number]) foreach (decodes[number][i]) choices_reset += decodes[number][i].choices.size();
    decodes.delete();
    foreach (ctx_decode[c]) ctx_decode[c] = null;
    foreach (ctx_busy[c]) ctx_busy[c] = 1'b0;
    overlap_since_clear = 0;
    foreach (t_take[c]) t_take[c] = 0;
    choice_slots.delete();
    choices_waiting.delete();
    current = null;
    last_decode = null;
    last_ended = null;
    row_corr_total = 0;
    col_corr_total = 0;
    rec_pushes.delete();
    irq_status = '0;
    irq_en = '0;
    w1c_pending = '0;
    pop_push_pending = 1'b0;
    t_last_push = 0;
    push_gap = 0;
    bsq.delete();
    queue_ovf_count = 0;
    syn_read_total = 0;
    syn_write_total = 0;
    drain_read_total = 0;
    buf_rd_events = 0;
    events.delete();
    pass_slots.delete();
    pass_redos.delete();
    foreach (redo_fresh[s]) redo_fresh[s] = 1'b0;
    foreach (slot_handed[s]) slot_handed[s] = 1'b0;
    handed_slot_reads = 0;
    free_slots = NUM_SLOTS;
    slots_held = 0;
    slot_event_time = cycle_now;
    free_change_time.delete();
    free_change_value.delete();
    staged_events = 0;
    redecoded_events = 0;
    col_jobs_total = 0;
  endfunction

  // cover point hits as the covergroups see them
  function void cover_block(sam_cover_item item);
    cover_items.push_back(item);
    hits_eps[item.eps == 0 ? 0 : (item.eps < MAX_ERASURES ? 1 : (item.eps == MAX_ERASURES ? 2 : 3))]++;
    hits_end[item.ending]++;
    if (item.ext_error) hits_ext[0]++;
    if (item.ext_erased) hits_ext[1]++;
    if (item.redecoded) hits_redecoded++;
  endfunction

  function void cover_opened(int open_count);
    cover_open.push_back(open_count);
    if (open_count == 2) hits_two_open++;
  endfunction

  // Keep a solver's erasure choice with the decode in progress, which the scoreboard compares
  // with the model once it has decoded the same content.
  // A choice belongs to the decode that sent its column job. Jobs and choices of a column are
  // paired in order, and either may be seen first within the cycle of the job.
  int choice_slots[int][$];
  sam_front_choice choices_waiting[int][$];

  function void on_coljob_taken(int slot, int col);
    if (choices_waiting.exists(col) && choices_waiting[col].size() > 0)
      own_choice(choices_waiting[col].pop_front(), slot);
    else choice_slots[col].push_back(slot);
  endfunction

  function void on_front_choice(sam_front_choice item);
    if (item.choice >= 0) hits_choice[item.solver][item.choice]++;
    if (item.in_e) hits_choice[item.solver][FRONT_INSIDE]++;
    if (item.extension) hits_choice[item.solver][FRONT_EXTENSION]++;
    if (item.dropped) hits_choice[item.solver][FRONT_DROPPED]++;
    if (choice_slots.exists(item.col) && choice_slots[item.col].size() > 0)
      own_choice(item, choice_slots[item.col].pop_front());
    else choices_waiting[item.col].push_back(item);
  endfunction

  function void own_choice(sam_front_choice item, int slot);
    sam_decode_info owner;
    owner = null;
    if (slot < NUM_SLOTS && slot_decode[slot] != null && !slot_decode[slot].ended) owner = slot_decode[slot];
    if (owner == null) begin
      front_unowned++;
      sam_report::fail($sformatf("solver %0d chose the erasures of column %0d outside a decode", item.solver,
                                 item.col));
      return;
    end
    owner.choices.push_back(item);
    choices_recorded++;
    if (item.dropped) begin
      string key;
      key = $sformatf("%0d:%0d", owner.number, item.col);
      dropped_passes[key] = dropped_passes.exists(key) ? dropped_passes[key] + 1 : 1;
    end
  endfunction

  // choices of every solver together, and the most passes one column of a block was dropped in
  function int choice_hits(int kind);
    return hits_choice[0][kind] + hits_choice[1][kind];
  endfunction

  function int most_dropped_passes();
    int most;
    most = 0;
    foreach (dropped_passes[key]) if (dropped_passes[key] > most) most = dropped_passes[key];
    return most;
  endfunction

  function string cover_summary();
    string text;
    text = $sformatf(
        "eps 0/1-31/32/above %0d/%0d/%0d/%0d, ends converged/cap/preempt/deadline/undecoded/dropped %0d/%0d/%0d/%0d/%0d/%0d, vote release on 1/2 columns %0d/%0d, stall solve on 1/2 columns %0d/%0d, extension row in error/erased %0d/%0d, two open blocks %0d, held blocks re-decoded %0d",
        hits_eps[0], hits_eps[1], hits_eps[2], hits_eps[3], hits_end[0], hits_end[1], hits_end[2],
        hits_end[3], hits_end[4], hits_end[5], hits_vote[1], hits_vote[2], hits_stall[1],
        hits_stall[2], hits_ext[0], hits_ext[1], hits_two_open, hits_redecoded);
    for (int s = 0; s < 2; s++) begin
      text = {text, $sformatf(
              ", solver %0d flagged columns below/at/above the limit %0d/%0d/%0d, flags inside E %0d, extension row flagged %0d, dropped %0d",
              s, hits_choice[s][FRONT_BELOW], hits_choice[s][FRONT_AT], hits_choice[s][FRONT_ABOVE],
              hits_choice[s][FRONT_INSIDE], hits_choice[s][FRONT_EXTENSION], hits_choice[s][FRONT_DROPPED])};
    end
    return text;
  endfunction

  function sam_block_events events_of(int unsigned number);
    if (!events.exists(number)) events[number] = new();
    return events[number];
  endfunction

  // syndrome passes, a re-decode pass starts the block's buffer word counts afresh
  function void on_pass_start(int slot, bit redo);
    sam_block_events item;
    pass_slots.push_back(slot);
    pass_redos.push_back(redo);
    if (!slot_known[slot]) return;
    item = events_of(slot_block[slot]);
    if (redo) begin
      item.redo_started = 1'b1;
      item.t_redo_start = cycle_now;
      redo_fresh[slot] = 1'b1;
    end else begin
      item.pass_started = 1'b1;
      item.t_pass_start = cycle_now;
    end
  endfunction

  // a first pass taken beside a running re-pass begins its reads here
  function void on_pass_launch(int slot, bit yield);
    sam_block_events item;
    if (!slot_known[slot]) return;
    item = events_of(slot_block[slot]);
    item.pass_waited = 1'b1;
    item.pass_yield = yield;
    if (yield) pass_yields++;
    item.t_pass_launch = cycle_now;
  endfunction

  function void on_pass_done(bit redo, logic [255:0] replaced);
    sam_block_events item;
    int slot;
    int index;
    if (pass_slots.size() == 0) return;
    // A first pass taken in a yield of a re-pass ends before it, so a pass end belongs to the
    // oldest running pass of its kind.
    index = 0;
    while (index + 1 < pass_slots.size() && pass_redos[index] != redo) index++;
    slot = pass_slots[index];
    pass_slots.delete(index);
    pass_redos.delete(index);
    retain.on_pass_done(slot, redo);
    if (!slot_known[slot]) return;
    item = events_of(slot_block[slot]);
    if (redo) begin
      item.redo_done = 1'b1;
      item.t_redo_done = cycle_now;
      item.replaced = replaced;

      // Take the missing rows of a combined block from the rank rule, because the combine pass has
      // written the rows taken from the retained copy into the slot.
      if (combine_missing.exists(slot_block[slot])) begin
        close_arrived[slot] = ~combine_missing[slot_block[slot]];
        combine_missing.delete(slot_block[slot]);
      end
    end else begin
      item.t_pass_done = cycle_now;
    end
  endfunction

  // An early end belongs to a decode that ended in this or the last few cycles, else to the oldest
  // block still decoding, because preemption and the deadline reach the oldest block first.
  function void on_early();
    sam_decode_info owner;
    owner = null;
    if (last_ended != null && !last_ended.early && cycle_now <= last_ended.t_end + 2) owner = last_ended;
    foreach (ctx_decode[c]) begin
      if (owner == null && ctx_decode[c] != null && ctx_decode[c].t_end == 0) owner = ctx_decode[c];
      else if (owner != null && owner.ended == 0 && ctx_decode[c] != null && ctx_decode[c] != owner
               && older(ctx_decode[c], owner))
        owner = ctx_decode[c];
    end
    if (owner == null) owner = last_decode;
    if (owner == null) begin
      early_unowned++;
      return;
    end
    owner.early = 1'b1;
    retain.on_early(owner.slot);
  endfunction

  // block order of two decodes, by the close of their blocks
  function bit older(sam_decode_info first, sam_decode_info second);
    longint unsigned t_first;
    longint unsigned t_second;
    t_first = events.exists(first.number) ? events[first.number].t_close : first.t_start;
    t_second = events.exists(second.number) ? events[second.number].t_close : second.t_start;
    return t_first < t_second;
  endfunction

  function void on_free_slots(int count);
    retain.on_free_slots(count);
    check_slots_held(count);
    if (count == free_slots) return;
    free_slots = count;
    free_change_time.push_back(cycle_now);
    free_change_value.push_back(count);
  endfunction

  // A slot is free once its descriptor has been sent, the retained slot included, and a block
  // that opens takes one. From the combine decision to the end of the combine pass the retained
  // slot is not free. The count is compared only when none of these happened for a few cycles,
  // and never after write mode was seen, because write blocks take slots unseen here.
  function void check_slots_held(int count);
    int owned;
    if (mode_active || retain.ctrl_mode != mode_active) slot_check_off = 1'b1;
    if (retain.t_owned_change > slot_event_time) slot_event_time = retain.t_owned_change;
    if (slot_check_off || cycle_now <= slot_event_time + 8) return;
    owned = retain.owned && retain.sent ? 1 : 0;
    if (count == NUM_SLOTS - slots_held - owned) return;
    if (slot_count_mismatches == 0)
      sam_report::fail($sformatf("STATUS shows %0d free slots, %0d blocks hold a slot until their descriptors are sent, %0d held by a combine",
                                 count, slots_held, owned));
    slot_count_mismatches++;
    slot_event_time = cycle_now;
  endfunction

  // the last beat of a descriptor leaves on sts
  function void on_desc_sent(desc_t value);
    retain.on_sent(value);
    if (value[DB_WRITE]) slot_check_off = 1'b1;
    if (value[DB_WRITE] || value[DB_DROPPED]) return;
    slots_held--;
    slot_event_time = cycle_now;
  endfunction

  // first cycle at or after a time with fewer than two free slots, 0 when none
  function longint unsigned slots_short_after(longint unsigned since);
    int level;
    level = NUM_SLOTS;
    foreach (free_change_time[i]) begin
      if (free_change_time[i] <= since) level = free_change_value[i];
    end
    if (level < 2) return since;
    foreach (free_change_time[i]) begin
      if (free_change_time[i] > since && free_change_value[i] < 2) return free_change_time[i];
    end
    return 0;
  endfunction

  // outcome of one syndrome invariant check
  function void on_syn_check(sam_syn_check check, int mismatches, int first_col, int first_row,
                             int nonzero);
    string names[3] = '{"column pass start", "row pass start", "decode end"};
    syn_checks[check.kind]++;
    syn_check_corrections += longint'(check.corr_row.size());
    if (check.later_boundary) syn_checks_deferred++;
    if (check.decode != null) begin
      check.decode.syn_checks++;
      if (mismatches > 0) check.decode.syn_check_bad++;
      if (check.kind == SYN_CHECK_END) begin
        check.decode.end_checked = 1'b1;
        check.decode.end_nonzero = nonzero;
      end
    end
    if (mismatches > 0) begin
      syn_check_failures++;
      sam_report::fail($sformatf(
                       "block %0d slot %0d at the %s (h %0d, cycle %0d): %0d codewords whose held syndromes differ from the buffer (first column %0d, first row %0d, %0d corrections taken out)",
                       check.number,
                       check.slot,
                       names[check.kind],
                       check.h,
                       check.t_snap,
                       mismatches,
                       first_col,
                       first_row,
                       check.corr_row.size()
                       ));
    end else begin
      sam_report::pass("syndrome invariant");
    end
  endfunction

  // a re-decode pass that touches the slot starts its word counts afresh
  function void redo_touch(int slot);
    if (!redo_fresh[slot]) return;
    redo_fresh[slot] = 1'b0;
    clear_syn(slot);
  endfunction

  function void clear_syn(int slot);
    syn_nonzero_writes[slot] = 0;
    for (int r = 0; r < NUM_ROWS; r++) row_loads[slot][r] = 0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        syn_reads[slot][r][s]  = 0;
        syn_writes[slot][r][s] = 0;
      end
    end
  endfunction

  function void clear_drain(int slot);
    for (int r = 0; r < NUM_DATA_ROWS; r++) begin
      for (int s = 0; s < NUM_SLICES; s++) drain_reads[slot][r][s] = 0;
    end
    drain_extra[slot] = 0;
  endfunction

  // ingest and slots
  function void on_alloc(int unsigned number, int slot);
    dut_opens.push_back(number);
    dut_open_dropped.push_back(1'b0);
    slots_held++;
    slot_event_time = cycle_now;
    retain.on_open(number, 1'b1, slot);
  endfunction

  function void on_drop(int unsigned number);
    dut_opens.push_back(number);
    dut_open_dropped.push_back(1'b1);
    retain.on_open(number, 1'b0);
  endfunction

  function void on_close(int slot, int unsigned number, logic [255:0] arrived, logic [255:0] exact,
                         logic [31:0] mask, bit erase_off);
    sam_close_info info;
    info = new();
    info.number = number;
    info.slot = slot;
    info.arrived = arrived;
    info.exact = exact;
    info.mask = mask;
    info.erase_off = erase_off;
    info.t_close = cycle_now;
    closes[number].push_back(info);
    retain.on_close(slot, number);
    slot_block[slot] = number;
    slot_known[slot] = 1'b1;
    clear_syn(slot);
    redo_fresh[slot] = 1'b0;
    slot_handed[slot] = 1'b0;
    acc_waiting[slot] = 1'b1;
    acc_start_set[slot] = 1'b0;
    close_arrived[slot] = arrived;
    zero_check_due[slot] = 1'b1;
    events[number] = new();
    events[number].slot = slot;
    events[number].t_close = cycle_now;
  endfunction

  // decoder activity, per context
  function void on_take(int ctx);
    t_take[ctx] = cycle_now;
    takes[ctx]++;
    foreach (ctx_busy[c]) begin
      if (c != ctx && ctx_busy[c]) begin
        overlap_expected++;
        overlap_since_clear++;
      end
    end
    ctx_busy[ctx] = 1'b1;
  endfunction

  function void on_decode_start(int ctx, int slot, int eps, bit ext_erased);
    current = new();
    current.ctx = ctx;
    current.t_bind = t_take[ctx] != 0 ? t_take[ctx] : cycle_now;
    t_ctx_start[ctx] = cycle_now;
    ctx_decode[ctx] = current;
    current.slot = slot;
    current.eps = eps;
    current.ext_erased = ext_erased;
    slot_decode[slot] = current;
    current.number = slot_known[slot] ? slot_block[slot] : 32'hFFFF_FFFF;
    current.t_start = cycle_now;
    current.end_nonzero = -1;
    decodes[current.number].push_back(current);
    last_decode = current;
    if (slot_known[slot]) begin
      sam_block_events item;
      item = events_of(current.number);
      current.redo = item.decodes > 0;
      if (current.redo) begin
        bit busy;
        busy = 1'b0;
        foreach (ctx_decode[c]) if (c != ctx && ctx_decode[c] != null) busy = 1'b1;
        if (busy) redo_beside_busy++;
        else redo_alone++;
      end
      item.decodes++;
      if (!item.decode_started) begin
        item.decode_started = 1'b1;
        item.t_decode_start = cycle_now;
        item.t_bind = current.t_bind;
        item.ctx = ctx;
      end
    end
  endfunction

  // Count an extension row correction as an error only when row 255 is not in E, since an erased
  // row 255 is corrected by the same S0 residual.
  function void on_ext_correction(int slot);
    if (slot >= NUM_SLOTS || slot_decode[slot] == null) return;
    if (!slot_decode[slot].ext_erased) slot_decode[slot].ext_error = 1'b1;
  endfunction

  // Bytes corrected in a cycle as the sequencer counts them, in all. Each decode counts the
  // corrections that reach the buffer for its slot, since those of a finished decode can still
  // trail while its context decodes the next block.
  function void on_corr_counts(int row_count, int col_count);
    row_corr_total += longint'(row_count);
    col_corr_total += longint'(col_count);
  endfunction

  function void on_buffer_correction(int slot, bit by_row);
    if (by_row) corr_stream_row++;
    else corr_stream_col++;
    if (slot >= NUM_SLOTS || slot_decode[slot] == null) return;
    if (by_row) slot_decode[slot].row_corr++;
    else slot_decode[slot].col_corr++;
  endfunction

  function void on_decode_end(int ctx, logic [NUM_COLS-1:0] col_nz, logic [NUM_ROWS-1:0] row_nz);
    sam_decode_info info;
    info = ctx_decode[ctx];
    if (info == null) return;
    info.t_end = cycle_now;
    info.ended = 1'b1;
    info.col_nz_end = col_nz;
    info.row_nz_end = row_nz;
    if (!info.h2_seen) info.t_h2 = cycle_now;
    if (last_ended != null && last_ended != info && last_ended.t_end + 2 >= cycle_now) ends_together++;
    foreach (ctx_decode[c]) begin
      if (c != ctx && ctx_decode[c] != null && !ctx_decode[c].ended && older(ctx_decode[c], info)) begin
        info.younger_first = 1'b1;
        younger_ends_first++;
      end
    end
    last_ended = info;
    ctx_ended_slot[ctx] = info.slot;
    retain.on_decode_end(info.number, info.slot, col_nz == '0 && row_nz == '0);
    if (events.exists(info.number) && !events[info.number].decode_ended) begin
      events[info.number].decode_ended = 1'b1;
      events[info.number].t_decode_end = cycle_now;
      events[info.number].end_clean = col_nz == '0 && row_nz == '0;
    end
    ctx_decode[ctx] = null;
    ctx_busy[ctx] = 1'b0;
    if (current == info) begin
      current = null;
      foreach (ctx_decode[c]) if (ctx_decode[c] != null) current = ctx_decode[c];
    end
  endfunction

  // A combine decision on a re-read whose context already took another block
  function void on_decide(int unsigned number);
    sam_decode_info info;
    decisions_seen++;
    if (!decodes.exists(number) || decodes[number].size() == 0) return;
    info = decodes[number][decodes[number].size()-1];
    if (info.ended && t_ctx_start[info.ctx] > info.t_end) reused_before_decide++;
  endfunction

  // The end of half-iteration 2 is where the context's h reaches 2. The phase counts the passes
  // as the jobs show them: 0 first column pass, 1 first row pass, 2 later passes.
  function void on_h(int ctx, int h);
    sam_decode_info info;
    info = ctx_decode[ctx];
    if (info == null || info.h2_seen || h < 2) return;
    info.h2_seen = 1'b1;
    info.t_h2 = cycle_now;
  endfunction

  function void on_colreq(int ctx);
    sam_decode_info info;
    info = ctx_decode[ctx];
    if (info == null) return;
    info.col_jobs++;
    if (info.phase == 1) info.phase = 2;
  endfunction

  function void on_rowjob(int ctx, row_mode_e mode);
    sam_decode_info info;
    info = ctx_decode[ctx];
    if (info == null) return;
    info.row_jobs++;
    if (info.phase == 0) info.phase = 1;
    else if (info.phase == 1 && mode != ROW_SOLVE) info.phase = 2;
  endfunction

  // A decode that takes the first engine rule: a first decode, not a re-decode, below h 2
  function bit row_first_rule(int ctx, int h);
    return ctx_decode[ctx] != null && !ctx_decode[ctx].redo && h < 2;
  endfunction

  // One cycle of the row job input, with the offers of both contexts and the row results. While
  // a first decode's pass offers, a contest must go to it, and a job of the other context may
  // only be one offered and held at the input in the cycle before.
  function void on_row_cycle(bit offer[NUM_CTX], bit valid, bit ready, int ctx, int h[NUM_CTX],
                             bit result, int result_ctx);
    int other;
    bit take;
    take = valid && ready;
    foreach (h[c]) begin
      if (h[c] != row_pass_h[c]) begin
        row_pass_h[c] = h[c];
        row_pass_jobs[c] = 0;
      end
    end

    // end a pass once its context offers no more jobs
    if (race_ctx >= 0 && race_jobs > 0 && !offer[race_ctx]) begin
      if (race_counted) begin
        row_races++;
        if (race_offering) row_races_offering++;
        if (race_ahead > 0) row_races_ahead++;
        row_race_jobs += race_jobs;
        row_race_other_jobs += race_other_jobs;
        if (race_first_take - race_offer_time > row_race_wait_max)
          row_race_wait_max = race_first_take - race_offer_time;
        row_race_list = {row_race_list, $sformatf(
                         " Context %0d at %0d, %0d jobs, the first taken after %0d cycles with %0d of the other context's %0d jobs of its pass unanswered%s, %0d of the other context taken meanwhile.",
                         race_ctx, race_offer_time, race_jobs, race_first_take - race_offer_time,
                         race_ahead, race_other_before, race_offering ? " and more offered" : "",
                         race_other_jobs)};
      end
      race_ctx = -1;
    end

    // follow a first decode's pass from its first offer
    if (race_ctx < 0) begin
      foreach (offer[c]) begin
        other = NUM_CTX - 1 - c;
        if (race_ctx < 0 && offer[c] && !row_offer_before[c] && row_pass_jobs[c] == 0 &&
            row_first_rule(c, h[c]) && !row_first_rule(other, h[other])) begin
          race_ctx = c;
          race_counted = row_pass_jobs[other] > 0 && (offer[other] || rows_in_flight[other] > 0);
          race_offering = offer[other];
          race_ahead = -1;
          race_offer_time = cycle_now;
          race_first_take = 0;
          race_jobs = 0;
          race_other_jobs = 0;
          race_other_before = row_pass_jobs[other];
          if (row_race_log)
            sam_report::note($sformatf(
                             "row pass of a first decode in context %0d, context %0d at h %0d with %0d row jobs since its boundary, %0d in flight, offering %0d",
                             c, other, h[other], row_pass_jobs[other], rows_in_flight[other], offer[other]));
        end
      end
    end
    if (race_ctx >= 0) begin
      other = NUM_CTX - 1 - race_ctx;
      if (offer[race_ctx] && offer[other] && !row_held_before) begin
        row_first_contests++;
        if (ctx != race_ctx) begin
          row_first_unheld++;
          sam_report::fail($sformatf("row job input given to context %0d against the first decode in context %0d",
                                     ctx, race_ctx));
        end
      end
      if (take && ctx == race_ctx) begin
        if (race_jobs == 0) begin
          race_first_take = cycle_now;
          race_ahead = rows_in_flight[other];
        end
        race_jobs++;
      end else if (take) begin
        race_other_jobs++;
        if (offer[race_ctx] && !(row_held_before && row_held_ctx == ctx)) begin
          row_first_unheld++;
          sam_report::fail($sformatf("row job of context %0d taken ahead of the first decode in context %0d",
                                     ctx, race_ctx));
        end
      end
    end

    // jobs in flight of each context
    if (take) begin
      row_pass_jobs[ctx]++;
      rows_in_flight[ctx]++;
    end
    if (result) rows_in_flight[result_ctx]--;
    row_held_before = valid && !ready;
    row_held_ctx = ctx;
    row_offer_before = offer;
  endfunction

  // The first column request of a first decode, offered by its context before the engine priority
  // picks between the contexts
  function void on_col_offer(int ctx);
    sam_decode_info info;
    int slot;
    info = ctx_decode[ctx];
    if (info == null || info.phase != 0 || info.redo || !events.exists(info.number)) return;
    if (events[info.number].first_request_seen) return;
    slot = info.slot;
    events[info.number].first_request_seen = 1'b1;
    events[info.number].t_first_request = cycle_now;
    events[info.number].t_request_start = acc_start_set[slot] ? acc_start[slot] : cycle_now;
  endfunction

  // syndromes of the first column pass, as the syndrome pass left them
  function void on_coljob(int ctx, int slot, int col, csyn_vec_t syn, row_map_t flags);
    sam_decode_info info;
    col_jobs_total++;
    on_coljob_taken(slot, col);
    info = ctx_decode[ctx];
    if (info == null || info.phase != 0) return;
    info.first_syn[col] = syn;
    info.first_flags[col] = flags;
    if (!info.redo && events.exists(info.number) && !events[info.number].first_job_seen) begin
      events[info.number].first_job_seen = 1'b1;
      events[info.number].t_first_job = cycle_now;
      events[info.number].t_acc_start = acc_start_set[slot] ? acc_start[slot] : cycle_now;
      acc_waiting[slot] = 1'b0;
    end
  endfunction

  // one cycle of the rule's start condition for every closed block still before its first job
  function void acc_cycle();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      bit own;
      bit other_load;
      if (!acc_waiting[s] || acc_start_set[s]) continue;
      own = slot_known[s] && events.exists(slot_block[s]) && events[slot_block[s]].decode_started;
      other_load = 1'b0;
      for (int o = 0; o < NUM_SLOTS; o++) if (o != s && load_active[o]) other_load = 1'b1;
      if ((own || !ctx_busy[0] || !ctx_busy[NUM_CTX-1]) && !other_load) begin
        acc_start[s] = cycle_now;
        acc_start_set[s] = 1'b1;
      end
    end
  endfunction

  // missing rows of the slot read as zero in the buffer when its first decode starts
  function void on_zero_check(int slot, int rows, int bad, int first_row);
    zero_checks++;
    zero_rows_checked += rows;
    if (bad > 0) begin
      zero_check_bad++;
      sam_report::fail($sformatf(
                       "slot %0d block %0d: %0d of %0d missing rows not zero in the buffer at the decode start (first row %0d)",
                       slot, slot_block[slot], bad, rows, first_row));
    end
  endfunction

  function void on_row_status_req(int slot);
    if (slot < NUM_SLOTS) load_active[slot] = 1'b1;
  endfunction

  function void on_row_status(int slot, int row, gf_t s1, gf_t s2);
    if (slot >= NUM_SLOTS) return;
    if (row == NUM_ROWS - 1) load_active[slot] = 1'b0;
    redo_touch(slot);
    row_s1[slot][row] = s1;
    row_s2[slot][row] = s2;
    if (row_loads[slot][row] < 100) row_loads[slot][row]++;
  endfunction


  // drain hand-off
  function void on_handoff(bit is_drop, int slot, desc_t desc);
    sam_handoff item;
    item = new();
    item.is_drop = is_drop;
    item.slot = slot;
    item.desc = desc;
    item.t_handoff = cycle_now;
    handoffs.push_back(item);
    handoffs_now.push_back(item);
    if (!is_drop) begin
      clear_drain(slot);
      slot_handed[slot] = 1'b1;
    end
  endfunction

  // One cycle of the register port and the status events. IRQ_STATUS, IRQ_EN and the queue are
  // kept cycle by cycle, so a read, the irq pin and every same-cycle collision are checked.
  function void on_regs_cycle(logic done, logic write, logic [11:0] addr, logic [31:0] wdata,
                              logic [3:0] strb, logic [31:0] rdata, logic irq, logic rec_valid,
                              logic [127:0] rec, logic [IRQ_BITS-1:0] status_events, logic stats_clear);
    logic [IRQ_BITS-1:0] set;
    logic [IRQ_BITS-1:0] clear;
    bit pop;
    logic [IRQ_BITS-1:0] entry_irq_status;
    logic [IRQ_BITS-1:0] entry_irq_en;
    logic [127:0] entry_bsq_head;
    int entry_bsq_size;
    int entry_queue_ovf_count;
    retention_cycle(done, write, addr, wdata, strb, rdata);
    if (done && write && addr == REG_ACCUM && strb[0]) accum_enable = wdata[0];
    if (regs_unchecked) return;

    // keep the state before this edge for the read whose setup phase is this cycle
    entry_irq_status = irq_status;
    entry_irq_en = irq_en;
    entry_bsq_head = bsq.size() > 0 ? bsq[0] : '0;
    entry_bsq_size = bsq.size();
    entry_queue_ovf_count = queue_ovf_count;

    // irq follows the state before this edge
    if (irq != |(irq_status & irq_en)) begin
      sam_report::fail($sformatf(
                       "irq %0d with IRQ_STATUS %02h and IRQ_EN %02h", irq, irq_status, irq_en));
    end
    if (irq) irq_high_cycles++;
    if (!irq && (irq_status & ~irq_en) != 0) irq_masked_cycles++;
    // reads return the state of their setup phase, the cycle before this one
    if (done && !write) begin
      logic [31:0] want;
      bit known;
      known = 1'b1;
      case (addr)
        REG_IRQ_EN: want = 32'(setup_irq_en);
        REG_IRQ_STATUS: want = 32'(setup_irq_status);
        REG_BSQ_DATA0, REG_BSQ_DATA0 + 4, REG_BSQ_DATA0 + 8, REG_BSQ_DATA0 + 12: begin
          want = setup_bsq_size > 0 ? setup_bsq_head[32*((addr-REG_BSQ_DATA0)/4)+:32] : 32'h0;
        end
        REG_CNT_QUEUE_OVF: want = setup_queue_ovf_count;
        default: known = 1'b0;
      endcase
      if (addr == REG_STATUS) begin
        sam_report::check(int'(rdata[12:8]) == setup_bsq_size, $sformatf(
                          "STATUS queue level %0d, shadow %0d", rdata[12:8], setup_bsq_size));
        shadow_reads++;
        if (pop_push_pending && int'(rdata[12:8]) == setup_bsq_size) pop_push_verified++;
        pop_push_pending = 1'b0;
      end
      if (addr == REG_IRQ_STATUS) begin
        for (int b = 0; b < IRQ_BITS; b++) if (w1c_pending[b] && rdata[b]) w1c_verified++;
        w1c_pending = '0;
      end
      if (known) begin
        sam_report::check(rdata == want, $sformatf(
                          "register %03h reads %08h, shadow %08h", addr, rdata, want));
        shadow_reads++;
      end
    end

    // queue push and pop, both carried out in one cycle
    set = status_events;
    if (status_events[IRQ_REDECODED]) redecoded_events++;
    pop = done && write && addr == REG_BSQ_POP;
    if (pop && rec_valid) begin
      pop_push_same_cycle++;
      pop_push_pending = 1'b1;
      if (bsq.size() == BSQ_DEPTH) pop_push_full++;
    end
    if (pop && bsq.size() > 0) void'(bsq.pop_front());
    if (rec_valid) begin
      if (last_decode != null && !last_decode.pushed) begin
        last_decode.pushed = 1'b1;
        push_latency = cycle_now - last_decode.t_start;
      end
      if (t_last_push != 0 && cycle_now - t_last_push <= PUSH_GAP_MAX) push_gap = cycle_now - t_last_push;
      t_last_push = cycle_now;
      rec_pushes.push_back(rec);
      if (bsq.size() < BSQ_DEPTH) begin
        bsq.push_back(rec);
        set[IRQ_RECORD] = 1'b1;
      end else begin
        set[IRQ_QUEUE_OVF] = 1'b1;
        queue_ovf_count++;
        queue_overflows++;
      end
      if (rec[DB_FAILED]) set[IRQ_FAILED] = 1'b1;
    end
    if (stats_clear) begin
      queue_ovf_count = 0;
      overlap_since_clear = 0;
    end

    // write one to clear, a set in the same cycle wins
    clear = '0;
    if (done && write && addr == REG_IRQ_STATUS) begin
      if (strb[0]) clear[7:0] = wdata[7:0];
      if (strb[1]) clear[IRQ_BITS-1:8] = wdata[IRQ_BITS-1:8];
    end
    for (int b = 0; b < IRQ_BITS; b++) begin
      if (clear[b] && set[b]) begin
        w1c_collisions[b]++;
        w1c_pending[b] = 1'b1;
      end else if (clear[b]) begin
        w1c_pending[b] = 1'b0;
      end
    end
    irq_status = (irq_status & ~clear) | set;
    if (done && write && addr == REG_IRQ_EN) begin
      if (strb[0]) irq_en[7:0] = wdata[7:0];
      if (strb[1]) irq_en[IRQ_BITS-1:8] = wdata[IRQ_BITS-1:8];
      irq_en_writes++;
    end

    setup_irq_status = entry_irq_status;
    setup_irq_en = entry_irq_en;
    setup_bsq_head = entry_bsq_head;
    setup_bsq_size = entry_bsq_size;
    setup_queue_ovf_count = entry_queue_ovf_count;
  endfunction

  // retention in the order of one cycle
  function void retention_cycle(logic done, logic write, logic [11:0] addr, logic [31:0] wdata,
                                logic [3:0] strb, logic [31:0] rdata);
    retain.mode_active = mode_active;
    retain.cycle(done, write, addr, wdata, strb, rdata, handoffs_now);
    handoffs_now.delete();
  endfunction

  // Cycle of the next record push, else 0. Records handed to the drain together follow each other
  // at a steady gap. The first of a group is predicted from the start of the last decode, when
  // blocks take the same time from decode start to push.
  function longint unsigned next_push_time();
    longint unsigned in_group;
    longint unsigned by_decode;
    in_group = push_gap != 0 && t_last_push + push_gap > cycle_now ? t_last_push + push_gap : 0;
    by_decode = 0;
    if (push_latency != 0 && last_decode != null && !last_decode.pushed
        && last_decode.t_start + push_latency > cycle_now)
      by_decode = last_decode.t_start + push_latency;
    if (in_group == 0 || by_decode != 0 && by_decode < in_group) return by_decode;
    return in_group;
  endfunction

  function int w1c_collision_total();
    int total;
    total = 0;
    foreach (w1c_collisions[b]) total += w1c_collisions[b];
    return total;
  endfunction

  // buffer words
  function void on_buf_rd();
    buf_rd_events++;
    last_buf_rd = cycle_now;
  endfunction

  function void on_syn_read(int slot, int slice, int row, word_t data);
    syn_read_total++;
    last_syn_read = cycle_now;
    if (slot >= NUM_SLOTS || slice >= NUM_SLICES) return;

    // Keep a combine's reads of the retained copy out of that block's own pass counts, because
    // its descriptor can still be waiting on a stalled host.
    if (slot_handed[slot]) begin
      handed_slot_reads++;
      return;
    end
    redo_touch(slot);
    syn_word[slot][row][slice] = data;
    if (syn_reads[slot][row][slice] < 100) syn_reads[slot][row][slice]++;
  endfunction

  function void on_syn_write(int slot, int slice, int row, word_t data);
    if (slot >= NUM_SLOTS || slice >= NUM_SLICES) return;
    redo_touch(slot);
    syn_write_total++;
    if (data != '0) syn_nonzero_writes[slot]++;
    if (syn_writes[slot][row][slice] < 100) syn_writes[slot][row][slice]++;
  endfunction

  function void on_drain_read(int slot, int slice, int row, word_t data);
    drain_read_total++;
    last_drain_read = cycle_now;
    if (slot >= NUM_SLOTS || slice >= NUM_SLICES) return;
    if (row >= NUM_DATA_ROWS) begin
      drain_extra[slot]++;
      return;
    end
    drain_word[slot][row][slice] = data;
    if (drain_reads[slot][row][slice] < 100) drain_reads[slot][row][slice]++;
  endfunction
endclass

sam_probe_hub hub = new();
