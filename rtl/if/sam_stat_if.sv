// Events and status records for the registers

interface sam_stat_if;
  import sam_pkg::*;

  logic                rec_valid;
  logic        [127:0] rec;
  drop_count_t         rec_drop_cols;
  logic                late_row;
  logic                dup_row;
  logic                malformed_row;
  logic        [  1:0] row_corr_num;
  logic        [  5:0] col_corr_num;
  logic                drop_block;
  logic                preempt;
  logic                deadline;
  logic                erase_off;
  logic        [  2:0] free_slots;
  logic                idle;
  logic        [  1:0] kes_active;
  logic                chf_active;
  logic        [  1:0] buf_rd;
  // write path and rewritten rows
  logic                wrec_valid;
  logic        [127:0] wrec;
  logic                rewrite_sent;
  logic                vfy_bad;
  logic                rwq_ovf;
  logic                full_rewrite;
  logic                vfy_discard;
  logic        [  2:0] wr_free_slots;
  logic                wr_idle;
  blk_t                wr_next_block;
  logic                host_err;
  logic                enc_idle;
  logic                rd_discard;
  logic                rd_idle;
  logic                staged;
  logic                redecoded;
  // retained read
  logic                retain_valid;
  logic                retain_armed;
  logic                retain_combining;
  blk_t                retain_block;
  logic                retained;
  logic                combined;
  logic                combined_clean;
  logic                retain_released;
  // decode contexts
  logic        [  1:0] ctx_busy;
  logic                overlap;
  // accumulation fallbacks, one pulse per block
  logic                acc_fb_disabled;
  logic                acc_fb_none;
  logic                acc_fb_dup;
  logic                acc_fb_ovf;

  modport solver(output kes_active);
  modport chien(output chf_active);
  modport buffer(output buf_rd);
  modport store(output acc_fb_disabled, output acc_fb_none, output acc_fb_dup, output acc_fb_ovf);
  modport ingest(
      output late_row,
      output dup_row,
      output malformed_row,
      output rd_discard,
      output rd_idle,
      output staged
  );
  modport encoder(output host_err, output enc_idle);
  modport writer(
      output wrec_valid,
      output wrec,
      output rewrite_sent,
      output vfy_bad,
      output rwq_ovf,
      output full_rewrite,
      output vfy_discard,
      output wr_free_slots,
      output wr_idle,
      output wr_next_block
  );
  modport sequencer(
      output rec_valid,
      output rec,
      output rec_drop_cols,
      output row_corr_num,
      output col_corr_num,
      output drop_block,
      output preempt,
      output deadline,
      output erase_off,
      output free_slots,
      output idle,
      output redecoded,
      output retain_valid,
      output retain_armed,
      output retain_combining,
      output retain_block,
      output retained,
      output combined,
      output combined_clean,
      output retain_released,
      output ctx_busy,
      output overlap
  );
  modport csr(
      input rec_valid,
      input rec,
      input rec_drop_cols,
      input late_row,
      input dup_row,
      input malformed_row,
      input row_corr_num,
      input col_corr_num,
      input drop_block,
      input preempt,
      input deadline,
      input erase_off,
      input free_slots,
      input idle,
      input kes_active,
      input chf_active,
      input buf_rd,
      input wrec_valid,
      input wrec,
      input rewrite_sent,
      input vfy_bad,
      input rwq_ovf,
      input full_rewrite,
      input vfy_discard,
      input wr_free_slots,
      input wr_idle,
      input wr_next_block,
      input host_err,
      input enc_idle,
      input rd_discard,
      input rd_idle,
      input staged,
      input redecoded,
      input retain_valid,
      input retain_armed,
      input retain_combining,
      input retain_block,
      input retained,
      input combined,
      input combined_clean,
      input retain_released,
      input ctx_busy,
      input overlap,
      input acc_fb_disabled,
      input acc_fb_none,
      input acc_fb_dup,
      input acc_fb_ovf
  );
endinterface
