// Row items and expected block records

class sam_row_item;
  int unsigned block;
  int row;
  int track;
  bit flag;
  row_form_e form = FORM_WELL;
  int form_beat;
  int extra_beats;
  byte unsigned data[NUM_COLS];
  flag_map_t flags;
  logic [SLICE_COLS-1:0] junk_flags[$];
  byte unsigned pad;
  bit packed_beats;
  int block_index;
  int cut_beats;
  logic [15:0] keep_value;
  int gap_before = -1;

  function new(int unsigned block, int row);
    this.block = block;
    this.row   = row;
    this.track = row % NUM_TRACKS;
    this.flags = '0;
  endfunction

  function logic [TUSER_W-1:0] tuser();
    logic [TUSER_W-1:0] value;
    value = '0;
    value[TU_TRACK_LSB+:5] = 5'(track);
    value[TU_ROW_LSB+:8] = 8'(row);
    value[TU_BLOCK_LSB+:16] = 16'(block);
    value[TU_FLAG_BIT] = flag;
    return value;
  endfunction

  // Byte flags of a beat. Lanes past column 174 and beats past the row carry the junk flags, which
  // ingest must ignore.
  function logic [SLICE_COLS-1:0] beat_flags(int beat);
    logic [SLICE_COLS-1:0] value;
    value = '0;
    for (int k = 0; k < SLICE_COLS; k++) begin
      if (beat < BEATS_PER_ROW && beat * SLICE_COLS + k < NUM_COLS) value[k] = flags[beat*SLICE_COLS+k];
    end
    if (beat >= BEATS_PER_ROW - 1 && beat - (BEATS_PER_ROW - 1) < junk_flags.size()) begin
      value |= junk_flags[beat-(BEATS_PER_ROW-1)] & (beat == BEATS_PER_ROW - 1 ? 16'h8000 : 16'hFFFF);
    end
    return value;
  endfunction
endclass

// a row of a closed block, kept until its block is scored
class sam_late_row;
  int row;
  bit well_formed;
  bit flag;
  byte unsigned data[NUM_COLS];
  flag_map_t flags = '0;
  longint unsigned t_arrive;
  longint unsigned t_first;
  int idle_before;
endclass

class sam_block_rec;
  int unsigned number;
  int open_index;
  int flush_epoch;
  int handle = -1;
  bit closed;
  bit dropped;
  bit accounted;
  logic [31:0] mask;
  logic [255:0] seen;
  logic [255:0] arrived;
  logic [255:0] missing;
  logic [255:0] exact;
  byte unsigned recv[NUM_ROWS][NUM_COLS];
  flag_map_t recv_flags[NUM_ROWS];
  bit sync_flag[NUM_ROWS];
  int cap;
  int vote;
  bit acc_enable;
  bit duplicate;
  longint unsigned data_digest;
  longint unsigned t_open;
  longint unsigned t_close;
  longint unsigned t_last_row;

  // late rows and the end of the staging window by ingest, flush or mode change (0 while open)
  sam_late_row late[$];
  longint unsigned t_window_end;

  function new(int unsigned number);
    this.number = number;
    seen = '0;
    arrived = '0;
    missing = '0;
    exact = '0;
    foreach (recv_flags[row]) recv_flags[row] = '0;
  endfunction
endclass
