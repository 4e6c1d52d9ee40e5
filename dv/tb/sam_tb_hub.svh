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
  sam_close_info closes[int unsigned];
  int unsigned dut_opens[$];
  bit dut_open_dropped[$];
  sam_handoff handoffs[$];

  // decoder passes
  sam_decode_info decodes[int unsigned];
  sam_decode_info current;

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
    syn_read_total = 0;
    drain_read_total = 0;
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
    closes[number] = info;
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
    decodes[current.number] = current;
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

  // buffer words
  function void on_syn_read(int slot, int slice, int row, word_t data);
    syn_read_total++;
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
