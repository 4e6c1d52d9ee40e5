// Window close walk

module sam_fmt_close
  import sam_pkg::*;
#(
    parameter int START_W = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // rows chosen by a close, already marked queued
    input  logic     [NUM_SLOTS-1:0] close,
    input  row_map_t                 select    [NUM_SLOTS],
    input  logic                     alloc,
    input  slot_t                    alloc_slot,
    // block ages for the walk order
    input  logic     [  START_W-1:0] start_of  [NUM_SLOTS],
    input  logic     [  START_W-1:0] start_next,
    // a verify row takes the request stage
    input  logic                     yield,
    output logic                     take,
    output slot_t                    take_slot,
    output row_t                     take_row,
    output logic     [NUM_SLOTS-1:0] busy,
    output logic                     active
);

  localparam int GROUP = 16;
  localparam int GROUPS = NUM_ROWS / GROUP;
  localparam int GW = $clog2(GROUPS);
  localparam int LANE_W = $clog2(GROUP);

  typedef logic [START_W-1:0] start_t;

  // clamp a slot number before it indexes a slot table
  function automatic slot_t slot_index(input slot_t slot);
    return (slot < slot_t'(NUM_SLOTS)) ? slot : slot_t'(0);
  endfunction

  row_map_t                 pending     [NUM_SLOTS];
  logic     [NUM_SLOTS-1:0] waiting;
  start_t                   age         [NUM_SLOTS];
  logic     [NUM_SLOTS-1:0] oldest;
  slot_t                    oldest_slot;
  logic                     pick_valid;
  slot_t                    pick;

  logic                     walk_active;
  slot_t                    walk_slot;
  logic     [       GW-1:0] walk_group;
  logic     [    GROUP-1:0] walk_bits;
  logic     [   LANE_W-1:0] walk_lane;
  logic                     load;
  slot_t                    load_slot;
  logic     [       GW-1:0] load_group;
  logic     [    GROUP-1:0] load_bits;
  row_map_t                 taken       [NUM_SLOTS];
  row_map_t                 added       [NUM_SLOTS];

  // pick the oldest block with rows waiting, a cycle ahead of its walk
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      age[slot] = start_next - start_of[slot];
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      oldest[slot] = waiting[slot];
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (other != slot && waiting[other] && age[other] > age[slot]) begin
          oldest[slot] = 1'b0;
        end
      end
    end
    oldest_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (oldest[slot]) begin
        oldest_slot = slot_t'(slot);
      end
    end
  end

  // A waiting slot stays waiting until its walk starts, so last cycle's pick is still valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick       <= '0;
    end else begin
      pick_valid <= waiting != '0 && !load;
      pick       <= oldest_slot;
    end
  end

  // lowest row of the loaded group
  always_comb begin
    walk_lane = '0;
    for (int lane = GROUP - 1; lane >= 0; lane--) begin
      if (walk_bits[lane]) begin
        walk_lane = LANE_W'(lane);
      end
    end
  end

  assign take = walk_active && walk_bits != '0 && !yield;
  assign take_slot = walk_slot;
  assign take_row = {walk_group, walk_lane};
  assign active = walk_active || waiting != '0;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      busy[slot] = waiting[slot] || (walk_active && walk_slot == slot_t'(slot));
    end
  end

  // next group: the first of a new walk, or the one after an empty group
  assign load = walk_active ? (walk_bits == '0 && walk_group != GW'(GROUPS - 1)) :
      pick_valid && waiting[slot_index(
      pick
  )];
  assign load_slot = walk_active ? walk_slot : pick;
  assign load_group = walk_active ? walk_group + 1'b1 : '0;
  assign load_bits = pending[slot_index(load_slot)][GROUP*load_group+:GROUP];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_slot   <= '0;
      walk_group  <= '0;
      walk_bits   <= '0;
    end else if (load) begin
      walk_active <= 1'b1;
      walk_slot   <= load_slot;
      walk_group  <= load_group;
      walk_bits   <= load_bits;
    end else if (walk_active && walk_bits != '0) begin
      if (take) begin
        walk_bits <= walk_bits & (walk_bits - 1'b1);
      end
    end else begin
      walk_active <= 1'b0;
    end
  end

  // rows leaving for the walk, and rows of this cycle's closes
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      taken[slot] = '0;
      if (load && load_slot == slot_t'(slot)) begin
        taken[slot][GROUP*load_group+:GROUP] = '1;
      end
      added[slot] = close[slot] ? select[slot] : '0;
    end
  end

  // A close can add rows to a group already walked, so its slot waits for another walk.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pending[slot] <= '0;
      end
    end else begin
      if (load && !walk_active) begin
        waiting[slot_index(load_slot)] <= 1'b0;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pending[slot] <= (pending[slot] & ~taken[slot]) | added[slot];
        if (close[slot]) begin
          waiting[slot] <= 1'b1;
        end
        if (alloc && alloc_slot == slot_t'(slot)) begin
          waiting[slot] <= 1'b0;
          pending[slot] <= '0;
        end
      end
    end
  end

endmodule
