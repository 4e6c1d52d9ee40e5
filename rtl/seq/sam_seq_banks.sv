// Syndrome bank pool

module sam_seq_banks
  import sam_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  start_fire,
    input  bank_t start_bank,
    input  logic  pass_done,
    input  bank_t pass_done_bank,
    input  logic  dec_finish,
    input  bank_t fin_bank,
    input  logic  repass_release,
    input  bank_t repass_bank,
    output logic  bank_free,
    output bank_t bank_pick,
    output logic  bank_done [NUM_BANKS]
);

  logic busy_q [NUM_BANKS];
  logic done_q [NUM_BANKS];

  // lowest free bank
  always_comb begin
    bank_free = 1'b0;
    bank_pick = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (!busy_q[b]) begin
        bank_free = 1'b1;
        bank_pick = bank_t'(b);
      end
    end
  end

  // Compare every bank number, so that no bank number writes past the last bank.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        busy_q[b] <= 1'b0;
        done_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (start_fire && (start_bank == bank_t'(b))) begin
          busy_q[b] <= 1'b1;
          done_q[b] <= 1'b0;
        end
        if (pass_done && (pass_done_bank == bank_t'(b))) begin
          done_q[b] <= 1'b1;
        end
        if ((dec_finish && (fin_bank == bank_t'(b))) ||
            (repass_release && (repass_bank == bank_t'(b)))) begin
          busy_q[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_done[b] = done_q[b];
    end
  end

endmodule
