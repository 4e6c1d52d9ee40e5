// Track distributor and read-while-write verifier

module sam_fmt
  import sam_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           sam_wrow_if.sink                       wrow,
    output logic                                  wr_tvalid,
    input  logic                                  wr_tready,
    output word_t                                 wr_tdata,
    output logic                 [          15:0] wr_tkeep,
    output logic                                  wr_tlast,
    output logic                 [   TUSER_W-1:0] wr_tuser,
    input  logic                                  vfy_tvalid,
    output logic                                  vfy_tready,
    input  word_t                                 vfy_tdata,
    input  logic                 [          15:0] vfy_tkeep,
    input  logic                                  vfy_tlast,
    input  logic                 [RD_TUSER_W-1:0] vfy_tuser,
           sam_bufport_if.client                  buf_wr,
           sam_bufport_if.client                  buf_rd,
           sam_desc_if.source                     desc,
           sam_cfg_if.sink                        cfg,
           sam_stat_if.writer                     stat
);

  logic                        end_valid;
  row_t                        end_row;
  blk_t                        end_block;
  logic                        end_exact;

  blk_t                        next_block;
  logic        [NUM_SLOTS-1:0] free_map;
  logic                        alloc;
  slot_t                       alloc_slot;
  blk_t                        alloc_block;
  logic                        last_valid;
  slot_t                       last_slot;
  host_flags_t                 last_flags;
  logic                        sent_valid;
  slot_t                       sent_slot;
  row_t                        sent_row;
  logic                        sent_rewrite;
  logic        [NUM_SLOTS-1:0] reading;
  logic                        send_busy;

  logic                        head_valid;
  slot_t                       head_slot;
  blk_t                        head_block;
  row_t                        head_row;
  retry_t                      head_count;
  logic                        pop;
  logic                        pop_allow;
  logic                        rwq_empty;
  logic                        rwq_full;
  logic                        push;
  slot_t                       push_slot;
  blk_t                        push_block;
  row_t                        push_row;
  retry_t                      push_count;
  logic        [NUM_SLOTS-1:0] purge;

  logic                        vfy_bad;
  logic                        rwq_ovf;
  logic                        full_rewrite;
  logic                        vfy_discard;
  logic                        walk_busy;

  sam_fmt_vfy u_vfy (
      .clk(clk),
      .rst_n(rst_n),
      .mode_write(cfg.mode_write),
      .vfy_tvalid(vfy_tvalid),
      .vfy_tready(vfy_tready),
      .vfy_tdata(vfy_tdata),
      .vfy_tkeep(vfy_tkeep),
      .vfy_tlast(vfy_tlast),
      .vfy_tuser(vfy_tuser[TUSER_W-1:0]),
      .end_valid(end_valid),
      .end_row(end_row),
      .end_block(end_block),
      .end_exact(end_exact)
  );

  sam_fmt_send u_send (
      .clk(clk),
      .rst_n(rst_n),
      .mode_write(cfg.mode_write),
      .wrow(wrow),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tkeep(wr_tkeep),
      .wr_tlast(wr_tlast),
      .wr_tuser(wr_tuser),
      .buf_wr(buf_wr),
      .buf_rd(buf_rd),
      .cfg_wr_block(cfg.wr_block),
      .cfg_wr_block_we(cfg.wr_block_we),
      .next_block(next_block),
      .free_map(free_map),
      .alloc(alloc),
      .alloc_slot(alloc_slot),
      .alloc_block(alloc_block),
      .last_valid(last_valid),
      .last_slot(last_slot),
      .last_flags(last_flags),
      .sent_valid(sent_valid),
      .sent_slot(sent_slot),
      .sent_row(sent_row),
      .sent_rewrite(sent_rewrite),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .head_block(head_block),
      .head_row(head_row),
      .pop_allow(pop_allow),
      .pop(pop),
      .reading(reading),
      .busy(send_busy)
  );

  sam_fmt_rwq u_rwq (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_slot(push_slot),
      .push_block(push_block),
      .push_row(push_row),
      .push_count(push_count),
      .full(rwq_full),
      .purge(purge),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .head_block(head_block),
      .head_row(head_row),
      .head_count(head_count),
      .pop(pop),
      .empty(rwq_empty)
  );

  sam_fmt_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_deadline(cfg.deadline),
      .cfg_vfy_timeout(cfg.vfy_timeout),
      .cfg_retry_limit(cfg.retry_limit),
      .end_valid(end_valid),
      .end_row(end_row),
      .end_block(end_block),
      .end_exact(end_exact),
      .alloc(alloc),
      .alloc_slot(alloc_slot),
      .alloc_block(alloc_block),
      .last_valid(last_valid),
      .last_slot(last_slot),
      .last_flags(last_flags),
      .sent_valid(sent_valid),
      .sent_slot(sent_slot),
      .sent_row(sent_row),
      .sent_rewrite(sent_rewrite),
      .pop(pop),
      .pop_slot(head_slot),
      .pop_row(head_row),
      .pop_count(head_count),
      .pop_allow(pop_allow),
      .reading(reading),
      .free_map(free_map),
      .push(push),
      .push_slot(push_slot),
      .push_block(push_block),
      .push_row(push_row),
      .push_count(push_count),
      .rwq_full(rwq_full),
      .purge(purge),
      .desc_valid(desc.valid),
      .desc_ready(desc.ready),
      .desc_slot(desc.slot),
      .desc_data(desc.desc),
      .wrec_valid(stat.wrec_valid),
      .wrec(stat.wrec),
      .vfy_bad(vfy_bad),
      .rwq_ovf(rwq_ovf),
      .full_rewrite(full_rewrite),
      .vfy_discard(vfy_discard),
      .walk_busy(walk_busy)
  );

  // write descriptors carry no data
  assign desc.is_drop = 1'b1;

  // event pulses and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.rewrite_sent <= 1'b0;
      stat.vfy_bad <= 1'b0;
      stat.rwq_ovf <= 1'b0;
      stat.full_rewrite <= 1'b0;
      stat.vfy_discard <= 1'b0;
      stat.wr_free_slots <= 3'(NUM_SLOTS);
      stat.wr_idle <= 1'b1;
    end else begin
      stat.rewrite_sent <= pop;
      stat.vfy_bad <= vfy_bad;
      stat.rwq_ovf <= rwq_ovf;
      stat.full_rewrite <= full_rewrite;
      stat.vfy_discard <= vfy_discard;
      stat.wr_free_slots <= 3'($countones(free_map));
      stat.wr_idle <= free_map == '1 && rwq_empty && !send_busy && !walk_busy;
    end
  end

  assign stat.wr_next_block = next_block;

  logic unused_inputs;
  assign unused_inputs = ^{desc.free_valid, desc.free_slot, cfg.cap, cfg.vote_thr, cfg.dtd_window,
                           cfg.dtd_dead_thr, cfg.dtd_live_thr, cfg.flush, cfg.dtd_restart,
                           cfg.mode_pending, cfg.hold_cycles, cfg.flag_limit};

  // The verify check judges a row by exactness alone, so the byte flags are not used
  logic unused_byte_flags;
  assign unused_byte_flags = ^vfy_tuser[RD_TUSER_W-1:TUSER_W];

endmodule
