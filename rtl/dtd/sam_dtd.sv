// Dead-track detector

module sam_dtd
  import sam_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          sam_dtd_if.detector dtd,
          sam_cfg_if.sink     cfg
);

  typedef logic [DTD_W-1:0] dtd_count_t;

  track_map_t dead;

  assign dtd.dead = dead;

  // one window per track
  for (genvar t = 0; t < NUM_TRACKS; t++) begin : g_track
    logic       hit;
    logic       hit_exact;
    logic       track_dead;
    dtd_count_t rows;
    dtd_count_t exact_rows;
    dtd_count_t base_rows;
    dtd_count_t base_exact;
    dtd_count_t next_rows;
    dtd_count_t next_exact;
    logic       full;

    assign hit = (dtd.row_valid && dtd.row_track == track_t'(t)) ||
        (dtd.miss_valid && dtd.miss_tracks[t]);
    assign hit_exact = dtd.row_valid && dtd.row_exact;

    // a restart in the cycle of a report opens the window with that row
    assign base_rows = cfg.dtd_restart ? '0 : rows;
    assign base_exact = cfg.dtd_restart ? '0 : exact_rows;
    assign next_rows = base_rows + dtd_count_t'(1);
    assign next_exact = base_exact + dtd_count_t'(hit_exact);
    assign full = next_rows >= cfg.dtd_window;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rows       <= '0;
        exact_rows <= '0;
        track_dead <= 1'b0;
      end else if (hit) begin
        if (full) begin
          rows       <= '0;
          exact_rows <= '0;
          if (!track_dead && next_exact <= cfg.dtd_dead_thr) begin
            track_dead <= 1'b1;
          end else if (track_dead && next_exact >= cfg.dtd_live_thr) begin
            track_dead <= 1'b0;
          end
        end else begin
          rows       <= next_rows;
          exact_rows <= next_exact;
        end
      end else if (cfg.dtd_restart) begin
        rows       <= '0;
        exact_rows <= '0;
      end
    end

    assign dead[t] = track_dead;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg.mode_write, cfg.cap, cfg.deadline, cfg.vote_thr, cfg.flush};

endmodule
