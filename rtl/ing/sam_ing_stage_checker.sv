// Staging store assertions

module sam_ing_stage_checker
  import sam_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [STAGE_ROWS-1:0] valid,
    input logic       [STAGE_ROWS-1:0] reserved,
    input slot_t                       tag_slot        [STAGE_ROWS],
    input row_t                        tag_row         [STAGE_ROWS],
    input logic                        claim_taken,
    input stage_idx_t                  claim_index,
    input logic                        write_valid,
    input stage_idx_t                  write_index,
    input slice_t                      write_slice,
    input logic                        flag_write_valid,
    input stage_idx_t                  flag_write_index,
    input logic                        end_valid,
    input stage_idx_t                  end_index,
    input logic                        abort_valid,
    input stage_idx_t                  abort_index,
    input logic                        release_valid,
    input slot_t                       release_slot,
    input logic                        rd_valid,
    input logic                        rd_ready,
    input slice_t                      rd_slice,
    input logic                        rsp_valid
);

  localparam int MAX_IN_FLIGHT = 4;

  logic read_fire;
  logic tags_unique;

  assign read_fire = rd_valid && rd_ready;

  // every committed slot and row is held once
  always_comb begin
    tags_unique = 1'b1;
    for (int a = 0; a < STAGE_ROWS; a++) begin
      for (int b = a + 1; b < STAGE_ROWS; b++) begin
        if (valid[a] && valid[b] && tag_slot[a] == tag_slot[b] && tag_row[a] == tag_row[b]) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tags_unique);

  // an entry is free, reserved or committed
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (valid & reserved) == '0);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_taken |->
      !valid[claim_index] && !reserved[claim_index]);

  // only reserved entries take beats, end or abort
  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |->
      reserved[write_index] && write_slice < slice_t'(NUM_SLICES));

  a_flag_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) flag_write_valid |->
      reserved[flag_write_index]);

  // the flag macro takes a write or a read in a cycle
  a_flag_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(flag_write_valid && read_fire));

  a_end_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> reserved[end_index]);

  a_abort_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> reserved[abort_index]);

  // rows in flight are bounded by the ingest pipeline
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(reserved) <= MAX_IN_FLIGHT);

  // a committed entry stays until its slot is released
  for (genvar e = 0; e < STAGE_ROWS; e++) begin : g_keep
    logic [$bits(slot_t)+$bits(row_t)-1:0] tag;
    logic [$bits(slot_t)+$bits(row_t)-1:0] tag_before;
    logic                                  kept_before;

    assign tag = {tag_slot[e], tag_row[e]};

    always_ff @(posedge clk) begin
      tag_before  <= tag;
      kept_before <= rst_n && valid[e] && !(release_valid && release_slot == tag_slot[e]);
    end

    a_keep :
    assert property (@(posedge clk) disable iff (!rst_n) kept_before |-> valid[e] && tag == tag_before);

    a_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[e] && release_valid && release_slot == tag_slot[e] |=> !valid[e]);
  end

  // reads answer after exactly STAGE_RD_LAT cycles
  a_read_slice :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_slice < slice_t'(NUM_SLICES));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> ##STAGE_RD_LAT rsp_valid);

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
      read_fire, STAGE_RD_LAT
  ));

endmodule

bind sam_ing_stage sam_ing_stage_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .reserved(reserved),
    .tag_slot(tag_slot),
    .tag_row(tag_row),
    .claim_taken(claim_taken),
    .claim_index(claim_index),
    .write_valid(write_valid),
    .write_index(write_index),
    .write_slice(write_slice),
    .flag_write_valid(flag_write),
    .flag_write_index(write_index),
    .end_valid(end_valid),
    .end_index(end_index),
    .abort_valid(abort_valid),
    .abort_index(abort_index),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .rd_valid(stage.rd_valid),
    .rd_ready(stage.rd_ready),
    .rd_slice(stage.rd_slice),
    .rsp_valid(stage.rsp_valid)
);
