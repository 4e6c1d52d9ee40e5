// Column syndrome update from row corrections

module sam_csyn_upd
  import sam_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    output logic      in_ready,
    input  bank_t     in_bank,
    input  col_t      in_col,
    input  row_t      in_row,
    input  gf_t       in_value,
    input  logic      kill_valid,
    input  bank_t     kill_bank,
    input  col_t      kill_col,
    input  col_map_t  col_nz    [NUM_BANKS],
    output logic      op_valid,
    output logic      op_write,
    output bank_t     op_bank,
    output col_t      op_col,
    output csyn_vec_t op_wdata,
    input  csyn_vec_t rdata     [NUM_BANKS],
    input  bank_t     query_bank,
    input  col_t      query_col,
    output logic      query_hit,
    output logic      bank_busy [NUM_BANKS]
);

  localparam int COL_CODES = 2 ** $bits(col_t);

  typedef gf_t power_table_t[NUM_ROWS];

  typedef struct packed {
    bank_t     bank;
    col_t      col;
    logic      base;
    csyn_vec_t data;
  } pending_t;

  typedef struct packed {
    bank_t     bank;
    col_t      col;
    csyn_vec_t data;
  } write_t;

  // X_row^j for every row, X = 0 on the extension row
  function automatic power_table_t build_power_table(input int j);
    power_table_t table_out;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (row == EXT_ROW) begin
        table_out[row] = (j == 0) ? 8'h01 : 8'h00;
      end else begin
        table_out[row] = gf_pow(j * row_loc_exp(row));
      end
    end
    return table_out;
  endfunction

  logic                      power_valid;
  bank_t                     power_bank;
  col_t                      power_col;
  gf_t                       power_value;
  csyn_vec_t                 power;
  logic                      power_free;

  logic                      taken_valid;
  bank_t                     taken_bank;
  col_t                      taken_col;
  row_t                      taken_row;
  gf_t                       taken_value;

  logic                      head_valid;
  bank_t                     head_bank;
  col_t                      head_col;
  csyn_vec_t                 head_delta;
  logic                      head_free;

  logic                      read_valid;
  pending_t                  read_entry;
  logic                      write_valid;
  write_t                    write_entry;

  logic                      match_read;
  logic                      match_write;
  logic                      merge;
  logic                      read_issue;
  logic                      pop;
  logic                      taken_killed;
  logic                      power_killed;
  logic                      head_killed;
  logic                      read_killed;
  logic      [COL_CODES-1:0] head_flags;
  csyn_vec_t                 captured;
  col_map_t                  head_nz;
  csyn_vec_t                 read_rdata;
  bank_sel_t                 head_sel;
  bank_sel_t                 read_sel;
  logic                      read_busy   [NUM_BANKS];
  logic                      write_busy  [NUM_BANKS];

  // select the head's bank and the read entry's bank
  assign head_sel = bank_select(head_bank);
  assign read_sel = bank_select(read_entry.bank);

  always_comb begin
    head_nz = col_nz[0] & {NUM_COLS{head_sel[0]}};
    read_rdata = rdata[0] & {$bits(csyn_vec_t) {read_sel[0]}};
    for (int b = 1; b < NUM_BANKS; b++) begin
      head_nz |= col_nz[b] & {NUM_COLS{head_sel[b]}};
      read_rdata |= rdata[b] & {$bits(csyn_vec_t) {read_sel[b]}};
    end
  end

  // flag of the head column, columns past the last read as zero
  assign head_flags = COL_CODES'(head_nz);

  // a clear kills every update of its column accepted before it
  assign taken_killed = kill_valid && taken_bank == kill_bank && taken_col == kill_col;
  assign power_killed = kill_valid && power_bank == kill_bank && power_col == kill_col;
  assign head_killed = kill_valid && head_bank == kill_bank && head_col == kill_col;
  assign read_killed = kill_valid && read_entry.bank == kill_bank && read_entry.col == kill_col;


  // stage one, register the correction
  // The ready comes from the stage registers alone, so the reset reaches the output through no
  // logic. It is high in reset once the stages are clear, and reset wins over the capture.
  assign head_free = !head_valid || pop;
  assign power_free = !power_valid || head_free;
  assign in_ready = !taken_valid || power_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else if (in_ready) begin
      taken_valid <= in_valid;
    end else begin
      taken_valid <= !taken_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      taken_bank  <= in_bank;
      taken_col   <= in_col;
      taken_row   <= in_row;
      taken_value <= in_value;
    end
  end

  // stage two, powers of the row locator
  for (genvar j = 0; j < NUM_CSYN; j++) begin : g_power
    localparam power_table_t TABLE = build_power_table(j);

    always_ff @(posedge clk) begin
      if (taken_valid && power_free) begin
        power[j] <= TABLE[taken_row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else if (power_free) begin
      power_valid <= taken_valid && !taken_killed;
    end else begin
      power_valid <= !power_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (taken_valid && power_free) begin
      power_bank  <= taken_bank;
      power_col   <= taken_col;
      power_value <= taken_value;
    end
  end

  // stage three, value * X^j
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free) begin
      head_valid <= power_valid && !power_killed;
    end else begin
      head_valid <= !head_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free && power_valid) begin
      head_bank <= power_bank;
      head_col  <= power_col;
      for (int j = 0; j < NUM_CSYN; j++) begin
        head_delta[j] <= gf_mul(power_value, power[j]);
      end
    end
  end

  // match the head against columns already in flight
  assign match_read = read_valid && read_entry.bank == head_bank && read_entry.col == head_col;
  assign match_write = write_valid && write_entry.bank == head_bank && write_entry.col == head_col;
  assign merge = head_valid && (match_read || match_write);

  // read-modify-write, a pending write first
  // The pass never writes a bank that a context decodes in, so every operation here is taken
  // in its cycle and one pending write suffices.
  assign op_valid = write_valid || (head_valid && !merge);
  assign op_write = write_valid;
  assign op_bank = write_valid ? write_entry.bank : head_bank;
  assign op_col = write_valid ? write_entry.col : head_col;
  assign op_wdata = write_entry.data ^ ((head_valid && match_write) ? head_delta : '0);

  assign read_issue = !write_valid && head_valid && !merge;
  assign pop = merge || read_issue;

  // a column whose flag is clear starts from zero
  // A clear zeroes a capture of its column, since the write lands after the clear.
  assign captured = read_killed ? '0 : (read_entry.base ? read_rdata : '0) ^
      read_entry.data ^ ((head_valid && match_read) ? head_delta : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      read_valid  <= read_issue && !head_killed;
      write_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_entry <= '{
          bank: head_bank,
          col: head_col,
          base: head_flags[head_col],
          data: head_delta
      };
    end
    if (read_valid) begin
      write_entry <= '{bank: read_entry.bank, col: read_entry.col, data: captured};
    end
  end

  // hazard lookup for column jobs
  assign query_hit = (taken_valid && taken_bank == query_bank && taken_col == query_col) ||
      (power_valid && power_bank == query_bank && power_col == query_col) ||
      (head_valid && head_bank == query_bank && head_col == query_col) ||
      (read_valid && read_entry.bank == query_bank && read_entry.col == query_col) ||
      (write_valid && write_entry.bank == query_bank && write_entry.col == query_col);

  // busy per bank, a killed read still holds its zero write
  // The read and write stages keep their bank's busy bit in flops of their own, so that the
  // outputs share no logic with the selects of the macro port and the read data.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy  <= '{default: 1'b0};
      write_busy <= '{default: 1'b0};
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        read_busy[b]  <= read_issue && !head_killed && head_bank == bank_t'(b);
        write_busy[b] <= read_busy[b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_busy
    assign bank_busy[b] = (taken_valid && taken_bank == bank_t'(b)) ||
        (power_valid && power_bank == bank_t'(b)) ||
        (head_valid && head_bank == bank_t'(b)) ||
        read_busy[b] ||
        write_busy[b];
  end

endmodule
