// Block buffer unit testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int CORR_SLOT_FIRST = 4;
  localparam int CORR_ROWS = 128;
  localparam int QUEUE_DEPTH = 32;
  localparam int IDLE_TIMEOUT = 20_000;

  typedef struct {
    logic   write;
    slot_t  slot;
    slice_t slice;
    row_t   row;
    word_t  wdata;
  } request_t;

  typedef struct {
    slot_t slot;
    row_t  row;
    col_t  col;
    gf_t   value;
  } correction_t;

  typedef struct {
    int    due;
    word_t data;
    slot_t slot;
    slice_t slice;
    row_t  row;
    int    copy_to;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  sam_bufport_if ing_port ();
  sam_bufport_if syn_port ();
  sam_bufport_if cmb_port ();
  sam_bufport_if drain_port ();
  sam_corr_if col_corr ();
  sam_corr_if row_corr ();
  sam_bufstat_if bufstat ();
  sam_stat_if stat ();

  sam_buf dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_port(ing_port.buffer),
      .syn_port(syn_port.buffer),
      .cmb_port(cmb_port.buffer),
      .drain_port(drain_port.buffer),
      .col_corr(col_corr.sink),
      .row_corr(row_corr.sink),
      .bufstat(bufstat.buffer),
      .stat(stat.buffer)
  );

  // behavioural memory
  word_t mem[NUM_SLOTS][NUM_SLICES][NUM_ROWS];

  // stimulus queues and modes
  request_t ing_queue[$];
  request_t syn_queue[$];
  request_t cmb_queue[$];
  int syn_copy_to[$];
  request_t drain_queue[$];
  correction_t col_queue[$];
  correction_t row_queue[$];
  expect_t syn_expect[$];
  expect_t drain_expect[$];

  int ing_rate = 0;
  int syn_rate = 0;
  int cmb_rate = 0;
  int drain_rate = 0;
  int corr_rate = 0;
  int burst_mode = 0;
  int reads_since_reset = 0;
  int pulses_since_reset = 0;
  int corr_accepted = 0;
  int col_accepted = 0;
  int row_accepted = 0;
  int cmb_accepted = 0;
  int cmb_beside_syn = 0;
  int cmb_refused = 0;
  int cmb_refused_by_syn = 0;
  int syn_port_copy_to = -1;
  int copy_beside_syn = 0;
  int owed[NUM_SLICES];
  logic [NUM_SLOTS-1:0] idle_before = '1;
  bit idle_check_on = 1'b0;
  int idle_checks = 0;
  logic col_hold_cause = 1'b0;
  logic row_hold_cause = 1'b0;
  logic col_held_valid = 1'b0;
  logic row_held_valid = 1'b0;
  logic [3:0] col_held_bank;
  logic [3:0] row_held_bank;
  logic [3:0] col_prev_bank;
  logic [3:0] row_prev_bank;
  logic [3:0] col_head_bank;
  logic [3:0] row_head_bank;
  int reset_left = 0;
  logic first_cycle = 1'b0;
  request_t first_ing;
  request_t first_syn;
  request_t first_cmb;
  request_t first_drain;
  correction_t first_col;

  function automatic word_t random_word();
    return word_t'(random_bits($bits(word_t)));
  endfunction

  // port traffic keeps off the correction rows of slots 4 and 5
  function automatic request_t random_port_request(input bit allow_write);
    request_t request;
    request.slot  = slot_t'($urandom_range(NUM_SLOTS - 1));
    request.slice = slice_t'($urandom_range(NUM_SLICES - 1));
    if (request.slot >= slot_t'(CORR_SLOT_FIRST)) begin
      request.row = row_t'($urandom_range(NUM_ROWS - 1, CORR_ROWS));
    end else begin
      request.row = row_t'($urandom_range(NUM_ROWS - 1));
    end
    request.write = allow_write && ($urandom_range(3) == 0);
    request.wdata = random_word();
    return request;
  endfunction

  correction_t burst_base;

  function automatic correction_t random_correction();
    correction_t correction;
    correction.slot  = slot_t'($urandom_range(NUM_SLOTS - 1, CORR_SLOT_FIRST));
    correction.row   = row_t'($urandom_range(CORR_ROWS - 1));
    correction.col   = col_t'($urandom_range(NUM_COLS - 1));
    correction.value = gf_t'($urandom_range(255, 1));
    case (burst_mode)
      1: begin
        // one word, any byte of it
        correction.slot = burst_base.slot;
        correction.row  = burst_base.row;
        correction.col  = col_t'({burst_base.col[7:4], 4'($urandom_range(15))});
        if (correction.col >= col_t'(NUM_COLS)) correction.col = burst_base.col;
      end
      2: begin
        // one bank, few words
        correction.slot = burst_base.slot;
        correction.row  = row_t'($urandom_range(3));
        correction.col  = col_t'({burst_base.col[7:4], 4'($urandom_range(14))});
      end
      default: ;
    endcase
    return correction;
  endfunction

  function automatic void apply_correction(input correction_t correction);
    int slice = int'(correction.col) / SLICE_COLS;
    int lane = int'(correction.col) % SLICE_COLS;
    mem[correction.slot][slice][correction.row][8*lane+:8] ^= correction.value;
  endfunction

  // macro words of a slot
`define SAM_BUF_INST dut
`include "sam_buf_words.svh"
`undef SAM_BUF_INST

  // A slot that turns idle has every correction taken two cycles ago or earlier in its macros.
  // Corrections taken in the last cycle kept it busy, so the model is compared before this
  // cycle's corrections are applied.
  function automatic void check_idle_slot(int slot);
    int wrong = 0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int row = 0; row < CORR_ROWS; row++) begin
        if (buffer_word(slot, slice, row) !== mem[slot][slice][row]) wrong++;
      end
    end
    check(wrong == 0, $sformatf("slot %0d idle with %0d words not yet corrected", slot, wrong));
    idle_checks++;
  endfunction

  // per-cycle sampling, checking and driving
  logic ing_fire;
  logic syn_fire;
  logic cmb_fire;
  logic drain_fire;
  logic col_fire;
  logic row_fire;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ing_fire   = ing_port.req_valid && ing_port.req_ready;
    syn_fire   = syn_port.req_valid && syn_port.req_ready;
    cmb_fire   = cmb_port.req_valid && cmb_port.req_ready;
    drain_fire = drain_port.req_valid && drain_port.req_ready;
    col_fire   = col_corr.valid && col_corr.ready;
    row_fire   = row_corr.valid && row_corr.ready;

    if (!rst_n) begin
      check(
          !ing_port.req_ready && !syn_port.req_ready && !cmb_port.req_ready &&
            !drain_port.req_ready &&
            !col_corr.ready && !row_corr.ready,
          "a port is ready during reset");
      syn_expect.delete();
      drain_expect.delete();
      reads_since_reset  = 0;
      pulses_since_reset = 0;
      idle_check_on = 1'b0;
      idle_before = '1;
      foreach (owed[i]) owed[i] = 0;
      col_hold_cause = 1'b0;
      row_hold_cause = 1'b0;
      col_held_valid = 1'b0;
      row_held_valid = 1'b0;
    end else begin
      // ready rules
      check(ing_port.req_ready, "ingest refused");
      check(
          syn_port.req_ready == !(ing_port.req_valid &&
            ing_port.req_slot == syn_port.req_slot && ing_port.req_slice == syn_port.req_slice),
          $sformatf(
          "syndrome port ready %b against ingest %b %h %h %h %h",
          syn_port.req_ready,
          ing_port.req_valid,
          ing_port.req_slot,
          ing_port.req_slice,
          syn_port.req_slot,
          syn_port.req_slice
          ));
      check(
          cmb_port.req_ready == !((ing_port.req_valid &&
            ing_port.req_slot == cmb_port.req_slot && ing_port.req_slice == cmb_port.req_slice) ||
            (syn_port.req_valid && syn_port.req_slot == cmb_port.req_slot &&
            syn_port.req_slice == cmb_port.req_slice)),
          $sformatf(
          "combine port ready %b against ingest %b %h %h and syndrome pass %b %h %h at %h %h",
          cmb_port.req_ready,
          ing_port.req_valid,
          ing_port.req_slot,
          ing_port.req_slice,
          syn_port.req_valid,
          syn_port.req_slot,
          syn_port.req_slice,
          cmb_port.req_slot,
          cmb_port.req_slice
          ));
      check(
          drain_port.req_ready == !((ing_port.req_valid &&
            ing_port.req_slot == drain_port.req_slot &&
            ing_port.req_slice == drain_port.req_slice) ||
            (syn_port.req_valid && syn_port.req_slot == drain_port.req_slot &&
            syn_port.req_slice == drain_port.req_slice) ||
            (cmb_port.req_valid && cmb_port.req_slot == drain_port.req_slot &&
            cmb_port.req_slice == drain_port.req_slice)),
          "drain ready against the ports on its macro");
      // a port refuses only while it holds a correction that its bank could not take
      if (!col_corr.ready) begin
        check(col_hold_cause, "column correction refused early");
      end
      if (!row_corr.ready) begin
        check(row_hold_cause, "row correction refused early");
      end
      check(!ing_port.rsp_valid, "ingest port returned data");
      check(!cmb_port.rsp_valid, "combine port returned data");
      if (first_cycle) begin
        check(ing_fire && syn_fire && cmb_fire && drain_fire && col_fire,
              "request refused in the first cycle after reset");
      end

      // slots that turned idle
      for (int slot = CORR_SLOT_FIRST; slot < NUM_SLOTS; slot++) begin
        if (idle_check_on && bufstat.slot_idle[slot] && !idle_before[slot]) check_idle_slot(slot);
      end
      idle_before = bufstat.slot_idle;

      // responses
      if (syn_port.rsp_valid) begin
        if (syn_expect.size() == 0) begin
          check(1'b0, "unexpected syndrome port response");
        end else begin
          automatic expect_t expected = syn_expect.pop_front();
          check(expected.due == cycle, "syndrome port response late or early");
          check(syn_port.rsp_rdata === expected.data, $sformatf(
                "syndrome port read slot %0d slice %0d row %0d",
                expected.slot,
                expected.slice,
                expected.row
                ));
          // copy the word into the other slot, as a combine pass does
          if (expected.copy_to >= 0) begin
            cmb_queue.push_back('{1'b1, slot_t'(expected.copy_to), expected.slice, expected.row,
                                syn_port.rsp_rdata});
          end
        end
      end
      if (drain_port.rsp_valid) begin
        if (drain_expect.size() == 0) begin
          check(1'b0, "unexpected drain response");
        end else begin
          automatic expect_t expected = drain_expect.pop_front();
          check(expected.due == cycle, "drain response late or early");
          check(drain_port.rsp_rdata === expected.data, $sformatf(
                "drain read slot %0d slice %0d row %0d", expected.slot, expected.slice, expected.row
                ));
        end
      end
      pulses_since_reset += int'(stat.buf_rd);

      // reads see every earlier write
      if (syn_fire && !syn_port.req_write) begin
        syn_expect.push_back(
            '{cycle + BUF_RD_LAT, mem[syn_port.req_slot][syn_port.req_slice][syn_port.req_row],
            syn_port.req_slot, syn_port.req_slice, syn_port.req_row, syn_port_copy_to});
        reads_since_reset++;
      end
      if (drain_fire) begin
        drain_expect.push_back('{cycle + BUF_RD_LAT,
                               mem[drain_port.req_slot][drain_port.req_slice][drain_port.req_row],
                               drain_port.req_slot, drain_port.req_slice, drain_port.req_row, -1});
        reads_since_reset++;
      end
      if (cmb_fire) begin
        mem[cmb_port.req_slot][cmb_port.req_slice][cmb_port.req_row] = cmb_port.req_wdata;
        cmb_accepted++;
        if (syn_fire) cmb_beside_syn++;
      end
      if (cmb_port.req_valid && !cmb_port.req_ready) begin
        cmb_refused++;
        if (syn_fire && syn_port.req_slot == cmb_port.req_slot &&
            syn_port.req_slice == cmb_port.req_slice) begin
          cmb_refused_by_syn++;
        end
      end
      if (ing_fire) begin
        mem[ing_port.req_slot][ing_port.req_slice][ing_port.req_row] = ing_port.req_wdata;
      end
      if (syn_fire && syn_port.req_write) begin
        mem[syn_port.req_slot][syn_port.req_slice][syn_port.req_row] = syn_port.req_wdata;
      end
      // an idle buffer owes nothing, before this cycle's corrections count
      if (bufstat.slot_idle == '1) begin
        foreach (owed[i]) owed[i] = 0;
        col_held_valid = 1'b0;
        row_held_valid = 1'b0;
      end

      // note why the next cycle may refuse each stream
      // A port refuses once a second correction arrives behind one that its bank did not take,
      // because that bank's queue was full or the other stream held the bank.
      // the head of a stream is its last correction, or the one before while its port refuses
      col_head_bank = col_corr.ready ? col_held_bank : col_prev_bank;
      row_head_bank = row_corr.ready ? row_held_bank : row_prev_bank;
      if (col_fire) begin
        col_hold_cause = col_held_valid && (owed[col_held_bank] > QUEUE_DEPTH ||
            (row_held_valid && row_head_bank == col_held_bank));
      end else if (col_corr.ready) begin
        col_hold_cause = 1'b0;
      end
      if (row_fire) begin
        row_hold_cause = row_held_valid && (owed[row_held_bank] > QUEUE_DEPTH ||
            (col_held_valid && col_head_bank == row_held_bank));
      end else if (row_corr.ready) begin
        row_hold_cause = 1'b0;
      end
      if (col_fire) begin
        col_held_valid = 1'b1;
        col_prev_bank  = col_held_bank;
        col_held_bank  = col_corr.col[7:4];
      end
      if (row_fire) begin
        row_held_valid = 1'b1;
        row_prev_bank  = row_held_bank;
        row_held_bank  = row_corr.col[7:4];
      end

      if (col_fire) begin
        apply_correction('{col_corr.slot, col_corr.row, col_corr.col, col_corr.value});
        owed[col_corr.col[7:4]]++;
        corr_accepted++;
        col_accepted++;
      end
      if (row_fire) begin
        apply_correction('{row_corr.slot, row_corr.row, row_corr.col, row_corr.value});
        owed[row_corr.col[7:4]]++;
        corr_accepted++;
        row_accepted++;
      end
    end

    // reset, with a request on every port in the first cycle after it
    first_cycle <= 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= reset_left == 0;
      first_cycle <= reset_left == 0;
      ing_port.req_valid <= reset_left == 0;
      ing_port.req_write <= 1'b1;
      ing_port.req_slot <= first_ing.slot;
      ing_port.req_slice <= first_ing.slice;
      ing_port.req_row <= first_ing.row;
      ing_port.req_wdata <= first_ing.wdata;
      syn_port.req_valid <= reset_left == 0;
      syn_port.req_write <= 1'b0;
      syn_port.req_slot <= first_syn.slot;
      syn_port.req_slice <= first_syn.slice;
      syn_port.req_row <= first_syn.row;
      syn_port_copy_to <= -1;
      cmb_port.req_valid <= reset_left == 0;
      cmb_port.req_write <= 1'b1;
      cmb_port.req_slot <= first_cmb.slot;
      cmb_port.req_slice <= first_cmb.slice;
      cmb_port.req_row <= first_cmb.row;
      cmb_port.req_wdata <= first_cmb.wdata;
      drain_port.req_valid <= reset_left == 0;
      drain_port.req_write <= 1'b0;
      drain_port.req_slot <= first_drain.slot;
      drain_port.req_slice <= first_drain.slice;
      drain_port.req_row <= first_drain.row;
      col_corr.valid <= reset_left == 0;
      col_corr.slot <= first_col.slot;
      col_corr.row <= first_col.row;
      col_corr.col <= first_col.col;
      col_corr.value <= first_col.value;
      row_corr.valid <= 1'b0;
    end else begin
      drive_requests();
    end
  end

  // drive the next requests, holding each until accepted
  task automatic drive_requests();
    if (!ing_port.req_valid || ing_fire) begin
      automatic request_t request = '{1'b0, '0, '0, '0, '0};
      automatic logic valid = 1'b0;
      if (ing_queue.size() != 0) begin
        request = ing_queue.pop_front();
        valid   = 1'b1;
      end else if ($urandom_range(99) < ing_rate) begin
        request = random_port_request(1'b1);
        valid   = 1'b1;
      end
      ing_port.req_valid <= valid;
      ing_port.req_write <= 1'b1;
      ing_port.req_slot  <= request.slot;
      ing_port.req_slice <= request.slice;
      ing_port.req_row   <= request.row;
      ing_port.req_wdata <= request.wdata;
    end

    if (!syn_port.req_valid || syn_fire) begin
      automatic request_t request = '{1'b0, '0, '0, '0, '0};
      automatic logic valid = 1'b0;
      automatic int copy_to = -1;
      if (syn_queue.size() != 0) begin
        request = syn_queue.pop_front();
        copy_to = syn_copy_to.pop_front();
        valid   = 1'b1;
      end else if ($urandom_range(99) < syn_rate) begin
        request = random_port_request(1'b1);
        valid   = 1'b1;
      end
      syn_port_copy_to   <= copy_to;
      syn_port.req_valid <= valid;
      syn_port.req_write <= request.write;
      syn_port.req_slot  <= request.slot;
      syn_port.req_slice <= request.slice;
      syn_port.req_row   <= request.row;
      syn_port.req_wdata <= request.wdata;
    end

    if (!cmb_port.req_valid || cmb_fire) begin
      automatic request_t request = '{1'b1, '0, '0, '0, '0};
      automatic logic valid = 1'b0;
      if (cmb_queue.size() != 0) begin
        request = cmb_queue.pop_front();
        valid   = 1'b1;
      end else if ($urandom_range(99) < cmb_rate) begin
        request = random_port_request(1'b1);
        valid   = 1'b1;
      end
      cmb_port.req_valid <= valid;
      cmb_port.req_write <= 1'b1;
      cmb_port.req_slot  <= request.slot;
      cmb_port.req_slice <= request.slice;
      cmb_port.req_row   <= request.row;
      cmb_port.req_wdata <= request.wdata;
    end

    if (!drain_port.req_valid || drain_fire) begin
      automatic request_t request = '{1'b0, '0, '0, '0, '0};
      automatic logic valid = 1'b0;
      if (drain_queue.size() != 0) begin
        request = drain_queue.pop_front();
        valid   = 1'b1;
      end else if ($urandom_range(99) < drain_rate) begin
        request = random_port_request(1'b0);
        valid   = 1'b1;
      end
      drain_port.req_valid <= valid;
      drain_port.req_write <= 1'b0;
      drain_port.req_slot  <= request.slot;
      drain_port.req_slice <= request.slice;
      drain_port.req_row   <= request.row;
      drain_port.req_wdata <= request.wdata;
    end

    if (!col_corr.valid || col_fire) begin
      automatic correction_t correction = '{'0, '0, '0, '0};
      automatic logic valid = 1'b0;
      if (col_queue.size() != 0) begin
        correction = col_queue.pop_front();
        valid = 1'b1;
      end else if ($urandom_range(99) < corr_rate) begin
        correction = random_correction();
        valid = 1'b1;
      end
      col_corr.valid <= valid;
      col_corr.slot  <= correction.slot;
      col_corr.row   <= correction.row;
      col_corr.col   <= correction.col;
      col_corr.value <= correction.value;
    end

    if (!row_corr.valid || row_fire) begin
      automatic correction_t correction = '{'0, '0, '0, '0};
      automatic logic valid = 1'b0;
      if (row_queue.size() != 0) begin
        correction = row_queue.pop_front();
        valid = 1'b1;
      end else if ($urandom_range(99) < corr_rate) begin
        correction = random_correction();
        valid = 1'b1;
      end
      row_corr.valid <= valid;
      row_corr.slot  <= correction.slot;
      row_corr.row   <= correction.row;
      row_corr.col   <= correction.col;
      row_corr.value <= correction.value;
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      watchdog_expired();
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic stop_random();
    ing_rate   = 0;
    syn_rate   = 0;
    cmb_rate   = 0;
    drain_rate = 0;
    corr_rate  = 0;
  endtask

  // wait for the stimulus queues and every outstanding transfer to finish
  task automatic wait_quiet();
    int waited = 0;
    while (ing_queue.size() != 0 || syn_queue.size() != 0 || cmb_queue.size() != 0 ||
           drain_queue.size() != 0 || col_queue.size() != 0 || row_queue.size() != 0 ||
           ing_port.req_valid || syn_port.req_valid || cmb_port.req_valid ||
           drain_port.req_valid || col_corr.valid || row_corr.valid ||
           syn_expect.size() != 0 || drain_expect.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT * 4) begin
        $fatal(1, "buf: traffic did not drain (%0d %0d %0d %0d %0d %0d, %b%b%b%b%b%b, %0d %0d)",
               ing_queue.size(), syn_queue.size(), cmb_queue.size(), drain_queue.size(),
               col_queue.size(), row_queue.size(), ing_port.req_valid, syn_port.req_valid,
               cmb_port.req_valid, drain_port.req_valid, col_corr.valid, row_corr.valid,
               syn_expect.size(), drain_expect.size());
      end
    end
  endtask

  task automatic wait_slot_idle(input int slot);
    int waited = 0;
    @(posedge clk);
    while (!bufstat.slot_idle[slot]) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "buf: corrections of slot %0d never went idle", slot);
    end
  endtask

  task automatic wait_corr_idle();
    int waited = 0;
    @(posedge clk);
    while (bufstat.slot_idle != '1) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "buf: corrections never went idle");
    end
  endtask

  // every read pulse paid once the ports go quiet
  task automatic check_read_count();
    wait_quiet();
    wait_cycles(8);
    while (stat.buf_rd != '0) @(posedge clk);
    wait_cycles(2);
    check(pulses_since_reset == reads_since_reset, $sformatf(
          "read pulses %0d for %0d reads", pulses_since_reset, reads_since_reset));
  endtask

  task automatic fill_all();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int row = 0; row < NUM_ROWS; row++) begin
          ing_queue.push_back('{1'b1, slot_t'(slot), slice_t'(slice), row_t'(row), random_word()});
        end
      end
    end
    wait_quiet();
  endtask

  task automatic fill_correction_rows();
    for (int slot = CORR_SLOT_FIRST; slot < NUM_SLOTS; slot++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int row = 0; row < CORR_ROWS; row++) begin
          ing_queue.push_back('{1'b1, slot_t'(slot), slice_t'(slice), row_t'(row), random_word()});
        end
      end
    end
    wait_quiet();
  endtask

  // read every word back, alternating the two read ports
  task automatic read_back_all();
    int count = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int row = 0; row < NUM_ROWS; row++) begin
          request_t request = '{1'b0, slot_t'(slot), slice_t'(slice), row_t'(row), '0};
          if (count % 2 == 0) begin
            drain_queue.push_back(request);
          end else begin
            syn_queue.push_back(request);
            syn_copy_to.push_back(-1);
          end
          count++;
        end
      end
    end
    wait_quiet();
  endtask

  task automatic random_traffic(input int cycles, input int mode);
    ing_rate   = 30;
    syn_rate   = 50;
    cmb_rate   = 30;
    drain_rate = 50;
    corr_rate  = 40;
    burst_mode = 0;
    for (int i = 0; i < cycles; i += 200) begin
      if (mode != 0 && $urandom_range(2) != 0) begin
        burst_mode = $urandom_range(2, 1);
        burst_base = '{
            slot_t'($urandom_range(NUM_SLOTS - 1, CORR_SLOT_FIRST)),
            row_t'($urandom_range(CORR_ROWS - 1)),
            col_t'($urandom_range(NUM_COLS - 1)),
            8'h00
        };
      end else begin
        burst_mode = 0;
      end
      wait_cycles(200);
    end
    stop_random();
    burst_mode = 0;
    wait_quiet();
  endtask

  // read every word of one slot through the syndrome port and write it into another through
  // the combine port, as a combine pass does, with random ingest writes beside it
  task automatic combine_copy(input int source, input int target, input int ingest_rate);
    int accepted_before = cmb_accepted;
    int beside_before = cmb_beside_syn;
    int refused_before = cmb_refused;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        syn_queue.push_back('{1'b0, slot_t'(source), slice_t'(slice), row_t'(row), '0});
        syn_copy_to.push_back(target);
      end
    end
    ing_rate = ingest_rate;
    while (syn_queue.size() != 0) @(posedge clk);
    ing_rate = 0;
    wait_quiet();
    wait_cycles(4);
    check(cmb_accepted - accepted_before == NUM_SLICES * NUM_ROWS, $sformatf(
          "%0d combine writes for %0d words", cmb_accepted - accepted_before, NUM_SLICES * NUM_ROWS
          ));
    copy_beside_syn = cmb_beside_syn - beside_before;
    if (ingest_rate == 0) begin
      check(cmb_refused == refused_before, $sformatf(
            "%0d combine writes refused beside reads of another slot", cmb_refused - refused_before
            ));
      check(cmb_beside_syn - beside_before >= NUM_SLICES * NUM_ROWS - 8, $sformatf(
            "%0d of %0d combine writes beside a syndrome read",
            cmb_beside_syn - beside_before,
            NUM_SLICES * NUM_ROWS
            ));
    end
  endtask

  int accepted_before;
  int col_before;
  int row_before;

  initial begin
    unit_start("buf");
    void'($urandom(seed));
    ing_port.req_valid = 1'b0;
    ing_port.req_write = 1'b1;
    ing_port.req_slot = '0;
    ing_port.req_slice = '0;
    ing_port.req_row = '0;
    ing_port.req_wdata = '0;
    syn_port.req_valid = 1'b0;
    syn_port.req_write = 1'b0;
    syn_port.req_slot = '0;
    syn_port.req_slice = '0;
    syn_port.req_row = '0;
    syn_port.req_wdata = '0;
    cmb_port.req_valid = 1'b0;
    cmb_port.req_write = 1'b1;
    cmb_port.req_slot = '0;
    cmb_port.req_slice = '0;
    cmb_port.req_row = '0;
    cmb_port.req_wdata = '0;
    drain_port.req_valid = 1'b0;
    drain_port.req_write = 1'b0;
    drain_port.req_slot = '0;
    drain_port.req_slice = '0;
    drain_port.req_row = '0;
    drain_port.req_wdata = '0;
    col_corr.valid = 1'b0;
    col_corr.slot = '0;
    col_corr.row = '0;
    col_corr.col = '0;
    col_corr.value = '0;
    row_corr.valid = 1'b0;
    row_corr.slot = '0;
    row_corr.row = '0;
    row_corr.col = '0;
    row_corr.value = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    // fill every word through ingest
    fill_all();
    read_back_all();
    check_read_count();
    idle_check_on = 1'b1;
    report("fill and read back");

    // random traffic on all ports
    random_traffic(20_000, 0);
    wait_corr_idle();
    read_back_all();
    report("random traffic");

    // random traffic with bursts to one word and one bank
    random_traffic(30_000, 1);
    wait_corr_idle();
    read_back_all();
    check_read_count();
    report("bursts to one word and one bank");

    // a slot turns busy while a correction of it is pending
    col_queue.push_back('{slot_t'(4), row_t'(5), col_t'(33), 8'h5a});
    @(posedge clk);
    while (!col_corr.valid || !col_corr.ready) @(posedge clk);
    @(posedge clk);
    check(!bufstat.slot_idle[4] && bufstat.slot_idle[3:0] == '1 && bufstat.slot_idle[5],
          "slot idle bits wrong with one correction queued");
    wait_corr_idle();
    report("slot idle");

    // Per-slot idle: ingest holds bank 3 of slot 5, so slot 5 stays pending there while slot 4
    // drains in bank 5 and reads back corrected.
    for (int i = 0; i < 2000; i++) begin
      ing_queue.push_back('{1'b1, slot_t'(5), slice_t'(3), row_t'(CORR_ROWS + (i % CORR_ROWS)),
                          random_word()});
    end
    for (int i = 0; i < 20; i++) begin
      col_queue.push_back('{slot_t'(5), row_t'(i), col_t'(48 + (i % 16)), gf_t'(i + 1)});
      row_queue.push_back('{slot_t'(4), row_t'(i), col_t'(80 + (i % 16)), gf_t'(i + 2)});
    end
    wait_cycles(20);
    check(!bufstat.slot_idle[5] && !bufstat.slot_idle[4], "slot idle with corrections queued");
    wait_slot_idle(4);
    check(ing_queue.size() > 0, "ingest stopped before slot 4 went idle");
    check(!bufstat.slot_idle[5], "slot 5 idle behind a busy macro");
    check(bufstat.slot_idle[3:0] == '1, "slot without corrections reported busy");
    for (int row = 0; row < 20; row++) begin
      drain_queue.push_back('{1'b0, slot_t'(4), slice_t'(5), row_t'(row), '0});
    end
    wait_slot_idle(5);
    wait_quiet();
    read_back_all();
    report($sformatf("per-slot idle, %0d idle slots compared with the model", idle_checks));

    // queue depth: ingest holds the macro, so exactly one queue fills
    accepted_before = corr_accepted;
    for (int i = 0; i < 2000; i++) begin
      ing_queue.push_back('{1'b1, slot_t'(5), slice_t'(3), row_t'(CORR_ROWS + (i % CORR_ROWS)),
                          random_word()});
    end
    for (int i = 0; i < 40; i++) begin
      col_queue.push_back('{slot_t'(5), row_t'(i), col_t'(48 + (i % 16)), gf_t'(i + 1)});
    end
    wait_cycles(200);
    check(corr_accepted - accepted_before == QUEUE_DEPTH + 2, $sformatf(
          "%0d corrections queued and held behind a busy macro", corr_accepted - accepted_before));
    check(!col_corr.ready && col_corr.valid, "correction ready with its queue full");
    wait_quiet();
    wait_corr_idle();
    check(corr_accepted - accepted_before == 40, "queued corrections lost");
    read_back_all();
    report("queue depth and back-pressure");

    // both correction streams on one bank share it
    col_before = col_accepted;
    row_before = row_accepted;
    for (int i = 0; i < 100; i++) begin
      col_queue.push_back('{slot_t'(4), row_t'(i), col_t'(160 + (i % 15)), gf_t'(i + 3)});
      row_queue.push_back('{slot_t'(4), row_t'(i), col_t'(160 + ((i + 7) % 15)), gf_t'(i + 9)});
    end
    wait_cycles(150);
    check(col_accepted - col_before > 20 && row_accepted - row_before > 20, $sformatf(
          "round robin starved a stream (%0d, %0d)",
          col_accepted - col_before,
          row_accepted - row_before
          ));
    wait_quiet();
    wait_corr_idle();
    read_back_all();
    report("column and row streams on one bank");

    // combine copies beside reads of the source, alone and with ingest writes
    combine_copy(0, 1, 0);
    read_back_all();
    report(
        $sformatf(
        "combine copy alone, %0d of %0d writes beside reads", copy_beside_syn, NUM_SLICES * NUM_ROWS
        ));
    combine_copy(2, 3, 40);
    read_back_all();
    combine_copy(3, 0, 90);
    read_back_all();
    check_read_count();
    report($sformatf("combine copies with ingest, %0d writes refused", cmb_refused));

    // combine writes mixed with every port and corrections
    random_traffic(20_000, 1);
    wait_corr_idle();
    read_back_all();
    check_read_count();
    check(cmb_refused_by_syn > 0, "no combine write met a syndrome read on its macro");
    report($sformatf(
           "combine writes in random traffic, %0d refused for the syndrome pass", cmb_refused_by_syn
           ));

    // reset in mid-traffic, then a request on every port in the first cycle after it
    for (int round = 0; round < 3; round++) begin
      ing_rate   = 30;
      syn_rate   = 50;
      cmb_rate   = 30;
      drain_rate = 50;
      corr_rate  = 60;
      wait_cycles($urandom_range(3000, 500));
      first_ing   = '{1'b1, slot_t'(0), slice_t'(round), row_t'(round), random_word()};
      first_syn   = '{1'b0, slot_t'(1), slice_t'(round), row_t'(7), '0};
      first_drain = '{1'b0, slot_t'(2), slice_t'(round), row_t'(9), '0};
      first_cmb   = '{1'b1, slot_t'(3), slice_t'(round), row_t'(11), random_word()};
      first_col   = '{slot_t'(4), row_t'(round), col_t'(17), 8'h81};
      reset_left  = $urandom_range(5, 2);
      stop_random();
      ing_queue.delete();
      syn_queue.delete();
      syn_copy_to.delete();
      cmb_queue.delete();
      drain_queue.delete();
      col_queue.delete();
      row_queue.delete();
      while (reset_left != 0 || rst_n != 1'b1) @(posedge clk);
      wait_cycles(2);
      wait_quiet();
      wait_corr_idle();

      // corrections cut by the reset leave their rows undefined, so rewrite them
      fill_correction_rows();
      idle_check_on = 1'b1;
      read_back_all();
      check_read_count();
      report($sformatf("reset in mid-traffic, round %0d", round));
    end

    // traffic after the resets
    random_traffic(20_000, 1);
    wait_corr_idle();
    read_back_all();
    check_read_count();
    report("random traffic after reset");

    unit_finish();
  end

endmodule
