// Column syndrome update proof harness

module sam_csyn_upd_formal
  import sam_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input bank_t    in_bank,
    input col_t     in_col,
    input row_t     in_row,
    input logic     in_mark,
    input logic     kill_valid,
    input bank_t    kill_bank,
    input col_t     kill_col,
    input col_map_t other_nz     [NUM_BANKS],
    input bank_t    query_bank,
    input col_t     query_col,
    input bank_t    watch_bank_in,
    input col_t     watch_col_in,
    input logic     base_nz_in,
    input gf_t      base_value_in
);

  // The update path is linear over GF(2) and its control never looks at the values, so one
  // marked update of value 1 among zero-valued ones covers every value. Its delta is 1 in
  // syndrome 0 for every row, so syndrome 0 of one watched column is enough to see a lost,
  // duplicated or misdirected update.

  logic      in_ready;
  logic      op_valid;
  logic      op_write;
  bank_t     op_bank;
  col_t      op_col;
  csyn_vec_t op_wdata;
  csyn_vec_t rdata       [NUM_BANKS];
  col_map_t  col_nz      [NUM_BANKS];
  logic      query_hit;
  logic      bank_busy   [NUM_BANKS];
  logic      busy;
  logic      watch_busy;
  logic      marked;
  logic      marked_done;
  gf_t       in_value;

  assign marked   = in_valid && in_ready && in_mark && !marked_done;
  assign in_value = marked ? 8'h01 : 8'h00;

  sam_csyn_upd u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_bank(in_bank),
      .in_col(in_col),
      .in_row(in_row),
      .in_value(in_value),
      .kill_valid(kill_valid),
      .kill_bank(kill_bank),
      .kill_col(kill_col),
      .col_nz(col_nz),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_bank(op_bank),
      .op_col(op_col),
      .op_wdata(op_wdata),
      .rdata(rdata),
      .query_bank(query_bank),
      .query_col(query_col),
      .query_hit(query_hit),
      .bank_busy(bank_busy)
  );

  // pick the watched column and its content in the reset cycle
  bank_t       watch_bank;
  col_t        watch_col;
  logic  [1:0] cycle = 2'd0;

  // busy of any bank and of the watched bank
  always_comb begin
    busy = 1'b0;
    watch_busy = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      busy |= bank_busy[bank];
      if (bank_t'(bank) == watch_bank) watch_busy = bank_busy[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
    if (cycle == 2'd0) begin
      watch_bank <= watch_bank_in;
      watch_col  <= watch_col_in;
    end
  end

  // reset first, then banks and columns in range
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (int'(in_bank) < NUM_BANKS);
    assume (int'(kill_bank) < NUM_BANKS);
    assume (int'(watch_bank_in) < NUM_BANKS);
    assume (int'(in_col) < NUM_COLS);
    assume (int'(kill_col) < NUM_COLS);
    assume (int'(watch_col_in) < NUM_COLS);
  end

  // macro and flag of the watched column
  // A clear flag reads as zero, so syndrome 0 of the column is the flag and one byte.
  logic watch_op;
  logic read_watch;
  logic flag;
  gf_t  memory_value;
  gf_t  content;
  logic kill_watch;

  assign watch_op   = op_valid && op_bank == watch_bank && op_col == watch_col && cycle != 2'd0;
  assign kill_watch = kill_valid && kill_bank == watch_bank && kill_col == watch_col;
  assign content    = flag ? memory_value : 8'h00;

  always_ff @(posedge clk) begin
    if (cycle == 2'd0) begin
      memory_value <= base_value_in;
      flag         <= base_nz_in;
    end else begin
      if (watch_op && op_write) begin
        memory_value <= op_wdata[0];
      end
      if (kill_watch) begin
        flag <= 1'b0;
      end else if (watch_op && op_write) begin
        flag <= op_wdata[0] != 8'h00;
      end
    end
    read_watch <= rst_n && watch_op && !op_write;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      col_nz[bank] = other_nz[bank];
      rdata[bank]  = '0;
      if (bank_t'(bank) == watch_bank) begin
        col_nz[bank][watch_col] = flag;
        if (read_watch) begin
          rdata[bank][0] = memory_value;
        end
      end
    end
  end

  // expected content: a clear zeroes the column and every update taken before it
  gf_t expected;

  always_ff @(posedge clk) begin
    if (cycle == 2'd0) begin
      marked_done <= 1'b0;
      expected    <= base_nz_in ? base_value_in : 8'h00;
    end else begin
      if (marked) begin
        marked_done <= 1'b1;
      end
      expected <= (kill_watch ? 8'h00 : expected) ^
          ((marked && in_bank == watch_bank && in_col == watch_col) ? 8'h01 : 8'h00);
    end
  end

  // once the watched bank is idle, every update of it landed exactly once
  always_comb begin
    if (cycle != 2'd0 && rst_n && !watch_busy) begin
      assert (content == expected);
    end
  end

  // reach back-to-back updates of the watched column and a clear while busy, so that the proof
  // cannot pass on assumptions that exclude them
  logic fire_watch;
  logic fire_watch_before;
  logic marked_watch;

  assign fire_watch = in_valid && in_ready && in_bank == watch_bank && in_col == watch_col;

  always_ff @(posedge clk) begin
    fire_watch_before <= fire_watch && cycle != 2'd0;
    if (cycle == 2'd0) begin
      marked_watch <= 1'b0;
    end else if (marked && in_bank == watch_bank && in_col == watch_col) begin
      marked_watch <= 1'b1;
    end
  end

  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      cover (fire_watch && fire_watch_before);
      cover (marked_watch && !busy && content != expected ^ 8'h01);
      cover (kill_watch && busy);
      cover (marked_watch && !watch_busy && busy);
    end
  end

endmodule
