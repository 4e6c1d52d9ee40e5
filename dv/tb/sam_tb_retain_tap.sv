// Taps for the retention reference

module sam_tb_retain_tap
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic combine,
    input blk_t block
);
  import sam_tb_pkg::*;

  // Sample at the falling edge, so that the reference takes the decision at the rising edge that
  // ends its cycle together with the probe's events of that cycle, whatever order the edge's
  // processes run in. The reference predicts the outcome itself and keeps the sequencer's choice
  // only to compare it.
  always @(negedge clk) begin
    if (rst_n && decide) begin
      hub.retain.on_decide(combine, int'(block));
      hub.on_decide(int'(block));
    end
  end
endmodule

module sam_tb_pass_tap
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    input logic start_ready,
    input slot_t start_slot,
    input logic start_redo,
    input logic done,
    input logic done_redo,
    input logic launch,
    input logic yield,
    input logic req_valid,
    input logic req_ready,
    input logic req_write,
    input slot_t req_slot,
    input logic decoding[NUM_CTX],
    input slot_t decode_slot[NUM_CTX],
    input hcount_t h[NUM_CTX],
    input logic preempt
);
  import sam_tb_pkg::*;

  logic decoding_before[NUM_CTX];

  // Sample at the falling edge, as above, so that each event is taken in the cycle it belongs to
  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (decoding_before[c]) decoding_before[c] <= 1'b0;
    end else begin
      hub.retain.on_pass_cycle(start_valid, start_ready, int'(start_slot), start_redo, done, done_redo,
                               launch, yield, req_valid, req_ready, req_write, int'(req_slot));
      for (int c = 0; c < NUM_CTX; c++) begin
        if (decoding[c] && !decoding_before[c]) begin
          hub.retain.on_decoder_start(c, int'(decode_slot[c]), hub.slot_known[decode_slot[c]] ?
                                      hub.slot_block[decode_slot[c]] : 32'hFFFF_FFFF);
        end
        if (!decoding[c] && decoding_before[c]) hub.retain.on_decoder_end(c);
        if (decoding[c]) hub.retain.decoder_h[c] = int'(h[c]);
        decoding_before[c] <= decoding[c];
      end
      if (preempt) hub.retain.on_preempt();
    end
  end
endmodule

bind sam_seq sam_tb_retain_tap u_tb_retain_tap (
    .clk(clk),
    .rst_n(rst_n),
    .decide(u_retain.decide),
    .combine(u_retain.combine),
    .block(u_retain.out_desc[DB_BLOCK_LSB+:16])
);

bind sam_top sam_tb_pass_tap u_tb_pass_tap (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(synpass.start_valid),
    .start_ready(synpass.start_ready),
    .start_slot(synpass.start_slot),
    .start_redo(synpass.start_redo),
    .done(synpass.done),
    .done_redo(synpass.done_redo),
    .launch(u_csyn.u_pass.launch),
    .yield(u_csyn.u_pass.yield_go),
    .req_valid(syn_buf.req_valid),
    .req_ready(syn_buf.req_ready),
    .req_write(syn_buf.req_write),
    .req_slot(syn_buf.req_slot),
    .decoding(ctx.active),
    .decode_slot(ctx.slot),
    .h(u_seq.ctx_h),
    .preempt(stat.preempt)
);
