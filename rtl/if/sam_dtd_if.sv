// Row reports to the dead-track detector and its frozen mask

interface sam_dtd_if;
  import sam_pkg::*;

  logic       row_valid;
  track_t     row_track;
  logic       row_exact;
  logic       miss_valid;
  track_map_t miss_tracks;
  track_map_t dead;

  modport ingest(output row_valid, output row_track, output row_exact, output miss_valid, output miss_tracks, input dead);
  modport monitor(input dead);
  modport detector(input row_valid, input row_track, input row_exact, input miss_valid, input miss_tracks, output dead);
endinterface
