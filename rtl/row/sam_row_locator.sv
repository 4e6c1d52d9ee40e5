// Column locator tables

module sam_row_locator
  import sam_pkg::*;
(
    input  col_t col,
    output gf_t  locator,
    output gf_t  square,
    output gf_t  inverse
);

  typedef logic [255:0][7:0] rom_t;

  // alpha^(power * (174 - c)) for every column, zero past column 174
  function automatic rom_t build_rom(input int power);
    rom_t rom;
    rom = '0;
    for (int c = 0; c < NUM_COLS; c++) begin
      rom[c] = gf_pow(power * col_loc_exp(c));
    end
    return rom;
  endfunction

  localparam rom_t LOCATOR_ROM = build_rom(1);
  localparam rom_t SQUARE_ROM = build_rom(2);
  localparam rom_t INVERSE_ROM = build_rom(-1);

  assign locator = LOCATOR_ROM[col];
  assign square  = SQUARE_ROM[col];
  assign inverse = INVERSE_ROM[col];

endmodule
