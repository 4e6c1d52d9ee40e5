// Retention reference

// cycles by which RETAIN_STATUS may trail an event inside the sequencer
localparam int STATUS_EVENT_LAG = 2;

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
    if (name == "a block took the retained slot" && held_numbers.size() > 0) begin
      take_number = held_numbers[held_numbers.size()-1];
      take_slot = slot;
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

  // a block opens in ingest, with a slot or dropped
  function void on_open(int unsigned block, bit with_slot);
    int delta;
    bit reposition;
    reposition = newest_valid && signed_delta(block, newest_number) <= -LATE_WINDOW;
    newest_valid = 1'b1;
    newest_number = block;
    if (with_slot) begin
      held_serials.push_back(open_serial);
      held_numbers.push_back(block);
      slots_held++;
      take_watch = cycle_now;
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

  // Once its descriptor has been sent, STATUS counts the retained slot as free, so none free
  // then means that a block opening since took it. Until then the slot is busy like any other.
  function void on_free_slots(int free_slots);
    bit opened_since;
    if (!valid || !sent || owned || free_slots != 0) return;
    opened_since = take_watch != 0 && take_watch >= t_sent && cycle_now <= take_watch + 8;

    // STATUS follows the send a few cycles late
    if (!opened_since && cycle_now < t_sent + SENT_STATUS_LAG) return;
    if (cycle_now < t_owned_change + 8) return;
    if (!opened_since) begin
      if (!status_zero_seen) begin
        sam_report::fail($sformatf("STATUS shows no free slot with block %0d retained in slot %0d and no block opening",
                                   number, slot));
      end
      status_zero_seen = 1'b1;
      return;
    end
    release_cause("a block took the retained slot");
  endfunction

  // The block taken to have opened in the retained slot closes in it, else STATUS did not count
  // the retained slot as free. A re-read learns its slot at its close.
  function void on_close(int close_slot, int unsigned block);
    foreach (rereads[i]) begin
      if (rereads[i].slot < 0 && rereads[i].number == block) begin
        rereads[i].slot = close_slot;
        break;
      end
    end
    if (take_slot < 0 || block != take_number) return;
    sam_report::check(close_slot == take_slot, $sformatf(
                      "block %0d closes in slot %0d, STATUS showed it taking the retained slot %0d", block,
                      close_slot, take_slot));
    take_slot = -1;
  endfunction

  // the last beat of a descriptor leaves on sts
  function void on_sent(desc_t value);
    if (!value[DB_WRITE] && !value[DB_DROPPED]) begin
      slots_held--;
      t_last_send = cycle_now;
    end
    if (!valid || sent || value !== desc) return;
    sent = 1'b1;
    t_sent = cycle_now;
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
    return {text, $sformatf(" %0d decisions (%0d taken from the sequencer with a slot freed in the same cycles), RETAIN_STATUS reads %0d (%0d matched a sequencer event late)",
                            decisions, decisions_from_dut, status_reads, status_late)};
  endfunction
endclass
