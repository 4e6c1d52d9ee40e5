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

  // the head register holds one entry, the store the rest
  localparam int STORE_DEPTH = DEPTH - 1;
  localparam int STORE_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam int STORE_CODES = 2 ** STORE_W;

  if (DEPTH < 2) begin : g_depth_check
    $error("sam_csyn_job: DEPTH must be at least two");
  end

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

  entry_t                    fifo          [STORE_DEPTH];
  entry_t                    store_view    [STORE_CODES];
  logic      [  STORE_W-1:0] write_ptr;
  logic      [  STORE_W-1:0] read_ptr;
  logic      [      PTR_W:0] count;
  logic                      push;
  logic                      pop;
  entry_t                    fetch_entry;
  entry_t                    head;
  logic                      head_valid;
  logic                      store_empty;
  logic                      head_load;
  logic                      store_write;
  logic                      store_push;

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

  // output FIFO with its head in a register
  assign push = fetch_valid;
  assign pop = job_valid && job_ready;
  assign store_empty = (count <= (PTR_W + 1)'(1));
  assign head_load = pop || !head_valid;
  // An entry that arrives as the only entry leaves is also written into the free store slot
  // and dropped there. This keeps the pop off the store's write enables.
  assign store_write = push && head_valid;
  assign store_push = store_write && !(pop && store_empty);

  assign fetch_entry = '{
          col: fetch_col,
          syn: fetch_nonzero ? fetch_syn : '0,
          flags: fetch_flagged ? fetch_flags : '0,
          slot: fetch_slot,
          ctx: fetch_ctx
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      head_valid <= 1'b0;
    end else begin
      if (store_push) begin
        write_ptr <= (write_ptr == STORE_W'(STORE_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop && !store_empty) begin
        read_ptr <= (read_ptr == STORE_W'(STORE_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      head_valid <= push || (head_valid && !(pop && store_empty));
    end
  end

  always_ff @(posedge clk) begin
    if (store_write) begin
      fifo[write_ptr] <= fetch_entry;
    end
  end

  // Pointer codes past the store's end read its last entry. The pointer never takes them after
  // reset, but the equivalence proof starts from any power-up state and needs the read defined.
  for (genvar i = 0; i < STORE_CODES; i++) begin : g_store_view
    assign store_view[i] = fifo[(i < STORE_DEPTH) ? i : STORE_DEPTH - 1];
  end

  // The solvers' front stage reads the job straight from this register, so the read pointer's
  // select stays off the path into the basis registers. The source depends on the count alone,
  // and only the load enable waits for the pop.
  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= store_empty ? fetch_entry : store_view[read_ptr];
    end
  end

  assign job_valid = head_valid;
  assign job_col   = head.col;
  assign job_syn   = head.syn;
  assign job_flags = head.flags;
  assign job_slot  = head.slot;
  assign job_ctx   = head.ctx;

endmodule
