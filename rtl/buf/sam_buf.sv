// Block buffer

module sam_buf
  import sam_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sam_bufport_if.buffer ing_port,
          sam_bufport_if.buffer syn_port,
          sam_bufport_if.buffer cmb_port,
          sam_bufport_if.buffer drain_port,
          sam_corr_if.sink      col_corr,
          sam_corr_if.sink      row_corr,
          sam_bufstat_if.buffer bufstat,
          sam_stat_if.buffer    stat
);

  localparam int QUEUE_DEPTH = 32;
  localparam int BANK_CODES = 2 ** $bits(slice_t);

  typedef struct packed {
    logic   valid;
    slot_t  slot;
    slice_t slice;
  } read_tag_t;

  typedef struct packed {
    slot_t slot;
    row_t  row;
    col_t  col;
    gf_t   value;
  } corr_entry_t;

  logic                         syn_fire;
  logic                         drain_fire;
  logic                         syn_clash;
  logic                         cmb_clash;
  logic                         drain_clash;

  logic        [NUM_SLICES-1:0] corr_full;
  logic        [BANK_CODES-1:0] queue_full;
  logic        [ NUM_SLOTS-1:0] bank_slot_busy [NUM_SLICES];
  logic        [ NUM_SLOTS-1:0] slot_busy;
  logic        [ NUM_SLOTS-1:0] slot_idle_q;
  word_t                        bank_rdata   [NUM_SLICES][NUM_SLOTS];

  logic                         col_in_valid;
  logic                         row_in_valid;
  corr_entry_t                  col_in;
  corr_entry_t                  row_in;
  logic                         col_skid_valid;
  logic                         row_skid_valid;
  corr_entry_t                  col_skid;
  corr_entry_t                  row_skid;
  corr_entry_t                  col_arrival;
  corr_entry_t                  row_arrival;
  logic                         col_take;
  logic                         row_take;

  slice_t                       col_bank;
  slice_t                       row_bank;
  logic                         col_fire;
  logic                         row_fire;
  logic                         same_bank;
  logic                         prefer_row;

  read_tag_t                    syn_tag;
  word_t                        syn_word;
  word_t                        drain_word;
  read_tag_t                    drain_tag;

  // ingest is never refused
  assign ing_port.req_ready = rst_n;

  // syndrome pass waits only for ingest on its macro
  assign syn_clash = ing_port.req_valid && ing_port.req_slot == syn_port.req_slot &&
      ing_port.req_slice == syn_port.req_slice;
  assign syn_port.req_ready = rst_n && !syn_clash;
  assign syn_fire = syn_port.req_valid && syn_port.req_ready;

  // combine writes wait for ingest and the syndrome pass on their macro
  assign cmb_clash = (ing_port.req_valid && ing_port.req_slot == cmb_port.req_slot &&
      ing_port.req_slice == cmb_port.req_slice) ||
      (syn_port.req_valid && syn_port.req_slot == cmb_port.req_slot &&
      syn_port.req_slice == cmb_port.req_slice);
  assign cmb_port.req_ready = rst_n && !cmb_clash;

  // The drain waits only for the ports above it, and the correction engines yield to the drain.
  // Its ready then depends on port requests alone, with no path from the engines' queues.
  assign drain_clash = (ing_port.req_valid && ing_port.req_slot == drain_port.req_slot &&
      ing_port.req_slice == drain_port.req_slice) ||
      (syn_port.req_valid && syn_port.req_slot == drain_port.req_slot &&
      syn_port.req_slice == drain_port.req_slice) ||
      (cmb_port.req_valid && cmb_port.req_slot == drain_port.req_slot &&
      cmb_port.req_slice == drain_port.req_slice);
  assign drain_port.req_ready = rst_n && !drain_clash;
  assign drain_fire = drain_port.req_valid && drain_port.req_ready;

  // register each correction stream in a head and a skid register
  assign col_arrival = '{
          slot: col_corr.slot,
          row: col_corr.row,
          col: col_corr.col,
          value: col_corr.value
      };
  assign row_arrival = '{
          slot: row_corr.slot,
          row: row_corr.row,
          col: row_corr.col,
          value: row_corr.value
      };

  sam_buf_skid #(
      .WIDTH($bits(corr_entry_t))
  ) u_col_skid (
      .clk(clk),
      .rst_n(rst_n),
      .arrival_valid(col_corr.valid),
      .arrival_ready(col_corr.ready),
      .arrival(col_arrival),
      .head_valid(col_in_valid),
      .head(col_in),
      .head_take(col_fire),
      .skid_valid(col_skid_valid),
      .skid(col_skid)
  );

  sam_buf_skid #(
      .WIDTH($bits(corr_entry_t))
  ) u_row_skid (
      .clk(clk),
      .rst_n(rst_n),
      .arrival_valid(row_corr.valid),
      .arrival_ready(row_corr.ready),
      .arrival(row_arrival),
      .head_valid(row_in_valid),
      .head(row_in),
      .head_take(row_fire),
      .skid_valid(row_skid_valid),
      .skid(row_skid)
  );

  // correction intake, round robin when both target one bank
  assign col_bank = slice_t'(col_in.col >> 4);
  assign row_bank = slice_t'(row_in.col >> 4);
  assign same_bank = col_in_valid && row_in_valid && col_bank == row_bank;

  // a column past the last bank reads as a full queue
  assign queue_full = {{(BANK_CODES - NUM_SLICES) {1'b1}}, corr_full};

  assign col_take = !queue_full[col_bank] && !(row_in_valid && row_bank == col_bank && prefer_row);
  assign row_take = !queue_full[row_bank] && !(col_in_valid && row_bank == col_bank && !prefer_row);
  assign col_fire = col_in_valid && col_take;
  assign row_fire = row_in_valid && row_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_row <= 1'b0;
    end else if (same_bank && (col_fire || row_fire)) begin
      prefer_row <= col_fire;
    end
  end

  // slice banks, each given the raw requests on its slice
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_bank
    logic ing_hit;
    logic syn_hit;
    logic cmb_hit;
    logic drain_hit;
    logic col_push;
    logic row_push;

    assign ing_hit   = rst_n && ing_port.req_valid && ing_port.req_slice == slice_t'(slice);
    assign syn_hit   = rst_n && syn_port.req_valid && syn_port.req_slice == slice_t'(slice);
    assign cmb_hit   = rst_n && cmb_port.req_valid && cmb_port.req_slice == slice_t'(slice);
    assign drain_hit = rst_n && drain_port.req_valid && drain_port.req_slice == slice_t'(slice);
    assign col_push  = col_fire && col_bank == slice_t'(slice);
    assign row_push  = row_fire && row_bank == slice_t'(slice);

    sam_buf_bank #(
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .ing_request(ing_hit),
        .ing_slot(ing_port.req_slot),
        .ing_row(ing_port.req_row),
        .ing_wdata(ing_port.req_wdata),
        .syn_request(syn_hit),
        .syn_write(syn_port.req_write),
        .syn_slot(syn_port.req_slot),
        .syn_row(syn_port.req_row),
        .syn_wdata(syn_port.req_wdata),
        .cmb_request(cmb_hit),
        .cmb_slot(cmb_port.req_slot),
        .cmb_row(cmb_port.req_row),
        .cmb_wdata(cmb_port.req_wdata),
        .drain_request(drain_hit),
        .drain_slot(drain_port.req_slot),
        .drain_row(drain_port.req_row),
        .corr_push(col_push || row_push),
        .corr_slot(col_push ? col_in.slot : row_in.slot),
        .corr_row(col_push ? col_in.row : row_in.row),
        .corr_lane(col_push ? lane_t'(col_in.col) : lane_t'(row_in.col)),
        .corr_value(col_push ? col_in.value : row_in.value),
        .corr_full(corr_full[slice]),
        .corr_slot_busy(bank_slot_busy[slice]),
        .rdata(bank_rdata[slice])
    );
  end

  // select the macro each read used
  always_comb begin
    syn_word   = '0;
    drain_word = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (syn_tag.slice == slice_t'(slice) && syn_tag.slot == slot_t'(slot)) begin
          syn_word = bank_rdata[slice][slot];
        end
        if (drain_tag.slice == slice_t'(slice) && drain_tag.slot == slot_t'(slot)) begin
          drain_word = bank_rdata[slice][slot];
        end
      end
    end
  end

  // read responses two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_tag.valid <= 1'b0;
      drain_tag.valid <= 1'b0;
      syn_port.rsp_valid <= 1'b0;
      drain_port.rsp_valid <= 1'b0;
    end else begin
      syn_tag.valid <= syn_fire && !syn_port.req_write;
      drain_tag.valid <= drain_fire;
      syn_port.rsp_valid <= syn_tag.valid;
      drain_port.rsp_valid <= drain_tag.valid;
    end
  end

  always_ff @(posedge clk) begin
    syn_tag.slot <= syn_port.req_slot;
    syn_tag.slice <= syn_port.req_slice;
    drain_tag.slot <= drain_port.req_slot;
    drain_tag.slice <= drain_port.req_slice;
    if (syn_tag.valid) begin
      syn_port.rsp_rdata <= syn_word;
    end
    if (drain_tag.valid) begin
      drain_port.rsp_rdata <= drain_word;
    end
  end

  // ingest only writes
  assign ing_port.rsp_valid = 1'b0;
  assign ing_port.rsp_rdata = '0;

  // count word reads, up to two per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.buf_rd <= '0;
    end else begin
      stat.buf_rd <= 2'(syn_fire && !syn_port.req_write) + 2'(drain_fire);
    end
  end

  // find every slot with a correction at a port, in a skid register or in a bank
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_busy[slot] = (col_corr.valid && col_corr.slot == slot_t'(slot)) ||
          (row_corr.valid && row_corr.slot == slot_t'(slot)) ||
          (col_in_valid && col_in.slot == slot_t'(slot)) ||
          (row_in_valid && row_in.slot == slot_t'(slot)) ||
          (col_skid_valid && col_skid.slot == slot_t'(slot)) ||
          (row_skid_valid && row_skid.slot == slot_t'(slot));
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slot_busy[slot] = slot_busy[slot] || bank_slot_busy[slice][slot];
      end
    end
  end

  // Report a slot idle one cycle late. The ports are included, so a correction taken in the
  // cycle it is sampled still counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_idle_q <= '1;
    end else begin
      slot_idle_q <= ~slot_busy;
    end
  end

  assign bufstat.slot_idle = slot_idle_q;

  // combine port only writes
  assign cmb_port.rsp_valid = 1'b0;
  assign cmb_port.rsp_rdata = '0;

  logic unused_ports;
  assign unused_ports = ^{ing_port.req_write, cmb_port.req_write, drain_port.req_write,
                          drain_port.req_wdata, col_skid.row, col_skid.col, col_skid.value,
                          row_skid.row, row_skid.col, row_skid.value, col_corr.ctx, row_corr.ctx};

endmodule
