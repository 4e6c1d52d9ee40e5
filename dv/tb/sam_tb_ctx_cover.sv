// Decode context cover points

module sam_tb_ctx_cover
  import sam_pkg::*;
  import sam_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // contexts
    input logic [NUM_CTX-1:0] busy,
    input logic [NUM_CTX-1:0] first_decode,
    input logic [NUM_CTX-1:0] finishing,
    input logic [NUM_CTX-1:0] dec_end,
    input logic [NUM_CTX-1:0] end_preempt,
    input logic [NUM_CTX-1:0] end_deadline,
    input logic [NUM_CTX-1:0] end_cap,
    input logic               two_contexts,

    // entry
    input logic               dec_avail,
    input logic               dec_take,
    input ctx_t               dec_take_ctx,
    input logic               dec_redo,
    input logic [NUM_CTX-1:0] take_older,

    // engine inputs
    input logic [NUM_CTX-1:0] col_valid,
    input logic               col_lock,
    input ctx_t               col_ctx,
    input logic [NUM_CTX-1:0] row_valid,
    input logic               row_lock,
    input ctx_t               row_ctx,
    input logic               key_contend,
    input logic               key_lock,
    input ctx_t               key_ctx,

    // syndrome passes
    input logic               first_ready,
    input logic               redo_ready,
    input logic               bank_free,
    input logic               yield_go
);
  localparam int NONE = -1;

  localparam int INPUT_COL = 0;
  localparam int INPUT_ROW = 1;
  localparam int INPUT_KEY = 2;
  localparam int INPUTS = 3;

  localparam int RULE_FIRST = 0;
  localparam int RULE_OLDER = 1;

  localparam int END_PREEMPT = 0;
  localparam int END_DEADLINE = 1;
  localparam int END_CAP = 2;
  localparam int ENDS = 3;

  localparam int ENTRY_OVERLAP = 0;
  localparam int ENTRY_REDECODE = 2;
  localparam int ENTRY_REDECODE_OLDER = 4;
  localparam int ENTRY_REDECODE_YOUNGER = 5;
  localparam int ENTRIES = 6;

  localparam int EVENT_BOTH_BUSY = 0;
  localparam int EVENT_ENDS_TOGETHER = 1;
  localparam int EVENT_RECORDS_WAITING = 2;
  localparam int EVENT_TO_ONE_BUSY = 3;
  localparam int EVENT_TO_TWO_BUSY = 4;
  localparam int EVENT_BANK_FIRST = 5;
  localparam int EVENT_BANK_REPASS = 6;
  localparam int EVENT_WAIT_BOTH = 7;
  localparam int EVENT_WAIT_LIMIT = 8;
  localparam int EVENT_WAIT_CONTEXT1 = 9;
  localparam int EVENT_YIELD = 10;
  localparam int EVENTS = 11;

  // Arbitration is numbered input * 4 + winner * 2 + rule, and an early end kind * 2 + context.
  // The solvers see only ctx.prio, so their hand-off has no rule.
  covergroup cg_ctx with function sample (int arbitration, int early_end, int entry, int occasion);
    arbitration_point: coverpoint arbitration {
      bins col_ctx0_first = {INPUT_COL * 4 + 0 + RULE_FIRST};
      bins col_ctx0_older = {INPUT_COL * 4 + 0 + RULE_OLDER};
      bins col_ctx1_first = {INPUT_COL * 4 + 2 + RULE_FIRST};
      bins col_ctx1_older = {INPUT_COL * 4 + 2 + RULE_OLDER};
      bins row_ctx0_first = {INPUT_ROW * 4 + 0 + RULE_FIRST};
      bins row_ctx0_older = {INPUT_ROW * 4 + 0 + RULE_OLDER};
      bins row_ctx1_first = {INPUT_ROW * 4 + 2 + RULE_FIRST};
      bins row_ctx1_older = {INPUT_ROW * 4 + 2 + RULE_OLDER};
      bins key_ctx0 = {INPUT_KEY * 4 + 0};
      bins key_ctx1 = {INPUT_KEY * 4 + 2};
    }
    early_end_point: coverpoint early_end {
      bins preempt_ctx0 = {END_PREEMPT * 2 + 0};
      bins preempt_ctx1 = {END_PREEMPT * 2 + 1};
      bins deadline_ctx0 = {END_DEADLINE * 2 + 0};
      bins deadline_ctx1 = {END_DEADLINE * 2 + 1};
      bins cap_ctx0 = {END_CAP * 2 + 0};
      bins cap_ctx1 = {END_CAP * 2 + 1};
    }
    entry_point: coverpoint entry {
      bins overlap_ctx0 = {ENTRY_OVERLAP + 0};
      bins overlap_ctx1 = {ENTRY_OVERLAP + 1};
      bins redecode_beside_ctx0 = {ENTRY_REDECODE + 0};
      bins redecode_beside_ctx1 = {ENTRY_REDECODE + 1};
      bins redecode_older = {ENTRY_REDECODE_OLDER};
      bins redecode_younger = {ENTRY_REDECODE_YOUNGER};
    }
    occasion_point: coverpoint occasion {
      bins both_busy = {EVENT_BOTH_BUSY};
      bins ends_together = {EVENT_ENDS_TOGETHER};
      bins records_waiting = {EVENT_RECORDS_WAITING};
      bins contexts_to_one_busy = {EVENT_TO_ONE_BUSY};
      bins contexts_to_two_busy = {EVENT_TO_TWO_BUSY};
      bins first_pass_waits_bank = {EVENT_BANK_FIRST};
      bins repass_waits_bank = {EVENT_BANK_REPASS};
      bins block_waits_both_busy = {EVENT_WAIT_BOTH};
      bins block_waits_contexts_one = {EVENT_WAIT_LIMIT};
      bins block_waits_context1 = {EVENT_WAIT_CONTEXT1};
      bins repass_yields = {EVENT_YIELD};
    }
  endgroup

  cg_ctx cover_ctx = new();

  // hits for the test's figures
  int hits_arbitration[INPUTS][NUM_CTX][2];
  int hits_end[ENDS][NUM_CTX];
  int hits_entry[ENTRIES];
  int hits_event[EVENTS];

  // state between samples
  bit running = 1'b0;
  bit rule_first;
  bit two_before;
  bit event_before[EVENTS];

  function automatic void hit_arbitration(int engine_input, ctx_t winner, bit by_first);
    int rule;
    rule = (by_first || engine_input == INPUT_KEY) ? RULE_FIRST : RULE_OLDER;
    cover_ctx.sample(engine_input * 4 + int'(winner) * 2 + rule, NONE, NONE, NONE);
    hits_arbitration[engine_input][winner][rule]++;
  endfunction

  function automatic void hit_end(int kind, int context_number);
    cover_ctx.sample(NONE, kind * 2 + context_number, NONE, NONE);
    hits_end[kind][context_number]++;
  endfunction

  function automatic void hit_entry(int entry);
    cover_ctx.sample(NONE, NONE, entry, NONE);
    hits_entry[entry]++;
  endfunction

  function automatic void hit_event(int occasion);
    cover_ctx.sample(NONE, NONE, NONE, occasion);
    hits_event[occasion]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      running = 1'b0;
      rule_first = 1'b0;
      foreach (event_before[i]) event_before[i] = 1'b0;
    end else begin
      bit now[EVENTS];
      ctx_t other;

      // Take the old value of DECODE.CONTEXTS only after a reset has ended, because it starts random.
      if (!running) two_before = two_contexts;
      running = 1'b1;

      // arbitration at each engine input, where the choice is free
      if (col_valid[0] && col_valid[1] && !col_lock) hit_arbitration(INPUT_COL, col_ctx, rule_first);
      if (row_valid[0] && row_valid[1] && !row_lock) hit_arbitration(INPUT_ROW, row_ctx, rule_first);
      if (key_contend && !key_lock) hit_arbitration(INPUT_KEY, key_ctx, rule_first);

      // early ends
      for (int c = 0; c < NUM_CTX; c++) begin
        if (end_preempt[c]) hit_end(END_PREEMPT, c);
        if (end_deadline[c]) hit_end(END_DEADLINE, c);
        if (end_cap[c]) hit_end(END_CAP, c);
      end

      // entries beside a busy context
      other = !dec_take_ctx;
      if (dec_take && busy[other]) begin
        hit_entry(ENTRY_OVERLAP + int'(dec_take_ctx));
        if (dec_redo) begin
          hit_entry(ENTRY_REDECODE + int'(dec_take_ctx));
          hit_entry(take_older[other] ? ENTRY_REDECODE_OLDER : ENTRY_REDECODE_YOUNGER);
        end
      end

      // Count each condition once as it arises, not in every cycle that it lasts.
      foreach (now[i]) now[i] = 1'b0;
      now[EVENT_BOTH_BUSY] = busy[0] && busy[1];
      now[EVENT_ENDS_TOGETHER] = dec_end[0] && dec_end[1];
      now[EVENT_RECORDS_WAITING] = finishing[0] && finishing[1];
      now[EVENT_TO_ONE_BUSY] = two_before && !two_contexts && (busy[0] || busy[1]);
      now[EVENT_TO_TWO_BUSY] = !two_before && two_contexts && (busy[0] || busy[1]);
      now[EVENT_BANK_FIRST] = first_ready && !bank_free;
      now[EVENT_BANK_REPASS] = redo_ready && !bank_free;
      now[EVENT_WAIT_BOTH] = dec_avail && busy[0] && busy[1];
      now[EVENT_WAIT_LIMIT] = dec_avail && !two_contexts && busy[0] && !busy[1];
      now[EVENT_WAIT_CONTEXT1] = dec_avail && !two_contexts && !busy[0] && busy[1];
      now[EVENT_YIELD] = yield_go;
      foreach (now[i]) begin
        if (now[i] && !event_before[i]) hit_event(i);
        event_before[i] = now[i];
      end
      two_before = two_contexts;

      // Keep this cycle's rule for the next, because the arbiter registers the priority it gives.
      rule_first = first_decode[0] != first_decode[1];
    end
  end

  // Print the hits once the test has ended, since both environments end with $finish.
  final begin
    string text;
    string input_name[INPUTS] = '{"column request", "row job", "solver hand-off"};
    text = "";
    for (int i = INPUT_COL; i <= INPUT_ROW; i++) begin
      text = {text, $sformatf("%s won by context 0/1 by first decode %0d/%0d, by older block %0d/%0d, ",
                              input_name[i], hits_arbitration[i][0][RULE_FIRST], hits_arbitration[i][1][RULE_FIRST],
                              hits_arbitration[i][0][RULE_OLDER], hits_arbitration[i][1][RULE_OLDER])};
    end
    text = {text, $sformatf("%s won by context 0/1 %0d/%0d", input_name[INPUT_KEY],
                            hits_arbitration[INPUT_KEY][0][RULE_FIRST], hits_arbitration[INPUT_KEY][1][RULE_FIRST])};
    text = {text, $sformatf(", early ends in context 0/1 by PREEMPT %0d/%0d, DEADLINE %0d/%0d, CAP %0d/%0d",
                            hits_end[END_PREEMPT][0], hits_end[END_PREEMPT][1], hits_end[END_DEADLINE][0],
                            hits_end[END_DEADLINE][1], hits_end[END_CAP][0], hits_end[END_CAP][1])};
    text = {text, $sformatf(", overlap entries into context 0/1 %0d/%0d", hits_entry[ENTRY_OVERLAP],
                            hits_entry[ENTRY_OVERLAP+1])};
    text = {text, $sformatf(", re-decodes beside a busy context into context 0/1 %0d/%0d, older/younger %0d/%0d",
                            hits_entry[ENTRY_REDECODE], hits_entry[ENTRY_REDECODE+1],
                            hits_entry[ENTRY_REDECODE_OLDER], hits_entry[ENTRY_REDECODE_YOUNGER])};
    text = {text, $sformatf(", both busy %0d, ends together %0d, records waiting %0d",
                            hits_event[EVENT_BOTH_BUSY], hits_event[EVENT_ENDS_TOGETHER],
                            hits_event[EVENT_RECORDS_WAITING])};
    text = {text, $sformatf(", DECODE.CONTEXTS to 1/2 while busy %0d/%0d", hits_event[EVENT_TO_ONE_BUSY],
                            hits_event[EVENT_TO_TWO_BUSY])};
    text = {text, $sformatf(", first pass/re-pass waiting for a bank %0d/%0d", hits_event[EVENT_BANK_FIRST],
                            hits_event[EVENT_BANK_REPASS])};
    text = {text, $sformatf(", block waiting with both busy %0d, with CONTEXTS 1 and context 0/1 busy %0d/%0d",
                            hits_event[EVENT_WAIT_BOTH], hits_event[EVENT_WAIT_LIMIT],
                            hits_event[EVENT_WAIT_CONTEXT1])};
    text = {text, $sformatf(", re-pass yields %0d", hits_event[EVENT_YIELD])};
    sam_report::figure({"decode context cover points: ", text});
  end
endmodule

// Sample the sequencer's contexts and arbiter, the solver hand-off and the syndrome pass
bind sam_top sam_tb_ctx_cover u_tb_ctx_cover (
    .clk(clk),
    .rst_n(rst_n),
    .busy({u_seq.ctx_busy[1], u_seq.ctx_busy[0]}),
    .first_decode({u_seq.first_decode[1], u_seq.first_decode[0]}),
    .finishing({u_seq.finishing[1], u_seq.finishing[0]}),
    .dec_end({u_seq.dec_end[1], u_seq.dec_end[0]}),
    .end_preempt({u_seq.end_preempt[1], u_seq.end_preempt[0]}),
    .end_deadline({u_seq.end_deadline[1], u_seq.end_deadline[0]}),
    .end_cap({u_seq.g_ctx[1].u_dec.u_pass.dec_end && u_seq.g_ctx[1].u_dec.u_pass.end_cap_now,
              u_seq.g_ctx[0].u_dec.u_pass.dec_end && u_seq.g_ctx[0].u_dec.u_pass.end_cap_now}),
    .two_contexts(cfg.two_contexts),
    .dec_avail(u_seq.u_slots.dec_avail),
    .dec_take(u_seq.dec_take),
    .dec_take_ctx(u_seq.dec_take_ctx),
    .dec_redo(u_seq.dec_redo),
    .take_older({u_seq.take_older[1], u_seq.take_older[0]}),
    .col_valid({u_seq.col_valid[1], u_seq.col_valid[0]}),
    .col_lock(u_seq.u_arb.col_lock_q),
    .col_ctx(colreq.ctx),
    .row_valid({u_seq.row_valid[1], u_seq.row_valid[0]}),
    .row_lock(u_seq.u_arb.row_lock_q),
    .row_ctx(rowjob.ctx),
    .key_contend(u_kes.key_contend),
    .key_lock(u_kes.key_lock),
    .key_ctx(keyeq.ctx),
    .first_ready((u_seq.u_slots.pass_ptr_q != u_seq.u_slots.tail_q) &&
                 !u_seq.u_slots.entry_drop_q[u_seq.u_slots.pass_index] && u_seq.u_slots.pass_closed &&
                 !u_seq.u_slots.start_valid_q && !(u_seq.u_slots.redo_any && !u_seq.u_slots.repass_q)),
    .redo_ready(u_seq.u_slots.redo_any && !u_seq.u_slots.repass_q && !u_seq.u_slots.start_valid_q),
    .bank_free(u_seq.u_slots.bank_free),
    .yield_go(u_csyn.u_pass.yield_go)
);
