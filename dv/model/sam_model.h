// Samarinda-ECC reference model
#ifndef SAM_MODEL_H
#define SAM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// Bit maps are arrays of 32-bit words (svBitVecVal), bit r of the map in word r / 32, bit r % 32.
// Row maps have 8 words, column maps 6 words, track masks are one int (bit t = track t).

// row arrival states
#define SM_ROW_OK 0
#define SM_ROW_MISSING 1
#define SM_ROW_MALFORMED 2

// byte flags: FLAG_LIMIT and the column decode cases counted by sm_flag_case
#define SM_FLAG_LIMIT_DEFAULT 30
#define SM_FLAG_LIMIT_MAX 31
#define SM_FLAG_BELOW 0   // column decodes with a flag outside E and E + F_c below the limit
#define SM_FLAG_AT 1      // the same with E + F_c exactly at the limit
#define SM_FLAG_ABOVE 2   // the same above the limit, so the column is dropped
#define SM_FLAG_INSIDE 3  // column decodes with flags enabled and a flag on a row of E
#define SM_FLAG_EXT 4     // flag bits of the extension row's kept copy
#define SM_FLAG_CASES 5

// column decode outcomes, from sm_col_reason
#define SM_COL_OK 0
#define SM_COL_TOO_MANY 1
#define SM_COL_LENGTH 2
#define SM_COL_ROOTS 3
#define SM_COL_RESIDUAL 4

// field
int sm_gf_mul(int a, int b);                                 // product in GF(2^8), 0x11D
int sm_gf_inv(int a);                                        // inverse, 0 for 0
int sm_gf_exp(int power);                                    // alpha^power, any integer power
int sm_gf_log(int a);                                        // log to base alpha, -1 for 0

// model setup
void sm_init(int seed);                                      // seed the random source, free every block
void sm_verbose(int level);                                  // 0 silent, 1 block summary, 2 every pass

// blocks
int sm_block_new(int block_no);                              // new block with random user data (from seed and block_no), encoded; handle or -1
int sm_block_copy(int handle);                               // copy of a block with its channel state; new handle
void sm_block_free(int handle);                              // release a handle
void sm_set_user(int handle, int k, int value);              // set user byte k (row k / 173, column k % 173) before sm_encode
int sm_encode(int handle);                                   // re-encode from the user bytes, reset the channel; 1 when every syndrome is zero
int sm_user_byte(int handle, int k);                         // user byte k as encoded
int sm_sent_byte(int handle, int row, int col);              // encoded (true) byte

// channel
int sm_get_byte(int handle, int row, int col);               // received byte as it leaves the channel
void sm_set_byte(int handle, int row, int col, int value);   // overwrite a received byte
void sm_ch_add_error(int handle, int row, int col, int value); // XOR value into a received byte
void sm_ch_flip_bit(int handle, int row, int col, int bit);  // flip one received bit
int sm_ch_bsc(int handle, double flips_per_row, int track_mask, int row_first, int row_last); // BSC on rows row_first..row_last of the masked tracks at flips_per_row / 1400 per bit; bits flipped
int sm_ch_dead_track(int handle, int track, int row_first);  // random bytes on rows of track from row_first on; rows replaced
void sm_ch_sync_loss(int handle, int row, int flag);         // set the sync-loss flag of a row
void sm_ch_row_state(int handle, int row, int state);        // SM_ROW_OK, SM_ROW_MISSING or SM_ROW_MALFORMED
int sm_row_sync(int handle, int row);                        // sync-loss flag of a row
int sm_row_state(int handle, int row);                       // arrival state of a row
int sm_ch_stall(int handle, int col_a, int col_b, int num_rows, int avoid_tracks); // random nonzero errors at num_rows random rows (outside avoid_tracks) in both columns; 0 on bad arguments
int sm_ch_miscorrect(int handle, int col, int avoid_tracks, int held, int with_ext); // add a weight-33 C2 codeword to a column, minus held of its rows, 33 rows drawn outside avoid_tracks (row 255 among them when with_ext); 1 on success
int sm_ch_miscorrect_row(int handle, int index);             // rows of the last sm_ch_miscorrect in ascending order, index 0..32, -1 outside
int sm_ch_ext(int handle, int value);                        // XOR value into every column of the extension row; 1

// byte flags of the read detector, kept per received byte
void sm_ch_flag(int handle, int row, int col, int flag);     // set or clear the flag of a received byte
int sm_flag(int handle, int row, int col);                   // flag of a received byte
void sm_ch_row_flags(int handle, int row, const unsigned int *flags); // flags of a row from a 6-word column map
int sm_row_flags(int handle, int row, unsigned int *flags);  // flags of a row into a 6-word column map; returns their count
int sm_ch_burst(int handle, int row, int col_first, int length, int flag_pct); // multi-bit errors on length bytes of a row from col_first (wrapping), each flagged at flag_pct %; bytes changed
int sm_ch_flag_bursts(int handle, int bursts, int len_min, int len_max, int flag_pct, int avoid_tracks); // bursts at random rows outside avoid_tracks; bytes changed
int sm_ch_false_flags(int handle, int count, int avoid_tracks); // flags on random good bytes of rows outside avoid_tracks; flags set
int sm_ch_flag_spread(int handle, int min_per_col, int max_per_col, int unflagged_max, int false_max, int budget,
                      int avoid_tracks); // max_per_col burst rows on distinct tracks, each column hit min..max times, at most unflagged_max errors and false_max false flags per column, flagged erasures within budget and 2v + erasures within 32; bytes changed, 0 when refused

// long decodes
int sm_ch_long_decode(int handle, int links, int exact_per_track, int avoid_tracks); // staircase of links columns at eps 0 that frees one column per row pass, errors kept off avoid_tracks and off exact_per_track rows of every other track; the h it ends clean at (2 links + 2), 0 when refused
int sm_ch_long_decode_erased(int handle, int links, int exact_per_track, int avoid_tracks, int erased_tracks); // the same with the rows of erased_tracks (avoided ones) overwritten, decoded at eps 8 per erased track with (32 - eps) / 2 heavy errors per chain column

// erasures
int sm_erase_rows(int handle, int dead_mask, unsigned int *erase_map); // E = rows of dead tracks (ignored past four) plus missing or malformed rows, into an 8-word map; returns eps

// decoder
int sm_decode(int handle, const unsigned int *erase_map, int cap, int vote_thr, int stop_h); // decode from the received bytes with the 8-word erase map; cap and vote_thr below 1 act as 1; stop_h 0 for none; returns h
int sm_decode_mask(int handle, int dead_mask, int cap, int vote_thr, int stop_h); // sm_erase_rows then sm_decode; returns h
int sm_out_byte(int handle, int row, int col);               // decoded byte
int sm_out_user(int handle, int k);                          // decoded user byte k
int sm_h(int handle);                                        // half-iterations of the last decode
int sm_pp_rounds(int handle);                                // post-processing rounds that changed the block
int sm_row_corrections(int handle);                          // bytes changed by row solves, post-processing included
int sm_col_corrections(int handle);                          // bytes changed by column decodes
int sm_clean(int handle);                                    // every row and column syndrome zero at the end
int sm_cap_hit(int handle);                                  // ended at the cap
int sm_early_end(int handle);                                // ended at stop_h
int sm_undecoded(int handle);                                // eps above 32, not decoded
int sm_eps(int handle);                                      // eps of the last decode
int sm_four_track(int handle);                               // eps equal to 32, four-track rule applied
int sm_erase_off(int handle);                                // more than four dead tracks in the mask of sm_decode_mask
void sm_flag_limit(int handle, int limit);                   // FLAG_LIMIT of the block's next decode, clamped to 0..31; 30 on a new block
int sm_flags_enabled(int handle);                            // byte flags used by the last decode (limit not 0, erasures not off)
int sm_flagged_count(int handle);                            // flag bits of the kept copies of arrived rows
int sm_dropped_count(int handle);                            // distinct columns decoded with E alone while flagged outside E
int sm_flag_case(int handle, int which);                     // SM_FLAG_* count of the last decode
int sm_col_flag_choice(int handle, int col, int *erasures, int *inside, int *extension); // SM_FLAG_BELOW, _AT or _ABOVE of a column by the last decode's E, flags and limit, -1 with no flag outside E or flags off, -2 when not decoded; its erasure count, a flag on a row of E, the extension row flagged
int sm_row_fail(int handle, int row);                        // nonzero row syndromes at the end
int sm_col_fail(int handle, int col);                        // nonzero column syndromes at the end
int sm_col_anchor(int handle, int col);                      // anchor bit at the end
int sm_row_exact(int handle, int row);                       // received, well-formed and zero syndromes as received
int sm_row_fail_map(int handle, unsigned int *map);          // row failing flags into an 8-word map; returns their count
int sm_col_fail_map(int handle, unsigned int *map);          // column failing flags into a 6-word map; returns their count
int sm_col_anchor_map(int handle, unsigned int *map);        // anchor flags into a 6-word map; returns their count
int sm_row_exact_map(int handle, unsigned int *map);         // row exact flags into an 8-word map; returns their count
int sm_out_row_syn(int handle, int row, int which);          // decoded-state row syndrome, which 1 or 2
int sm_out_col_syn(int handle, int col, int j);              // decoded-state column syndrome S_j
int sm_bytes_changed(int handle);                            // decoded bytes that differ from the received ones
int sm_bytes_wrong(int handle);                              // decoded bytes that differ from the sent ones

// rewritten rows and the re-decode of a failed block
int sm_stage_row(int handle, int row, const unsigned char *bytes); // keep an exact late copy of a row; 0 when the row is already staged or not exact
int sm_stage_row_flagged(int handle, int row, const unsigned char *bytes, const unsigned int *flags); // the same with the copy's flags (6-word column map)
int sm_staged(int handle, int row);                          // 1 when the row has a staged copy
int sm_redecode(int handle, int dead_mask, int cap, int vote_thr, int stop_h); // after a decode: staged rows replace the non-exact rows, then a fresh decode; h, or -1 when no row was replaced
int sm_replaced(int handle);                                 // rows replaced by the last sm_redecode
int sm_replaced_row(int handle, int row);                    // 1 when the row was replaced
int sm_redecoded(int handle);                                // 1 after a re-decode with replaced rows
int sm_missing_count(int handle);                            // rows missing or malformed in the current content

// two reads of one block combined (sam_combine.c)
#define SM_SRC_OWN 0        // row kept from the re-read
#define SM_SRC_RETAINED 1   // row taken from the retained read
#define SM_SRC_STAGED 2     // staged rewritten row of the re-read
#define SM_SRC_MISSING 3    // chosen copy ranks 0 or 1, row written as zeros
int sm_block_reread(int handle);                             // fresh read of the same written block: clean channel, no decode; new handle
int sm_mask(int handle);                                     // erasure mask of the last decode (0 after sm_decode)
int sm_rank(int handle, int row, int reread);                // rank of the row's copy after the block's last decode, staged rows rank 4 when reread
int sm_combine(int handle, int retained, int cap, int vote_thr, int stop_h); // after the re-read's decode: rows of both reads by rank, fresh decode; h
int sm_combined(int handle);                                 // 1 after sm_combine
int sm_taken(int handle);                                    // rows taken from the retained read
int sm_source(int handle, int row);                          // SM_SRC_* of a combined row

// buffer content against held syndromes
int sm_syn_compare(const unsigned char *content, const unsigned char *col_syn, const unsigned char *row_syn,
                   int *first_col, int *first_row, int *nonzero); // content[256*175] by rows, held col_syn[175*32] and row_syn[256*2]; mismatching codewords (columns plus rows), first of each or -1, nonzero recomputed codewords

// syndromes
void sm_syndromes_row(const unsigned char *row, unsigned char *syn);   // 175 bytes in, S1 and S2 out
void sm_syndromes_col(const unsigned char *col, unsigned char *syn);   // 256 bytes in, S_0..S_31 out
int sm_rx_row_syn(int handle, int row, int which);           // received row syndrome (missing rows as zeros), which 1 or 2
int sm_rx_col_syn(int handle, int col, int j);               // received column syndrome S_j (missing rows as zeros)

// column and row solvers
int sm_col_decode(const unsigned char *syn, int eps, const unsigned char *erase_rows, unsigned char *err); // errors and erasures over 32 syndromes, eps ascending rows; err[256] error values; 1 on success
int sm_col_reason(void);                                     // SM_COL_* outcome of the last sm_col_decode
int sm_col_kes(const unsigned char *syn, int eps, const unsigned char *erase_rows, unsigned char *lambda, unsigned char *omega); // normalized lambda[33] (lambda[0] = 1) and omega[32]; returns L
int sm_row_solve(int s1, int s2, int *col, int *value);      // single-error solve; 1 when it locates a column
int sm_row_solve1(int s1, int s2, int col, int *value);      // one-erasure solve at col; 1 when S2 agrees
int sm_row_solve2(int s1, int s2, int col_a, int col_b, int *value_a, int *value_b); // two-erasure solve; 1 unless col_a equals col_b
int sm_weight_ok(int value);                                 // at most two bits set

// dead-track detector
void sm_dtd_reset(int window, int dead_thr, int live_thr);   // every track live, windows restarted; window 1..4096
void sm_dtd_config(int window, int dead_thr, int live_thr);  // new settings, windows restarted, states kept
void sm_dtd_row(int track, int exact);                       // one row of a track, in arrival order
void sm_dtd_close_missing(const unsigned int *row_map);      // block close, each mapped row 0..255 counts as non-exact, in row order
int sm_dtd_mask(void);                                       // dead tracks, bit t = track t
int sm_dtd_exact(int track);                                 // exact rows in the open window of a track
int sm_dtd_seen(int track);                                  // rows in the open window of a track

// C2 syndrome accumulation (sam_accum.c): the fallbacks that follow from the stream alone
#define SM_ACC_YES 0        // accumulated, unless no accumulator was free or the stage overflowed
#define SM_ACC_DISABLED 1   // ACCUM.ENABLE 0 at the open
#define SM_ACC_DUPLICATE 2  // a row number arrived twice in the block, well-formed or not
#define SM_ACC_DROPPED 3    // drop record, never accumulated
int sm_acc_predict(int enable_at_open, int duplicate, int dropped); // SM_ACC_* of a block, disabled ahead of duplicate
void sm_acc_block(int handle, int enable_at_open, int duplicate); // ingest's view of a closed block
int sm_acc_fallback(int handle);                             // SM_ACC_* of the block, SM_ACC_DISABLED when never noted
int sm_accumulated(int handle);                              // 1 when the block may show ACCUMULATED (SM_ACC_YES)

// write path: host framing, verify and rewrite rules (sam_write.c)
#define SM_WR_HOST_SHORT 1
#define SM_WR_HOST_LONG 2
#define SM_WR_HOST_KEEP 4
#define SM_WR_OVERFLOW 1
#define SM_WR_RETRY 2
#define SM_WR_DEADLINE 4
#define SM_WR_CNT_BLOCKS 0
#define SM_WR_CNT_REWRITES 1
#define SM_WR_CNT_VFY_BAD 2
#define SM_WR_CNT_RWQ_OVF 3
#define SM_WR_CNT_FULL 4
#define SM_WR_CNT_DISCARD 5
#define SM_WR_CNT_HOST_ERR 6
#define SM_WR_CNT_DONE 7
#define SM_WR_CNT_RETRY_FLAGS 8
#define SM_WR_CNT_DEADLINE_FLAGS 9
#define SM_WR_CNT_OVF_FLAGS 10
#define SM_WR_CNT_REQUEUED 11
#define SM_WR_CNT_MAYBE 12
#define SM_WR_CNT_QUEUE 13

void sm_wr_host_reset(void);                                 // drop the open host block
int sm_wr_host_beat(const unsigned int *data, int keep, int last); // one host beat taken (4-word data); handle of the block it ends, else -1
int sm_wr_host_beats(void);                                  // beats in the open host block
int sm_wr_host_flags(int handle);                            // SM_WR_HOST_* of a framed block
void sm_wr_reset(int retry, int timeout, int deadline, int margin); // forget every written block; margin is the timing slack in cycles
void sm_wr_config(int retry, int timeout, int deadline, int margin); // register values from now on
int sm_wr_block_start(int number, int handle);               // block seen at its row 0, handle from sm_wr_host_beat or -1; returns its index
void sm_wr_set_handle(int index, int handle);                // handle of a block framed after its row 0
int sm_wr_handle(int index);                                 // handle of a written block
int sm_wr_blocks(void);                                      // blocks started since reset
int sm_wr_pending(void);                                     // blocks awaiting a descriptor
int sm_wr_find(int number);                                  // newest block with this number, -1 when none
int sm_wr_row_sent(int number, int row, int rewrite, long long t_first); // first beat of a row on wr
void sm_wr_row_end(int number, long long t_last);            // last beat of that row
void sm_wr_vfy_first(int number, long long t_first);         // first beat of a verify row, closes windows of blocks started two or more before
int sm_wr_vfy_row(int number, int row, int kind, long long t_first, long long t_last); // kind 0 exact, 1 bad, 2 malformed; 1 held, 0 discarded, 2 either
void sm_wr_advance(long long t);                             // timeouts and deadlines up to cycle t
int sm_wr_quiet(int number, long long t);                    // 1 when a verify row ending at t is clear of the block's timer edges
int sm_wr_descriptor(const unsigned int *words, long long t); // write descriptor (32 words) checked; block index
int sm_wr_block_info(int index, int which);                  // 0 number, 1 ended, 2 reasons, 3 rewrites, 4 and 5 VFY_BAD bounds, 6 described, 7 loose, 8 next row
long long sm_wr_block_time(int index, int which);            // 0 row 255 sent, 1 end, 2 descriptor, 3 deadline
long long sm_wr_count(int which, int hi);                    // SM_WR_CNT_*, lower bound or upper bound
void sm_wr_trace(int level);                                 // 1 prints the model's write-path events
int sm_wr_messages(void);                                    // check failures waiting
const char *sm_wr_message(void);                             // next check failure
long long sm_wr_checks(void);                                // checks made

#ifdef __cplusplus
}
#endif

#endif
