// Events and status records for the registers

interface sam_stat_if;
  import sam_pkg::*;

  logic         rec_valid;
  logic [127:0] rec;
  logic         late_row;
  logic         dup_row;
  logic         malformed_row;
  logic [1:0]   row_corr_num;
  logic [5:0]   col_corr_num;
  logic         drop_block;
  logic         preempt;
  logic         deadline;
  logic         erase_off;
  logic [2:0]   free_slots;
  logic         idle;
  logic [1:0]   kes_active;
  logic         chf_active;
  logic [1:0]   buf_rd;

  modport solver(output kes_active);
  modport chien(output chf_active);
  modport buffer(output buf_rd);
  modport ingest(output late_row, output dup_row, output malformed_row);
  modport sequencer(
      output rec_valid,
      output rec,
      output row_corr_num,
      output col_corr_num,
      output drop_block,
      output preempt,
      output deadline,
      output erase_off,
      output free_slots,
      output idle
  );
  modport csr(
      input rec_valid,
      input rec,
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
      input buf_rd
  );
endinterface
