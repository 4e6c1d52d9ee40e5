// Correction slot checks

module sam_corr_slot_checker
  import sam_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input slot_t                ctx_slot     [NUM_CTX],
    // job issue
    input logic                 colreq_valid,
    input logic                 colreq_ready,
    input col_t                 colreq_col,
    input slot_t                colreq_slot,
    input ctx_t                 colreq_ctx,
    input logic                 rowjob_valid,
    input logic                 rowjob_ready,
    input row_t                 rowjob_row,
    input slot_t                rowjob_slot,
    input ctx_t                 rowjob_ctx,
    // corrections into the buffer
    input logic                 col_valid,
    input logic                 col_ready,
    input slot_t                col_slot,
    input ctx_t                 col_ctx,
    input col_t                 col_col,
    input logic                 row_valid,
    input logic                 row_ready,
    input slot_t                row_slot,
    input ctx_t                 row_ctx,
    input row_t                 row_row,
    // buffer ports and slot release
    input logic                 ing_valid,
    input slot_t                ing_slot,
    input logic                 syn_valid,
    input slot_t                syn_slot,
    input logic                 cmb_valid,
    input slot_t                cmb_slot,
    input logic                 drain_valid,
    input slot_t                drain_slot,
    input logic                 free_valid,
    input slot_t                free_slot,
    input logic [NUM_SLOTS-1:0] slot_idle
);

  localparam int CODES = 256;

  slot_t       col_issue  [NUM_CTX][CODES];
  slot_t       row_issue  [NUM_CTX][CODES];
  slot_t       col_stream [$];
  slot_t       row_stream [$];
  slot_t       bank_queue [NUM_SLICES][$];
  int unsigned in_flight  [NUM_SLICES][NUM_SLOTS][NUM_ROWS];

  logic [NUM_SLOTS-1:0] slot_busy;
  logic                 head_col_fire;
  logic                 head_row_fire;
  slot_t                head_col_slot;
  slot_t                head_row_slot;
  col_t                 head_col_col;
  col_t                 head_row_col;
  logic                 bank_pop        [NUM_SLICES];
  slot_t                bank_pop_slot   [NUM_SLICES];
  row_t                 bank_pop_row    [NUM_SLICES];
  logic                 bank_write      [NUM_SLICES];
  slot_t                bank_write_slot [NUM_SLICES];
  row_t                 bank_write_row  [NUM_SLICES];

  // The buffer's intake and engines are observed inside it, so that a correction's expected slot
  // follows it through the skid registers, the bank queue and the read-modify-write.
  assign slot_busy = u_buf.slot_busy;
  assign head_col_fire = u_buf.col_fire;
  assign head_row_fire = u_buf.row_fire;
  assign head_col_slot = u_buf.col_in.slot;
  assign head_row_slot = u_buf.row_in.slot;
  assign head_col_col = u_buf.col_in.col;
  assign head_row_col = u_buf.row_in.col;

  for (genvar bank = 0; bank < NUM_SLICES; bank++) begin : g_bank
    assign bank_pop[bank] = u_buf.g_bank[bank].u_bank.u_corr.pop;
    assign bank_pop_slot[bank] = u_buf.g_bank[bank].u_bank.u_corr.head.slot;
    assign bank_pop_row[bank] = u_buf.g_bank[bank].u_bank.u_corr.head.row;
    assign bank_write[bank] = u_buf.g_bank[bank].u_bank.u_corr.write_done;
    assign bank_write_slot[bank] = u_buf.g_bank[bank].u_bank.u_corr.write_entry[0].slot;
    assign bank_write_row[bank] = u_buf.g_bank[bank].u_bank.u_corr.write_entry[0].row;
  end

  // follow each correction from its job to its macro write
  always @(posedge clk) begin
    slot_t expected;
    int    bank;

    if (!rst_n) begin
      col_stream.delete();
      row_stream.delete();
      foreach (bank_queue[b]) bank_queue[b].delete();
      foreach (in_flight[b, s, r]) in_flight[b][s][r] = 0;
    end else begin

      // retire pops, then writes, so a head merged into the word being written counts in it
      for (int b = 0; b < NUM_SLICES; b++) begin
        if (bank_pop[b]) begin
          if (bank_queue[b].size() == 0) begin
            $error("bank %0d popped a correction that no stream pushed", b);
          end else begin
            expected = bank_queue[b].pop_front();
            if (bank_pop_slot[b] != expected) begin
              $error("bank %0d queue entry in slot %0d, issued for slot %0d", b, bank_pop_slot[b],
                     expected);
            end
            in_flight[b][expected][bank_pop_row[b]]++;
          end
        end
        if (bank_write[b]) begin
          if (in_flight[b][bank_write_slot[b]][bank_write_row[b]] == 0) begin
            $error("bank %0d wrote slot %0d row %0d, which no issued correction targets", b,
                   bank_write_slot[b], bank_write_row[b]);
          end
          in_flight[b][bank_write_slot[b]][bank_write_row[b]] = 0;
        end
      end

      // move heads into their bank queues
      if (head_col_fire) begin
        bank = int'(head_col_col) / SLICE_COLS;
        if (col_stream.size() == 0) begin
          $error("column correction pushed to bank %0d without an intake", bank);
        end else begin
          expected = col_stream.pop_front();
          if (head_col_slot != expected) begin
            $error("column correction pushed in slot %0d, issued for slot %0d", head_col_slot,
                   expected);
          end
          if (bank < NUM_SLICES) bank_queue[bank].push_back(expected);
        end
      end
      if (head_row_fire) begin
        bank = int'(head_row_col) / SLICE_COLS;
        if (row_stream.size() == 0) begin
          $error("row correction pushed to bank %0d without an intake", bank);
        end else begin
          expected = row_stream.pop_front();
          if (head_row_slot != expected) begin
            $error("row correction pushed in slot %0d, issued for slot %0d", head_row_slot,
                   expected);
          end
          if (bank < NUM_SLICES) bank_queue[bank].push_back(expected);
        end
      end

      // Take the expected slot from the job at intake, keyed by the correction's context. A
      // context issues a column or row again only in a later pass, after every correction of
      // its last job has been taken. The context may meanwhile hold its next block, so the
      // slot is the one noted at issue, not the context's present slot.
      if (col_valid && col_ready) begin
        expected = col_issue[col_ctx][col_col];
        if (col_slot != expected) begin
          $error("context %0d column %0d correction for slot %0d, its job was issued for slot %0d",
                 col_ctx, col_col, col_slot, expected);
        end
        col_stream.push_back(expected);
      end
      if (row_valid && row_ready) begin
        expected = row_issue[row_ctx][row_row];
        if (row_slot != expected) begin
          $error("context %0d row %0d correction for slot %0d, its job was issued for slot %0d",
                 row_ctx, row_row, row_slot, expected);
        end
        row_stream.push_back(expected);
      end

      // note the slot of the issuing context at each issue
      if (colreq_valid && colreq_ready) col_issue[colreq_ctx][colreq_col] = ctx_slot[colreq_ctx];
      if (rowjob_valid && rowjob_ready) row_issue[rowjob_ctx][rowjob_row] = ctx_slot[rowjob_ctx];
    end
  end

  // jobs carry the slot of their context's block
  a_colreq_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      colreq_valid && colreq_ready |-> colreq_slot == ctx_slot[colreq_ctx]);

  a_rowjob_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rowjob_valid && rowjob_ready |-> rowjob_slot == ctx_slot[rowjob_ctx]);

  // a slot is freed and its buffer words are used only with nothing pending
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> !slot_busy[free_slot] && slot_idle[free_slot]);

  a_ing_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |-> !slot_busy[ing_slot]);

  a_syn_idle :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !slot_busy[syn_slot]);

  a_cmb_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_valid |-> !slot_busy[cmb_slot]);

  a_drain_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !slot_busy[drain_slot]);

endmodule

bind sam_top sam_corr_slot_checker u_corr_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_slot(ctx.slot),
    .colreq_valid(colreq.valid),
    .colreq_ready(colreq.ready),
    .colreq_col(colreq.col),
    .colreq_slot(colreq.slot),
    .colreq_ctx(colreq.ctx),
    .rowjob_valid(rowjob.valid),
    .rowjob_ready(rowjob.ready),
    .rowjob_row(rowjob.row),
    .rowjob_slot(rowjob.slot),
    .rowjob_ctx(rowjob.ctx),
    .col_valid(col_corr_buf.valid),
    .col_ready(col_corr_buf.ready),
    .col_slot(col_corr_buf.slot),
    .col_ctx(col_corr_buf.ctx),
    .col_col(col_corr_buf.col),
    .row_valid(row_corr_buf.valid),
    .row_ready(row_corr_buf.ready),
    .row_slot(row_corr_buf.slot),
    .row_ctx(row_corr_buf.ctx),
    .row_row(row_corr_buf.row),
    .ing_valid(buf_ingest.req_valid),
    .ing_slot(buf_ingest.req_slot),
    .syn_valid(syn_buf.req_valid),
    .syn_slot(syn_buf.req_slot),
    .cmb_valid(cmb_buf.req_valid),
    .cmb_slot(cmb_buf.req_slot),
    .drain_valid(buf_drain.req_valid),
    .drain_slot(buf_drain.req_slot),
    .free_valid(desc_bus.free_valid),
    .free_slot(desc_bus.free_slot),
    .slot_idle(bufstat.slot_idle)
);
