// C2 syndrome accumulators

module sam_csyn_acc
  import sam_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          sam_accin_if.store acc_in,
          sam_accho_if.accum accho,
          sam_stat_if.store  stat
);

  localparam int TERM_LATENCY = 2;
  localparam int ENTRY_W = $clog2(ACC_STAGE_ROWS);

  logic                       stage_write      [     NUM_ACC];
  logic      [   ENTRY_W-1:0] stage_write_entry[     NUM_ACC];
  logic                       stage_read       [     NUM_ACC];
  logic      [   ENTRY_W-1:0] stage_read_entry;
  slice_t                     stage_read_slice;
  word_t                      stage_data       [     NUM_ACC];
  lane_map_t                  stage_flags      [     NUM_ACC];
  acc_t                       term_acc;
  row_t                       term_row;
  word_t                      term_data;
  csyn_vec_t                  term             [  SLICE_COLS];
  lane_map_t                  flags_delay      [TERM_LATENCY];
  logic                       add_valid        [     NUM_ACC];
  slot_t                      add_slot;
  row_t                       add_row;
  slice_t                     add_slice;
  logic                       take             [     NUM_ACC];
  logic                       slot_held        [   NUM_SLOTS];
  acc_t                       ho_acc;
  acc_t                       ho_acc_q;
  csyn_vec_t                  read_data        [     NUM_ACC] [SLICE_COLS];
  logic      [FLAG_WORDS-1:0] mask             [     NUM_ACC] [  NUM_ROWS];

  // control the pool, stages and adder
  sam_csyn_acc_ctrl #(
      .TERM_LATENCY(TERM_LATENCY)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .open_valid(acc_in.open_valid),
      .open_slot(acc_in.open_slot),
      .open_enable(acc_in.open_enable),
      .beat_valid(acc_in.beat_valid),
      .beat_slot(acc_in.beat_slot),
      .beat_row(acc_in.beat_row),
      .end_valid(acc_in.end_valid),
      .end_slot(acc_in.end_slot),
      .end_accept(acc_in.end_accept),
      .end_duplicate(acc_in.end_duplicate),
      .close_valid(acc_in.close_valid),
      .close_slot(acc_in.close_slot),
      .ho_start(accho.start),
      .ho_start_slot(accho.start_slot),
      .ho_finish(accho.finish),
      .ho_acc(ho_acc),
      .pending(accho.pending),
      .ready(accho.ready),
      .slot_held(slot_held),
      .stage_write(stage_write),
      .stage_write_entry(stage_write_entry),
      .stage_read(stage_read),
      .stage_read_entry(stage_read_entry),
      .stage_read_slice(stage_read_slice),
      .term_acc(term_acc),
      .term_row(term_row),
      .add_valid(add_valid),
      .add_slot(add_slot),
      .add_row(add_row),
      .add_slice(add_slice),
      .take(take),
      .fb_disabled(stat.acc_fb_disabled),
      .fb_none(stat.acc_fb_none),
      .fb_dup(stat.acc_fb_dup),
      .fb_ovf(stat.acc_fb_ovf)
  );

  // collect rows in the stages
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_stage
    sam_csyn_acc_stage u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .write_valid(stage_write[a]),
        .write_entry(stage_write_entry[a]),
        .write_slice(acc_in.beat_slice),
        .write_data(acc_in.beat_data),
        .write_flags(acc_in.beat_flags),
        .read_valid(stage_read[a]),
        .read_entry(stage_read_entry),
        .read_slice(stage_read_slice),
        .read_data(stage_data[a]),
        .read_flags(stage_flags[a])
    );
  end

  // form the shared term products, delaying the flags alongside
  assign term_data = stage_data[term_acc];

  sam_csyn_acc_term u_term (
      .clk(clk),
      .in_row(term_row),
      .in_data(term_data),
      .term(term)
  );

  always_ff @(posedge clk) begin
    flags_delay[0] <= stage_flags[term_acc];
    for (int k = 1; k < TERM_LATENCY; k++) flags_delay[k] <= flags_delay[k-1];
  end

  // keep the syndromes and masks
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_store
    sam_csyn_acc_store u_store (
        .clk(clk),
        .rst_n(rst_n),
        .clear(take[a]),
        .add_valid(add_valid[a]),
        .add_row(add_row),
        .add_slice(add_slice),
        .add_term(term),
        .add_flags(flags_delay[TERM_LATENCY-1]),
        .read_valid(accho.rd_valid && ho_acc == acc_t'(a)),
        .read_slice(accho.rd_slice),
        .read_data(read_data[a]),
        .mask(mask[a])
    );
  end

  // select the accumulator of the hand-over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ho_acc_q <= '0;
    end else begin
      ho_acc_q <= ho_acc;
    end
  end

  assign accho.rd_data = read_data[ho_acc_q];
  assign accho.mask = mask[ho_acc];

  // slot and hold status feed only the checker
  logic unused_status;

  always_comb begin
    unused_status = ^add_slot;
    for (int s = 0; s < NUM_SLOTS; s++) unused_status ^= slot_held[s];
  end

endmodule
