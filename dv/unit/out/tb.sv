// Drain testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    bit    is_drop;
    int    slot;
    int    generation;
    desc_t desc;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  sam_desc_if desc ();
  sam_bufport_if buf_port ();

  logic         hout_tvalid;
  logic         hout_tready;
  word_t        hout_tdata;
  logic  [15:0] hout_tkeep;
  logic         hout_tlast;
  logic         sts_tvalid;
  logic         sts_tready;
  logic  [63:0] sts_tdata;
  logic         sts_tlast;

  sam_out dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc.sink),
      .buf_port(buf_port.client),
      .hout_tvalid(hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(hout_tdata),
      .hout_tkeep(hout_tkeep),
      .hout_tlast(hout_tlast),
      .sts_tvalid(sts_tvalid),
      .sts_tready(sts_tready),
      .sts_tdata(sts_tdata),
      .sts_tlast(sts_tlast)
  );

  bind sam_out sam_out_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(desc.valid),
      .desc_ready(desc.ready),
      .desc_is_drop(desc.is_drop),
      .desc_slot(desc.slot),
      .req_valid(buf_port.req_valid),
      .req_ready(buf_port.req_ready),
      .req_write(buf_port.req_write),
      .req_slice(buf_port.req_slice),
      .req_row(buf_port.req_row),
      .rsp_valid(buf_port.rsp_valid),
      .hout_tvalid(hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(hout_tdata),
      .hout_tkeep(hout_tkeep),
      .hout_tlast(hout_tlast),
      .sts_tvalid(sts_tvalid),
      .sts_tready(sts_tready),
      .sts_tdata(sts_tdata),
      .sts_tlast(sts_tlast)
  );

  // scoreboard state

  int slot_generation[NUM_SLOTS];
  bit slot_busy[NUM_SLOTS];
  int next_generation = 1;

  entry_t data_q[$];
  entry_t status_q[$];
  entry_t free_q[$];
  int data_beat = 0;
  int status_beat = 0;
  int beats_seen = 0;
  int first_beat_cycle = 0;
  int last_beat_cycle = 0;

  int buffer_ready_pct = 100;
  int hout_ready_pct = 100;
  int sts_ready_pct = 100;
  bit monitors_on = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      watchdog_expired();
    end
  end

  // buffer content, a fixed function of slot generation, row and slice
  function automatic logic [63:0] mix(logic [63:0] x);
    x ^= x >> 33;
    x *= 64'hff51afd7ed558ccd;
    x ^= x >> 33;
    x *= 64'hc4ceb9fe1a85ec53;
    x ^= x >> 33;
    return x;
  endfunction

  function automatic word_t buffer_word(int generation, int row, int slice);
    word_t w;
    logic [63:0] key;
    key = {32'(generation), 16'(row), 16'(slice)};
    w   = {mix(key ^ 64'h1234), mix(key ^ 64'h9876543210)};
    if (slice == NUM_SLICES - 1) w[127:120] = 8'h00;
    return w;
  endfunction

  function automatic logic [7:0] user_byte(int generation, int k);
    int row;
    int col;
    word_t w;
    row = k / NUM_DATA_COLS;
    col = k % NUM_DATA_COLS;
    w   = buffer_word(generation, row, col / 16);
    return w[8*(col%16)+:8];
  endfunction

  // behavioural buffer, answers after BUF_RD_LAT cycles
  logic [BUF_RD_LAT-1:0] read_valid;
  int read_slot[BUF_RD_LAT];
  int read_row[BUF_RD_LAT];
  int read_slice[BUF_RD_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
      buf_port.req_ready <= 1'b0;
      buf_port.rsp_valid <= 1'b0;
    end else begin
      buf_port.req_ready <= ($urandom_range(99) < buffer_ready_pct);
      read_valid[0] <= buf_port.req_valid && buf_port.req_ready;
      read_slot[0] <= int'(buf_port.req_slot);
      read_row[0] <= int'(buf_port.req_row);
      read_slice[0] <= int'(buf_port.req_slice);
      buf_port.rsp_valid <= read_valid[BUF_RD_LAT-2];
      if (read_valid[BUF_RD_LAT-2]) begin
        buf_port.rsp_rdata <= buffer_word(
            slot_generation[read_slot[BUF_RD_LAT-2]],
            read_row[BUF_RD_LAT-2],
            read_slice[BUF_RD_LAT-2]
        );
      end else begin
        buf_port.rsp_rdata <= random_word();
      end
    end
  end

  // host back-pressure
  always @(posedge clk) begin
    hout_tready <= ($urandom_range(99) < hout_ready_pct);
    sts_tready  <= ($urandom_range(99) < sts_ready_pct);
  end

  // data, descriptor and release monitors, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n && monitors_on) begin
      if (buf_port.req_valid && data_q.size() != 0 && int'(buf_port.req_slot) != data_q[0].slot) begin
        fail($sformatf("read of slot %0d while draining slot %0d", buf_port.req_slot, data_q[0].slot
             ));
      end

      if (hout_tvalid && hout_tready) begin
        if (data_q.size() == 0) begin
          fail("host beat with no block queued");
        end else begin
          word_t expected;
          for (int k = 0; k < 16; k++)
          expected[8*k+:8] = user_byte(data_q[0].generation, 16 * data_beat + k);
          if (hout_tdata !== expected) begin
            fail($sformatf(
                 "beat %0d of slot %0d: %032x, expected %032x",
                 data_beat,
                 data_q[0].slot,
                 hout_tdata,
                 expected
                 ));
          end
          if (hout_tkeep !== 16'hffff)
            fail($sformatf("beat %0d tkeep %04x", data_beat, hout_tkeep));
          if (hout_tlast !== (data_beat == HOST_BEATS - 1)) begin
            fail($sformatf("beat %0d tlast %0d", data_beat, hout_tlast));
          end
          if (data_beat == 0) first_beat_cycle = cycle;
          beats_seen++;
          data_beat++;
          if (data_beat == HOST_BEATS) begin
            last_beat_cycle = cycle;
            data_beat = 0;
            void'(data_q.pop_front());
          end
        end
      end

      if (sts_tvalid && sts_tready) begin
        if (status_q.size() == 0) begin
          fail("descriptor beat with nothing queued");
        end else begin
          if (!status_q[0].is_drop && data_q.size() != 0 && data_q[0].generation == status_q[0].generation) begin
            fail("descriptor beat before the block's data");
          end
          if (sts_tdata !== status_q[0].desc[64*status_beat+:64]) begin
            fail($sformatf(
                 "descriptor beat %0d: %016x, expected %016x",
                 status_beat,
                 sts_tdata,
                 status_q[0].desc[64*status_beat+:64]
                 ));
          end
          if (sts_tlast !== (status_beat == DESC_BEATS - 1)) begin
            fail($sformatf("descriptor beat %0d tlast %0d", status_beat, sts_tlast));
          end
          status_beat++;
          if (status_beat == DESC_BEATS) begin
            status_beat = 0;
            if (!status_q[0].is_drop) free_q.push_back(status_q[0]);
            void'(status_q.pop_front());
          end
        end
      end

      if (desc.free_valid) begin
        if (free_q.size() == 0) begin
          fail($sformatf("slot %0d freed unexpectedly", desc.free_slot));
        end else begin
          entry_t e;
          e = free_q.pop_front();
          if (int'(desc.free_slot) != e.slot)
            fail($sformatf("freed slot %0d, expected %0d", desc.free_slot, e.slot));
          slot_busy[e.slot] = 1'b0;
        end
      end
    end
  end

  function automatic desc_t random_desc();
    desc_t d;
    for (int i = 0; i < DESC_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // hand one descriptor to the drain
  task automatic send_desc(bit is_drop, int gap_pct);
    entry_t e;
    int slot;
    while ($urandom_range(99) < gap_pct) @(negedge clk);
    if (!is_drop) begin
      int start;
      start = cycle;
      while (1) begin
        int candidates[$];
        for (int s = 0; s < NUM_SLOTS; s++) if (!slot_busy[s]) candidates.push_back(s);
        if (candidates.size() != 0) begin
          candidates.shuffle();
          slot = candidates[0];
          break;
        end
        @(negedge clk);
        if (cycle - start > 100000) begin
          fail("no slot freed");
          return;
        end
      end
      slot_busy[slot] = 1'b1;
      slot_generation[slot] = next_generation++;
    end else begin
      slot = $urandom_range(NUM_SLOTS - 1);
    end
    e.is_drop = is_drop;
    e.slot = slot;
    e.generation = is_drop ? 0 : slot_generation[slot];
    e.desc = random_desc();
    desc.valid = 1'b1;
    desc.is_drop = is_drop;
    desc.slot = slot_t'(slot);
    desc.desc = e.desc;
    if (!is_drop) data_q.push_back(e);
    status_q.push_back(e);
    forever begin
      bit accepted;
      accepted = desc.ready;
      @(negedge clk);
      if (accepted) break;
    end
    desc.valid = 1'b0;
    desc.desc  = random_desc();
  endtask

  task automatic wait_drained();
    int start;
    start = cycle;
    while (data_q.size() != 0 || status_q.size() != 0 || free_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 200000) begin
        fail($sformatf(
             "drain stuck: %0d blocks, %0d descriptors, %0d releases",
             data_q.size(),
             status_q.size(),
             free_q.size()
             ));
        return;
      end
    end
    repeat (4) @(negedge clk);
    if (desc.free_valid || hout_tvalid || sts_tvalid || buf_port.req_valid) fail("drain not idle");
  endtask

  task automatic clear_scoreboard();
    data_q.delete();
    status_q.delete();
    free_q.delete();
    data_beat   = 0;
    status_beat = 0;
    for (int s = 0; s < NUM_SLOTS; s++) slot_busy[s] = 1'b0;
  endtask

  initial begin
    unit_start("out");
    void'($urandom(seed));
    desc.valid = 1'b0;
    desc.is_drop = 1'b0;
    desc.slot = '0;
    desc.desc = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (desc.ready || hout_tvalid || sts_tvalid || desc.free_valid || buf_port.req_valid
        || hout_tdata != '0 || sts_tdata != '0) begin
      fail("outputs not low in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    // one block at full rate, then one drop record
    case_begin("single block");
    send_desc(1'b0, 0);
    wait_drained();
    $display("out: cycle %0d, %0d beats in %0d cycles", cycle, HOST_BEATS,
             last_beat_cycle - first_beat_cycle + 1);
    if (last_beat_cycle - first_beat_cycle + 1 > NUM_DATA_ROWS * NUM_SLICES + 8) begin
      fail("drain slower than one buffer read per cycle");
    end
    send_desc(1'b1, 0);
    wait_drained();
    case_end();

    // mixed blocks and drops with back-pressure everywhere
    for (int iteration = 0; iteration < 4; iteration++) begin
      case_begin($sformatf("random stream %0d", iteration));
      buffer_ready_pct = 100 - 20 * iteration;
      hout_ready_pct = 100 - 22 * iteration;
      sts_ready_pct = 100 - 25 * iteration;
      for (int n = 0; n < 8; n++) send_desc($urandom_range(3) == 0, 30);
      wait_drained();
      case_end();
    end

    // a full queue stops the hand-off
    case_begin("queue full");
    buffer_ready_pct = 100;
    hout_ready_pct = 0;
    sts_ready_pct = 0;
    for (int n = 0; n < 16; n++) send_desc(n >= 5, 0);
    repeat (8) @(negedge clk);
    if (desc.ready) fail("ready with 16 descriptors queued");
    hout_ready_pct = 70;
    sts_ready_pct  = 70;
    fork
      send_desc(1'b1, 0);
    join
    wait_drained();
    case_end();

    // reset in mid-drain, then a descriptor in the first cycle after reset
    case_begin("reset in drain");
    hout_ready_pct = 80;
    sts_ready_pct = 80;
    buffer_ready_pct = 80;
    send_desc(1'b0, 0);
    send_desc(1'b1, 0);
    repeat (700) @(negedge clk);
    monitors_on = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (desc.ready || hout_tvalid || sts_tvalid || desc.free_valid || buf_port.req_valid) begin
      fail("outputs not low in reset");
    end
    clear_scoreboard();
    monitors_on = 1'b1;
    rst_n = 1'b1;
    begin
      entry_t e;
      slot_busy[2] = 1'b1;
      slot_generation[2] = next_generation++;
      e.is_drop = 1'b0;
      e.slot = 2;
      e.generation = slot_generation[2];
      e.desc = random_desc();
      desc.valid = 1'b1;
      desc.is_drop = 1'b0;
      desc.slot = 3'd2;
      desc.desc = e.desc;
      data_q.push_back(e);
      status_q.push_back(e);
      #1;
      if (!desc.ready) fail("descriptor not taken in the first cycle after reset");
      @(negedge clk);
      desc.valid = 1'b0;
    end
    wait_drained();
    case_end();

    // long random run
    case_begin("long run");
    buffer_ready_pct = 60;
    hout_ready_pct = 75;
    sts_ready_pct = 50;
    for (int n = 0; n < 24; n++) send_desc($urandom_range(4) == 0, 50);
    wait_drained();
    $display("out: cycle %0d, %0d host beats checked", cycle, beats_seen);
    case_end();

    unit_finish();
  end

endmodule
