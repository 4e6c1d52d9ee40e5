// Verify row framing and syndromes

module sam_fmt_vfy
  import sam_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                mode_write,
    input  logic                vfy_tvalid,
    output logic                vfy_tready,
    input  word_t               vfy_tdata,
    input  logic  [       15:0] vfy_tkeep,
    input  logic                vfy_tlast,
    input  logic  [TUSER_W-1:0] vfy_tuser,
    output logic                end_valid,
    output row_t                end_row,
    output blk_t                end_block,
    output logic                end_exact
);

  localparam int LAST_BEAT = BEATS_PER_ROW - 1;
  localparam logic [15:0] KEEP_FULL = 16'hffff;
  localparam logic [15:0] KEEP_LAST = 16'((1 << LAST_BEAT_BYTES) - 1);
  localparam word_t LAST_BEAT_MASK = word_t'((129'(1) << (8 * LAST_BEAT_BYTES)) - 1);

  typedef struct packed {
    logic valid;
    logic malformed;
    logic sync_loss;
    row_t row;
    blk_t block;
  } row_end_t;

  logic                   beat_fire;
  logic                   discard;
  slice_t                 beat;
  logic                   malformed;
  logic     [TUSER_W-1:0] first_user;
  logic     [TUSER_W-1:0] row_user;
  logic                   first;
  logic                   keep_ok;
  logic                   last_ok;
  logic                   user_ok;
  logic                   track_ok;
  logic                   beat_bad;
  logic                   row_done;
  logic                   overrun;
  logic                   syn_beat;
  word_t                  syn_data;
  gf_t                    syn1;
  gf_t                    syn2;
  row_end_t               end1;
  row_end_t               end2;

  // never back-pressured in write mode
  assign vfy_tready = rst_n && mode_write;
  assign beat_fire = vfy_tvalid && vfy_tready;

  // framing checks of one beat
  assign first = beat == '0;
  assign row_user = first ? vfy_tuser : first_user;
  assign keep_ok = vfy_tkeep == ((beat == slice_t'(LAST_BEAT)) ? KEEP_LAST : KEEP_FULL);
  assign last_ok = vfy_tlast == (beat == slice_t'(LAST_BEAT));
  assign user_ok = first || vfy_tuser == first_user;
  assign track_ok = vfy_tuser[TU_TRACK_LSB+:5] == vfy_tuser[TU_ROW_LSB+:5];
  assign overrun = beat > slice_t'(LAST_BEAT);
  assign beat_bad = !keep_ok || !last_ok || !user_ok || !track_ok || overrun;
  assign row_done = beat_fire && !discard && (vfy_tlast || overrun);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= 1'b0;
      beat <= '0;
      malformed <= 1'b0;
    end else if (beat_fire) begin
      if (discard) begin
        discard <= !vfy_tlast;
      end else if (row_done) begin
        beat <= '0;
        malformed <= 1'b0;
        discard <= overrun && !vfy_tlast;
      end else begin
        beat <= beat + 1'b1;
        malformed <= malformed || beat_bad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !discard && first) begin
      first_user <= vfy_tuser;
    end
  end

  // row syndromes, byte 15 of the last beat is not part of the row
  assign syn_beat = beat_fire && !discard && !overrun;
  assign syn_data = (beat == slice_t'(LAST_BEAT)) ? (vfy_tdata & LAST_BEAT_MASK) : vfy_tdata;

  sam_ing_syn u_syn (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(syn_beat),
      .beat_first(first),
      .beat_data(syn_data),
      .syn1(syn1),
      .syn2(syn2)
  );

  // wait two cycles for the syndromes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end1.valid <= 1'b0;
      end2.valid <= 1'b0;
      end_valid  <= 1'b0;
    end else begin
      end1.valid <= row_done;
      end2.valid <= end1.valid;
      end_valid  <= end2.valid;
    end
  end

  always_ff @(posedge clk) begin
    end1.malformed <= malformed || beat_bad;
    end1.sync_loss <= row_user[TU_FLAG_BIT];
    end1.row <= row_user[TU_ROW_LSB+:8];
    end1.block <= row_user[TU_BLOCK_LSB+:16];
    end2.malformed <= end1.malformed;
    end2.sync_loss <= end1.sync_loss;
    end2.row <= end1.row;
    end2.block <= end1.block;
    end_row <= end2.row;
    end_block <= end2.block;
    end_exact <= !end2.malformed && !end2.sync_loss && syn1 == '0 && syn2 == '0;
  end

endmodule
