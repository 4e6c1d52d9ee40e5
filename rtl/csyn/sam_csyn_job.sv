// Column job read path

module sam_csyn_job
  import sam_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      req_valid,
    output logic      req_ready,
    input  col_t      req_col,
    input  slot_t     req_slot,
    input  ctx_t      req_ctx,
    input  bank_t     bank,
    input  col_map_t  col_nz         [NUM_BANKS],
    input  logic      macro_free,
    input  logic      hazard,
    output logic      read_valid,
    input  csyn_vec_t rdata          [NUM_BANKS],
    input  col_map_t  col_flagged    [NUM_BANKS],
    output logic      flag_read_valid,
    input  row_map_t  flag_rdata     [NUM_BANKS],
    output logic      job_valid,
    input  logic      job_ready,
    output col_t      job_col,
    output csyn_vec_t job_syn,
    output row_map_t  job_flags,
    output slot_t     job_slot,
    output ctx_t      job_ctx
);

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    col_t      col;
    csyn_vec_t syn;
    row_map_t  flags;
    slot_t     slot;
    ctx_t      ctx;
  } entry_t;

  localparam int COL_CODES = 2 ** $bits(col_t);

  logic      [COL_CODES-1:0] flags;
  logic                      nonzero;
  logic                      request_fire;
  logic                      fetch_valid;
  col_t                      fetch_col;
  slot_t                     fetch_slot;
  ctx_t                      fetch_ctx;
  bank_t                     fetch_bank;
  logic                      fetch_nonzero;
  logic      [COL_CODES-1:0] flagged;
  logic                      fetch_flagged;
  col_map_t                  bank_nz;
  col_map_t                  bank_flagged;
  csyn_vec_t                 fetch_syn;
  row_map_t                  fetch_flags;
  bank_sel_t                 bank_sel;
  bank_sel_t                 fetch_sel;

  entry_t                    fifo          [DEPTH];
  logic      [    PTR_W-1:0] write_ptr;
  logic      [    PTR_W-1:0] read_ptr;
  logic      [      PTR_W:0] count;
  logic                      push;
  logic                      pop;

  // select the request's bank and the fetched bank
  assign bank_sel  = bank_select(bank);
  assign fetch_sel = bank_select(fetch_bank);

  always_comb begin
    bank_nz = col_nz[0] & {NUM_COLS{bank_sel[0]}};
    bank_flagged = col_flagged[0] & {NUM_COLS{bank_sel[0]}};
    fetch_syn = rdata[0] & {$bits(csyn_vec_t) {fetch_sel[0]}};
    fetch_flags = flag_rdata[0] & {NUM_ROWS{fetch_sel[0]}};
    for (int b = 1; b < NUM_BANKS; b++) begin
      bank_nz |= col_nz[b] & {NUM_COLS{bank_sel[b]}};
      bank_flagged |= col_flagged[b] & {NUM_COLS{bank_sel[b]}};
      fetch_syn |= rdata[b] & {$bits(csyn_vec_t) {fetch_sel[b]}};
      fetch_flags |= flag_rdata[b] & {NUM_ROWS{fetch_sel[b]}};
    end
  end

  // flags of the job's bank, columns past the last read as zero
  assign flags = COL_CODES'(bank_nz);

  // accept while the FIFO has room for every job in flight
  assign req_ready = rst_n && macro_free && !hazard &&
      (count + (PTR_W + 1)'(fetch_valid)) < (PTR_W + 1)'(DEPTH);
  assign request_fire = req_valid && req_ready;

  // read the syndromes only for a nonzero column and the flag map only for a flagged one
  assign nonzero = flags[req_col];
  assign read_valid = request_fire && nonzero;
  assign flagged = COL_CODES'(bank_flagged);
  assign flag_read_valid = request_fire && flagged[req_col];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= request_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      fetch_col <= req_col;
      fetch_slot <= req_slot;
      fetch_ctx <= req_ctx;
      fetch_bank <= bank;
      fetch_nonzero <= nonzero;
      fetch_flagged <= flagged[req_col];
    end
  end

  // output FIFO
  assign push = fetch_valid;
  assign pop  = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[write_ptr] <= '{
          col: fetch_col,
          syn: fetch_nonzero ? fetch_syn : '0,
          flags: fetch_flagged ? fetch_flags : '0,
          slot: fetch_slot,
          ctx: fetch_ctx
      };
    end
  end

  assign job_valid = rst_n && count != '0;
  assign job_col   = fifo[read_ptr].col;
  assign job_syn   = fifo[read_ptr].syn;
  assign job_flags = fifo[read_ptr].flags;
  assign job_slot  = fifo[read_ptr].slot;
  assign job_ctx   = fifo[read_ptr].ctx;

endmodule
