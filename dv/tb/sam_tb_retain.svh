// Retention reference

class sam_handoff;
  bit is_drop;
  int slot;
  desc_t desc;
  longint unsigned t_handoff;

  // retention as the reference judged it at the hand-off
  bit retained_want;
  bit reread;
  bit combine_allowed;
  bit combining_seen;
  bit retained_valid;
  int unsigned retained_number;
endclass

// a release cause seen while the re-read's combine could still be decided
class sam_retain_cause;
  string name;
  longint unsigned t;
endclass

class sam_retain_ref;
  // state as the registers show it
  bit enable = 1'b1;
  bit valid;
  bit armed;
  int unsigned number;
  int slot = -1;
  bit flush_since_handoff;
  bit reread_opened;

  // the retained block's descriptor: its slot drains like any other until the descriptor is sent
  desc_t desc;
  bit sent;
  longint unsigned t_sent;

  // the re-read of the armed copy, from its opening to its hand-off
  bit reread_open;
  int reread_serial = -1;
  bit reread_failed;
  bit reread_window;
  bit combining_seen;
  sam_retain_cause deferred[$];

  // ingest order: newest block opened since reset or the last flush, slot holders in open order
  bit newest_valid;
  int unsigned newest_number;
  int open_serial;
  int held_serials[$];
  int unsigned held_numbers[$];

  // register side
  bit ctrl_mode;
  bit mode_active;
  longint unsigned last_event;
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
  int status_skipped;
  int combines;
  int combines_refused;

  function void reset();
    enable = 1'b1;
    valid = 1'b0;
    armed = 1'b0;
    number = 0;
    slot = -1;
    flush_since_handoff = 1'b0;
    sent = 1'b0;
    t_sent = 0;
    reread_opened = 1'b0;
    reread_open = 1'b0;
    reread_serial = -1;
    reread_failed = 1'b0;
    reread_window = 1'b0;
    combining_seen = 1'b0;
    deferred.delete();
    newest_valid = 1'b0;
    held_serials.delete();
    held_numbers.delete();
    ctrl_mode = 1'b0;
    take_watch = 0;
    take_slot = -1;
    cnt_retained = 0;
    cnt_combined = 0;
    cnt_combined_clean = 0;
    cnt_freed = 0;
    last_event = cycle_now;
  endfunction

  function void event_now();
    last_event = cycle_now;
  endfunction

  function logic [31:0] status_word();
    if (!valid) return 32'h0;
    return {16'(number), 13'h0, 1'b0, armed, 1'b1};
  endfunction

  // A cause that can meet the combine of the re-read waits for the re-read's hand-off, which
  // tells whether the combine held the slot at that time.
  function void release_cause(string name);
    sam_retain_cause cause;
    if (!valid) return;
    if (reread_window) begin
      foreach (deferred[i]) if (deferred[i].name == name) return;
      cause = new();
      cause.name = name;
      cause.t = cycle_now;
      deferred.push_back(cause);
      return;
    end
    do_release(name);
  endfunction

  function void do_release(string name);
    if (!valid) return;
    if (name == "a block took the retained slot" && held_numbers.size() > 0) begin
      take_number = held_numbers[held_numbers.size()-1];
      take_slot = slot;
    end
    valid = 1'b0;
    armed = 1'b0;
    slot = -1;
    cnt_freed++;
    status_zero_seen = 1'b0;
    if (releases.exists(name)) releases[name]++;
    else releases[name] = 1;
    event_now();
    if (reread_open) begin
      reread_open = 1'b0;
      reread_window = 1'b0;
    end
    sam_report::note($sformatf("retention: block %0d released (%s)", number, name));
  endfunction

  // a block opens in ingest, with a slot or dropped
  function void on_open(int unsigned block, bit with_slot);
    int delta;
    bit reposition;
    event_now();
    reposition = newest_valid && signed_delta(block, newest_number) <= -LATE_WINDOW;
    newest_valid = 1'b1;
    newest_number = block;
    if (with_slot) begin
      held_serials.push_back(open_serial);
      held_numbers.push_back(block);
      take_watch = cycle_now;
    end
    if (valid) begin
      delta = signed_delta(block, number);
      if (!armed) begin
        if (flush_since_handoff) release_cause("a block opened after a flush");
        else if (reposition) release_cause("a block opened by a reposition");
      end else if (block == number) begin
        reread_opened = 1'b1;
        if (with_slot) begin
          reread_open = 1'b1;
          reread_serial = open_serial;
          reread_failed = 1'b0;
          reread_window = 1'b0;
          combining_seen = 1'b0;
          deferred.delete();
          sam_report::note($sformatf("retention: re-read of block %0d opens", block));
        end
      end else if (delta >= 1 && !reread_opened) begin
        release_cause("a block above it opened while armed");
      end
    end
    open_serial++;
  endfunction

  // Once its descriptor has been sent, STATUS counts the retained slot as free, so none free
  // then means that a block opening since took it. Until then the slot is busy like any other.
  function void on_free_slots(int free_slots);
    bit opened_since;
    if (!valid || !sent || free_slots != 0) return;
    opened_since = take_watch != 0 && take_watch >= t_sent && cycle_now <= take_watch + 8;

    // STATUS follows the send a few cycles late
    if (!opened_since && cycle_now < t_sent + SENT_STATUS_LAG) return;
    if (reread_window) begin
      release_cause("a block took the retained slot");
      return;
    end
    if (!opened_since) begin
      if (!status_zero_seen) begin
        sam_report::fail($sformatf("STATUS shows no free slot with block %0d retained in slot %0d and no block opening",
                                   number, slot));
      end
      status_zero_seen = 1'b1;
      return;
    end
    do_release("a block took the retained slot");
  endfunction

  // The block taken to have opened in the retained slot closes in it, else STATUS did not count
  // the retained slot as free.
  function void on_close(int close_slot, int unsigned block);
    if (take_slot < 0 || block != take_number) return;
    sam_report::check(close_slot == take_slot, $sformatf(
                      "block %0d closes in slot %0d, STATUS showed it taking the retained slot %0d", block,
                      close_slot, take_slot));
    take_slot = -1;
  endfunction

  // the last beat of a descriptor leaves on sts
  function void on_sent(desc_t value);
    if (!valid || sent || value !== desc) return;
    sent = 1'b1;
    t_sent = cycle_now;
    sam_report::note($sformatf("retention: descriptor of block %0d sent, slot %0d counts as free", number, slot));
  endfunction

  // the re-read's decode ends; a clean end frees the copy, a failed one can lead to a combine
  function void on_decode_end(int unsigned block, int decode_slot, bit clean);
    if (!valid || !reread_open || reread_failed || block != number || decode_slot == slot) return;
    if (clean) begin
      do_release("the re-read ended clean");
      return;
    end
    if (!reread_failed) begin
      reread_failed = 1'b1;
      update_window();
    end
  endfunction

  // the combine can be decided once the re-read is the oldest slot holder and has failed
  function void update_window();
    if (reread_open && reread_failed && held_serials.size() > 0 && held_serials[0] == reread_serial)
      reread_window = 1'b1;
  endfunction

  // APB writes at the end of their access phase
  function void on_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    if (addr == REG_CTRL) begin
      if (strb[0]) ctrl_mode = wdata[0];
      if (strb[1] && wdata[CTRL_FLUSH_BIT]) begin
        newest_valid = 1'b0;
        if (valid) flush_since_handoff = 1'b1;
        event_now();
      end
      if (strb[1] && wdata[CTRL_RETAIN_RELEASE_BIT]) begin
        release_cause("RETAIN_RELEASE");
        event_now();
      end
      if (strb[1] && wdata[CTRL_RETAIN_ARM_BIT]) begin
        if (valid && !reread_window) begin
          armed = 1'b1;
          reread_opened = 1'b0;
        end
        event_now();
      end
    end
    if (addr == REG_RETAIN && strb[0]) begin
      enable = wdata[0];
      event_now();
    end
  endfunction

  function void on_mode_cycle();
    if (ctrl_mode != mode_active) begin
      if (valid) release_cause("a mode change");
      event_now();
    end
  endfunction

  // Hand-off of a descriptor to the drain. Releases of the cycle come first, then retention.
  function void on_handoff(sam_handoff item);
    bit reread;
    event_now();
    if (item.is_drop) return;
    reread = reread_open && held_serials.size() > 0 && held_serials[0] == reread_serial;
    item.reread = reread;
    item.combine_allowed = reread && valid && armed && reread_failed && !item.desc[DB_PREEMPT]
        && !item.desc[DB_DEADLINE];
    item.retained_number = number;
    item.retained_valid = valid;
    item.combining_seen = reread && combining_seen;
    if (reread) begin
      if (item.desc[DB_COMBINED]) begin
        combines++;
        if (valid) begin
          valid = 1'b0;
          armed = 1'b0;
          slot = -1;
          if (releases.exists("its combine")) releases["its combine"]++;
          else releases["its combine"] = 1;
        end
        deferred.delete();
      end else begin
        if (item.combine_allowed) combines_refused++;
        reread_window = 1'b0;
        foreach (deferred[i]) do_release(deferred[i].name);
        deferred.delete();

        // a re-decode of the re-read that ends clean counts as the re-read ending clean
        if (item.desc[DB_REDECODED] && item.desc[DB_CLEAN]) do_release("the re-read ended clean");
      end
      reread_open = 1'b0;
      reread_window = 1'b0;
    end
    if (item.desc[DB_COMBINED]) begin
      cnt_combined++;
      if (item.desc[DB_CLEAN]) cnt_combined_clean++;
    end
    if (held_serials.size() > 0) begin
      void'(held_serials.pop_front());
      void'(held_numbers.pop_front());
    end

    // retention judged on the descriptor's own FAILED and REREAD
    item.retained_want = (item.desc[DB_FAILED] || item.desc[DB_REREAD]) && enable && !valid && ctrl_mode == mode_active;
    if (item.retained_want) begin
      valid = 1'b1;
      armed = 1'b0;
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
    update_window();
  endfunction

  // A read of RETAIN_STATUS returns the state of its setup phase. Reads close to a retention
  // event, or while the combine may be running, are only noted.
  function void on_status_read(logic [31:0] rdata);
    status_reads++;
    if (reread_window) begin
      if (rdata[2]) combining_seen = 1'b1;
      status_skipped++;
      return;
    end
    if (cycle_now < last_event + 6) begin
      status_skipped++;
      return;
    end
    sam_report::check(rdata == status_word(), $sformatf(
                      "RETAIN_STATUS reads %08h, reference %08h", rdata, status_word()));
  endfunction

  function string summary();
    string text;
    text = $sformatf("%0d retained, %0d combined (%0d clean), %0d freed, %0d combines refused;",
                     cnt_retained, cnt_combined, cnt_combined_clean, cnt_freed, combines_refused);
    foreach (releases[name]) text = {text, $sformatf(" %s %0d,", name, releases[name])};
    return {text, $sformatf(" RETAIN_STATUS reads %0d (%0d near an event)", status_reads, status_skipped)};
  endfunction
endclass
