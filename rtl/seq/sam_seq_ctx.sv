// Erased row set of the block in the decoder

module sam_seq_ctx
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  row_map_t    missing,
    input  track_map_t  mask,
    input  logic        erase_off,
    output logic        done,
    output row_map_t    erase_map,
    output eps_t        eps,
    output erase_list_t erase_row,
    output logic        four_track,
    output logic        undecoded,
    output eps_t        missing_count
);

  localparam int GROUPS = 16;
  localparam int GROUP_BITS = 16;
  localparam int PART_W = 5;
  localparam int LIST_W = $clog2(MAX_ERASURES + 1);

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_COUNT,
    CTX_SUM,
    CTX_LIST
  } ctx_state_e;

  ctx_state_e               state_q;
  row_map_t                 erase_map_q;
  logic        [PART_W-1:0] erase_part_q    [GROUPS];
  logic        [PART_W-1:0] missing_part_q  [GROUPS];
  eps_t                     eps_q;
  eps_t                     missing_count_q;
  erase_list_t              erase_row_q;
  logic        [LIST_W-1:0] list_count_q;
  logic                     done_q;

  row_map_t                 track_rows;
  logic                     ffs_load;
  logic                     ffs_valid;
  logic        [       3:0] ffs_group;
  logic        [       3:0] ffs_bit;
  logic                     ffs_busy;
  logic                     list_full;
  eps_t                     erase_sum;
  eps_t                     missing_sum;

  // rows of the masked tracks
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      track_rows[r] = mask[r%NUM_TRACKS] && !erase_off;
    end
  end

  always_comb begin
    erase_sum   = '0;
    missing_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      erase_sum   = erase_sum + EPS_W'(erase_part_q[g]);
      missing_sum = missing_sum + EPS_W'(missing_part_q[g]);
    end
  end

  assign ffs_load  = (state_q == CTX_COUNT);
  assign list_full = (list_count_q == LIST_W'(MAX_ERASURES));

  sam_seq_ffs #(
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS)
  ) u_list_ffs (
      .clk(clk),
      .rst_n(rst_n),
      .load(ffs_load),
      .load_map(erase_map_q),
      .out_ready(1'b1),
      .out_valid(ffs_valid),
      .out_group(ffs_group),
      .out_bit(ffs_bit),
      .busy(ffs_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CTX_IDLE;
      erase_map_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        erase_part_q[g]   <= '0;
        missing_part_q[g] <= '0;
      end
      eps_q <= '0;
      missing_count_q <= '0;
      erase_row_q <= '0;
      list_count_q <= '0;
      done_q <= 1'b0;
    end else begin
      case (state_q)
        // capture the set
        CTX_IDLE: begin
          if (start) begin
            erase_map_q <= missing | track_rows;
            erase_row_q <= '0;
            list_count_q <= '0;
            done_q <= 1'b0;
            state_q <= CTX_COUNT;
          end
        end

        // count per group
        CTX_COUNT: begin
          for (int g = 0; g < GROUPS; g++) begin
            erase_part_q[g]   <= count16(erase_map_q[g*GROUP_BITS+:GROUP_BITS]);
            missing_part_q[g] <= count16(missing[g*GROUP_BITS+:GROUP_BITS]);
          end
          state_q <= CTX_SUM;
        end

        // add the group counts
        CTX_SUM: begin
          eps_q <= erase_sum;
          missing_count_q <= missing_sum;
          state_q <= CTX_LIST;
        end

        // wait for the list
        CTX_LIST: begin
          if (list_full || !ffs_busy) begin
            done_q  <= 1'b1;
            state_q <= CTX_IDLE;
          end
        end

        default: state_q <= CTX_IDLE;
      endcase

      // collect the first rows of the set in ascending order
      if (ffs_valid && !list_full && (state_q != CTX_IDLE)) begin
        erase_row_q[list_count_q[LIST_W-2:0]] <= {ffs_group, ffs_bit};
        list_count_q <= list_count_q + LIST_W'(1);
      end
    end
  end

  assign done = done_q;
  assign erase_map = erase_map_q;
  assign eps = eps_q;
  assign erase_row = erase_row_q;
  assign four_track = (eps_q == EPS_W'(MAX_ERASURES));
  assign undecoded = (eps_q > EPS_W'(MAX_ERASURES));
  assign missing_count = missing_count_q;

endmodule
