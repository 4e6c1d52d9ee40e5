// Write-path test environment

class sam_wr_env;
  sam_tb_cfg cfg;
  sam_wr_cfg wcfg;
  virtual sam_tb_if vif;
  sam_apb_driver apb;
  sam_wr_host host;
  sam_wr_channel channel;

  // framed blocks and the rows seen before their block was framed
  int framed[$];
  longint unsigned framed_time[$];
  sam_wr_row waiting[$];
  int next_number;
  bit number_known;

  // row in flight on wr
  bit row_open;
  logic [TUSER_W-1:0] row_user;
  longint unsigned row_first;
  logic [127:0] row_beats[$];
  int row_index;
  longint unsigned row0_times[$];

  // descriptor and host data in flight
  logic [63:0] sts_beats[$];
  longint unsigned sts_first;
  logic [63:0] first_record[2];
  int write_descs;
  int read_descs;
  int records;
  logic [DESC_W-1:0] read_desc_q[$];
  logic [127:0] hout_beats[$];
  logic [127:0] hout_blocks[$][$];

  // port observations
  longint unsigned hin_beats;
  longint unsigned wr_beats;
  longint unsigned wr_bytes;
  longint unsigned rd_beats_write_mode;
  bit expect_write_mode;
  bit count_rd_discard;
  longint unsigned read_mode_seen;
  longint unsigned hin_ready_first;
  longint unsigned vfy_ready_first;
  int rows_checked;
  int rows_bad;
  int rewrites_seen;
  longint unsigned rewrite_times[$];
  longint unsigned last_desc_time;
  int resets;
  int blocks_lost_to_reset;

  // actions at the last beat of a block, by the order in which blocks start since the test began
  int starts_total;
  wr_edge_e edge_kind;
  int edge_offset;
  int edge_done[3];
  bit edge_mode_done;

  function new(sam_tb_cfg cfg, virtual sam_tb_if vif, sam_apb_driver apb);
    this.cfg = cfg;
    this.vif = vif;
    this.apb = apb;
    wcfg = new();
    host = new(vif, wcfg);
    channel = new(vif, wcfg);
  endfunction

  // -------------------------------------------------------------------------------------------
  // monitors

  function void check_row_bytes(sam_wr_row item, int handle);
    int wrong;
    int first_col;
    wrong = 0;
    first_col = -1;
    for (int c = 0; c < NUM_COLS; c++) begin
      if (int'(item.bytes[c]) != sm_sent_byte(handle, item.row, c)) begin
        wrong++;
        if (first_col < 0) first_col = c;
      end
    end
    rows_checked++;
    if (wrong > 0) begin
      rows_bad++;
      sam_report::fail($sformatf(
                       "block %0d row %0d%s: %0d bytes differ from the encoded row, first at column %0d (%02h, model %02h)",
                       item.number,
                       item.row,
                       item.rewrite ? " (rewrite)" : "",
                       wrong,
                       first_col,
                       item.bytes[first_col],
                       sm_sent_byte(handle, item.row, first_col)
                       ));
    end else sam_report::pass("row content");
  endfunction

  // a block framed by the host model meets its rows
  function void framed_block(int handle);
    int index;
    framed.push_back(handle);
    framed_time.push_back(cycle_now);
    index = framed.size() - 1;
    if (wcfg.measure_rate || cfg.verbose > 0 || index % 4 == 0 || sm_wr_host_flags(handle) != 0) begin
      sam_report::note($sformatf("host: block %0d framed%s", index, sm_wr_host_flags(handle) != 0 ?
                                 $sformatf(", framing flags %0d", sm_wr_host_flags(handle)) : ""));
    end
    if (index < sm_wr_blocks()) begin
      sm_wr_set_handle(index, handle);
      for (int i = 0; i < waiting.size(); i++) begin
        if (waiting[i].index == index) begin
          check_row_bytes(waiting[i], handle);
          waiting.delete(i);
          i--;
        end
      end
    end
  endfunction

  function void sample_hin();
    if (vif.hin_tready && hin_ready_first == 0) hin_ready_first = cycle_now;
    if (vif.hin_tvalid && vif.hin_tready) begin
      int handle;
      if (cycle_now <= read_mode_seen) sam_report::fail("hin beat taken in read mode");
      hin_beats++;
      handle = sm_wr_host_beat(vif.hin_tdata, int'(vif.hin_tkeep), int'(vif.hin_tlast));
      if (handle >= 0) framed_block(handle);
    end
  endfunction

  function void row_start();
    int number;
    int row;
    bit rewrite;
    number = int'(row_user[TU_BLOCK_LSB+:16]);
    row = int'(row_user[TU_ROW_LSB+:8]);
    rewrite = row_user[TU_FLAG_BIT];
    sam_report::check(int'(row_user[TU_TRACK_LSB+:5]) == row % NUM_TRACKS, $sformatf(
                      "block %0d row %0d leaves on track %0d", number, row, row_user[TU_TRACK_LSB+:5]));
    if (!rewrite && row == 0) begin
      int index;
      int handle;
      if (number_known) begin
        sam_report::check(number == next_number, $sformatf(
                          "new block numbered %0d, %0d expected", number, next_number));
      end
      next_number = (number + 1) % 65536;
      number_known = 1'b1;
      index = sm_wr_blocks();
      handle = index < framed.size() ? framed[index] : -1;
      void'(sm_wr_block_start(number, handle));
      channel.plan_block(index, index == wcfg.blocks - 1 + (wcfg.long_block >= 0 ? 1 : 0));
      row0_times.push_back(cycle_now);
      if (edge_planned(starts_total)) channel.arm_edge(number);
      starts_total++;
      if (cfg.verbose > 0 || index % 4 == 0 || wcfg.measure_rate)
        sam_report::note($sformatf("wr: block %0d (index %0d) starts", number, index));
    end
    if (rewrite) begin
      rewrites_seen++;
      rewrite_times.push_back(cycle_now);
    end
    row_index = sm_wr_find(number);
    void'(sm_wr_row_sent(number, row, int'(rewrite), longint'(cycle_now)));
    sam_wr_drain_model();
  endfunction

  // the action planned for the block that starts in this order, if any
  function bit edge_planned(int order);
    for (int i = 0; i + 1 < wcfg.edge_flush.size(); i += 2) begin
      if (wcfg.edge_flush[i] != order) continue;
      edge_kind = EDGE_FLUSH;
      edge_offset = wcfg.edge_flush[i+1];
      return 1'b1;
    end
    for (int i = 0; i + 1 < wcfg.edge_reset.size(); i += 2) begin
      if (wcfg.edge_reset[i] != order) continue;
      edge_kind = EDGE_RESET;
      edge_offset = wcfg.edge_reset[i+1];
      return 1'b1;
    end
    if (wcfg.mode_test && wcfg.edge_mode > -100 && order == wcfg.blocks - 1) begin
      edge_kind = EDGE_MODE;
      edge_offset = wcfg.edge_mode;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void row_end();
    sam_wr_row item;
    int handle;
    item = new();
    item.number = int'(row_user[TU_BLOCK_LSB+:16]);
    item.row = int'(row_user[TU_ROW_LSB+:8]);
    item.rewrite = row_user[TU_FLAG_BIT];
    item.index = row_index;
    for (int c = 0; c < NUM_COLS; c++) begin
      item.bytes[c] = c / SLICE_COLS < row_beats.size() ? row_beats[c/SLICE_COLS][8*(c%SLICE_COLS)+:8] : 8'h00;
    end
    sam_report::check(row_beats.size() == BEATS_PER_ROW, $sformatf(
                      "block %0d row %0d has %0d beats", item.number, item.row, row_beats.size()));
    sm_wr_row_end(item.number, longint'(cycle_now));
    sam_wr_drain_model();
    handle = sm_wr_handle(row_index);
    if (handle >= 0) check_row_bytes(item, handle);
    else waiting.push_back(item);
    channel.written(item);
  endfunction

  function void sample_wr();
    if (!vif.wr_tvalid) return;
    if (cycle_now <= read_mode_seen) sam_report::fail("wr beat offered in read mode");
    if (!row_open) begin
      row_open = 1'b1;
      row_user = vif.wr_tuser;
      row_first = cycle_now;
      row_beats.delete();
      row_start();
    end
    if (vif.wr_tready) begin
      int beat;
      beat = row_beats.size();
      wr_beats++;
      wr_bytes += longint'($countones(vif.wr_tkeep));
      if (vif.wr_tuser != row_user || vif.wr_tkeep != (beat == BEATS_PER_ROW - 1 ? 16'h7FFF : 16'hFFFF)
          || vif.wr_tlast != (beat == BEATS_PER_ROW - 1)) begin
        sam_report::fail($sformatf(
                         "wr beat %0d of block %0d row %0d: TUSER %08h (first %08h), TKEEP %04h, TLAST %0d",
                         beat,
                         row_user[TU_BLOCK_LSB+:16],
                         row_user[TU_ROW_LSB+:8],
                         vif.wr_tuser,
                         row_user,
                         vif.wr_tkeep,
                         vif.wr_tlast
                         ));
      end
      row_beats.push_back(vif.wr_tdata);
      if (vif.wr_tlast || row_beats.size() == BEATS_PER_ROW) begin
        row_end();
        row_open = 1'b0;
      end
    end
  endfunction

  function void descriptor_done();
    logic [DESC_W-1:0] desc;
    desc = '0;
    foreach (sts_beats[i]) desc[64*i+:64] = sts_beats[i];
    sam_report::check(sts_beats.size() == DESC_BEATS, $sformatf(
                      "descriptor of %0d beats", sts_beats.size()));
    if (records == 0) begin
      first_record[0] = sts_beats[0];
      first_record[1] = sts_beats.size() > 1 ? sts_beats[1] : 64'h0;
    end
    records++;
    last_desc_time = cycle_now;
    if (desc[DB_WRITE]) begin
      int index;
      int failed_before;
      failed_before = sam_report::failed;
      index = sm_wr_descriptor(desc, longint'(sts_first));
      sam_wr_drain_model();
      write_descs++;
      if (cfg.verbose > 0 || desc[WB_FULL_REWRITE] || write_descs % 4 == 1 || sam_report::failed != failed_before) begin
        sam_report::note($sformatf(
                         "sts: block %0d %s%s, %0d rewrites, %0d verify bad%s",
                         desc[15:0],
                         desc[WB_DONE] ? "done" : "",
                         desc[WB_FULL_REWRITE] ? $sformatf(
                             "full rewrite (overflow %0d, retry %0d, deadline %0d)",
                             desc[WB_OVERFLOW],
                             desc[WB_RETRY],
                             desc[WB_DEADLINE]
                         ) : "",
                         desc[WB_REWRITES_LSB+:10],
                         desc[WB_VFY_BAD_LSB+:10],
                         desc[WB_HOST_SHORT+:3] != 0 ? $sformatf(", host flags %0d", desc[WB_HOST_SHORT+:3]) : ""
                         ));
      end
    end else begin
      read_descs++;
      read_desc_q.push_back(desc);
    end
    sts_beats.delete();
  endfunction

  function void sample_sts();
    if (vif.sts_tvalid && vif.sts_tready) begin
      if (sts_beats.size() == 0) sts_first = cycle_now;
      sts_beats.push_back(vif.sts_tdata);
      if (vif.sts_tlast || sts_beats.size() == DESC_BEATS) begin
        if (vif.sts_tlast != (sts_beats.size() == DESC_BEATS)) sam_report::fail("sts TLAST misplaced");
        descriptor_done();
      end
    end
  endfunction

  function void sample_hout();
    if (vif.hout_tvalid && vif.hout_tready) begin
      hout_beats.push_back(vif.hout_tdata);
      if (vif.hout_tlast || hout_beats.size() == HOST_BEATS) begin
        hout_blocks.push_back(hout_beats);
        hout_beats.delete();
      end
    end
  endfunction

  function void sample_rd();
    if (vif.rd_tvalid && vif.rd_tready && count_rd_discard) rd_beats_write_mode++;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.vfy_tready && vfy_ready_first == 0) vfy_ready_first = cycle_now;
      sample_hin();
      sample_wr();
      sample_sts();
      sample_hout();
      sample_rd();
      sm_wr_advance(longint'(cycle_now));
      sam_wr_drain_model();
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // registers and modes

  task set_mode(bit write, bit wait_for_it = 1'b1);
    logic [31:0] status;
    longint unsigned start;
    apb.write(REG_CTRL, {31'h0, write});
    if (!wait_for_it) return;
    start = cycle_now;
    do begin
      // a read returns the state of its setup phase, one cycle before it ends
      apb.read(REG_STATUS, status);
      if (!status[4]) read_mode_seen = cycle_now - 1;
      if (cycle_now - start > 400000) begin
        sam_report::fail($sformatf("STATUS.MODE_ACTIVE not %0d after %0d cycles", write, cycle_now - start));
        return;
      end
    end while (status[4] != write);
    expect_write_mode = write;
    sam_report::note($sformatf("%s mode active after %0d cycles", write ? "write" : "read", cycle_now - start));
  endtask

  task read_counter(logic [11:0] addr, output longint value);
    logic [31:0] word;
    apb.read(addr, word);
    value = longint'(word);
  endtask

  task check_range(logic [11:0] addr, string name, longint lo, longint hi);
    longint value;
    read_counter(addr, value);
    sam_report::check(value >= lo && value <= hi, lo == hi ? $sformatf(
                      "%s reads %0d, model %0d", name, value, lo) : $sformatf(
                      "%s reads %0d, model %0d to %0d", name, value, lo, hi));
  endtask

  // reset values and write rules of the write-path registers
  task check_write_registers();
    logic [31:0] value;
    logic [31:0] want[logic [11:0]];
    bit error;
    want[WREG_WR_BLOCK] = 0;
    want[WREG_RETRY] = RETRY_DEFAULT;
    want[WREG_VFY_TIMEOUT] = VFY_TIMEOUT_DEFAULT;
    want[WREG_HOLD] = HOLD_DEFAULT;
    for (logic [11:0] addr = WREG_CNT_WR_BLOCKS; addr < WREG_WR_END; addr += 4) want[addr] = 0;
    want[WREG_FLAG_LIMIT] = FLAG_LIMIT_DEFAULT;
    want[WREG_RETAIN] = RETAIN_ENABLE_DEFAULT;
    want[WREG_DECODE] = 2;
    want[WREG_ACCUM] = ACCUM_ENABLE_DEFAULT;
    foreach (want[addr]) begin
      apb.read(addr, value);
      sam_report::check(value == want[addr], $sformatf(
                        "register %03h resets to %0d, reads %0d", addr, want[addr], value));
    end
    apb.access(1'b0, WREG_WR_END, 0, 0, value, error);
    sam_report::check(error, "PSLVERR for a read at 0x0F4");
    apb.write(WREG_RETRY, 0);
    apb.read(WREG_RETRY, value);
    sam_report::check(value == 1, $sformatf("RETRY write of 0 stores 1, reads %0d", value));
    apb.write(WREG_VFY_TIMEOUT, 100);
    apb.read(WREG_VFY_TIMEOUT, value);
    sam_report::check(value == VFY_TIMEOUT_MIN, $sformatf(
                      "VFY_TIMEOUT write of 100 stores 4096, reads %0d", value));
    apb.write(WREG_RETRY, RETRY_DEFAULT);
    apb.write(WREG_VFY_TIMEOUT, VFY_TIMEOUT_DEFAULT);
  endtask

  task configure();
    if (wcfg.retry >= 0) apb.write(WREG_RETRY, wcfg.retry);
    if (wcfg.vfy_timeout >= 0) apb.write(WREG_VFY_TIMEOUT, wcfg.vfy_timeout);
    if (wcfg.deadline >= 0) apb.write(REG_DEADLINE, wcfg.deadline);
    if (wcfg.wr_block >= 0) write_wr_block(wcfg.wr_block);
    apb.write(REG_IRQ_EN, (1 << IRQ_RECORD) | (1 << WIRQ_FULL_REWRITE) | (1 << WIRQ_HOST_ERR));
    sm_wr_config(wcfg.retry_value(), wcfg.timeout_value(), wcfg.deadline_value(), wcfg.margin);
  endtask

  // the next block takes this number; written while the encoder is idle
  task write_wr_block(int number);
    logic [31:0] value;
    apb.write(WREG_WR_BLOCK, number);
    next_number = number;
    number_known = 1'b1;
    apb.read(WREG_WR_BLOCK, value);
    sam_report::check(value[15:0] == 16'(number), $sformatf("WR_BLOCK reads %0d after a write of %0d",
                                                             value[15:0], number));
  endtask

  // -------------------------------------------------------------------------------------------
  // reset

  function void forget_traffic();
    row_open = 1'b0;
    row_beats.delete();
    sts_beats.delete();
    hout_beats.delete();
    waiting.delete();
    framed.delete();
    framed_time.delete();
    channel.clear();
    sm_wr_reset(RETRY_DEFAULT, VFY_TIMEOUT_DEFAULT, DEADLINE_DEFAULT, wcfg.margin);
    next_number = 0;
    number_known = 1'b1;
    expect_write_mode = 1'b0;
    records = 0;
    read_mode_seen = cycle_now + 2;
    hub.reset();
  endfunction

  // Drop the offered transfers in the cycle reset starts, because a TVALID may only fall
  // without its handshake while reset is low.
  task pulse_reset(int cycles);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    vif.hin_tvalid <= 1'b0;
    vif.vfy_tvalid <= 1'b0;
    @(posedge vif.clk);
    forget_traffic();
    repeat (cycles > 1 ? cycles - 1 : 0) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  // false flags on good read bytes, and lane 15 of beat 10 always, when flags are asked for
  function logic [SLICE_COLS-1:0] rd_flags(int beat);
    logic [SLICE_COLS-1:0] value;
    value = '0;
    if (wcfg.rd_flag_pct <= 0) return value;
    for (int k = 0; k < SLICE_COLS; k++) value[k] = sam_rand::chance(wcfg.rd_flag_pct);
    if (beat == BEATS_PER_ROW - 1) value[SLICE_COLS-1] = 1'b1;
    return value;
  endfunction

  // one row of a block on rd, one beat per cycle
  task rd_row(int handle, int number, int row, bit raw = 1'b0);
    logic [TUSER_W-1:0] user;
    user = '0;
    user[TU_TRACK_LSB+:5] = 5'(row % NUM_TRACKS);
    user[TU_ROW_LSB+:8] = 8'(row);
    user[TU_BLOCK_LSB+:16] = 16'(number);
    for (int b = 0; b < BEATS_PER_ROW; b++) begin
      logic [127:0] data;
      data = '0;
      for (int k = 0; k < SLICE_COLS; k++) begin
        if (16 * b + k < NUM_COLS)
          data[8*k+:8] = 8'(raw ? sm_get_byte(handle, row, 16 * b + k) : sm_sent_byte(handle, row, 16 * b + k));
      end
      vif.rd_tvalid <= 1'b1;
      vif.rd_tdata  <= data;
      vif.rd_tkeep  <= b == BEATS_PER_ROW - 1 ? 16'h7FFF : 16'hFFFF;
      vif.rd_tlast  <= b == BEATS_PER_ROW - 1;
      vif.rd_tuser  <= {rd_flags(b), user};
      @(posedge vif.clk);
    end
    vif.rd_tvalid <= 1'b0;
    vif.rd_tlast  <= 1'b0;
  endtask

  // Reset in mid-write, then an access on every port in the first cycle after it. The mode is
  // read after reset, so hin and vfy must hold their offered transfers off.
  task mid_write_reset();
    sam_report::note($sformatf(
                     "reset in mid-write: host block %0d beat %0d, %0d blocks awaiting descriptors, %0d verify rows pending",
                     host.block_now, host.beat_now, sm_wr_pending(), channel.pending.size()));
    blocks_lost_to_reset += sm_wr_pending();
    resets++;
    // start reset before the agents let go of their transfers
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    host.abort = 1'b1;
    channel.abort = 1'b1;
    pulse_reset(8);
    host.abort = 1'b0;
    channel.abort = 1'b0;
    after_reset();
  endtask

  // The first cycle after reset: a stray verify row, a read row and an APB access on every port.
  // The mode is read after reset, so hin and vfy must hold their offered transfers off.
  task after_reset();
    logic [31:0] rdata;
    bit error;
    sam_vfy_item stray;
    int junk;

    // a stray verify row of a block never written
    stray = new();
    stray.number = 40000;
    stray.row = 3;
    stray.due = 0;
    stray.fault = VFY_EXACT;
    junk = sm_block_new(40000);
    for (int c = 0; c < NUM_COLS; c++) stray.bytes[c] = 8'(sm_sent_byte(junk, 3, c));
    fork
      channel.play(stray);
    join_none
    fork
      apb.access(1'b0, REG_ID, 32'h0, 4'h0, rdata, error, 1'b1);
      rd_row(junk, 40001, 0);
      begin
        @(posedge vif.clk);
        sam_report::check(
            vif.rst_n && vif.rd_tvalid && vif.rd_tready && vif.psel && !vif.penable && vif.pready
            && vif.hout_tready && vif.sts_tready && !vif.wr_tvalid,
            $sformatf(
            "first cycle after reset: rd %0d/%0d, APB setup %0d ready %0d, hout %0d sts %0d wr valid %0d",
            vif.rd_tvalid,
            vif.rd_tready,
            vif.psel,
            vif.pready,
            vif.hout_tready,
            vif.sts_tready,
            vif.wr_tvalid
            ));
        sam_report::check(vif.hin_tvalid && !vif.hin_tready && vif.vfy_tvalid && !vif.vfy_tready, $sformatf(
                          "first cycle after reset in read mode: hin %0d/%0d and vfy %0d/%0d held off",
                          vif.hin_tvalid, vif.hin_tready, vif.vfy_tvalid, vif.vfy_tready));
      end
    join
    sam_report::check(rdata == ID_VALUE && !error, $sformatf("first access after reset reads ID %08h", rdata));

    // the read block opened by that row is flushed and drained before write mode
    apb.write(REG_CTRL, 32'h0000_0100);
    wait_read_descriptors(1, 200000);
    if (read_desc_q.size() > 0) begin
      logic [DESC_W-1:0] desc;
      desc = read_desc_q.pop_front();
      sam_report::check(desc[15:0] == 16'd40001 && desc[DB_UNDECODED] && !desc[DB_WRITE], $sformatf(
                        "flushed read block %0d undecoded %0d", desc[15:0], desc[DB_UNDECODED]));
      hout_blocks.delete();
    end
    sm_block_free(junk);
    configure();
    set_mode(1'b1);
  endtask

  // Hold the last beat of row 255 of the armed block, then place the action and the beat's transfer
  // at their cycles. Both are driven at falling edges, so that each lands in the cycle chosen.
  task edge_watch();
    forever begin
      wait (channel.edge_armed);
      edge_act(edge_kind, edge_offset);
    end
  endtask

  task edge_act(wr_edge_e kind, int offset);
    int lead;
    int start_at;
    int release_at;
    int number;
    bit access_ready;
    longint unsigned act_cycle;
    longint unsigned release_cycle;
    number = channel.edge_number;
    do @(negedge vif.clk); while (channel.edge_armed && !(channel.edge_hold && vif.wr_tvalid && vif.wr_tlast));
    if (!channel.edge_armed) return;

    // CTRL.FLUSH acts at the end of the cycle after its access phase, MODE at the end of it
    lead = kind == EDGE_FLUSH ? 2 : (kind == EDGE_MODE ? 1 : 0);
    start_at = offset > lead ? offset - lead : 0;
    release_at = start_at + lead - offset;
    if (kind != EDGE_RESET) apb.lock.get(1);
    for (int c = 0; c <= start_at + 2 || c <= release_at; c++) begin
      if (c > 0) @(negedge vif.clk);
      if (c == release_at) begin
        vif.wr_tready <= 1'b1;
        release_cycle = cycle_now;
      end
      if (c == start_at + lead) act_cycle = cycle_now;
      if (kind == EDGE_RESET) begin
        if (c == start_at) begin
          edge_reset_enter(number, offset);
          break;
        end
        continue;
      end
      if (c == start_at) apb.setup_write(REG_CTRL, kind == EDGE_FLUSH ? 32'h0000_0101 : 32'h0000_0000);
      if (c == start_at + 1) begin
        apb.enable();
        access_ready = vif.pready;
      end
      if (c == start_at + 2) apb.end_transfer();
    end
    edge_done[int'(kind)]++;
    if (kind == EDGE_RESET) begin
      @(posedge vif.clk);
      forget_traffic();
      repeat (wcfg.edge_reset_cycles > 1 ? wcfg.edge_reset_cycles - 1 : 0) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      host.abort = 1'b0;
      channel.abort = 1'b0;
      after_reset();
      return;
    end
    apb.accesses++;
    apb.lock.put(1);
    sam_report::check(access_ready, $sformatf("PREADY high in the access phase of the CTRL write at block %0d", number));
    if (kind == EDGE_MODE) edge_mode_done = 1'b1;

    // the held beat must have been taken at the end of its release cycle
    while (cycle_now <= release_cycle) @(negedge vif.clk);
    sam_report::check(!channel.edge_armed, $sformatf(
                      "last beat of block %0d row 255 taken in its release cycle %0d", number, release_cycle));
    sam_report::note($sformatf("%s acted in cycle %0d, %0d cycles after the last beat of block %0d row 255 (cycle %0d)",
                               kind == EDGE_FLUSH ? "CTRL.FLUSH" : "MODE = read", act_cycle,
                               longint'(act_cycle) - longint'(release_cycle), number, release_cycle));
  endtask

  // rst_n falls in this cycle, so that its first edge ends it
  function void edge_reset_enter(int number, int offset);
    sam_report::note($sformatf(
                     "reset edge ends cycle %0d, %0d cycles after the release of the last beat of block %0d row 255%s: %0d blocks awaiting descriptors, %0d verify rows pending",
                     cycle_now, offset, number, offset == 0 ? " (so never taken)" : "", sm_wr_pending(),
                     channel.pending.size()));
    blocks_lost_to_reset += sm_wr_pending();
    resets++;
    vif.rst_n <= 1'b0;
    vif.hin_tvalid <= 1'b0;
    vif.vfy_tvalid <= 1'b0;
    host.abort = 1'b1;
    channel.abort = 1'b1;
  endfunction

  task wait_read_descriptors(int count, int limit);
    longint unsigned start;
    start = cycle_now;
    while (read_desc_q.size() < count && cycle_now - start < longint'(limit)) @(posedge vif.clk);
    if (read_desc_q.size() < count)
      sam_report::fail($sformatf("%0d of %0d read descriptors after %0d cycles", read_desc_q.size(), count, limit));
  endtask

  // -------------------------------------------------------------------------------------------
  // scenarios

  // Read mode with a read block half in: MODE = write must wait for the block, and hin and vfy
  // must hold off until then.
  task read_to_write();
    int handle;
    logic [31:0] status;
    longint unsigned read_last;
    sam_vfy_item stray;
    handle = sm_block_new(50);
    stray = new();
    stray.number = 41000;
    stray.row = 7;
    stray.due = 0;
    stray.fault = VFY_EXACT;
    for (int c = 0; c < NUM_COLS; c++) stray.bytes[c] = 8'(sm_sent_byte(handle, 7, c));
    channel.insert(stray);
    host.paused = 1'b0;
    for (int r = 0; r < 100; r++) rd_row(handle, 50, r);
    apb.write(REG_CTRL, 32'h1);
    repeat (300) @(posedge vif.clk);
    apb.read(REG_STATUS, status);
    read_last = cycle_now - 1;
    sam_report::check(!status[4], $sformatf("read block open: mode stays read (STATUS %08h)", status));
    for (int r = 100; r < NUM_ROWS; r++) rd_row(handle, 50, r);
    wait_read_descriptors(1, 200000);
    begin
      int handles[$];
      int numbers[$];
      handles.push_back(handle);
      numbers.push_back(50);
      check_read_blocks(handles, numbers);
    end
    do begin
      apb.read(REG_STATUS, status);
      if (!status[4]) begin
        read_last = cycle_now - 1;
        read_mode_seen = cycle_now - 1;
      end
    end while (!status[4] && cycle_now - read_last < 100000);
    expect_write_mode = status[4];
    repeat (50) @(posedge vif.clk);
    sam_report::check(hin_ready_first > read_last - 4 && vfy_ready_first > read_last - 4, $sformatf(
                      "hin ready first at %0d, vfy at %0d, read mode last seen at %0d",
                      hin_ready_first, vfy_ready_first, read_last));
    sm_block_free(handle);
  endtask

  // MODE = read written while host blocks are still coming, with rd beats meanwhile
  task write_to_read();
    logic [31:0] status;
    int handle;
    handle = sm_block_new(60);

    // rd beats in write mode, first with no change pending
    wait (host.block_now == wcfg.blocks - 1 && host.beat_now > 100);
    count_rd_discard = 1'b1;
    for (int r = 0; r < 4; r++) rd_row(handle, 60, r);
    repeat (2) @(posedge vif.clk);
    count_rd_discard = 1'b0;
    sam_report::note($sformatf("%0d rd beats sent in write mode", rd_beats_write_mode));
    if (wcfg.edge_mode > -100) begin
      wait (edge_mode_done);
    end else begin
      wait (host.block_now == wcfg.blocks - 1 && host.beat_now > 400);
      apb.write(REG_CTRL, 32'h0);
      sam_report::note("MODE = read written while the host is in its last block");
    end
    if (wcfg.rd_during_change) begin
      count_rd_discard = 1'b1;
      for (int r = 4; r < 8; r++) rd_row(handle, 60, r);
      repeat (2) @(posedge vif.clk);
      count_rd_discard = 1'b0;
      sam_report::note($sformatf("%0d rd beats sent in write mode, the last 44 with the change pending",
                                 rd_beats_write_mode));
    end
    apb.read(REG_STATUS, status);
    sam_report::check(status[4], $sformatf("write path busy: mode stays write (STATUS %08h)", status));
    sm_block_free(handle);
    wait (host.done);
    do begin
      apb.read(REG_STATUS, status);
    end while (status[4] && sm_wr_pending() + (framed.size() - sm_wr_blocks()) > 0);
    repeat (40) @(posedge vif.clk);
    apb.read(REG_STATUS, status);

    // the last descriptor may still be on sts, because its slot was freed at the hand-off
    if (!status[4]) begin
      longint unsigned seen;
      seen = cycle_now;
      while (sm_wr_pending() > 0 && cycle_now - seen < 64) @(posedge vif.clk);
    end
    sam_report::check(sm_wr_pending() == 0 || status[4], $sformatf(
                      "read mode (STATUS %08h) only once every written block has its descriptor, %0d awaiting",
                      status, sm_wr_pending()));
    set_mode(1'b0);
    hin_ready_first = 0;
    vfy_ready_first = 0;
  endtask

  // read the written blocks back through the channel model
  task loopback();
    int handles[$];
    int numbers[$];
    int copies[$];
    sam_report::note($sformatf("loopback: %0d written blocks read back, bit flips %.2f per row, dead track %0d",
                               sm_wr_blocks(), wcfg.lb_bsc, wcfg.lb_dead_track));
    if (expect_write_mode) set_mode(1'b0);
    read_desc_q.delete();
    hout_blocks.delete();
    for (int i = 0; i < sm_wr_blocks(); i++) begin
      int copy;
      if (sm_wr_handle(i) < 0) continue;
      copy = sm_block_copy(sm_wr_handle(i));
      if (wcfg.lb_bsc > 0.0) void'(sm_ch_bsc(copy, wcfg.lb_bsc, 32'hFFFF_FFFF, 0, NUM_ROWS - 1));
      if (wcfg.lb_dead_track >= 0) void'(sm_ch_dead_track(copy, wcfg.lb_dead_track, 0));
      for (int r = 0; r < NUM_ROWS; r++) begin
        rd_row(copy, sm_wr_block_info(i, 0), r, 1'b1);
        @(posedge vif.clk);
      end
      handles.push_back(sm_wr_handle(i));
      numbers.push_back(sm_wr_block_info(i, 0));
      copies.push_back(copy);
    end
    wait_read_descriptors(handles.size(), 60000 * (handles.size() + 1));
    repeat (100) @(posedge vif.clk);
    check_read_blocks(handles, numbers);
    foreach (copies[i]) begin
      void'(sm_decode_mask(copies[i], 0, CAP_DEFAULT, VOTE_DEFAULT, 0));
      sam_report::note($sformatf("loopback block %0d: model decode %s, h %0d, %0d bytes wrong", numbers[i],
                                 sm_clean(copies[i]) ? "clean" : "failed", sm_h(copies[i]),
                                 sm_bytes_wrong(copies[i])));
      sm_block_free(copies[i]);
    end
  endtask

  // decoded host data against the data written
  task check_read_blocks(int handles[$], int numbers[$]);
    foreach (handles[i]) begin
      logic [DESC_W-1:0] desc;
      int wrong;
      if (read_desc_q.size() == 0 || hout_blocks.size() == 0) begin
        sam_report::fail($sformatf("read block %0d: no descriptor or host data", numbers[i]));
        continue;
      end
      desc = read_desc_q.pop_front();
      wrong = 0;
      for (int k = 0; k < USER_BYTES; k++) begin
        if (int'(hout_blocks[0][k/16][8*(k%16)+:8]) != sm_user_byte(handles[i], k)) wrong++;
      end
      sam_report::check(desc[15:0] == 16'(numbers[i]) && desc[DB_CLEAN] && !desc[DB_WRITE] && wrong == 0,
                        $sformatf("read back block %0d (descriptor %0d, clean %0d, h %0d): %0d user bytes differ",
                                  numbers[i], desc[15:0], desc[DB_CLEAN], desc[DB_H_LSB+:10], wrong));
      void'(hout_blocks.pop_front());
    end
  endtask

  // verify rows of a block whose slot was freed, and of a block never written
  task discard_rows();
    int index;
    if (wcfg.discard_rows <= 0 || sm_wr_blocks() == 0) return;
    index = 0;
    for (int r = 0; r < wcfg.discard_rows + 2; r++) begin
      sam_vfy_item v;
      v = new();
      v.number = r < wcfg.discard_rows ? sm_wr_block_info(index, 0) : (sm_wr_block_info(index, 0) + 30000) % 65536;
      v.row = r;
      v.due = cycle_now;
      v.fault = VFY_EXACT;
      for (int c = 0; c < NUM_COLS; c++) v.bytes[c] = 8'(sm_sent_byte(sm_wr_handle(index), r, c));
      channel.insert(v);
    end
    sam_report::note($sformatf("%0d verify rows of freed block %0d and 2 of a block never written",
                               wcfg.discard_rows, sm_wr_block_info(index, 0)));
    wait (channel.pending.size() == 0 && !channel.busy);
    repeat (20) @(posedge vif.clk);
  endtask

  // wait until every framed block has its descriptor and the verify head is empty
  task wait_written();
    longint unsigned idle_since;
    int last_descs;
    idle_since = cycle_now;
    last_descs = write_descs;
    while (!host.done || framed.size() > sm_wr_blocks() || sm_wr_pending() > 0 || channel.pending.size() > 0
           || channel.busy) begin
      @(posedge vif.clk);
      if (write_descs != last_descs || channel.busy) begin
        last_descs = write_descs;
        idle_since = cycle_now;
      end
      if (cycle_now - idle_since > longint'(cfg.idle_limit)) begin
        sam_report::fail($sformatf(
                         "no write descriptor for %0d cycles: %0d blocks framed, %0d started, %0d awaiting, %0d verify rows pending",
                         cfg.idle_limit, framed.size(), sm_wr_blocks(), sm_wr_pending(), channel.pending.size()));
        return;
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // checks and figures

  task final_checks();
    logic [31:0] value;
    int done;
    int full;
    sam_report::check(waiting.size() == 0, $sformatf("%0d rows never matched a framed block", waiting.size()));
    sam_report::check(framed.size() == sm_wr_blocks(), $sformatf(
                      "%0d blocks framed from the host, %0d written", framed.size(), sm_wr_blocks()));
    check_range(WREG_CNT_WR_BLOCKS, "CNT_WR_BLOCKS", sm_wr_count(SM_WR_CNT_BLOCKS, 0), sm_wr_count(SM_WR_CNT_BLOCKS, 0));
    check_range(WREG_CNT_REWRITES, "CNT_REWRITES", sm_wr_count(SM_WR_CNT_REWRITES, 0),
                sm_wr_count(SM_WR_CNT_REWRITES, 0));
    check_range(WREG_CNT_VFY_BAD, "CNT_VFY_BAD", sm_wr_count(SM_WR_CNT_VFY_BAD, 0), sm_wr_count(SM_WR_CNT_VFY_BAD, 1));
    check_range(WREG_CNT_RWQ_OVF, "CNT_RWQ_OVF", sm_wr_count(SM_WR_CNT_RWQ_OVF, 0), sm_wr_count(SM_WR_CNT_RWQ_OVF, 1));
    check_range(WREG_CNT_FULL_REWRITE, "CNT_FULL_REWRITE", sm_wr_count(SM_WR_CNT_FULL, 0),
                sm_wr_count(SM_WR_CNT_FULL, 0));
    check_range(WREG_CNT_VFY_DISCARD, "CNT_VFY_DISCARD", sm_wr_count(SM_WR_CNT_DISCARD, 0),
                sm_wr_count(SM_WR_CNT_DISCARD, 1));
    check_range(WREG_CNT_HOST_ERR, "CNT_HOST_ERR", sm_wr_count(SM_WR_CNT_HOST_ERR, 0),
                sm_wr_count(SM_WR_CNT_HOST_ERR, 0));
    check_range(WREG_CNT_RD_DISCARD, "CNT_RD_DISCARD", longint'(rd_beats_write_mode), longint'(rd_beats_write_mode));

    // interrupt state and the head of the block-status queue
    apb.read(REG_IRQ_STATUS, value);
    full = int'(sm_wr_count(SM_WR_CNT_FULL, 0));
    sam_report::check(value[IRQ_RECORD] == (records > 0) && value[WIRQ_FULL_REWRITE] == (full > 0)
                      && value[WIRQ_HOST_ERR] == (sm_wr_count(SM_WR_CNT_HOST_ERR, 0) > 0), $sformatf(
                      "IRQ_STATUS %03h after %0d records, %0d full rewrites, %0d host errors", value, records,
                      full, sm_wr_count(SM_WR_CNT_HOST_ERR, 0)));
    sam_report::check(vif.irq == |(value & ((1 << IRQ_RECORD) | (1 << WIRQ_FULL_REWRITE) | (1 << WIRQ_HOST_ERR))),
                      $sformatf("irq %0d with IRQ_STATUS %03h", vif.irq, value));
    if (records > 0) begin
      logic [31:0] words[4];
      for (int w = 0; w < 4; w++) apb.read(REG_BSQ_DATA0 + 12'(4 * w), words[w]);
      sam_report::check({words[1], words[0]} == first_record[0] && {words[3], words[2]} == first_record[1],
                        $sformatf("head record %08h_%08h %08h_%08h, first descriptor %016h %016h", words[1],
                                  words[0], words[3], words[2], first_record[0], first_record[1]));
      apb.read(REG_STATUS, value);
      sam_report::check(int'(value[12:8]) == (records > BSQ_DEPTH ? BSQ_DEPTH : records), $sformatf(
                        "queue level %0d after %0d records", value[12:8], records));
    end
    if (number_known && sm_wr_blocks() > 0) begin
      apb.read(WREG_WR_BLOCK, value);
      sam_report::check(value[15:0] == 16'(next_number), $sformatf(
                        "WR_BLOCK reads %0d when idle, next block %0d", value[15:0], next_number));
    end
  endtask

  task stats_clear();
    logic [31:0] value;
    apb.write(REG_CTRL, {22'h0, 1'b1, 8'h0, expect_write_mode});
    for (logic [11:0] addr = WREG_CNT_WR_BLOCKS; addr < WREG_WR_END; addr += 4) begin
      if (addr == WREG_FLAG_LIMIT || addr == WREG_RETAIN || addr == WREG_RETAIN_STATUS || addr == WREG_DECODE
          || addr == WREG_ACCUM)
        continue;
      apb.read(addr, value);
      sam_report::check(value == 0, $sformatf("STATS_CLR clears counter %03h, reads %0d", addr, value));
    end
  endtask

  function void figures();
    real period;
    longint unsigned blocks;
    sam_report::figure($sformatf(
                       "write: %0d blocks, %0d done, %0d full rewrite (%0d overflow, %0d retry, %0d deadline), %0d host framing errors",
                       sm_wr_count(SM_WR_CNT_BLOCKS, 0),
                       sm_wr_count(SM_WR_CNT_DONE, 0),
                       sm_wr_count(SM_WR_CNT_FULL, 0),
                       sm_wr_count(SM_WR_CNT_OVF_FLAGS, 0),
                       sm_wr_count(SM_WR_CNT_RETRY_FLAGS, 0),
                       sm_wr_count(SM_WR_CNT_DEADLINE_FLAGS, 0),
                       sm_wr_count(SM_WR_CNT_HOST_ERR, 0)
                       ));
    sam_report::figure($sformatf(
                       "rows: %0d checked against the encoder (%0d wrong), %0d rewrites, verify bad %0d to %0d, %0d queued at a window close, %0d uncertain entries",
                       rows_checked,
                       rows_bad,
                       sm_wr_count(SM_WR_CNT_REWRITES, 0),
                       sm_wr_count(SM_WR_CNT_VFY_BAD, 0),
                       sm_wr_count(SM_WR_CNT_VFY_BAD, 1),
                       sm_wr_count(SM_WR_CNT_REQUEUED, 0),
                       sm_wr_count(SM_WR_CNT_MAYBE, 0)
                       ));
    sam_report::figure($sformatf(
                       "verify head: %0d rows played (%0d flipped, %0d sync loss, %0d malformed), %0d lost, %0d on the dead track, %0d deferred cycles",
                       channel.rows_played,
                       channel.faults_sent[VFY_FLIP],
                       channel.faults_sent[VFY_SYNC],
                       channel.faults_sent[VFY_MALFORMED],
                       channel.faults_sent[VFY_LOST],
                       channel.dead_rows,
                       channel.rows_deferred
                       ));
    if (edge_done[0] + edge_done[1] + edge_done[2] > 0 || wcfg.pace == WR_TOGGLE) begin
      sam_report::figure($sformatf(
                         "edges: %0d flushes, %0d mode writes and %0d resets at a held last beat, wr ready toggled in %0d cycles with %0d long stretches low",
                         edge_done[int'(EDGE_FLUSH)], edge_done[int'(EDGE_MODE)], edge_done[int'(EDGE_RESET)],
                         channel.toggle_cycles, channel.low_phases));
    end
    if (row0_times.size() > 1) begin
      blocks = longint'(row0_times.size() - 1);
      period = real'(row0_times[row0_times.size()-1] - row0_times[0]) / real'(blocks);
      sam_report::figure($sformatf("encoder: %.1f cycles per block over %0d blocks (specified %0d with wr never stalled)",
                                   period, blocks, ENC_BLOCK_CYCLES));
      if (wcfg.measure_cycles) begin
        sam_report::check(period <= real'(ENC_BLOCK_CYCLES), $sformatf(
                          "block period %.1f cycles, at most %0d", period, ENC_BLOCK_CYCLES));
      end
    end
    if (wcfg.measure_rate && framed_time.size() > 3) begin
      int first;
      int last;
      int rewrites;
      real cycles;
      real rate;
      real k;
      real target;
      // the first blocks fill whatever the encoder buffers
      first = framed_time.size() > 6 ? 3 : 1;
      last = framed_time.size() - 1;
      cycles = real'(framed_time[last] - framed_time[first]);
      rewrites = 0;
      foreach (rewrite_times[i]) begin
        if (rewrite_times[i] > framed_time[first] && rewrite_times[i] <= framed_time[last]) rewrites++;
      end
      k = real'(rewrites) / real'(last - first);
      rate = real'(USER_BYTES) * real'(last - first) * 450.0 / cycles;
      target = 1000.0 * 256.0 / (256.0 + k);
      sam_report::figure($sformatf(
                         "host rate at the tape rate: %.1f MB/s over %0d blocks with %.2f rewrites per block, 1000 x 256 / (256 + k) = %.1f MB/s",
                         rate, last - first, k, target));
      sam_report::check(rate >= 0.98 * target, $sformatf("host rate %.1f MB/s within 2%% of %.1f MB/s", rate, target));
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // whole test

  task watchdog();
    while (cycle_now < cfg.timeout_cycles) @(posedge vif.clk);
    sam_report::fail($sformatf("watchdog: test ran past %0d cycles", cfg.timeout_cycles));
    finish();
  endtask

  task reset_watch();
    // reset in the middle of the first verify burst, with wr held
    if (wcfg.reset_in_burst) begin
      while (channel.ovf_release == 0 || cycle_now < channel.ovf_release + 1000) @(posedge vif.clk);
      mid_write_reset();
      return;
    end
    if (wcfg.reset_block < 0) return;
    wait (host.block_now == wcfg.reset_block && host.beat_now >= wcfg.reset_beat);
    mid_write_reset();
  endtask

  task wr_block_midway();
    if (wcfg.wr_block_mid < 0) return;
    while (!(host.paused && host.block_now == 2 && framed.size() == 2 && sm_wr_blocks() == 2
             && sm_wr_block_info(1, 8) == NUM_ROWS))
      @(posedge vif.clk);
    repeat (50) @(posedge vif.clk);
    write_wr_block(wcfg.wr_block_mid);
    sam_report::note($sformatf("WR_BLOCK written to %0d between blocks", wcfg.wr_block_mid));
    host.paused = 1'b0;
  endtask

  // WR_BLOCK written in the middle of the block before each listed one, so the write meets a busy
  // encoder. The number it reads back then is not checked, because only the idle value is given.
  task wr_jumps();
    for (int i = 0; i + 1 < wcfg.jump_at.size(); i += 2) begin
      int index;
      int number;
      index = wcfg.jump_at[i];
      number = wcfg.jump_at[i+1] & 16'hFFFF;
      if (index < 1) continue;
      wait (resets == 0 && host.block_now == index - 1 && host.beat_now >= wcfg.jump_beat);
      apb.write(WREG_WR_BLOCK, number);
      next_number = number;
      number_known = 1'b1;
      begin
        logic [31:0] value;
        apb.read(WREG_WR_BLOCK, value);
        sam_report::note($sformatf("WR_BLOCK written to %0d during block index %0d, reads %0d", number, index - 1,
                                   value[15:0]));
      end
    end
  endtask

  // named outcomes the test must have seen, separated by commas
  function void end_expectations();
    string names[$];
    int start;
    start = 0;
    for (int i = 0; i <= wcfg.expect_kind.len(); i++) begin
      if (i == wcfg.expect_kind.len() || wcfg.expect_kind[i] == ",") begin
        if (i > start) names.push_back(wcfg.expect_kind.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (names[n]) begin
      case (names[n])
        "done_all":
        sam_report::check(sm_wr_count(SM_WR_CNT_DONE, 0) == sm_wr_count(SM_WR_CNT_BLOCKS, 0)
                          && sm_wr_count(SM_WR_CNT_BLOCKS, 0) > 0, $sformatf(
                          "%0d of %0d blocks done", sm_wr_count(SM_WR_CNT_DONE, 0), sm_wr_count(SM_WR_CNT_BLOCKS, 0)));
        "rewrites":
        sam_report::check(sm_wr_count(SM_WR_CNT_REWRITES, 0) > 0, $sformatf(
                          "%0d rewrites", sm_wr_count(SM_WR_CNT_REWRITES, 0)));
        "requeued":
        sam_report::check(sm_wr_count(SM_WR_CNT_REQUEUED, 0) > 0, $sformatf(
                          "%0d rows queued at a window close", sm_wr_count(SM_WR_CNT_REQUEUED, 0)));
        "overflow":
        sam_report::check(sm_wr_count(SM_WR_CNT_OVF_FLAGS, 0) > 0, $sformatf(
                          "%0d blocks flagged for queue overflow", sm_wr_count(SM_WR_CNT_OVF_FLAGS, 0)));
        "retry":
        sam_report::check(sm_wr_count(SM_WR_CNT_RETRY_FLAGS, 0) > 0, $sformatf(
                          "%0d blocks flagged at the retry limit", sm_wr_count(SM_WR_CNT_RETRY_FLAGS, 0)));
        "deadline":
        sam_report::check(sm_wr_count(SM_WR_CNT_DEADLINE_FLAGS, 0) > 0, $sformatf(
                          "%0d blocks flagged at the deadline", sm_wr_count(SM_WR_CNT_DEADLINE_FLAGS, 0)));
        "host_err":
        sam_report::check(sm_wr_count(SM_WR_CNT_HOST_ERR, 0) >= 3, $sformatf(
                          "%0d blocks with host framing errors", sm_wr_count(SM_WR_CNT_HOST_ERR, 0)));
        "discard":
        sam_report::check(sm_wr_count(SM_WR_CNT_DISCARD, 0) >= wcfg.discard_rows + 2, $sformatf(
                          "%0d verify rows discarded", sm_wr_count(SM_WR_CNT_DISCARD, 0)));
        "reset":
        sam_report::check(resets > 0, $sformatf("%0d resets in mid-write", resets));
        "edges":
        sam_report::check(edge_done[int'(EDGE_FLUSH)] == wcfg.edge_flush.size() / 2
                          && edge_done[int'(EDGE_RESET)] == wcfg.edge_reset.size() / 2
                          && edge_done[int'(EDGE_MODE)] == (wcfg.edge_mode > -100 ? 1 : 0), $sformatf(
                          "actions at a last beat: %0d flushes, %0d resets, %0d mode writes",
                          edge_done[int'(EDGE_FLUSH)], edge_done[int'(EDGE_RESET)], edge_done[int'(EDGE_MODE)]));
        "toggled":
        sam_report::check(channel.toggle_cycles > 1000 && channel.low_phases > 2, $sformatf(
                          "wr ready toggled in %0d cycles, %0d long stretches low",
                          channel.toggle_cycles, channel.low_phases));
        default: $fatal(1, "unknown expectation '%s'", names[n]);
      endcase
    end
  endfunction

  function void finish();
    int failures;
    failures = sam_report::failed + sam_check_pkg::failures;
    sam_report::note($sformatf("model checks %0d, checker assertions failed %0d", sm_wr_checks(),
                               sam_check_pkg::failures));
    $display("%s: %0d passed, %0d failed", cfg.name, sam_report::passed + int'(sm_wr_checks()), failures);
    if (failures > 0) $fatal(1, "%s failed", cfg.name);
    $finish;
  endfunction

  task run();
    cfg.show();
    wcfg.show();
    sm_wr_trace(cfg.verbose > 1 ? cfg.verbose - 1 : 0);
    if (cfg.timeout_cycles < 3000000) cfg.timeout_cycles = 3000000;
    hub.regs_unchecked = 1'b1;
    apb.idle();
    host.idle();
    channel.idle();
    vif.rd_tvalid <= 1'b0;
    vif.rd_tdata <= '0;
    vif.rd_tkeep <= '0;
    vif.rd_tlast <= 1'b0;
    vif.rd_tuser <= '0;
    vif.wr_tready <= 1'b1;
    vif.hout_tready <= 1'b1;
    vif.sts_tready <= 1'b1;
    vif.rst_n <= 1'b0;
    forget_traffic();
    pulse_reset(10);
    fork
      monitor();
      channel.pace();
      channel.verify_head();
      watchdog();
      edge_watch();
    join_none
    check_write_registers();
    configure();

    if (wcfg.wr_block_mid >= 0) host.pause_before = 2;
    if (wcfg.mode_test) begin
      host.paused = 1'b1;
      fork
        host.run();
      join_none
      read_to_write();
    end else begin
      set_mode(1'b1);
      fork
        host.run();
      join_none
    end
    sam_report::note("host stream starts");
    fork
      reset_watch();
      wr_block_midway();
      wr_jumps();
      if (wcfg.mode_test) write_to_read();
    join
    wait (host.done);
    sam_report::note($sformatf("host stream sent: %0d beats taken, %0d blocks framed", hin_beats, framed.size()));
    wait_written();
    discard_rows();
    repeat (100) @(posedge vif.clk);
    sam_report::note("write stream ended, reading the registers");
    figures();
    final_checks();
    end_expectations();
    if (wcfg.loopback || wcfg.mode_test) loopback();
    stats_clear();
    finish();
  endtask
endclass
