// Rewrite queue beside a mutant

module sam_fmt_rwq_equiv_top
  import sam_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input slot_t                  push_slot,
    input blk_t                   push_block,
    input row_t                   push_row,
    input retry_t                 push_count,
    input logic   [NUM_SLOTS-1:0] purge,
    input logic                   pop
);

  localparam int PW = $clog2(RWQ_DEPTH);

  typedef struct packed {
    logic   full;
    logic   head_valid;
    slot_t  head_slot;
    blk_t   head_block;
    row_t   head_row;
    retry_t head_count;
    logic   empty;
  } outputs_t;

  outputs_t product;
  outputs_t mutant;

  sam_fmt_rwq u_product (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_slot(push_slot),
      .push_block(push_block),
      .push_row(push_row),
      .push_count(push_count),
      .full(product.full),
      .purge(purge),
      .head_valid(product.head_valid),
      .head_slot(product.head_slot),
      .head_block(product.head_block),
      .head_row(product.head_row),
      .head_count(product.head_count),
      .pop(pop),
      .empty(product.empty)
  );

  sam_fmt_rwq_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_slot(push_slot),
      .push_block(push_block),
      .push_row(push_row),
      .push_count(push_count),
      .full(mutant.full),
      .purge(purge),
      .head_valid(mutant.head_valid),
      .head_slot(mutant.head_slot),
      .head_block(mutant.head_block),
      .head_row(mutant.head_row),
      .head_count(mutant.head_count),
      .pop(pop),
      .empty(mutant.empty)
  );

  logic          started = 1'b0;
  logic [  PW:0] places;
  logic [PW-1:0] offset         [RWQ_DEPTH];

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign places = u_product.write_ptr - u_product.read_ptr;

  for (genvar e = 0; e < RWQ_DEPTH; e++) begin : g_offset
    assign offset[e] = PW'(e) - u_product.read_index;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Ports and registers agree. Entries have no reset, so only live ones and a live head are
  // compared.
  always_comb begin
    if (started) begin
      assert (product.full == mutant.full);
      assert (product.empty == mutant.empty);
      assert (product.head_valid == mutant.head_valid);
      assert (u_product.write_ptr == u_mutant.write_ptr);
      assert (u_product.read_ptr == u_mutant.read_ptr);
      assert (u_product.live == u_mutant.live);
      assert (u_product.head_live == u_mutant.head_live);
      if (u_product.head_live) begin
        assert (product == mutant);
        assert (u_product.head_select == u_mutant.head_select);
      end
    end
  end

  for (genvar e = 0; e < RWQ_DEPTH; e++) begin : g_entry
    always_comb begin
      if (started && u_product.live[e]) begin
        assert (u_product.entry_slot[e] == u_mutant.entry_slot[e]);
        assert (u_product.entry_block[e] == u_mutant.entry_block[e]);
        assert (u_product.entry_row[e] == u_mutant.entry_row[e]);
        assert (u_product.entry_count[e] == u_mutant.entry_count[e]);
      end
    end
  end

  // The mutant's kept head differs only while no entry is live beside a live head, or while
  // an entry is live in an empty queue, so the product is shown to reach neither.
  always_comb begin
    if (started && rst_n) begin
      assert (places <= (PW + 1)'(RWQ_DEPTH));
      assert (u_product.head_live == u_product.live[u_product.read_index]);
      if (u_product.head_live) begin
        assert (product.head_slot == u_product.entry_slot[u_product.read_index]);
        assert (u_product.head_select == NUM_SLOTS'(1) << product.head_slot);
      end
      for (int e = 0; e < RWQ_DEPTH; e++) begin
        if (u_product.live[e]) begin
          assert ((PW + 1)'(offset[e]) < places);
        end
      end
    end
  end

endmodule
