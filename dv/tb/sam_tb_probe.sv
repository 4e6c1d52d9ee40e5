// Passive probe inside sam_top

module sam_tb_probe
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoder context and passes
    input logic ctx_active,
    input slot_t ctx_slot,
    input eps_t ctx_eps,
    input bank_t ctx_bank,
    input logic colreq_valid,
    input logic colreq_ready,
    input logic coljob_valid,
    input logic coljob_ready,
    input col_t coljob_col,
    input csyn_vec_t coljob_syn,
    input logic rowjob_valid,
    input logic rowjob_ready,
    input row_mode_e rowjob_mode,
    input logic rowres_valid,
    input row_map_t rowres_row_nz,
    input col_map_t col_nz_bank0,
    input col_map_t col_nz_bank1,

    // row status table reads
    input logic  rstrd_req_valid,
    input logic  rstrd_req_ready,
    input slot_t rstrd_req_slot,
    input row_t  rstrd_req_row,
    input logic  rstrd_rsp_valid,
    input gf_t   rstrd_rsp_s1,
    input gf_t   rstrd_rsp_s2,

    // slots
    input logic slot_alloc,
    input blk_t slot_alloc_block,
    input logic slot_drop,
    input blk_t slot_drop_block,
    input logic slot_close_valid,
    input slot_t slot_close_slot,
    input blk_t slot_close_block,
    input row_map_t slot_close_arrived,
    input row_map_t slot_close_exact,
    input track_map_t slot_close_mask,
    input logic slot_close_erase_off,

    // drain hand-off
    input logic  desc_valid,
    input logic  desc_ready,
    input logic  desc_is_drop,
    input slot_t desc_slot,
    input desc_t desc_desc,

    // syndrome pass buffer port
    input logic   syn_req_valid,
    input logic   syn_req_ready,
    input logic   syn_req_write,
    input slot_t  syn_req_slot,
    input slice_t syn_req_slice,
    input row_t   syn_req_row,
    input word_t  syn_req_wdata,
    input logic   syn_rsp_valid,
    input word_t  syn_rsp_rdata,

    // drain buffer port
    input logic   drain_req_valid,
    input logic   drain_req_ready,
    input logic   drain_req_write,
    input slot_t  drain_req_slot,
    input slice_t drain_req_slice,
    input row_t   drain_req_row,
    input logic   drain_rsp_valid,
    input word_t  drain_rsp_rdata,

    // status events to the registers
    input logic         stat_rec_valid,
    input logic [127:0] stat_rec,
    input logic [  1:0] stat_row_corr_num,
    input logic [  5:0] stat_col_corr_num,
    input logic         stat_drop_block,
    input logic         stat_preempt,
    input logic         stat_deadline,
    input logic         stat_erase_off,
    input logic         stat_buf_rd,

    // register port
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        irq
);
  import sam_tb_pkg::*;

  typedef struct packed {
    slot_t  slot;
    slice_t slice;
    row_t   row;
  } word_addr_t;

  typedef struct packed {
    slot_t slot;
    row_t  row;
  } row_addr_t;

  word_addr_t syn_pending[$];
  word_addr_t drain_pending[$];
  row_addr_t row_pending[$];
  logic active_before;
  logic [6:0] regs_events;
  logic regs_stats_clear;

  always_comb begin
    regs_events = '0;
    regs_events[IRQ_DROPPED] = stat_drop_block;
    regs_events[IRQ_PREEMPT] = stat_preempt;
    regs_events[IRQ_DEADLINE] = stat_deadline;
    regs_events[IRQ_ERASE_OFF] = stat_erase_off;
    regs_stats_clear = psel && penable && pready && pwrite && paddr == REG_CTRL && pstrb[1] && pwdata[9];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_pending.delete();
      drain_pending.delete();
      row_pending.delete();
      active_before <= 1'b0;
    end else begin
      // slot events
      if (slot_alloc) hub.on_alloc(int'(slot_alloc_block));
      if (slot_drop) hub.on_drop(int'(slot_drop_block));
      if (slot_close_valid) begin
        hub.on_close(int'(slot_close_slot), int'(slot_close_block), slot_close_arrived,
                     slot_close_exact, slot_close_mask, slot_close_erase_off);
      end

      // decoder start and end
      if (ctx_active && !active_before) hub.on_decode_start(int'(ctx_slot), int'(ctx_eps));
      if (colreq_valid && colreq_ready) hub.on_colreq();
      if (coljob_valid && coljob_ready) hub.on_coljob(int'(coljob_col), coljob_syn);
      if (rowjob_valid && rowjob_ready) hub.on_rowjob(rowjob_mode);
      if (rowres_valid) hub.on_rowres();
      if (!ctx_active && active_before)
        hub.on_decode_end(ctx_bank ? col_nz_bank1 : col_nz_bank0, rowres_row_nz);
      active_before <= ctx_active;

      // row syndromes loaded from the row status table
      if (rstrd_rsp_valid && row_pending.size() > 0) begin
        hub.on_row_status(int'(row_pending[0].slot), int'(row_pending[0].row), rstrd_rsp_s1,
                          rstrd_rsp_s2);
        void'(row_pending.pop_front());
      end
      if (rstrd_req_valid && rstrd_req_ready)
        row_pending.push_back('{rstrd_req_slot, rstrd_req_row});

      // descriptor to the drain
      if (desc_valid && desc_ready) hub.on_handoff(desc_is_drop, int'(desc_slot), desc_desc);

      // syndrome pass words, responses in request order
      if (syn_rsp_valid) begin
        if (syn_pending.size() > 0) begin
          hub.on_syn_read(int'(syn_pending[0].slot), int'(syn_pending[0].slice),
                          int'(syn_pending[0].row), syn_rsp_rdata);
          void'(syn_pending.pop_front());
        end
      end
      if (syn_req_valid && syn_req_ready) begin
        if (syn_req_write) begin
          hub.on_syn_write(int'(syn_req_slot), int'(syn_req_slice), int'(syn_req_row),
                           syn_req_wdata);
        end else begin
          syn_pending.push_back('{syn_req_slot, syn_req_slice, syn_req_row});
        end
      end

      if (stat_buf_rd) hub.on_buf_rd();

      // corrections counted and the register shadow
      if (stat_row_corr_num != 0 || stat_col_corr_num != 0)
        hub.on_corr_counts(int'(stat_row_corr_num), int'(stat_col_corr_num));
      hub.on_regs_cycle(psel && penable && pready, pwrite, paddr, pwdata, pstrb, prdata, irq,
                        stat_rec_valid, stat_rec, regs_events, regs_stats_clear);

      // drain words
      if (drain_rsp_valid) begin
        if (drain_pending.size() > 0) begin
          hub.on_drain_read(int'(drain_pending[0].slot), int'(drain_pending[0].slice),
                            int'(drain_pending[0].row), drain_rsp_rdata);
          void'(drain_pending.pop_front());
        end
      end
      if (drain_req_valid && drain_req_ready && !drain_req_write) begin
        drain_pending.push_back('{drain_req_slot, drain_req_slice, drain_req_row});
      end
    end
  end
endmodule
