// Reference model imports

package sam_model_pkg;

  // row arrival states
  localparam int SM_ROW_OK = 0;
  localparam int SM_ROW_MISSING = 1;
  localparam int SM_ROW_MALFORMED = 2;

  // byte flag cases of a decode
  localparam int SM_FLAG_BELOW = 0;
  localparam int SM_FLAG_AT = 1;
  localparam int SM_FLAG_ABOVE = 2;
  localparam int SM_FLAG_INSIDE = 3;
  localparam int SM_FLAG_EXT = 4;

  // field
  import "DPI-C" function int sm_gf_mul(input int a, input int b);
  import "DPI-C" function int sm_gf_inv(input int a);
  import "DPI-C" function int sm_gf_exp(input int power);
  import "DPI-C" function int sm_gf_log(input int a);

  // model setup and blocks
  import "DPI-C" function void sm_init(input int seed);
  import "DPI-C" function void sm_verbose(input int level);
  import "DPI-C" function int sm_block_new(input int block_no);
  import "DPI-C" function int sm_block_copy(input int handle);
  import "DPI-C" function void sm_block_free(input int handle);
  import "DPI-C" function void sm_set_user(input int handle, input int k, input int value);
  import "DPI-C" function int sm_encode(input int handle);
  import "DPI-C" function int sm_user_byte(input int handle, input int k);
  import "DPI-C" function int sm_sent_byte(input int handle, input int row, input int col);

  // channel
  import "DPI-C" function int sm_get_byte(input int handle, input int row, input int col);
  import "DPI-C" function void sm_set_byte(input int handle, input int row, input int col, input int value);
  import "DPI-C" function void sm_ch_add_error(input int handle, input int row, input int col, input int value);
  import "DPI-C" function void sm_ch_flip_bit(input int handle, input int row, input int col, input int bit_index);
  import "DPI-C" function int sm_ch_bsc(input int handle, input real flips_per_row, input int track_mask,
                                        input int row_first, input int row_last);
  import "DPI-C" function int sm_ch_dead_track(input int handle, input int track, input int row_first);
  import "DPI-C" function void sm_ch_sync_loss(input int handle, input int row, input int flag);
  import "DPI-C" function void sm_ch_row_state(input int handle, input int row, input int state);
  import "DPI-C" function int sm_row_sync(input int handle, input int row);
  import "DPI-C" function int sm_row_state(input int handle, input int row);
  import "DPI-C" function int sm_ch_stall(input int handle, input int col_a, input int col_b, input int num_rows,
                                          input int avoid_tracks);
  import "DPI-C" function int sm_ch_miscorrect(input int handle, input int col, input int avoid_tracks,
                                               input int held, input int with_ext);
  import "DPI-C" function int sm_ch_miscorrect_row(input int handle, input int index);
  import "DPI-C" function int sm_ch_ext(input int handle, input int value);

  // byte flags
  import "DPI-C" function void sm_ch_flag(input int handle, input int row, input int col, input int flag);
  import "DPI-C" function int sm_flag(input int handle, input int row, input int col);
  import "DPI-C" function void sm_ch_row_flags(input int handle, input int row, input bit [174:0] flags);
  import "DPI-C" function int sm_row_flags(input int handle, input int row, output bit [174:0] flags);
  import "DPI-C" function int sm_ch_burst(input int handle, input int row, input int col_first, input int length,
                                          input int flag_pct);
  import "DPI-C" function int sm_ch_flag_bursts(input int handle, input int bursts, input int len_min,
                                                input int len_max, input int flag_pct, input int avoid_tracks);
  import "DPI-C" function int sm_ch_false_flags(input int handle, input int count, input int avoid_tracks);
  import "DPI-C" function int sm_ch_flag_spread(input int handle, input int min_per_col, input int max_per_col,
                                                input int unflagged_max, input int false_max, input int budget,
                                                input int avoid_tracks);

  // long decodes
  import "DPI-C" function int sm_ch_long_decode(input int handle, input int links, input int exact_per_track,
                                                input int avoid_tracks);
  import "DPI-C" function int sm_ch_long_decode_erased(input int handle, input int links,
                                                       input int exact_per_track, input int avoid_tracks,
                                                       input int erased_tracks);

  // erasures and decoder
  import "DPI-C" function int sm_erase_rows(input int handle, input int dead_mask, output bit [255:0] erase_map);
  import "DPI-C" function int sm_decode(input int handle, input bit [255:0] erase_map, input int cap,
                                        input int vote_thr, input int stop_h);
  import "DPI-C" function int sm_decode_mask(input int handle, input int dead_mask, input int cap,
                                             input int vote_thr, input int stop_h);
  import "DPI-C" function int sm_out_byte(input int handle, input int row, input int col);
  import "DPI-C" function int sm_out_user(input int handle, input int k);
  import "DPI-C" function int sm_h(input int handle);
  import "DPI-C" function int sm_pp_rounds(input int handle);
  import "DPI-C" function int sm_row_corrections(input int handle);
  import "DPI-C" function int sm_col_corrections(input int handle);
  import "DPI-C" function int sm_clean(input int handle);
  import "DPI-C" function int sm_cap_hit(input int handle);
  import "DPI-C" function int sm_early_end(input int handle);
  import "DPI-C" function int sm_undecoded(input int handle);
  import "DPI-C" function int sm_eps(input int handle);
  import "DPI-C" function int sm_four_track(input int handle);
  import "DPI-C" function int sm_erase_off(input int handle);
  import "DPI-C" function void sm_flag_limit(input int handle, input int limit);
  import "DPI-C" function int sm_flags_enabled(input int handle);
  import "DPI-C" function int sm_flagged_count(input int handle);
  import "DPI-C" function int sm_dropped_count(input int handle);
  import "DPI-C" function int sm_flag_case(input int handle, input int which);
  import "DPI-C" function int sm_col_flag_choice(input int handle, input int col, output int erasures,
                                                 output int in_e, output int extension);
  import "DPI-C" function int sm_row_fail(input int handle, input int row);
  import "DPI-C" function int sm_col_fail(input int handle, input int col);
  import "DPI-C" function int sm_col_anchor(input int handle, input int col);
  import "DPI-C" function int sm_row_exact(input int handle, input int row);
  import "DPI-C" function int sm_row_fail_map(input int handle, output bit [255:0] map);
  import "DPI-C" function int sm_col_fail_map(input int handle, output bit [174:0] map);
  import "DPI-C" function int sm_col_anchor_map(input int handle, output bit [174:0] map);
  import "DPI-C" function int sm_row_exact_map(input int handle, output bit [255:0] map);
  import "DPI-C" function int sm_out_row_syn(input int handle, input int row, input int which);
  import "DPI-C" function int sm_out_col_syn(input int handle, input int col, input int j);
  import "DPI-C" function int sm_bytes_changed(input int handle);
  import "DPI-C" function int sm_bytes_wrong(input int handle);

  // rewritten rows and the re-decode
  import "DPI-C" function int sm_stage_row(input int handle, input int row, input byte unsigned bytes[175]);
  import "DPI-C" function int sm_stage_row_flagged(input int handle, input int row, input byte unsigned bytes[175],
                                                   input bit [174:0] flags);
  import "DPI-C" function int sm_staged(input int handle, input int row);
  import "DPI-C" function int sm_redecode(input int handle, input int dead_mask, input int cap, input int vote_thr,
                                          input int stop_h);
  import "DPI-C" function int sm_replaced(input int handle);
  import "DPI-C" function int sm_replaced_row(input int handle, input int row);
  import "DPI-C" function int sm_redecoded(input int handle);
  import "DPI-C" function int sm_missing_count(input int handle);

  // buffer content against held syndromes
  import "DPI-C" function int sm_syn_compare(input byte unsigned content[44800], input byte unsigned col_syn[5600],
                                             input byte unsigned row_syn[512], output int first_col,
                                             output int first_row, output int nonzero);

  // syndromes and solvers
  import "DPI-C" function void sm_syndromes_row(input byte unsigned row[175], output byte unsigned syn[2]);
  import "DPI-C" function void sm_syndromes_col(input byte unsigned col[256], output byte unsigned syn[32]);
  import "DPI-C" function int sm_rx_row_syn(input int handle, input int row, input int which);
  import "DPI-C" function int sm_rx_col_syn(input int handle, input int col, input int j);
  import "DPI-C" function int sm_col_decode(input byte unsigned syn[32], input int eps,
                                            input byte unsigned erase_rows[32], output byte unsigned err[256]);
  import "DPI-C" function int sm_col_reason();
  import "DPI-C" function int sm_col_kes(input byte unsigned syn[32], input int eps,
                                         input byte unsigned erase_rows[32], output byte unsigned lambda[33],
                                         output byte unsigned omega[32]);
  import "DPI-C" function int sm_row_solve(input int s1, input int s2, output int col, output int value);
  import "DPI-C" function int sm_row_solve1(input int s1, input int s2, input int col, output int value);
  import "DPI-C" function int sm_row_solve2(input int s1, input int s2, input int col_a, input int col_b,
                                            output int value_a, output int value_b);
  import "DPI-C" function int sm_weight_ok(input int value);

  // dead-track detector
  import "DPI-C" function void sm_dtd_reset(input int window, input int dead_thr, input int live_thr);
  import "DPI-C" function void sm_dtd_config(input int window, input int dead_thr, input int live_thr);
  import "DPI-C" function void sm_dtd_row(input int track, input int exact);
  import "DPI-C" function void sm_dtd_close_missing(input bit [255:0] row_map);
  import "DPI-C" function int sm_dtd_mask();
  import "DPI-C" function int sm_dtd_exact(input int track);
  import "DPI-C" function int sm_dtd_seen(input int track);

  // C2 syndrome accumulation
  localparam int SM_ACC_YES = 0;
  localparam int SM_ACC_DISABLED = 1;
  localparam int SM_ACC_DUPLICATE = 2;
  localparam int SM_ACC_DROPPED = 3;
  import "DPI-C" function int sm_acc_predict(input int enable_at_open, input int duplicate, input int dropped);
  import "DPI-C" function void sm_acc_block(input int handle, input int enable_at_open, input int duplicate);
  import "DPI-C" function int sm_acc_fallback(input int handle);
  import "DPI-C" function int sm_accumulated(input int handle);

  // write path
  localparam int SM_WR_HOST_SHORT = 1;
  localparam int SM_WR_HOST_LONG = 2;
  localparam int SM_WR_HOST_KEEP = 4;
  localparam int SM_WR_OVERFLOW = 1;
  localparam int SM_WR_RETRY = 2;
  localparam int SM_WR_DEADLINE = 4;
  localparam int SM_WR_CNT_BLOCKS = 0;
  localparam int SM_WR_CNT_REWRITES = 1;
  localparam int SM_WR_CNT_VFY_BAD = 2;
  localparam int SM_WR_CNT_RWQ_OVF = 3;
  localparam int SM_WR_CNT_FULL = 4;
  localparam int SM_WR_CNT_DISCARD = 5;
  localparam int SM_WR_CNT_HOST_ERR = 6;
  localparam int SM_WR_CNT_DONE = 7;
  localparam int SM_WR_CNT_RETRY_FLAGS = 8;
  localparam int SM_WR_CNT_DEADLINE_FLAGS = 9;
  localparam int SM_WR_CNT_OVF_FLAGS = 10;
  localparam int SM_WR_CNT_REQUEUED = 11;
  localparam int SM_WR_CNT_MAYBE = 12;
  localparam int SM_WR_CNT_QUEUE = 13;
  import "DPI-C" function void sm_wr_host_reset();
  import "DPI-C" function int sm_wr_host_beat(input bit [127:0] data, input int keep, input int last);
  import "DPI-C" function int sm_wr_host_beats();
  import "DPI-C" function int sm_wr_host_flags(input int handle);
  import "DPI-C" function void sm_wr_reset(input int retry, input int timeout, input int deadline, input int margin);
  import "DPI-C" function void sm_wr_config(input int retry, input int timeout, input int deadline, input int margin);
  import "DPI-C" function int sm_wr_block_start(input int number, input int handle);
  import "DPI-C" function void sm_wr_set_handle(input int index, input int handle);
  import "DPI-C" function int sm_wr_handle(input int index);
  import "DPI-C" function int sm_wr_blocks();
  import "DPI-C" function int sm_wr_pending();
  import "DPI-C" function int sm_wr_find(input int number);
  import "DPI-C" function int sm_wr_row_sent(input int number, input int row, input int rewrite, input longint t_first);
  import "DPI-C" function void sm_wr_row_end(input int number, input longint t_last);
  import "DPI-C" function void sm_wr_vfy_first(input int number, input longint t_first);
  import "DPI-C" function int sm_wr_vfy_row(input int number, input int row, input int kind, input longint t_first,
                                            input longint t_last);
  import "DPI-C" function void sm_wr_advance(input longint t);
  import "DPI-C" function int sm_wr_quiet(input int number, input longint t);
  import "DPI-C" function int sm_wr_descriptor(input bit [1023:0] words, input longint t);
  import "DPI-C" function int sm_wr_block_info(input int index, input int which);
  import "DPI-C" function longint sm_wr_block_time(input int index, input int which);
  import "DPI-C" function longint sm_wr_count(input int which, input int hi);
  import "DPI-C" function void sm_wr_trace(input int level);
  import "DPI-C" function int sm_wr_messages();
  import "DPI-C" function string sm_wr_message();
  import "DPI-C" function longint sm_wr_checks();


  // two reads of one block combined
  localparam int SM_SRC_OWN = 0;
  localparam int SM_SRC_RETAINED = 1;
  localparam int SM_SRC_STAGED = 2;
  localparam int SM_SRC_MISSING = 3;
  import "DPI-C" function int sm_block_reread(input int handle);
  import "DPI-C" function int sm_mask(input int handle);
  import "DPI-C" function int sm_rank(input int handle, input int row, input int reread);
  import "DPI-C" function int sm_combine(input int handle, input int retained, input int cap, input int vote_thr,
                                         input int stop_h);
  import "DPI-C" function int sm_combined(input int handle);
  import "DPI-C" function int sm_taken(input int handle);
  import "DPI-C" function int sm_source(input int handle, input int row);

endpackage
