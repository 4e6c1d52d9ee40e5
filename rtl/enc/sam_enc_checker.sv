// Encoder assertions

module sam_enc_checker
  import sam_pkg::*;
#(
    parameter int LEVEL_W = 6,
    parameter int QUEUE_DEPTH = 4,
    parameter int QUEUE_COUNT_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hin_tready,
    input logic                            wrow_valid,
    input logic                            wrow_ready,
    input word_t                           wrow_data,
    input row_t                            wrow_row,
    input slice_t                          wrow_slice,
    input logic                            wrow_block_first,
    input logic                            wrow_block_last,
    input host_flags_t                     wrow_host_flags,
    input logic                            issue,
    input logic                            data_row,
    input logic                            tail,
    input logic        [      LEVEL_W-1:0] level,
    input logic                            read_en,
    input logic                            read_bank,
    input logic                            write_en,
    input logic                            write_bank,
    input logic                            queue_push,
    input logic        [QUEUE_COUNT_W-1:0] queue_count,
    input logic                            host_err,
    input logic                            enc_idle
);

  localparam int TAIL_BYTES = NUM_DATA_COLS - (NUM_SLICES - 1) * SLICE_COLS;

  row_t   expect_row;
  slice_t expect_slice;
  logic   wrow_fire;
  logic   last_fire;

  assign wrow_fire = wrow_valid && wrow_ready;

  // track the next row beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_row   <= '0;
      expect_slice <= '0;
      last_fire    <= 1'b0;
    end else begin
      last_fire <= wrow_fire && wrow_block_last && (wrow_host_flags != '0);
      if (wrow_fire) begin
        if (wrow_slice == slice_t'(NUM_SLICES - 1)) begin
          expect_slice <= '0;
          expect_row   <= wrow_row + row_t'(1);
        end else begin
          expect_slice <= wrow_slice + slice_t'(1);
          expect_row   <= wrow_row;
        end
      end
    end
  end

  // ports in reset
  a_hin_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !hin_tready);

  a_wrow_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !wrow_valid);

  // row beat stream
  a_wrow_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrow_valid && !wrow_ready |=> wrow_valid && $stable(
      wrow_data
  ) && $stable(
      wrow_row
  ) && $stable(
      wrow_slice
  ) && $stable(
      wrow_block_first
  ) && $stable(
      wrow_block_last
  ) && $stable(
      wrow_host_flags
  ));

  a_wrow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrow_valid |-> wrow_row == expect_row && wrow_slice == expect_slice);

  a_wrow_marks :
  assert property (@(posedge clk) disable iff (!rst_n) wrow_valid |->
      wrow_block_first == (wrow_row == '0 && wrow_slice == '0)
      && wrow_block_last == (wrow_row == row_t'(NUM_ROWS - 1)
                             && wrow_slice == slice_t'(NUM_SLICES - 1)));

  a_wrow_flags_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrow_valid && wrow_host_flags != '0 |-> wrow_block_last);

  a_wrow_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrow_valid && wrow_slice == slice_t'(NUM_SLICES - 1) |-> wrow_data[127:120] == 8'h00);

  // intake and issue
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(3 * SLICE_COLS));

  a_issue_has_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && data_row |-> level >= LEVEL_W'(tail ? TAIL_BYTES : SLICE_COLS));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH) || wrow_fire);

  // single-port banks, never a read and a write on one bank in a cycle
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_en && write_en |-> read_bank != write_bank);

  // status
  a_host_err_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) host_err == last_fire);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) enc_idle |-> !wrow_valid && !issue);

endmodule

bind sam_enc sam_enc_checker #(
    .LEVEL_W(LEVEL_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hin_tready(hin_tready),
    .wrow_valid(wrow.valid),
    .wrow_ready(wrow.ready),
    .wrow_data(wrow.data),
    .wrow_row(wrow.row),
    .wrow_slice(wrow.slice),
    .wrow_block_first(wrow.block_first),
    .wrow_block_last(wrow.block_last),
    .wrow_host_flags(wrow.host_flags),
    .issue(issue),
    .data_row(data_row),
    .tail(tail),
    .level(level),
    .read_en(u_state.read_en),
    .read_bank(u_state.read_slice[0]),
    .write_en(u_state.write_en),
    .write_bank(u_state.write_slice[0]),
    .queue_push(u_queue.push),
    .queue_count(queue_count),
    .host_err(stat.host_err),
    .enc_idle(stat.enc_idle)
);
