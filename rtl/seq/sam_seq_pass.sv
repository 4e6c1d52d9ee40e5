// Pass control and worklists

module sam_seq_pass
  import sam_pkg::*;
  import sam_seq_pkg::*;
#(
    parameter int   SETTLE_CYCLES = 8,
    parameter ctx_t CTX           = '0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // block hand-over
    input  logic                                 dec_avail,
    input  slot_t                                dec_slot,
    input  bank_t                                dec_bank,
    input  logic                                 bank_done     [NUM_BANKS],
    output logic                                 dec_take,
    output logic                                 dec_end,
    output logic                                 dec_finish,
    output logic                                 finishing,
    input  logic                                 desc_free,
    input  logic                                 preempt_req,
    // erased rows
    output logic                                 ctx_start,
    input  logic                                 ctx_done,
    input  logic                                 four_track,
    input  logic                                 undecoded,
    input  row_map_t                             erase_map,
    output logic                                 ctx_active,
    output slot_t                                ctx_slot,
    output bank_t                                ctx_bank,
    // partners
           sam_colreq_if.source                  colreq,
           sam_verdict_if.sink                   verdict,
           sam_corr_if.monitor                   col_corr,
           sam_corr_if.monitor                   row_corr,
           sam_rowjob_if.source                  rowjob,
           sam_rowres_if.sink                    rowres,
    input  col_map_t                             col_nz,
    input  logic                                 upd_busy,
    input  hcount_t                              cap,
    input  logic                                 deadline_hit,
    // post-processing
    output logic                                 vote_clear,
    output logic                                 vote_valid,
    output col_t                                 vote_col,
    input  logic                                 vote_busy,
    output logic                                 judge,
    input  logic                                 judge_done,
    input  col_map_t                             judged,
    input  logic                                 any_judged,
    input  logic                [           1:0] stall_num,
    input  col_t                                 stall_col0,
    input  col_t                                 stall_col1,
    // block result
    output hcount_t                              h,
    output logic                [       PPW-1:0] pp_rounds,
    output logic                                 flag_cap,
    output logic                                 flag_preempt,
    output logic                                 flag_deadline,
    output logic                                 flag_undecoded,
    output col_map_t                             anchor,
    output logic                                 end_preempt,
    output logic                                 end_deadline
);

  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int LANES = SLICE_COLS;
  localparam int VISIT_BITS = LANES * NUM_SLICES;

  // decoder state
  dec_state_e                  state_q;
  pass_kind_e                  kind_q;
  row_mode_e                   mode_q;
  logic                        next_col_q;
  logic                        first_col_q;
  logic                        first_row_q;
  logic                        changed_q;
  hcount_t                     h_q;
  logic       [       PPW-1:0] pp_q;
  col_map_t                    anchor_q;
  row_map_t                    row_list_q;
  col_map_t                    col_list_q;
  logic       [           7:0] cols_out_q;
  logic       [           8:0] rows_out_q;
  logic       [  SETTLE_W-1:0] settle_q;
  logic                        ctx_active_q;
  logic                        ctx_start_q;
  slot_t                       ctx_slot_q;
  bank_t                       ctx_bank_q;
  logic                        load_start_q;
  logic                        load_seen_q;
  logic                        early_preempt_q;
  logic                        early_deadline_q;
  logic                        flag_cap_q;
  logic                        flag_preempt_q;
  logic                        flag_deadline_q;
  logic                        flag_undecoded_q;

  // decisions
  action_e                     action;
  row_mode_e                   action_mode;
  logic                        step_h;
  logic                        step_pp;
  logic                        end_cap_now;
  logic                        end_early_now;
  logic                        end_undecoded_now;
  hcount_t                     h_next;
  logic                        quiet;
  logic                        settled;
  logic                        settling;
  logic                        in_block;
  logic                        bank_done_padded [2**$bits(bank_t)];

  // worklists
  col_map_t                    col_work;
  col_map_t                    col_issue;
  logic       [VISIT_BITS-1:0] col_visit;
  row_map_t                    row_issue;
  row_map_t                    row_excluded;

  // scanners
  logic                        col_valid;
  logic       [           3:0] col_lane;
  logic       [           3:0] col_slice;
  logic                        col_busy;
  logic                        row_valid;
  logic       [           3:0] row_group;
  logic       [           3:0] row_bit;
  logic                        row_busy;
  logic                        col_fire;
  logic                        row_fire;
  logic                        col_corr_fire;
  logic                        row_corr_fire;
  logic                        verdict_own;
  logic                        rowres_own;
  logic                        col_corr_own;
  logic                        row_corr_own;
  row_map_t                    row_nz;

  assign col_fire = colreq.valid && colreq.ready;
  assign row_fire = rowjob.valid && rowjob.ready;

  // take only the results of this context
  assign verdict_own = verdict.valid && (verdict.ctx == CTX);
  assign rowres_own = rowres.valid && (rowres.ctx == CTX);
  assign col_corr_own = col_corr.valid && (col_corr.ctx == CTX);
  assign row_corr_own = row_corr.valid && (row_corr.ctx == CTX);
  assign col_corr_fire = col_corr_own && col_corr.ready;
  assign row_corr_fire = row_corr_own && row_corr.ready;
  assign row_nz = rowres.row_nz[CTX];

  // A pass boundary waits until nothing has been in flight for SETTLE_CYCLES cycles, because the
  // partners apply an update a few cycles after its last handshake.
  assign quiet = !col_busy && !row_busy && (cols_out_q == '0) && (rows_out_q == '0) &&
      !upd_busy && !col_corr_own && !row_corr_own && !vote_busy;
  assign settled = quiet && (settle_q == SETTLE_W'(SETTLE_CYCLES - 1));
  assign h_next = h_q + hcount_t'(1);
  assign settling = (state_q == DEC_PASS) || (state_q == DEC_DRAIN);
  assign in_block = (state_q == DEC_CTX) || (state_q == DEC_LOAD) || (state_q == DEC_PASS) ||
      (state_q == DEC_JUDGE);

  // The bank numbers past the last bank read the last bank. The bank never gets there from
  // reset, but the read still needs a defined value for a check that starts from any state.
  for (genvar b = 0; b < 2 ** $bits(bank_t); b++) begin : g_bank_done_padded
    assign bank_done_padded[b] = bank_done[(b < NUM_BANKS) ? b : NUM_BANKS - 1];
  end

  // decide at each boundary
  always_comb begin
    action = ACT_NONE;
    action_mode = ROW_SOLVE;
    step_h = 1'b0;
    step_pp = 1'b0;
    end_cap_now = 1'b0;
    end_early_now = 1'b0;
    end_undecoded_now = 1'b0;
    case (state_q)
      DEC_LOAD: begin
        if ((load_seen_q || rowjob.load_done) && bank_done_padded[ctx_bank_q]) begin
          if (undecoded) begin
            action = ACT_END;
            end_undecoded_now = 1'b1;
          end else begin
            action = ACT_RUN;
          end
        end
      end

      DEC_PASS: begin
        if (settled) begin
          case (kind_q)
            PASS_NONE: action = ACT_COL;
            PASS_COL, PASS_ROW: begin
              step_h = 1'b1;
              if (early_preempt_q || early_deadline_q) begin
                action = ACT_END;
                end_early_now = 1'b1;
              end else if (h_next >= cap) begin
                action = ACT_END;
                end_cap_now = 1'b1;
              end else if ((h_next >= hcount_t'(2)) && !changed_q) begin
                action = ACT_ROW;
                action_mode = ROW_VOTE;
              end else if (next_col_q) begin
                action = ACT_COL;
              end else begin
                action = ACT_ROW;
                action_mode = ROW_SOLVE;
              end
            end
            PASS_VOTE: action = ACT_JUDGE;
            PASS_FORCE, PASS_STALL: begin
              if (changed_q) begin
                step_pp = 1'b1;
                action  = ACT_COL;
              end else begin
                action = ACT_END;
              end
            end
            default:   action = ACT_END;
          endcase
        end
      end

      DEC_JUDGE: begin
        if (judge_done) begin
          action = ACT_ROW;
          if (any_judged) begin
            action_mode = ROW_FORCE;
          end else if ((stall_num == 2'd1) || (stall_num == 2'd2)) begin
            action_mode = ROW_STALL;
          end else begin
            action = ACT_END;
          end
        end
      end

      default: action = ACT_NONE;
    endcase
  end

  // Build the column worklist. Columns with zero syndromes are anchored at pass start, which
  // equals visiting them in order because no column syndrome changes during a column pass.
  assign col_work  = first_col_q ? '1 : col_list_q;
  assign col_issue = col_work & col_nz;

  always_comb begin
    col_visit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice * SLICE_COLS + lane < NUM_COLS) begin
          col_visit[lane*NUM_SLICES+slice] = col_issue[slice*SLICE_COLS+lane];
        end
      end
    end
  end

  // build the row worklist
  assign row_excluded = four_track ? erase_map : '0;
  assign row_issue = ((action_mode == ROW_SOLVE) && !first_row_q ? row_list_q : '1) &
      row_nz & ~row_excluded;

  sam_seq_ffs #(
      .GROUPS(LANES),
      .GROUP_BITS(NUM_SLICES)
  ) u_col_ffs (
      .clk(clk),
      .rst_n(rst_n),
      .load(action == ACT_COL),
      .load_map(col_visit),
      .out_ready(colreq.ready),
      .out_valid(col_valid),
      .out_group(col_lane),
      .out_bit(col_slice),
      .busy(col_busy)
  );

  sam_seq_ffs #(
      .GROUPS(16),
      .GROUP_BITS(16)
  ) u_row_ffs (
      .clk(clk),
      .rst_n(rst_n),
      .load(action == ACT_ROW),
      .load_map(row_issue),
      .out_ready(rowjob.ready),
      .out_valid(row_valid),
      .out_group(row_group),
      .out_bit(row_bit),
      .busy(row_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DEC_IDLE;
      kind_q <= PASS_NONE;
      mode_q <= ROW_SOLVE;
      next_col_q <= 1'b1;
      first_col_q <= 1'b1;
      first_row_q <= 1'b1;
      changed_q <= 1'b0;
      h_q <= '0;
      pp_q <= '0;
      anchor_q <= '0;
      row_list_q <= '0;
      col_list_q <= '0;
      cols_out_q <= '0;
      rows_out_q <= '0;
      settle_q <= '0;
      ctx_active_q <= 1'b0;
      ctx_start_q <= 1'b0;
      ctx_slot_q <= '0;
      ctx_bank_q <= '0;
      load_start_q <= 1'b0;
      load_seen_q <= 1'b0;
      early_preempt_q <= 1'b0;
      early_deadline_q <= 1'b0;
      flag_cap_q <= 1'b0;
      flag_preempt_q <= 1'b0;
      flag_deadline_q <= 1'b0;
      flag_undecoded_q <= 1'b0;
    end else begin
      ctx_start_q  <= 1'b0;
      load_start_q <= 1'b0;

      // count jobs in flight
      cols_out_q   <= cols_out_q + 8'(col_fire) - 8'(verdict_own);
      rows_out_q   <= rows_out_q + 9'(row_fire) - 9'(rowres_own);

      // count quiet cycles
      if (!quiet || (action != ACT_NONE) || !settling) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + SETTLE_W'(1);
      end

      // anchor columns and list rows
      if (verdict_own && verdict.ok) begin
        if (!four_track && (verdict.col < col_t'(NUM_COLS))) begin
          anchor_q[verdict.col] <= 1'b1;
        end
        if (verdict.num_corr != '0) begin
          changed_q <= 1'b1;
        end
      end
      if (col_corr_fire) begin
        row_list_q[col_corr.row] <= 1'b1;
        changed_q <= 1'b1;
      end

      // list columns
      if (rowres_own && rowres.applied) begin
        changed_q <= 1'b1;
      end
      if (row_corr_fire) begin
        if (row_corr.col < col_t'(NUM_COLS)) begin
          col_list_q[row_corr.col] <= 1'b1;
        end
        changed_q <= 1'b1;
      end

      // hold early end requests
      if (preempt_req && in_block) begin
        early_preempt_q <= 1'b1;
      end
      if (deadline_hit && in_block) begin
        early_deadline_q <= 1'b1;
      end

      if (step_h) begin
        h_q <= h_next;
      end
      if (step_pp && (pp_q != '1)) begin
        pp_q <= pp_q + PPW'(1);
      end

      case (action)
        // start the first pass
        ACT_RUN: begin
          state_q <= DEC_PASS;
          kind_q  <= PASS_NONE;
        end

        // start a column pass
        ACT_COL: begin
          if (!four_track) begin
            anchor_q <= anchor_q | (col_work & ~col_nz);
          end
          col_list_q <= '0;
          first_col_q <= 1'b0;
          next_col_q <= 1'b0;
          changed_q <= 1'b0;
          kind_q <= PASS_COL;
          state_q <= DEC_PASS;
        end

        // start a row pass
        ACT_ROW: begin
          mode_q <= action_mode;
          changed_q <= 1'b0;
          state_q <= DEC_PASS;
          case (action_mode)
            ROW_SOLVE: begin
              row_list_q <= '0;
              first_row_q <= 1'b0;
              next_col_q <= 1'b1;
              kind_q <= PASS_ROW;
            end
            ROW_VOTE: begin
              next_col_q <= 1'b1;
              kind_q <= PASS_VOTE;
            end
            ROW_FORCE: begin
              anchor_q <= anchor_q & ~judged;
              kind_q   <= PASS_FORCE;
            end
            default: kind_q <= PASS_STALL;
          endcase
        end

        ACT_JUDGE: state_q <= DEC_JUDGE;

        // end the block
        ACT_END: begin
          flag_cap_q <= end_cap_now;
          flag_preempt_q <= end_early_now && early_preempt_q;
          flag_deadline_q <= end_early_now && early_deadline_q;
          flag_undecoded_q <= end_undecoded_now;
          state_q <= DEC_DRAIN;
        end

        default: ;
      endcase

      case (state_q)
        // take the next block
        DEC_IDLE: begin
          if (dec_avail) begin
            ctx_slot_q <= dec_slot;
            ctx_bank_q <= dec_bank;
            ctx_start_q <= 1'b1;
            kind_q <= PASS_NONE;
            next_col_q <= 1'b1;
            first_col_q <= 1'b1;
            first_row_q <= 1'b1;
            changed_q <= 1'b0;
            h_q <= '0;
            pp_q <= '0;
            anchor_q <= '0;
            row_list_q <= '0;
            col_list_q <= '0;
            early_preempt_q <= 1'b0;
            early_deadline_q <= 1'b0;
            flag_cap_q <= 1'b0;
            flag_preempt_q <= 1'b0;
            flag_deadline_q <= 1'b0;
            flag_undecoded_q <= 1'b0;
            state_q <= DEC_CTX;
          end
        end

        // load the row table
        DEC_CTX: begin
          if (ctx_done && !ctx_start_q) begin
            ctx_active_q <= 1'b1;
            load_start_q <= 1'b1;
            load_seen_q <= 1'b0;
            state_q <= DEC_LOAD;
          end
        end

        DEC_LOAD: begin
          if (rowjob.load_done) begin
            load_seen_q <= 1'b1;
          end
        end

        // Settle the syndrome updates only. Buffer corrections may still be queued, and the
        // slot's drain and re-pass wait for them on the buffer's per-slot idle.
        DEC_DRAIN: begin
          if (settled) begin
            state_q <= DEC_HAND;
          end
        end

        DEC_HAND: begin
          if (desc_free) begin
            ctx_active_q <= 1'b0;
            state_q <= DEC_IDLE;
          end
        end

        default: ;
      endcase
    end
  end

  assign dec_take = (state_q == DEC_IDLE) && dec_avail;
  assign dec_end = (action == ACT_END);
  assign dec_finish = (state_q == DEC_HAND) && desc_free;
  assign finishing = (state_q == DEC_HAND);
  assign ctx_start = ctx_start_q;
  assign ctx_active = ctx_active_q;
  assign ctx_slot = ctx_slot_q;
  assign ctx_bank = ctx_bank_q;

  assign colreq.valid = col_valid;
  assign colreq.col = col_t'({col_slice, col_lane});
  assign colreq.slot = ctx_slot_q;
  assign colreq.ctx = CTX;

  assign rowjob.valid = row_valid;
  assign rowjob.row = row_t'({row_group, row_bit});
  assign rowjob.slot = ctx_slot_q;
  assign rowjob.ctx = CTX;
  assign rowjob.load_ctx = CTX;
  assign rowjob.load_slot = ctx_slot_q;
  assign rowjob.mode = mode_q;
  assign rowjob.anchor = anchor_q;
  assign rowjob.judged = judged;
  assign rowjob.stall_num = stall_num;
  assign rowjob.stall_col0 = stall_col0;
  assign rowjob.stall_col1 = stall_col1;
  assign rowjob.load_start = load_start_q;

  assign vote_clear = (action == ACT_ROW) && (action_mode == ROW_VOTE);
  assign vote_valid = rowres_own && rowres.located && (kind_q == PASS_VOTE);
  assign vote_col = rowres.col;
  // Decode the judge from its own terms rather than from the action, whose other arms compare h
  // with the cap and would put that compare ahead of the judge's enables.
  assign judge = (state_q == DEC_PASS) && settled && (kind_q == PASS_VOTE);

  assign h = h_q;
  assign pp_rounds = pp_q;
  assign flag_cap = flag_cap_q;
  assign flag_preempt = flag_preempt_q;
  assign flag_deadline = flag_deadline_q;
  assign flag_undecoded = flag_undecoded_q;
  assign anchor = anchor_q;
  assign end_preempt = dec_end && end_early_now && early_preempt_q;
  assign end_deadline = dec_end && end_early_now && early_deadline_q;

  // Results carry their job's slot for the checkers. The context tag selects them.
  logic unused_result_fields;
  assign unused_result_fields = ^{verdict.slot, rowres.slot};

endmodule
