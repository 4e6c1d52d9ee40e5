// Working row syndrome table

module sam_row_table
  import sam_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     load_valid,
    input  row_t     load_row,
    input  gf_t      load_s1,
    input  gf_t      load_s2,
    input  row_map_t missing_map,
    input  logic     clear_valid,
    input  row_t     clear_row,
    input  logic     upd_valid,
    input  row_t     upd_row,
    input  gf_t      upd_s1,
    input  gf_t      upd_s2,
    input  row_t     read_row,
    output gf_t      read_s1,
    output gf_t      read_s2,
    output row_map_t row_nz
);

  gf_t s1     [NUM_ROWS];
  gf_t s2     [NUM_ROWS];
  gf_t next_s1[NUM_ROWS];
  gf_t next_s2[NUM_ROWS];

  // per-row next state, each row decodes its own write
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      next_s1[r] = s1[r];
      next_s2[r] = s2[r];
      if (load_valid && load_row == row_t'(r)) begin
        next_s1[r] = missing_map[r] ? '0 : load_s1;
        next_s2[r] = missing_map[r] ? '0 : load_s2;
      end else if (clear_valid && clear_row == row_t'(r)) begin
        next_s1[r] = '0;
        next_s2[r] = '0;
      end else if (upd_valid && upd_row == row_t'(r)) begin
        next_s1[r] = s1[r] ^ upd_s1;
        next_s2[r] = s2[r] ^ upd_s2;
      end
    end
  end

  // Table data is not reset because every block loads all 256 rows first.
  always_ff @(posedge clk) begin
    s1 <= next_s1;
    s2 <= next_s2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_nz <= '0;
    end else begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        row_nz[r] <= |{next_s1[r], next_s2[r]};
      end
    end
  end

  assign read_s1 = s1[read_row];
  assign read_s2 = s2[read_row];

endmodule
