// Row result queue and correction fork

module sam_row_fork
  import sam_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  row_t                        in_row,
    input  slot_t                       in_slot,
    input  ctx_t                        in_ctx,
    input  logic                        in_failing,
    input  logic                        in_located,
    input  col_t                        in_col,
    input  logic                        in_applied,
    input  logic  [                1:0] in_num,
    input  col_t                        in_col0,
    input  gf_t                         in_value0,
    input  col_t                        in_col1,
    input  gf_t                         in_value1,
    output logic  [$clog2(DEPTH+1)-1:0] count,
    output logic                        buf_valid,
    input  logic                        buf_ready,
    output slot_t                       buf_slot,
    output ctx_t                        buf_ctx,
    output row_t                        buf_row,
    output col_t                        buf_col,
    output gf_t                         buf_value,
    output logic                        syn_valid,
    input  logic                        syn_ready,
    output slot_t                       syn_slot,
    output ctx_t                        syn_ctx,
    output row_t                        syn_row,
    output col_t                        syn_col,
    output gf_t                         syn_value,
    output logic                        res_valid,
    output row_t                        res_row,
    output slot_t                       res_slot,
    output ctx_t                        res_ctx,
    output logic                        res_failing,
    output logic                        res_located,
    output col_t                        res_col,
    output logic                        res_applied
);

  localparam int CW = $clog2(DEPTH + 1);

  // the head register holds one entry, the store the rest
  localparam int STORE_DEPTH = DEPTH - 1;
  localparam int PW = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;

  if (DEPTH < 2) begin : g_depth_check
    $error("sam_row_fork: DEPTH must be at least two");
  end

  typedef struct packed {
    row_t       row;
    slot_t      slot;
    ctx_t       ctx;
    logic       failing;
    logic       located;
    col_t       col;
    logic       applied;
    logic [1:0] num;
    col_t       col0;
    gf_t        value0;
    col_t       col1;
    gf_t        value1;
  } entry_t;

  entry_t          entries     [STORE_DEPTH];
  entry_t          padded      [2**PW];
  logic   [PW-1:0] write_ptr;
  logic   [PW-1:0] read_ptr;
  entry_t          in_entry;
  entry_t          head;
  logic            head_valid;
  logic            store_empty;
  logic            head_load;
  logic            store_write;
  logic            store_push;
  logic            part;
  logic            buf_sent;
  logic            syn_sent;
  logic            buf_fire;
  logic            syn_fire;
  logic            part_done;
  logic            last_part;
  logic            pop;

  // fork the head correction, each side holds until its own handshake
  assign buf_valid = head_valid && (head.num != '0) && !buf_sent;
  assign syn_valid = head_valid && (head.num != '0) && !syn_sent;
  assign buf_slot = head.slot;
  assign syn_slot = head.slot;
  assign buf_ctx = head.ctx;
  assign syn_ctx = head.ctx;
  assign buf_row = head.row;
  assign syn_row = head.row;
  assign buf_col = part ? head.col1 : head.col0;
  assign syn_col = buf_col;
  assign buf_value = part ? head.value1 : head.value0;
  assign syn_value = buf_value;

  assign buf_fire = buf_valid && buf_ready;
  assign syn_fire = syn_valid && syn_ready;
  assign part_done = (buf_sent || buf_fire) && (syn_sent || syn_fire);
  assign last_part = (2'(part) + 2'd1 == head.num);
  assign pop = head_valid && ((head.num == '0) || (part_done && last_part));

  // store decisions, the head in a register
  assign store_empty = (count <= CW'(1));
  assign head_load = pop || !head_valid;
  // An entry that arrives as the only entry leaves is also written into the free store slot
  // and dropped there. This keeps the pop off the store's write enables.
  assign store_write = in_valid && head_valid;
  assign store_push = store_write && !(pop && store_empty);

  assign in_entry = '{
          row: in_row,
          slot: in_slot,
          ctx: in_ctx,
          failing: in_failing,
          located: in_located,
          col: in_col,
          applied: in_applied,
          num: in_num,
          col0: in_col0,
          value0: in_value0,
          col1: in_col1,
          value1: in_value1
      };

  always_ff @(posedge clk) begin
    if (store_write) begin
      entries[write_ptr] <= in_entry;
    end
  end

  // The pointer values past the store read its last entry. The pointer never gets there from
  // reset, but the read still needs a defined value for a check that starts from any state.
  for (genvar i = 0; i < 2 ** PW; i++) begin : g_padded
    assign padded[i] = entries[(i < STORE_DEPTH) ? i : STORE_DEPTH - 1];
  end

  // The sequencer's post-processing reads the fork outputs, so the read pointer's select is kept
  // in front of this register. The source depends on the count alone.
  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= store_empty ? in_entry : padded[read_ptr];
    end
  end

  // pointers and fork state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      count      <= '0;
      head_valid <= 1'b0;
      part       <= 1'b0;
      buf_sent   <= 1'b0;
      syn_sent   <= 1'b0;
    end else begin
      if (store_push) begin
        write_ptr <= (write_ptr == PW'(STORE_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop && !store_empty) begin
        read_ptr <= (read_ptr == PW'(STORE_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CW'(in_valid) - CW'(pop);
      head_valid <= in_valid || (head_valid && !(pop && store_empty));

      if (part_done) begin
        part     <= !last_part;
        buf_sent <= 1'b0;
        syn_sent <= 1'b0;
      end else begin
        buf_sent <= buf_sent || buf_fire;
        syn_sent <= syn_sent || syn_fire;
      end
    end
  end

  // report each job once its corrections have left on both streams
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      res_row     <= head.row;
      res_slot    <= head.slot;
      res_ctx     <= head.ctx;
      res_failing <= head.failing;
      res_located <= head.located;
      res_col     <= head.col;
      res_applied <= head.applied;
    end
  end

endmodule
