// Sequencer assertions, bound into sam_seq

module sam_seq_checker
  import sam_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    // ingest
    input logic              free_ok,
    input logic              alloc,
    input logic              drop,
    // syndrome pass
    input logic              start_valid,
    input logic              start_ready,
    input slot_t             start_slot,
    input bank_t             start_bank,
    input row_map_t          start_missing,
    // context
    input logic              ctx_active,
    input slot_t             ctx_slot,
    input bank_t             ctx_bank,
    input eps_t              ctx_eps,
    input erase_list_t       ctx_erase_row,
    input row_map_t          ctx_erase_map,
    input row_map_t          ctx_missing_map,
    input logic              ctx_four_track,
    // jobs
    input logic              colreq_valid,
    input logic              colreq_ready,
    input col_t              colreq_col,
    input logic              verdict_valid,
    input logic              rowjob_valid,
    input logic              rowjob_ready,
    input row_t              rowjob_row,
    input row_mode_e         rowjob_mode,
    input col_map_t          rowjob_anchor,
    input col_map_t          rowjob_judged,
    input logic        [1:0] rowjob_stall_num,
    input col_t              rowjob_stall_col0,
    input col_t              rowjob_stall_col1,
    input logic              rowjob_load_start,
    input logic              rowres_valid,
    input logic        [7:0] cols_out,
    input logic        [8:0] rows_out,
    // drain
    input logic              desc_valid,
    input logic              desc_ready,
    input logic              desc_is_drop,
    input slot_t             desc_slot,
    input desc_t             desc_desc,
    input logic        [4:0] queue_level,
    input hcount_t           h,
    input hcount_t           cap
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ingest never opens and drops in one cycle, and allocates only a free slot
  a_open_one :
  assert property (!(alloc && drop));
  a_alloc_free :
  assert property (alloc |-> free_ok);

  // sources hold valid and payload until ready
  a_start_hold :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      start_slot
  ) && $stable(
      start_bank
  ) && $stable(
      start_missing
  ));
  a_colreq_hold :
  assert property (colreq_valid && !colreq_ready |=> colreq_valid && $stable(colreq_col));
  a_rowjob_hold :
  assert property (rowjob_valid && !rowjob_ready |=> rowjob_valid && $stable(
      rowjob_row
  ) && $stable(
      rowjob_mode
  ));
  a_desc_hold :
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_is_drop
  ) && $stable(
      desc_slot
  ) && $stable(
      desc_desc
  ));

  // context static while the block decodes
  a_ctx_static :
  assert property (ctx_active && $past(
      ctx_active
  ) |-> $stable(
      ctx_slot
  ) && $stable(
      ctx_bank
  ) && $stable(
      ctx_eps
  ) && $stable(
      ctx_erase_row
  ) && $stable(
      ctx_erase_map
  ) && $stable(
      ctx_missing_map
  ) && $stable(
      ctx_four_track
  ));
  a_load_ctx :
  assert property (rowjob_load_start |-> ctx_active);
  a_jobs_ctx :
  assert property (colreq_valid || rowjob_valid |-> ctx_active);

  // strict pass boundary
  a_col_boundary :
  assert property (colreq_valid |-> (rows_out == '0) && !rowjob_valid);
  a_row_boundary :
  assert property (rowjob_valid |-> (cols_out == '0) && !colreq_valid);

  // side inputs of the row unit static while row jobs are in flight
  a_row_static :
  assert property ((rows_out != '0) || rowjob_valid |=> $stable(
      rowjob_anchor
  ) && $stable(
      rowjob_judged
  ) && $stable(
      rowjob_stall_num
  ) && $stable(
      rowjob_stall_col0
  ) && $stable(
      rowjob_stall_col1
  ));

  // every result answers a job
  a_verdict_job :
  assert property (verdict_valid |-> (cols_out != '0));
  a_rowres_job :
  assert property (rowres_valid |-> (rows_out != '0));

  // order queue bound: six slots and a drop record around each
  a_queue_bound :
  assert property (queue_level <= 5'd13);

  // the half-iteration count never passes a fixed cap
  a_cap :
  assert property ($stable(cap) && ($past(h) <= cap) |-> (h <= cap));

endmodule
