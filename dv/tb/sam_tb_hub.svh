// Observations from inside sam_top, gathered by the bound probe

class sam_decode_info;
  int unsigned number;
  int slot;
  int eps;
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
  int row_corr;
  int col_corr;
  bit pushed;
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

class sam_handoff;
  bit is_drop;
  int slot;
  desc_t desc;
  longint unsigned t_handoff;
endclass

class sam_probe_hub;
  // slot bookkeeping
  int unsigned slot_block[NUM_SLOTS];
  bit slot_known[NUM_SLOTS];
  sam_close_info closes[int unsigned][$];
  int unsigned dut_opens[$];
  bit dut_open_dropped[$];
  sam_handoff handoffs[$];

  // decoder passes, and the last decode for counts that trail its end
  sam_decode_info decodes[int unsigned][$];
  sam_decode_info current;
  sam_decode_info last_decode;
  longint unsigned row_corr_total;
  longint unsigned col_corr_total;

  // records pushed into the block-status queue
  logic [127:0] rec_pushes[$];

  // register shadow of IRQ_STATUS, IRQ_EN and the block-status queue
  logic [6:0] irq_status;
  logic [6:0] irq_en;
  logic [127:0] bsq[$];
  int queue_ovf_count;
  int shadow_reads;
  int w1c_collisions[7];
  int w1c_verified;
  logic [6:0] w1c_pending;
  longint unsigned push_latency;
  int pop_push_same_cycle;
  int pop_push_verified;
  bit pop_push_pending;
  int pop_push_full;
  int queue_overflows;
  longint unsigned irq_masked_cycles;
  longint unsigned irq_high_cycles;
  int irq_en_writes;
  bit regs_unchecked;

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
  longint unsigned drain_read_total;
  longint unsigned buf_rd_events;
  longint unsigned last_syn_read;
  longint unsigned last_drain_read;
  longint unsigned last_buf_rd;

  function void reset();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_known[s] = 1'b0;
      clear_syn(s);
      clear_drain(s);
    end
    closes.delete();
    dut_opens.delete();
    dut_open_dropped.delete();
    handoffs.delete();
    decodes.delete();
    current = null;
    last_decode = null;
    row_corr_total = 0;
    col_corr_total = 0;
    rec_pushes.delete();
    irq_status = '0;
    irq_en = '0;
    w1c_pending = '0;
    pop_push_pending = 1'b0;
    bsq.delete();
    queue_ovf_count = 0;
    syn_read_total = 0;
    drain_read_total = 0;
    buf_rd_events = 0;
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
  function void on_alloc(int unsigned number);
    dut_opens.push_back(number);
    dut_open_dropped.push_back(1'b0);
  endfunction

  function void on_drop(int unsigned number);
    dut_opens.push_back(number);
    dut_open_dropped.push_back(1'b1);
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
    slot_block[slot] = number;
    slot_known[slot] = 1'b1;
    clear_syn(slot);
  endfunction

  // decoder activity
  function void on_decode_start(int slot, int eps);
    current = new();
    current.slot = slot;
    current.eps = eps;
    current.number = slot_known[slot] ? slot_block[slot] : 32'hFFFF_FFFF;
    current.t_start = cycle_now;
    decodes[current.number].push_back(current);
    last_decode = current;
  endfunction

  // bytes corrected in a cycle, for the block in the decoder
  function void on_corr_counts(int row_count, int col_count);
    row_corr_total += longint'(row_count);
    col_corr_total += longint'(col_count);
    if (last_decode == null) return;
    last_decode.row_corr += row_count;
    last_decode.col_corr += col_count;
  endfunction

  function void on_decode_end(logic [NUM_COLS-1:0] col_nz, logic [NUM_ROWS-1:0] row_nz);
    if (current == null) return;
    current.t_end = cycle_now;
    current.ended = 1'b1;
    current.col_nz_end = col_nz;
    current.row_nz_end = row_nz;
    if (!current.h2_seen) current.t_h2 = cycle_now;
    current = null;
  endfunction

  // phase 0 first column pass, 1 first row pass, 2 later passes
  function void on_colreq();
    if (current == null) return;
    current.col_jobs++;
    if (current.phase == 1) begin
      current.phase   = 2;
      current.h2_seen = 1'b1;
    end
  endfunction

  function void on_rowjob(row_mode_e mode);
    if (current == null) return;
    current.row_jobs++;
    if (current.phase == 0) current.phase = 1;
    else if (current.phase == 1 && mode != ROW_SOLVE) begin
      current.phase   = 2;
      current.h2_seen = 1'b1;
    end
  endfunction

  // syndromes of the first column pass, as the syndrome pass left them
  function void on_coljob(int col, csyn_vec_t syn);
    if (current == null || current.phase != 0) return;
    current.first_syn[col] = syn;
  endfunction

  function void on_row_status(int slot, int row, gf_t s1, gf_t s2);
    if (slot >= NUM_SLOTS) return;
    row_s1[slot][row] = s1;
    row_s2[slot][row] = s2;
    if (row_loads[slot][row] < 100) row_loads[slot][row]++;
  endfunction

  function void on_rowres();
    if (current == null) return;
    if (current.phase == 1) current.t_h2 = cycle_now;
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
    if (!is_drop) clear_drain(slot);
  endfunction

  // One cycle of the register port and the status events. IRQ_STATUS, IRQ_EN and the queue are
  // kept cycle by cycle, so a read, the irq pin and every same-cycle collision are checked.
  function void on_regs_cycle(logic done, logic write, logic [11:0] addr, logic [31:0] wdata,
                              logic [3:0] strb, logic [31:0] rdata, logic irq, logic rec_valid,
                              logic [127:0] rec, logic [6:0] events, logic stats_clear);
    logic [6:0] set;
    logic [6:0] clear;
    bit pop;
    if (regs_unchecked) return;

    // reads see the state before this edge
    if (irq != |(irq_status & irq_en)) begin
      sam_report::fail($sformatf(
                       "irq %0d with IRQ_STATUS %02h and IRQ_EN %02h", irq, irq_status, irq_en));
    end
    if (irq) irq_high_cycles++;
    if (!irq && (irq_status & ~irq_en) != 0) irq_masked_cycles++;
    if (done && !write) begin
      logic [31:0] want;
      bit known;
      known = 1'b1;
      case (addr)
        REG_IRQ_EN: want = 32'(irq_en);
        REG_IRQ_STATUS: want = 32'(irq_status);
        REG_BSQ_DATA0, REG_BSQ_DATA0 + 4, REG_BSQ_DATA0 + 8, REG_BSQ_DATA0 + 12: begin
          want = bsq.size() > 0 ? bsq[0][32*((addr-REG_BSQ_DATA0)/4)+:32] : 32'h0;
        end
        REG_CNT_QUEUE_OVF: want = queue_ovf_count;
        default: known = 1'b0;
      endcase
      if (addr == REG_STATUS) begin
        sam_report::check(int'(rdata[12:8]) == bsq.size(), $sformatf(
                          "STATUS queue level %0d, shadow %0d", rdata[12:8], bsq.size()));
        shadow_reads++;
        if (pop_push_pending && int'(rdata[12:8]) == bsq.size()) pop_push_verified++;
        pop_push_pending = 1'b0;
      end
      if (addr == REG_IRQ_STATUS) begin
        for (int b = 0; b < 7; b++) if (w1c_pending[b] && rdata[b]) w1c_verified++;
        w1c_pending = '0;
      end
      if (known) begin
        sam_report::check(rdata == want, $sformatf(
                          "register %03h reads %08h, shadow %08h", addr, rdata, want));
        shadow_reads++;
      end
    end

    // queue push and pop, both carried out in one cycle
    set = events;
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
    if (stats_clear) queue_ovf_count = 0;

    // write one to clear, a set in the same cycle wins
    clear = '0;
    if (done && write && addr == REG_IRQ_STATUS && strb[0]) clear = wdata[6:0];
    for (int b = 0; b < 7; b++) begin
      if (clear[b] && set[b]) begin
        w1c_collisions[b]++;
        w1c_pending[b] = 1'b1;
      end else if (clear[b]) begin
        w1c_pending[b] = 1'b0;
      end
    end
    irq_status = (irq_status & ~clear) | set;
    if (done && write && addr == REG_IRQ_EN && strb[0]) begin
      irq_en = wdata[6:0];
      irq_en_writes++;
    end
  endfunction

  // cycle of the next record push when blocks take the same time from decode start to push, else 0
  function longint unsigned next_push_time();
    if (push_latency == 0 || last_decode == null || last_decode.pushed) return 0;
    return last_decode.t_start + push_latency;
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
    syn_word[slot][row][slice] = data;
    if (syn_reads[slot][row][slice] < 100) syn_reads[slot][row][slice]++;
  endfunction

  function void on_syn_write(int slot, int slice, int row, word_t data);
    if (slot >= NUM_SLOTS || slice >= NUM_SLICES) return;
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
