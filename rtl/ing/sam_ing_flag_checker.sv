// Row flag table assertions

module sam_ing_flag_checker
  import sam_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       write_valid,
    input slot_t                      write_slot,
    input flag_idx_t                  write_word,
    input flag_word_t                 write_flags,
    input logic       [NUM_SLOTS-1:0] ingest_hit,
    input logic       [NUM_SLOTS-1:0] read_hit,
    input logic       [NUM_SLOTS-1:0] port_hit,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input slot_t                      rd_slot,
    input flag_idx_t                  rd_word,
    input logic                       rsp_valid,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input slot_t                      wr_slot,
    input flag_idx_t                  wr_word,
    input logic       [NUM_SLOTS-1:0] wr_busy
);

  logic read_fire;

  assign read_fire = rd_valid && rd_ready;

  // requests name a table
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_slot < slot_t'(NUM_SLOTS));

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_slot < slot_t'(NUM_SLOTS));

  a_port_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_slot < slot_t'(NUM_SLOTS));

  // requests name one of the six words of a row
  a_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |->
      write_word < flag_idx_t'(FLAG_WORDS));

  a_read_word :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_word < flag_idx_t'(FLAG_WORDS));

  a_port_word :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_word < flag_idx_t'(FLAG_WORDS));

  // word 5 holds slice 10 without column 175
  a_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_word == flag_idx_t'(FLAG_WORDS - 1) |->
      write_flags[FLAG_WORD_W-1:LAST_BEAT_BYTES] == '0);

  // the port never reads and writes one table in a cycle
  a_port_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && wr_valid |-> rd_slot != wr_slot);

  // no flag read and write meet on one macro in a cycle
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_table
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_hit[s] && (ingest_hit[s] || port_hit[s])) && !(ingest_hit[s] && port_hit[s]));

    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n) ingest_hit[s] |-> wr_busy[s]);
  end

  // the ports wait only for an ingest write of their own table
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |->
      write_valid && write_slot == rd_slot);

  a_port_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |->
      write_valid && write_slot == wr_slot);

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rd_ready && !wr_ready);

  // reads answer after exactly RFLAG_RD_LAT cycles
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> ##RFLAG_RD_LAT rsp_valid);

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
      read_fire, RFLAG_RD_LAT
  ));

endmodule

bind sam_ing_flag sam_ing_flag_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_slot(write_slot),
    .write_word(write_word),
    .write_flags(pair_flags),
    .ingest_hit(ingest_hit),
    .read_hit(read_hit),
    .port_hit(port_hit),
    .rd_valid(rflag.rd_valid),
    .rd_ready(rflag.rd_ready),
    .rd_slot(rflag.rd_slot),
    .rd_word(rflag.rd_word),
    .rsp_valid(rflag.rsp_valid),
    .wr_valid(rflag.wr_valid),
    .wr_ready(rflag.wr_ready),
    .wr_slot(rflag.wr_slot),
    .wr_word(rflag.wr_word),
    .wr_busy(rflag.wr_busy)
);
