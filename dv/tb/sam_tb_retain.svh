// Retention reference

// cycles by which RETAIN_STATUS may trail an event inside the sequencer
localparam int STATUS_EVENT_LAG = 2;

// combine budgets of the interface specification
localparam int COMBINE_MAP_CYCLES = 256;
localparam int COMBINE_EXTRA_CYCLES = 64;

class sam_handoff;
  bit is_drop;
  int slot;
  desc_t desc;
  longint unsigned t_handoff;

  // retention as the reference judged it at the hand-off
  bit retained_want;
  bit reread;
  bit combine_allowed;
  bit combine_from_dut;
  longint unsigned t_decide;
  bit retained_valid;
  int unsigned retained_number;
endclass

// one re-read of the armed copy, from its opening to its hand-off
class sam_reread;
  int serial;
  int unsigned number;
  int slot = -1;
  int decodes;
  bit failed;
  bit early;
  bit decided;
  bit combine;
  bit from_dut;
  longint unsigned t_decide;
endclass

// one decode, and whether a block taking the last free slot should end it early
class sam_preempt_call;
  int unsigned number;
  int slot;
  longint unsigned t_start;
  bit predicted;
  bit uncertain;
  longint unsigned t_predicted;
  int h_predicted;
  int unsigned opener;
  bit ended;
endclass

// one run of the syndrome pass engine
class sam_pass_run;
  int slot;
  bit redo;
  bit combine;
  int unsigned number;
  longint unsigned t_start;
  longint unsigned t_first_read;
  longint unsigned t_last_copy;
  longint unsigned t_last_request;
  int refused;

  // yields to first passes, and the cycles held for them in all and after the first read
  int yields;
  longint unsigned t_hold;
  longint unsigned yielded;
  longint unsigned yielded_reads;
endclass

class sam_retain_ref;
  // state as the registers show it
  bit enable = 1'b1;
  bit valid;
  bit armed;
  bit owned;
  int unsigned number;
  int slot = -1;
  bit flush_since_handoff;
  bit reread_opened;

  // the retained block's descriptor: its slot drains like any other until the descriptor is sent
  desc_t desc;
  bit sent;
  longint unsigned t_sent;

  // re-reads in open order, and the one whose combine holds the retained slot
  sam_reread rereads[$];
  sam_reread combining;
  longint unsigned t_owned_change;
  bit ignored[string];

  // ingest order: newest block opened since reset or the last flush, slot holders in open order
  bit newest_valid;
  int unsigned newest_number;
  int open_serial;
  int held_serials[$];
  int unsigned held_numbers[$];
  int slots_held;
  longint unsigned t_last_send;

  // CTRL commands whose access phase ended in the previous cycle, which act in this one
  bit command_arm;
  bit command_release;
  bit command_flush;
  bit register_write_now;

  // decision of the sequencer in this cycle
  bit decide_now;
  bit decide_combine;
  int unsigned decide_block;

  // RETAIN_STATUS at the end of each recent cycle, and whether a CTRL command changed it then
  logic [31:0] word_history[$];
  bit command_history[$];
  bit command_changed;

  // register side
  bit ctrl_mode;
  bit mode_active;
  longint unsigned take_watch;
  int unsigned take_number;
  int take_slot = -1;
  bit status_zero_seen;

  // counters since the last reset
  int cnt_retained;
  int cnt_combined;
  int cnt_combined_clean;
  int cnt_freed;

  // figures over the whole test
  int releases[string];
  int status_reads;
  int status_late;
  int combines;
  int combines_refused;
  int decisions;
  int decisions_from_dut;

  // free slots as the preemption and hold rules count them, from each time on
  longint unsigned free_time[$];
  int free_value[$];

  // the decoder and the preemption rule
  sam_preempt_call decoder_calls[NUM_CTX];
  sam_preempt_call calls[int unsigned];
  int decoder_h[NUM_CTX];
  int preempts_predicted;
  int preempts_uncertain;
  int preempts_seen;
  int retained_takes;
  int preempts_by_take;

  // pass engine and the combine bounds
  sam_pass_run passes[$];
  sam_pass_run reading;
  sam_pass_run held_run;
  longint unsigned combine_yielded[int unsigned];
  int combine_yields;
  longint unsigned combine_yielded_max;
  longint unsigned first_pass_net[NUM_SLOTS];
  longint unsigned first_pass_time[NUM_SLOTS];
  bit first_pass_seen[NUM_SLOTS];
  bit map_waiting;
  longint unsigned t_map_from;
  longint unsigned map_max;
  int combine_checks;
  longint unsigned combine_net_max;
  longint unsigned combine_margin_min = 64'hFFFF_FFFF;
  longint unsigned combine_lead_max;
  longint unsigned repass_lead_max;
  int repass_runs;

  function void reset();
    enable = 1'b1;
    valid = 1'b0;
    armed = 1'b0;
    owned = 1'b0;
    number = 0;
    slot = -1;
    flush_since_handoff = 1'b0;
    sent = 1'b0;
    t_sent = 0;
    reread_opened = 1'b0;
    rereads.delete();
    combining = null;
    t_owned_change = cycle_now;
    newest_valid = 1'b0;
    held_serials.delete();
    held_numbers.delete();
    slots_held = 0;
    t_last_send = 0;
    command_arm = 1'b0;
    command_release = 1'b0;
    command_flush = 1'b0;
    register_write_now = 1'b0;
    decide_now = 1'b0;
    word_history.delete();
    command_history.delete();
    command_changed = 1'b0;
    ctrl_mode = 1'b0;
    take_watch = 0;
    take_slot = -1;
    cnt_retained = 0;
    cnt_combined = 0;
    cnt_combined_clean = 0;
    cnt_freed = 0;
    free_time.delete();
    free_value.delete();
    note_free();
    foreach (decoder_calls[c]) decoder_calls[c] = null;
    calls.delete();
    passes.delete();
    reading = null;
    held_run = null;
    foreach (first_pass_seen[s]) first_pass_seen[s] = 1'b0;
    map_waiting = 1'b0;
  endfunction

  function logic [31:0] status_word();
    if (!valid) return 32'h0;
    return {16'(number), 13'h0, owned, armed, 1'b1};
  endfunction

  // While the combine holds the retained slot every other cause is ignored.
  function void release_cause(string name);
    if (!valid) return;
    if (owned) begin
      if (!ignored.exists(name))
        sam_report::note($sformatf("retention: %s ignored, the combine holds block %0d", name, number));
      ignored[name] = 1'b1;
      return;
    end
    valid = 1'b0;
    armed = 1'b0;
    slot = -1;
    cnt_freed++;
    status_zero_seen = 1'b0;
    count_release(name);
    sam_report::note($sformatf("retention: block %0d released (%s)", number, name));
  endfunction

  function void count_release(string name);
    if (releases.exists(name)) releases[name]++;
    else releases[name] = 1;
  endfunction

  // Free slots for the preemption and hold rules. The retained slot counts as free once its
  // descriptor has been sent, until a combine takes it.
  function int free_for_rules();
    return NUM_SLOTS - slots_held - (owned && sent ? 1 : 0);
  endfunction

  function void note_free();
    int value;
    value = free_for_rules();
    if (free_value.size() > 0 && free_value[free_value.size()-1] == value) return;
    free_time.push_back(cycle_now);
    free_value.push_back(value);
  endfunction

  // first cycle at or after a time with fewer than two slots free by the rules, 0 when none
  function longint unsigned short_after(longint unsigned since);
    int level;
    level = NUM_SLOTS;
    foreach (free_time[i]) if (free_time[i] <= since) level = free_value[i];
    if (level < 2) return since;
    foreach (free_time[i]) if (free_time[i] > since && free_value[i] < 2) return free_time[i];
    return 0;
  endfunction

  // decodes as each context runs them
  function void on_decoder_start(int ctx, int slot, int unsigned block);
    sam_preempt_call call;
    call = new();
    call.number = block;
    call.slot = slot;
    call.t_start = cycle_now;
    calls[block] = call;
    decoder_calls[ctx] = call;
  endfunction

  function void on_decoder_end(int ctx);
    if (decoder_calls[ctx] != null) decoder_calls[ctx].ended = 1'b1;
  endfunction

  // the context whose decode holds the oldest slot-holding block, -1 when neither does
  function int oldest_decoder();
    if (held_numbers.size() == 0) return -1;
    foreach (decoder_calls[c]) begin
      if (decoder_calls[c] != null && !decoder_calls[c].ended && decoder_calls[c].number == held_numbers[0])
        return c;
    end
    return -1;
  endfunction

  // The last decode of a block in a slot that started before a time, null when none
  function sam_preempt_call preempt_call(int unsigned block, int where, longint unsigned t_latest);
    if (!calls.exists(block)) return null;
    if (calls[block].slot != where || calls[block].t_start > t_latest) return null;
    return calls[block];
  endfunction

  // A block that takes the last free slot ends the decode at its next pass boundary when no block
  // that opened before the decoding one still holds a slot. Openings near a send, a decode start
  // or a change of the combine's hold on the retained slot can be judged either way.
  function void judge_preempt(int unsigned block, bit takes_retained);
    sam_preempt_call call;
    bit oldest;
    int ctx;
    if (free_for_rules() > 1) return;
    foreach (decoder_calls[c]) begin
      call = decoder_calls[c];
      if (call == null || call.ended) continue;
      if (cycle_now <= t_last_send + SENT_STATUS_LAG || cycle_now <= call.t_start + 4
          || cycle_now < t_owned_change + 8) begin
        if (!call.uncertain) preempts_uncertain++;
        call.uncertain = 1'b1;
      end
    end
    if (free_for_rules() != 0) return;
    ctx = oldest_decoder();
    if (ctx < 0) return;
    call = decoder_calls[ctx];
    oldest = slots_held == held_serials.size();
    if (!oldest || call.predicted) return;
    call.predicted = 1'b1;
    call.t_predicted = cycle_now;
    call.h_predicted = decoder_h[ctx];
    call.opener = block;
    preempts_predicted++;
    if (takes_retained) preempts_by_take++;
    sam_report::note($sformatf("slots: block %0d takes the last free slot, block %0d decoding at h %0d is to be preempted",
                               block, call.number, call.h_predicted));
  endfunction

  // PREEMPT raised by the sequencer for the decode in progress or the one that just ended
  function void on_preempt();
    sam_preempt_call call;
    int h;
    call = null;
    h = 0;
    preempts_seen++;
    foreach (decoder_calls[c]) begin
      if (decoder_calls[c] == null) continue;
      if (call == null || decoder_calls[c].predicted || decoder_calls[c].uncertain) begin
        call = decoder_calls[c];
        h = decoder_h[c];
      end
    end
    if (call == null) begin
      sam_report::fail("PREEMPT with no decode seen");
      return;
    end
    if (call.predicted || call.uncertain) return;
    sam_report::fail($sformatf(
                     "block %0d preempted at h %0d, but no block took the last free slot while it was the oldest block holding a slot (%0d slots free by the rules, %0d held, block %0d retained %0d sent %0d combining %0d)",
                     call.number, h, free_for_rules(), slots_held, number, valid, sent, owned));
  endfunction

  // One cycle of the syndrome pass engine: the combine's request, pass starts, launches and ends,
  // and the buffer requests of the pass that is reading
  function void on_pass_cycle(bit start_valid, bit start_ready, int start_slot, bit start_redo, bit done,
                              bit done_redo, bit launch, bit yield, bit req_valid, bit req_ready,
                              bit req_write, int req_slot);
    sam_pass_run run;
    bit combine_slot;
    longint unsigned wait_cycles;
    int index;
    combine_slot = owned && combining != null && start_slot == combining.slot;

    // The source map ends with the request of the combine pass. Only one pass runs at a time, so
    // the budget counts from the end of a pass that was running at the decision.
    if (map_waiting && passes.size() > 0) t_map_from = cycle_now;
    if (start_valid && start_redo && combine_slot && map_waiting) begin
      map_waiting = 1'b0;
      wait_cycles = cycle_now - t_map_from;
      if (wait_cycles > map_max) map_max = wait_cycles;
      sam_report::check(wait_cycles <= COMBINE_MAP_CYCLES, $sformatf(
                        "block %0d: combine pass requested %0d cycles after the combine decision or the end of the pass then running, the source map may take %0d",
                        combining.number, wait_cycles, COMBINE_MAP_CYCLES));
    end

    // A first pass taken beside a re-pass begins here. In a yield the re-pass has held its
    // requests since the cycle after its last accepted one, its start or its last resume.
    if (launch) begin
      index = oldest_pass(1'b0);
      if (index < 0) begin
        sam_report::fail("first pass launched beside a re-pass, but none was taken");
      end else begin
        if (yield && (reading == null || !reading.redo || held_run != null)) begin
          sam_report::fail("yield to a first pass with no re-pass reading");
        end else if (yield) begin
          held_run = reading;
          held_run.yields++;
          held_run.t_hold = held_run.t_last_request + 1;
        end
        reading = passes[index];
      end
    end

    // Time the reads of a pass from its first read, net of requests the buffer refused. The
    // staged rows that a re-pass copies come before the first read.
    if (reading != null && req_valid) begin
      run = reading;
      if (held_run != null && (req_slot == held_run.slot || held_run.combine && req_slot == slot)) begin
        sam_report::fail($sformatf("first pass of slot %0d requested slot %0d during a yield of the pass of slot %0d",
                                   run.slot, req_slot, held_run.slot));
      end
      if (!req_write && run.t_first_read == 0) run.t_first_read = cycle_now;
      if (req_write && run.t_first_read == 0) run.t_last_copy = cycle_now;
      if (!req_ready && run.t_first_read != 0) run.refused++;
      if (req_ready) run.t_last_request = cycle_now;
    end

    // A pass end belongs to the oldest pass of its kind. The end of a first pass in a yield
    // resumes the re-pass, and the held cycles up to the cycle after that end are left out.
    if (done) begin
      index = oldest_pass(done_redo);
      if (index >= 0) begin
        run = passes[index];
        passes.delete(index);
        if (held_run != null && run == reading && !done_redo) begin
          held_run.yielded += cycle_now + 1 - held_run.t_hold;
          if (held_run.t_first_read != 0) held_run.yielded_reads += cycle_now + 1 - held_run.t_hold;
          reading = held_run;
          reading.t_last_request = cycle_now;
          held_run = null;
        end else if (run == reading) begin
          reading = passes.size() > 0 ? passes[0] : null;
        end
        pass_end(run);
      end
    end

    if (start_valid && start_ready) begin
      run = new();
      run.slot = start_slot;
      run.redo = start_redo;
      run.combine = start_redo && combine_slot;
      run.number = combining != null ? combining.number : 0;
      run.t_start = cycle_now;
      run.t_last_request = cycle_now;
      passes.push_back(run);
      if (reading == null) reading = run;
    end
  endfunction

  // index of the oldest pass in flight of one kind, or -1
  function int oldest_pass(bit redo);
    foreach (passes[i]) if (passes[i].redo == redo) return i;
    return -1;
  endfunction

  // A combine pass may take COMBINE_EXTRA_CYCLES more than a re-pass of the same slot, less the
  // cycles it held for yields. The reads of that re-pass are timed by the slot's own full first
  // pass, which read the same slot, or by BLOCK_WORDS cycles after an accumulated first pass.
  function void pass_end(sam_pass_run run);
    longint unsigned net;
    longint unsigned first_net;
    if (run.t_first_read == 0) begin
      if (run.combine) sam_report::fail($sformatf("combine pass of slot %0d read nothing", run.slot));
      return;
    end
    net = cycle_now - run.t_first_read - longint'(run.refused) - run.yielded_reads;
    if (!run.redo) begin
      first_pass_net[run.slot] = net;
      first_pass_time[run.slot] = cycle_now - run.t_start;
      first_pass_seen[run.slot] = 1'b1;
      return;
    end
    if (!run.combine) begin
      repass_runs++;
      if (run.t_first_read - run.t_start > repass_lead_max) repass_lead_max = run.t_first_read - run.t_start;
      return;
    end
    combine_checks++;
    combine_yielded[run.number] = run.yielded;
    combine_yields += run.yields;
    if (run.yielded > combine_yielded_max) combine_yielded_max = run.yielded;
    if (run.t_first_read - run.t_start > combine_lead_max) combine_lead_max = run.t_first_read - run.t_start;
    // An accumulated block has no full first pass, so its slot is timed by the words a full pass
    // reads, one per cycle.
    first_net = first_pass_seen[run.slot] ? first_pass_net[run.slot] : longint'(BLOCK_WORDS);
    if (net > combine_net_max) combine_net_max = net;
    if (first_net + COMBINE_EXTRA_CYCLES >= net && first_net + COMBINE_EXTRA_CYCLES - net < combine_margin_min)
      combine_margin_min = first_net + COMBINE_EXTRA_CYCLES - net;
    sam_report::check(net <= first_net + COMBINE_EXTRA_CYCLES, $sformatf(
                      "combine pass of slot %0d reads for %0d cycles (%0d refused by the buffer and %0d held for %0d yields left out), the first pass of the slot for %0d, at most %0d more allowed",
                      run.slot, net, run.refused, run.yielded_reads, run.yields, first_net, COMBINE_EXTRA_CYCLES));
    sam_report::note($sformatf("combine pass of slot %0d: %0d cycles from start to end with %0d held for %0d yields, %0d to the first read (%0d after the last staged-row write), reads %0d cycles net, first pass of the slot %0d cycles and %0d net",
                               run.slot, cycle_now - run.t_start, run.yielded, run.yields, run.t_first_read - run.t_start,
                               run.t_first_read - (run.t_last_copy != 0 ? run.t_last_copy : run.t_start), net,
                               first_pass_time[run.slot], first_net));
  endfunction

  // follow a re-read of the retained number from its opening with a slot
  function void add_reread(int unsigned block);
    sam_reread item;
    item = new();
    item.serial = open_serial;
    item.number = block;
    rereads.push_back(item);
  endfunction

  function sam_reread reread_in_slot(int where);
    foreach (rereads[i]) if (rereads[i].slot == where) return rereads[i];
    return null;
  endfunction

  function sam_reread reread_at_head();
    if (held_serials.size() == 0) return null;
    foreach (rereads[i]) if (rereads[i].serial == held_serials[0]) return rereads[i];
    return null;
  endfunction

  // A block opens in ingest, with a slot or dropped. The probe gives the slot that the sequencer
  // offers in the cycle of the opening, so a take of the retained slot is seen in its own cycle and
  // releases the copy ahead of any hand-off of that cycle.
  function void on_open(int unsigned block, bit with_slot, int open_slot = -1);
    int delta;
    bit takes_retained;
    bit reposition;
    reposition = newest_valid && signed_delta(block, newest_number) <= -LATE_WINDOW;
    newest_valid = 1'b1;
    newest_number = block;
    if (with_slot) begin
      takes_retained = valid && open_slot == slot;
      if (takes_retained && (!sent || owned)) begin
        sam_report::fail($sformatf("block %0d opens in slot %0d, which holds retained block %0d (descriptor sent %0d, combining %0d)",
                                   block, open_slot, number, sent, owned));
      end
      if (takes_retained) retained_takes++;
      held_serials.push_back(open_serial);
      held_numbers.push_back(block);
      slots_held++;
      take_watch = cycle_now;
      note_free();
      judge_preempt(block, takes_retained);
      if (takes_retained && !owned) begin
        release_cause("a block took the retained slot");
        take_number = block;
        take_slot = open_slot;
      end
    end
    if (valid && !owned) begin
      delta = signed_delta(block, number);
      if (!armed) begin
        if (flush_since_handoff) release_cause("a block opened after a flush");
        else if (reposition) release_cause("a block opened by a reposition");
      end else if (block == number) begin
        reread_opened = 1'b1;
        if (with_slot) begin
          add_reread(block);
          sam_report::note($sformatf("retention: re-read of block %0d opens (%0d pending)", block,
                                     rereads.size()));
        end
      end else if (delta >= 1 && !reread_opened) begin
        release_cause("a block above it opened while armed");
      end
    end else if (valid && armed && block == number && with_slot) begin
      // a re-read opening during the combine finds no copy at its own decision
      add_reread(block);
    end
    open_serial++;
  endfunction

  // Once its descriptor has been sent, STATUS counts the retained slot as free, and a take of it
  // has already released the copy. STATUS follows a send or an opening a few cycles late.
  function void on_free_slots(int free_slots);
    bit opened_since;
    if (!valid || !sent || owned || free_slots != 0) return;
    opened_since = take_watch != 0 && take_watch >= t_sent && cycle_now <= take_watch + 8;
    if (opened_since || cycle_now < t_sent + SENT_STATUS_LAG) return;
    if (cycle_now < t_owned_change + 8) return;
    if (!status_zero_seen) begin
      sam_report::fail($sformatf("STATUS shows no free slot with block %0d retained in slot %0d and no block taking it",
                                 number, slot));
    end
    status_zero_seen = 1'b1;
  endfunction

  // The block that opened in the retained slot closes in it. A re-read learns its slot at its close.
  function void on_close(int close_slot, int unsigned block);
    foreach (rereads[i]) begin
      if (rereads[i].slot < 0 && rereads[i].number == block) begin
        rereads[i].slot = close_slot;
        break;
      end
    end
    if (take_slot < 0 || block != take_number) return;
    sam_report::check(close_slot == take_slot, $sformatf(
                      "block %0d closes in slot %0d, it opened in the retained slot %0d", block,
                      close_slot, take_slot));
    take_slot = -1;
  endfunction

  // the last beat of a descriptor leaves on sts
  function void on_sent(desc_t value);
    if (!value[DB_WRITE] && !value[DB_DROPPED]) begin
      slots_held--;
      t_last_send = cycle_now;
    end
    note_free();
    if (!valid || sent || value !== desc) return;
    sent = 1'b1;
    t_sent = cycle_now;
    note_free();
    sam_report::note($sformatf("retention: descriptor of block %0d sent, slot %0d counts as free", number, slot));
  endfunction

  // Any decode of a re-read that ends clean frees the copy, a failed first decode leads to the decision.
  function void on_decode_end(int unsigned block, int decode_slot, bit clean);
    sam_reread item;
    item = reread_in_slot(decode_slot);
    if (item == null || item.number != block) return;
    item.decodes++;
    if (clean) begin
      if (valid && number == block && !owned) release_cause("the re-read ended clean");
      return;
    end
    if (item.decodes == 1) item.failed = 1'b1;
  endfunction

  // a decode ended at a pass boundary by PREEMPT or DEADLINE
  function void on_early(int decode_slot);
    sam_reread item;
    item = reread_in_slot(decode_slot);
    if (item != null && !item.decided) item.early = 1'b1;
  endfunction

  // the combine pass is the re-read's re-pass, and its end frees the retained slot
  function void on_pass_done(int pass_slot, bit redo);
    if (!owned || !redo || combining == null || pass_slot != combining.slot) return;
    valid = 1'b0;
    armed = 1'b0;
    owned = 1'b0;
    slot = -1;
    t_owned_change = cycle_now;
    note_free();
    count_release("its combine");
    sam_report::note($sformatf("retention: combine pass of block %0d ended, retained slot freed", number));
    combining = null;
  endfunction

  // the sequencer's decision, taken from the half cycle before this edge
  function void on_decide(bit combine, int unsigned block);
    decide_now = 1'b1;
    decide_combine = combine;
    decide_block = block;
  endfunction

  // The combine needs an armed copy after the releases of this cycle and a slot other than the
  // retained one free after the openings of this cycle. A descriptor sent in the last few cycles
  // may not have freed its slot yet, and then the sequencer's own choice is taken.
  function void decide();
    sam_reread item;
    int other_free;
    bit want;
    bit want_late;
    decide_now = 1'b0;
    decisions++;
    item = reread_at_head();
    if (item == null || item.number != decide_block) begin
      sam_report::fail($sformatf("combine decision for block %0d, which is no re-read of an armed copy at the head of block order",
                                 decide_block));
      return;
    end
    sam_report::check(item.failed && !item.early && item.decodes == 1 && !item.decided, $sformatf(
                      "combine decision for block %0d after %0d decodes (first failed %0d, ended early %0d, decided before %0d)",
                      decide_block, item.decodes, item.failed, item.early, item.decided));
    other_free = NUM_SLOTS - slots_held - (sent ? 1 : 0);
    want = valid && armed && number == decide_block && other_free >= 1;
    want_late = valid && armed && number == decide_block && other_free - 1 >= 1;
    item.decided = 1'b1;
    item.t_decide = cycle_now;
    if (want != want_late && t_last_send != 0 && cycle_now <= t_last_send + SENT_STATUS_LAG) begin
      item.combine = decide_combine;
      item.from_dut = 1'b1;
      decisions_from_dut++;
    end else begin
      item.combine = want;
      sam_report::check(decide_combine == want, $sformatf(
                        "block %0d: the sequencer %s the combine, the reference %s it (copy %0d armed %0d block %0d, %0d other slots free)",
                        decide_block, decide_combine ? "takes" : "refuses", want ? "takes" : "refuses", valid,
                        armed, number, other_free));
    end
    if (item.combine) begin
      owned = 1'b1;
      ignored.delete();
      combining = item;
      t_owned_change = cycle_now;
      map_waiting = 1'b1;
      t_map_from = cycle_now;
      note_free();
      sam_report::note($sformatf("retention: block %0d combined with the retained copy", decide_block));
    end else begin
      combines_refused++;
    end
  endfunction

  // A write's CTRL commands act at the end of the cycle after its access phase. A release wins
  // over an arming of the same write.
  function void act_commands();
    logic [31:0] word_before;
    word_before = status_word();
    if (command_flush) begin
      newest_valid = 1'b0;
      if (valid) flush_since_handoff = 1'b1;
    end
    if (command_release) release_cause("RETAIN_RELEASE");
    else if (command_arm && valid) begin
      armed = 1'b1;
      reread_opened = 1'b0;
    end
    command_arm = 1'b0;
    command_release = 1'b0;
    command_flush = 1'b0;
    command_changed = status_word() != word_before;
  endfunction

  // APB writes at the end of their access phase
  function void on_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    if (addr == REG_CTRL) begin
      if (strb[0]) begin
        ctrl_mode = wdata[0];
        register_write_now = 1'b1;
      end
      if (strb[1]) begin
        command_flush = wdata[CTRL_FLUSH_BIT];
        command_release = wdata[CTRL_RETAIN_RELEASE_BIT];
        command_arm = wdata[CTRL_RETAIN_ARM_BIT];
      end
    end
    if (addr == REG_RETAIN && strb[0]) begin
      enable = wdata[0];
      register_write_now = 1'b1;
    end
  endfunction

  function void on_mode_cycle();
    if (ctrl_mode != mode_active && valid) release_cause("a mode change");
  endfunction

  // Hand-off of a descriptor to the drain. Releases of the cycle come first, then retention.
  function void on_handoff(sam_handoff item);
    sam_reread head;
    if (item.is_drop) return;
    head = reread_at_head();
    item.reread = head != null;
    item.combine_allowed = head != null && head.decided && head.combine;
    item.combine_from_dut = head != null && head.from_dut;
    item.t_decide = head != null && head.decided ? head.t_decide : 0;
    item.retained_number = number;
    item.retained_valid = valid;
    if (head != null) begin
      if (head.combine) begin
        combines++;
        if (owned && combining == head) begin
          sam_report::fail($sformatf("block %0d handed to the drain before its combine pass ended", head.number));
          on_pass_done(head.slot, 1'b1);
        end
      end
      foreach (rereads[i]) begin
        if (rereads[i] == head) begin
          rereads.delete(i);
          break;
        end
      end
    end
    if (item.desc[DB_COMBINED]) begin
      cnt_combined++;
      if (item.desc[DB_CLEAN]) cnt_combined_clean++;
    end
    if (held_serials.size() > 0) begin
      void'(held_serials.pop_front());
      void'(held_numbers.pop_front());
    end

    // Retention judged on the descriptor's own FAILED and REREAD. A RETAIN or MODE write that
    // ends in this cycle may count either way, so the descriptor's own choice is taken then.
    item.retained_want = (item.desc[DB_FAILED] || item.desc[DB_REREAD]) && enable && !valid && ctrl_mode == mode_active;
    if (register_write_now && !valid && (item.desc[DB_FAILED] || item.desc[DB_REREAD]))
      item.retained_want = item.desc[DB_RETAINED];
    if (item.retained_want) begin
      valid = 1'b1;
      armed = 1'b0;
      owned = 1'b0;
      number = item.desc[15:0];
      slot = item.slot;
      desc = item.desc;
      sent = 1'b0;
      t_sent = 0;
      flush_since_handoff = 1'b0;
      reread_opened = 1'b0;
      cnt_retained++;
      sam_report::note($sformatf("retention: block %0d retained in slot %0d", number, slot));
    end
  endfunction

  // A read returns RETAIN_STATUS as it stood in its setup phase, which is the word at the end of
  // the cycle before. A change by a CTRL command must show exactly then, and the sequencer's own
  // events may show up to STATUS_EVENT_LAG cycles later.
  function void on_status_read(logic [31:0] rdata);
    int last;
    bit match;
    status_reads++;
    last = word_history.size() - 2;
    if (last < 0) return;
    match = rdata == word_history[last];
    for (int back = 1; !match && back <= STATUS_EVENT_LAG && last - back >= 0; back++) begin
      if (command_history[last - back + 1]) break;
      if (rdata == word_history[last - back]) begin
        match = 1'b1;
        status_late++;
      end
    end
    sam_report::check(match, $sformatf("RETAIN_STATUS reads %08h, reference %08h", rdata, word_history[last]));
  endfunction

  // One cycle: the read whose access phase ends now, the commands of the previous write, a pending
  // mode change, this cycle's write, the decision, then the hand-offs. Openings, decode ends and
  // pass ends of the cycle have come before.
  function void cycle(logic done, logic write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      logic [31:0] rdata, sam_handoff items[$]);
    if (done && !write && addr == REG_RETAIN_STATUS) on_status_read(rdata);
    register_write_now = 1'b0;
    act_commands();
    on_mode_cycle();
    if (done && write) on_write(addr, wdata, strb);
    if (decide_now) decide();
    foreach (items[i]) on_handoff(items[i]);
    word_history.push_back(status_word());
    command_history.push_back(command_changed);
    if (word_history.size() > STATUS_EVENT_LAG + 3) begin
      void'(word_history.pop_front());
      void'(command_history.pop_front());
    end
  endfunction

  function string summary();
    string text;
    text = $sformatf("%0d retained, %0d combined (%0d clean), %0d freed, %0d combines refused;",
                     cnt_retained, cnt_combined, cnt_combined_clean, cnt_freed, combines_refused);
    foreach (releases[name]) text = {text, $sformatf(" %s %0d,", name, releases[name])};
    text = {text, $sformatf(" %0d decisions (%0d taken from the sequencer with a slot freed in the same cycles), RETAIN_STATUS reads %0d (%0d matched a sequencer event late);",
                            decisions, decisions_from_dut, status_reads, status_late)};
    text = {text, $sformatf(" preemptions %0d predicted, %0d raised, %0d judged either way, %0d openings took the retained slot",
                            preempts_predicted, preempts_seen, preempts_uncertain, retained_takes)};
    if (combine_checks > 0) begin
      text = {text, $sformatf("; %0d combine passes checked, pass requested at most %0d cycles after the decision (budget %0d), reads at most %0d cycles net and at least %0d cycles under the first pass plus %0d, start to first read at most %0d cycles",
                              combine_checks, map_max, COMBINE_MAP_CYCLES, combine_net_max, combine_margin_min,
                              COMBINE_EXTRA_CYCLES, combine_lead_max)};
      text = {text, $sformatf(", %0d yields to first passes, at most %0d cycles held in one combine pass",
                              combine_yields, combine_yielded_max)};
    end
    if (repass_runs > 0)
      text = {text, $sformatf("; %0d plain re-passes with reads, start to first read at most %0d cycles", repass_runs, repass_lead_max)};
    return text;
  endfunction
endclass
