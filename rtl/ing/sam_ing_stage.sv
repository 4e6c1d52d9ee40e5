// Staging store of late rows

module sam_ing_stage
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // windows from the sequencer
    input  logic               window_open   [NUM_SLOTS],
    input  logic               release_valid,
    input  slot_t              release_slot,
    input  logic               flush,
    // a late row of an open window starts
    input  logic               claim_valid,
    input  slot_t              claim_slot,
    input  row_t               claim_row,
    output logic               claim_taken,
    output stage_idx_t         claim_index,
    // a staged row cut by a flush
    input  logic               abort_valid,
    input  stage_idx_t         abort_index,
    // row beats
    input  logic               write_valid,
    input  stage_idx_t         write_index,
    input  slice_t             write_slice,
    input  word_t              write_data,
    // flag word of the beat pair that ends with the beat
    input  flag_word_t         write_flags,
    // end of a staged row, once its syndromes are known
    input  logic               end_valid,
    input  stage_idx_t         end_index,
    input  stage_idx_t         end_index_next,
    input  logic               end_ok,
    output logic               commit,
    output logic               busy,
           sam_stage_if.server stage
);

  localparam int NUM_MACROS = 4;
  localparam int SLOT_CODES = 2 ** $bits(slot_t);
  localparam int MACRO_W = $clog2(NUM_MACROS);
  localparam int LOCAL_W = $bits(stage_idx_t) - MACRO_W;
  localparam int ADDR_W = LOCAL_W + $bits(slice_t);
  localparam int FLAG_ADDR_W = $clog2(FLAG_RAM_DEPTH);
  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);

  typedef logic [MACRO_W-1:0] macro_t;
  typedef logic [FLAG_ADDR_W-1:0] flag_addr_t;
  typedef logic [STAGE_ROWS-1:0] entry_map_t;

  logic                        claim_ok;
  entry_map_t                  valid;
  entry_map_t                  reserved;
  entry_map_t                  lost;
  slot_t                       tag_slot      [STAGE_ROWS];
  row_t                        tag_row       [STAGE_ROWS];

  logic       [SLOT_CODES-1:0] closing;
  entry_map_t                  entry_closing;
  entry_map_t                  released;
  entry_map_t                  end_match;
  logic                        end_live;
  logic                        duplicate;
  entry_map_t                  claim_mask;
  entry_map_t                  end_mask;
  entry_map_t                  abort_mask;
  entry_map_t                  commit_mask;
  entry_map_t                  valid_next;
  entry_map_t                  reserved_next;
  entry_map_t                  free_now;
  stage_idx_t                  first_free;
  stage_idx_t                  other_free;
  logic                        any_free;
  logic                        any_other;

  logic                        read_fire;
  logic                        read_pending;
  macro_t                      read_macro;
  word_t                       macro_rdata   [NUM_MACROS];
  logic                        flag_write;
  flag_addr_t                  flag_addr;
  flag_idx_t                   write_word;
  flag_idx_t                   read_word;
  flag_word_t                  flag_rdata;

  // a window closes on its own fall, a release of its slot or a flush
  for (genvar s = 0; s < SLOT_CODES; s++) begin : g_closing
    if (s < NUM_SLOTS) begin : g_slot
      assign closing[s] = !window_open[s] || (release_valid && release_slot == slot_t'(s)) || flush;
    end else begin : g_none
      assign closing[s] = 1'b1;
    end
  end

  for (genvar e = 0; e < STAGE_ROWS; e++) begin : g_entry
    assign entry_closing[e] = closing[tag_slot[e]];
    assign released[e] = release_valid && tag_slot[e] == release_slot;
  end

  // match the next row end against every tag a cycle early
  // Tags change only on a claim, and an entry claimed in the cycle before cannot be valid in
  // the cycle of the row end, so the registered match is exact where it counts.
  always_ff @(posedge clk) begin
    for (int e = 0; e < STAGE_ROWS; e++) begin
      end_match[e] <= tag_slot[e] == tag_slot[end_index_next] &&
          tag_row[e] == tag_row[end_index_next];
    end
  end

  // decide the end of a row
  assign end_live = end_valid && reserved[end_index];
  assign duplicate = |(valid & end_match);
  assign commit = end_live && end_ok && !lost[end_index] && !entry_closing[end_index] && !duplicate;

  // a claim needs a free entry and a window that stays open in its cycle
  assign claim_taken = claim_valid && claim_ok && !closing[claim_slot];
  assign claim_mask = claim_taken ? entry_map_t'(1) << claim_index : '0;
  assign end_mask = end_live ? entry_map_t'(1) << end_index : '0;
  assign abort_mask = abort_valid ? entry_map_t'(1) << abort_index : '0;
  assign commit_mask = commit ? end_mask : '0;

  assign valid_next = (valid & ~released) | commit_mask;
  assign reserved_next = (reserved & ~end_mask & ~abort_mask) | claim_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= '0;
      reserved <= '0;
      lost     <= '0;
    end else begin
      valid    <= valid_next;
      reserved <= reserved_next;
      lost     <= (lost | (reserved & entry_closing)) & reserved_next & ~claim_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < STAGE_ROWS; e++) begin
      if (claim_mask[e]) begin
        tag_slot[e] <= claim_slot;
        tag_row[e]  <= claim_row;
      end
    end
  end

  // lowest set bit, eight groups of eight
  function automatic logic [$bits(stage_idx_t):0] lowest(input entry_map_t map);
    localparam int GROUPS = STAGE_ROWS / 8;
    logic [GROUPS-1:0] group_any;
    logic [2:0] group_low[GROUPS];
    logic [$bits(stage_idx_t):0] result;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = map[8*g+:8] != '0;
      group_low[g] = '0;
      for (int b = 7; b >= 0; b--) begin
        if (map[8*g+b]) begin
          group_low[g] = 3'(b);
        end
      end
    end
    result = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        result = {1'b1, 3'(g), group_low[g]};
      end
    end
    return result;
  endfunction

  // Next claim from the registered state only, so that a claim costs one select. An entry
  // freed in a cycle can be claimed from the second cycle after.
  assign free_now = ~(valid | reserved);
  assign {any_free, first_free} = lowest(free_now);
  assign {any_other, other_free} = lowest(free_now & ~(entry_map_t'(1) << claim_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_ok <= 1'b0;
    end else begin
      claim_ok <= claim_taken ? any_other : any_free;
    end
  end

  always_ff @(posedge clk) begin
    claim_index <= claim_taken ? other_free : first_free;
  end

  // tags to the syndrome pass
  always_comb begin
    for (int e = 0; e < STAGE_ROWS; e++) begin
      stage.tag_valid[e] = valid[e];
      stage.tag_slot[e]  = tag_slot[e];
      stage.tag_row[e]   = tag_row[e];
    end
  end

  // Write a flag word with the second beat of its pair, and word 5 with beat 10
  assign flag_write = write_valid && (write_slice[0] || write_slice == LAST_SLICE);
  assign write_word = write_slice[$bits(slice_t)-1:1];
  assign read_word = stage.rd_slice[$bits(slice_t)-1:1];
  assign flag_addr = flag_write ? flag_addr_t'({write_index, write_word}) :
      flag_addr_t'({stage.rd_index, read_word});

  // row writes win their macro, reads of the other macros go on
  // Every read also takes a flag word of its entry, so a flag write holds off all reads for its
  // cycle, six times per staged row.
  assign stage.rd_ready = rst_n && !flag_write &&
      !(write_valid && write_index[LOCAL_W+:MACRO_W] == stage.rd_index[LOCAL_W+:MACRO_W]);
  assign read_fire = stage.rd_valid && stage.rd_ready;

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    logic              write_hit;
    logic              read_hit;
    logic [ADDR_W-1:0] addr;

    assign write_hit = write_valid && write_index[LOCAL_W+:MACRO_W] == macro_t'(m);
    assign read_hit = read_fire && stage.rd_index[LOCAL_W+:MACRO_W] == macro_t'(m);
    assign addr = write_hit ? {write_index[LOCAL_W-1:0], write_slice} :
        {stage.rd_index[LOCAL_W-1:0], stage.rd_slice};

    sam_ram_sp #(
        .DEPTH(2 ** ADDR_W),
        .WIDTH($bits(word_t))
    ) u_ram (
        .clk(clk),
        .ce(write_hit || read_hit),
        .we(write_hit),
        .addr(addr),
        .wdata(write_data),
        .rdata(macro_rdata[m])
    );
  end

  // flag words, six per entry, a read takes the word of its slice
  sam_ram_sp #(
      .DEPTH(FLAG_RAM_DEPTH),
      .WIDTH(FLAG_WORD_W)
  ) u_flags (
      .clk(clk),
      .ce(flag_write || read_fire),
      .we(flag_write),
      .addr(flag_addr),
      .wdata(write_flags),
      .rdata(flag_rdata)
  );

  // answer STAGE_RD_LAT cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending    <= 1'b0;
      stage.rsp_valid <= 1'b0;
    end else begin
      read_pending    <= read_fire;
      stage.rsp_valid <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_macro <= stage.rd_index[LOCAL_W+:MACRO_W];
    end
    if (read_pending) begin
      stage.rsp_data  <= macro_rdata[read_macro];
      stage.rsp_flags <= flag_rdata;
    end
  end

  assign busy = reserved != '0;

endmodule
