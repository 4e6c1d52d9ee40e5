// Seeded random source, the same in every simulator

class sam_rand;
  static longint unsigned state = 64'h9E37_79B9_7F4A_7C15;

  static function void seed(int value);
    state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(value) * 64'h1000_0000_01B3);
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // xorshift64*
  static function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  static function int range(int low, int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high - low + 1);
    return low + int'((next() >> 16) % span);
  endfunction

  static function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  static function byte unsigned nonzero_byte();
    return 8'(range(1, 255));
  endfunction

  // distinct values from low..high that avoid the masked tracks
  static function void pick_rows(int count, int low, int high, int avoid_tracks, ref int rows[$]);
    bit used  [NUM_ROWS];
    int row;
    int tries;
    rows.delete();
    tries = 0;
    while (rows.size() < count && tries < 100000) begin
      row = range(low, high);
      tries++;
      if (used[row] || avoid_tracks[row%NUM_TRACKS]) continue;
      used[row] = 1'b1;
      rows.push_back(row);
    end
  endfunction
endclass
