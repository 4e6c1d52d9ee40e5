// Formatter unit testbench

module tb;
  import sam_pkg::*;
  import sam_model_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int LOOP_DELAY = 60;
  localparam int HANDOFF_SLACK = 8;

  // verify head faults
  typedef enum int {
    A_OK,
    A_CORRUPT,
    A_SYNC,
    A_SHORT,
    A_LONG,
    A_KEEP,
    A_TRACK,
    A_LOST
  } action_e;

  typedef struct {
    word_t              data;
    logic [15:0]        keep;
    logic               last;
    logic [TUSER_W-1:0] user;
  } vbeat_t;

  typedef struct {
    int due;
    int number;
    int row;
    int action;
  } loop_t;

  typedef struct {
    int number;
    int first_cycle;
    int last_cycle;
  } vrow_t;

  class tb_block;
    int                  number;
    word_t               rows        [NUM_ROWS] [NUM_SLICES];
    host_flags_t         flags;
    int                  plan        [NUM_ROWS] [         4];
    int                  hold_row;
    int                  hold_until;
    int                  sends       [NUM_ROWS];
    int                  rewrites;
    int                  next_row;
    int                  handed;
    int                  started;
    int                  finished;
    bit                  have_record;
    desc_t               record;
    bit          [255:0] good_seen;
    int                  exp_done;
    int                  exp_reason;
    int                  exp_vfy_bad;

    function new(int number_in, int seed_in);
      int handle;
      number = number_in;
      handle = sm_block_new(seed_in);
      for (int row = 0; row < NUM_ROWS; row++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          word_t w;
          w = '0;
          for (int k = 0; k < SLICE_COLS; k++) begin
            if (16 * slice + k < NUM_COLS)
              w[8*k+:8] = 8'(sm_sent_byte(handle, row, 16 * slice + k));
          end
          rows[row][slice] = w;
        end
        for (int attempt = 0; attempt < 4; attempt++) plan[row][attempt] = A_OK;
        sends[row] = 0;
      end
      sm_block_free(handle);
      flags = host_flags_t'($urandom_range(7));
      hold_row = -1;
      hold_until = 0;
      rewrites = 0;
      next_row = 0;
      handed = -1;
      started = -1;
      finished = -1;
      have_record = 0;
      good_seen = '0;
      exp_done = -1;
      exp_reason = -1;
      exp_vfy_bad = -1;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  sam_wrow_if wrow ();
  sam_bufport_if buf_wr ();
  sam_bufport_if buf_rd ();
  sam_bufport_if syn_port ();
  sam_bufport_if cmb_port ();
  sam_corr_if col_corr ();
  sam_corr_if row_corr ();
  sam_bufstat_if bufstat ();
  sam_desc_if desc ();
  sam_cfg_if cfg ();
  sam_stat_if stat ();

  logic                wr_tvalid;
  logic                wr_tready;
  word_t               wr_tdata;
  logic  [       15:0] wr_tkeep;
  logic                wr_tlast;
  logic  [TUSER_W-1:0] wr_tuser;
  logic                vfy_tvalid;
  logic                vfy_tready;
  word_t               vfy_tdata;
  logic  [       15:0] vfy_tkeep;
  logic                vfy_tlast;
  logic  [TUSER_W-1:0] vfy_tuser;

  sam_fmt dut (
      .clk(clk),
      .rst_n(rst_n),
      .wrow(wrow.sink),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tkeep(wr_tkeep),
      .wr_tlast(wr_tlast),
      .wr_tuser(wr_tuser),
      .vfy_tvalid(vfy_tvalid),
      .vfy_tready(vfy_tready),
      .vfy_tdata(vfy_tdata),
      .vfy_tkeep(vfy_tkeep),
      .vfy_tlast(vfy_tlast),
      .vfy_tuser(vfy_tuser),
      .buf_wr(buf_wr.client),
      .buf_rd(buf_rd.client),
      .desc(desc.source),
      .cfg(cfg.sink),
      .stat(stat.writer)
  );

  // the real buffer, write-mode ports only
  sam_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .ing_port(buf_wr.buffer),
      .syn_port(syn_port.buffer),
      .cmb_port(cmb_port.buffer),
      .drain_port(buf_rd.buffer),
      .col_corr(col_corr.sink),
      .row_corr(row_corr.sink),
      .bufstat(bufstat.buffer),
      .stat(stat.buffer)
  );

  assign syn_port.req_valid = 1'b0;
  assign cmb_port.req_valid = 1'b0;
  assign cmb_port.req_write = 1'b0;
  assign cmb_port.req_slot = '0;
  assign cmb_port.req_slice = '0;
  assign cmb_port.req_row = '0;
  assign cmb_port.req_wdata = '0;
  assign syn_port.req_write = 1'b0;
  assign syn_port.req_slot = '0;
  assign syn_port.req_slice = '0;
  assign syn_port.req_row = '0;
  assign syn_port.req_wdata = '0;
  assign col_corr.valid = 1'b0;
  assign col_corr.slot = '0;
  assign col_corr.row = '0;
  assign col_corr.col = '0;
  assign col_corr.value = '0;
  assign row_corr.valid = 1'b0;
  assign row_corr.slot = '0;
  assign row_corr.row = '0;
  assign row_corr.col = '0;
  assign row_corr.value = '0;

  // configuration, driven directly
  initial begin
    cfg.mode_write = 1'b1;
    cfg.cap = '0;
    cfg.deadline = 24'(DEADLINE_DEFAULT);
    cfg.vote_thr = '0;
    cfg.dtd_window = '0;
    cfg.dtd_dead_thr = '0;
    cfg.dtd_live_thr = '0;
    cfg.flush = 1'b0;
    cfg.dtd_restart = 1'b0;
    cfg.mode_pending = 1'b0;
    cfg.wr_block = '0;
    cfg.wr_block_we = 1'b0;
    cfg.retry_limit = retry_t'(RETRY_DEFAULT);
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_DEFAULT);
    cfg.hold_cycles = '0;
  end

  // scoreboard state
  tb_block blocks[int];
  tb_block write_q[$];
  int order_q[$];
  int case_numbers[$];
  loop_t loop_q[$];
  loop_t held_q[$];
  vbeat_t vbeat_q[$];
  vrow_t vrow_log[$];
  desc_t wrec_expect[$];
  int extra_vfy_q[$];
  int burst_rows[$];
  int burst_number;

  int wr_ready_pct = 100;
  int enc_gap_pct = 0;
  int desc_ready_pct = 100;
  int vfy_gap_pct = 0;
  int loop_delay = LOOP_DELAY;
  int stall_from = -1;
  int stall_until = -1;
  bit monitors_on = 1'b1;

  // event counts of the case
  int n_rewrite_sent;
  int n_vfy_bad;
  int n_rwq_ovf;
  int n_full_rewrite;
  int n_vfy_discard;
  int n_wrec;
  int n_desc;

  function automatic void clear_counts();
    n_rewrite_sent = 0;
    n_vfy_bad = 0;
    n_rwq_ovf = 0;
    n_full_rewrite = 0;
    n_vfy_discard = 0;
    n_wrec = 0;
    n_desc = 0;
  endfunction

  // start a case with its own event counts
  function automatic void open_case(input string name);
    clear_counts();
    case_numbers.delete();
    vrow_log.delete();
    case_begin(name);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      watchdog_expired();
    end
  end

  // new block for the encoder
  function automatic tb_block add_block(int number);
    tb_block b;
    b = new(number & 16'hffff, 5000 + number);
    blocks[b.number] = b;
    write_q.push_back(b);
    order_q.push_back(b.number);
    case_numbers.push_back(b.number);
    return b;
  endfunction

  // add a block whose verify copy of one row waits for release_held
  function automatic tb_block add_held_block(int number, int row, int vfy_bad);
    tb_block b;
    b = add_block(number);
    b.hold_row = row;
    b.hold_until = 2_000_000_000;
    b.exp_done = 1;
    b.exp_vfy_bad = vfy_bad;
    return b;
  endfunction

  // encoder driver
  int enc_row = 0;
  int enc_slice = 0;
  bit enc_fire;
  bit wr_fire;
  bit vfy_fire;
  bit desc_fire;

  always @(posedge clk) begin
    enc_fire  = wrow.valid && wrow.ready;
    wr_fire   = wr_tvalid && wr_tready;
    vfy_fire  = vfy_tvalid && vfy_tready;
    desc_fire = desc.valid && desc.ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      enc_row   = 0;
      enc_slice = 0;
      wrow.valid <= write_q.size() != 0;
      if (write_q.size() != 0) begin
        wrow.data <= write_q[0].rows[0][0];
        wrow.row <= '0;
        wrow.slice <= '0;
        wrow.block_first <= 1'b1;
        wrow.block_last <= 1'b0;
        wrow.host_flags <= '0;
      end
    end else begin
      if (enc_fire) begin
        enc_fire = 1'b0;
        enc_slice++;
        if (enc_slice == NUM_SLICES) begin
          enc_slice = 0;
          enc_row++;
          if (enc_row == NUM_ROWS) begin
            enc_row = 0;
            void'(write_q.pop_front());
          end
        end
      end
      if (write_q.size() != 0 && (wrow.valid || $urandom_range(99) >= enc_gap_pct)) begin
        tb_block b;
        b = write_q[0];
        wrow.valid <= 1'b1;
        wrow.data <= b.rows[enc_row][enc_slice];
        wrow.row <= row_t'(enc_row);
        wrow.slice <= slice_t'(enc_slice);
        wrow.block_first <= enc_row == 0 && enc_slice == 0;
        wrow.block_last <= enc_row == NUM_ROWS - 1 && enc_slice == NUM_SLICES - 1;
        wrow.host_flags <= (enc_row == NUM_ROWS - 1) ? b.flags : host_flags_t'($urandom_range(7));
      end else begin
        wrow.valid <= 1'b0;
        wrow.data  <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // write channel back-pressure
  always @(negedge clk) begin
    if (stall_from >= 0 && cycle >= stall_from && cycle < stall_until) wr_tready <= 1'b0;
    else wr_tready <= $urandom_range(99) < wr_ready_pct;
  end

  // write channel monitor and verify loopback
  word_t wr_beats[NUM_SLICES];
  int wr_beat = 0;
  logic [TUSER_W-1:0] wr_user;

  function automatic int plan_of(tb_block b, int row, int attempt);
    return b.plan[row][(attempt>3)?3 : attempt];
  endfunction

  // macro words of a slot
  `define SAM_BUF_INST u_buf
  `include "sam_buf_words.svh"
  `undef SAM_BUF_INST

  // A new row's last beat leaves the write channel at least two cycles after the row's last
  // buffer write, so the whole row must already be in the slot of its block.
  function automatic void check_slot_row(tb_block b, int row);
    int slot;
    slot = -1;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (dut.u_table.held[index] && int'(dut.u_table.block_of[index]) == b.number) slot = index;
    end
    if (slot < 0) begin
      fail($sformatf("block %0d row %0d sent with no slot held", b.number, row));
      return;
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (buffer_word(slot, slice, row) !== b.rows[row][slice]) begin
        fail($sformatf("block %0d row %0d slice %0d not in slot %0d", b.number, row, slice, slot));
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && monitors_on && wr_tvalid && wr_tready) begin
      if (wr_beat == 0) wr_user = wr_tuser;
      else if (wr_tuser !== wr_user) fail("TUSER changed within a row");
      if (wr_beat < NUM_SLICES) wr_beats[wr_beat] = wr_tdata;
      if (wr_tkeep !== (wr_beat == NUM_SLICES - 1 ? 16'h7fff : 16'hffff))
        fail($sformatf("beat %0d TKEEP %04x", wr_beat, wr_tkeep));
      if (wr_tlast !== (wr_beat == NUM_SLICES - 1))
        fail($sformatf("beat %0d TLAST %0d", wr_beat, wr_tlast));
      wr_beat++;
      if (wr_tlast || wr_beat > NUM_SLICES) begin
        int number;
        int row;
        bit rewrite;
        number = int'(wr_user[TU_BLOCK_LSB+:16]);
        row = int'(wr_user[TU_ROW_LSB+:8]);
        rewrite = wr_user[TU_FLAG_BIT];
        wr_beat = 0;
        if (int'(wr_user[TU_TRACK_LSB+:5]) != row % NUM_TRACKS)
          fail($sformatf("row %0d on track %0d", row, wr_user[4:0]));
        if (!blocks.exists(number)) begin
          fail($sformatf("row of unknown block %0d", number));
        end else begin
          tb_block b;
          int attempt;
          b = blocks[number];
          if (!rewrite) begin
            if (row != b.next_row)
              fail($sformatf("block %0d: new row %0d, expected %0d", number, row, b.next_row));
            b.next_row = row + 1;
            if (row == 0) b.started = cycle;
            if (row == NUM_ROWS - 1) b.finished = cycle;
            if (b.sends[row] != 0) fail($sformatf("block %0d row %0d sent new twice", number, row));
            check_slot_row(b, row);
          end else begin
            b.rewrites++;
            if (b.sends[row] == 0)
              fail($sformatf("block %0d row %0d rewritten before it was written", number, row));
            if (b.handed >= 0 && cycle > b.handed + HANDOFF_SLACK) begin
              fail($sformatf("block %0d row %0d rewritten after its slot was freed", number, row));
            end
            if (b.sends[row] > int'(cfg.retry_limit)) begin
              fail($sformatf(
                   "block %0d row %0d sent %0d times, retry limit %0d",
                   number,
                   row,
                   b.sends[row] + 1,
                   cfg.retry_limit
                   ));
            end
          end
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            if (wr_beats[slice] !== b.rows[row][slice]) begin
              fail($sformatf(
                   "block %0d row %0d beat %0d data differs (rewrite %0d)",
                   number,
                   row,
                   slice,
                   rewrite
                   ));
              break;
            end
          end
          attempt = b.sends[row];
          b.sends[row]++;
          if (plan_of(b, row, attempt) != A_LOST) begin
            loop_t l;
            l.due = cycle + loop_delay;
            if (b.hold_row == row && attempt == 0) l.due = b.hold_until;
            l.number = number;
            l.row = row;
            l.action = plan_of(b, row, attempt);
            if (b.hold_row == row && attempt == 0) begin
              held_q.push_back(l);
            end else begin
              loop_q.push_back(l);
            end
          end
        end
      end
    end
  end

  // verify head driver
  function automatic void build_vrow(loop_t l);
    tb_block b;
    vbeat_t vb;
    int beats;
    b = blocks[l.number];
    beats = NUM_SLICES;
    if (l.action == A_SHORT) beats = NUM_SLICES - 3;
    if (l.action == A_LONG) beats = NUM_SLICES + 3;
    for (int beat = 0; beat < beats; beat++) begin
      vb.data = (beat < NUM_SLICES) ? b.rows[l.row][beat] : {$urandom, $urandom, $urandom, $urandom};
      if (beat == NUM_SLICES - 1) vb.data[127:120] = 8'($urandom);
      vb.keep = (beat == NUM_SLICES - 1) ? 16'h7fff : 16'hffff;
      vb.last = (beat == beats - 1);
      vb.user = '0;
      vb.user[TU_TRACK_LSB+:5] = 5'(l.row);
      vb.user[TU_ROW_LSB+:8] = 8'(l.row);
      vb.user[TU_BLOCK_LSB+:16] = 16'(l.number);
      if (l.action == A_CORRUPT && beat == 3) vb.data[8*5+:8] ^= 8'($urandom_range(1, 255));
      if (l.action == A_SYNC) vb.user[TU_FLAG_BIT] = 1'b1;
      if (l.action == A_KEEP && beat == NUM_SLICES - 1) vb.keep = 16'hffff;
      if (l.action == A_TRACK) vb.user[TU_TRACK_LSB+:5] = 5'(l.row + 1);
      vbeat_q.push_back(vb);
    end
  endfunction

  // well-formed all-zero verify row of any block number
  function automatic void build_stray(int number);
    vbeat_t vb;
    for (int beat = 0; beat < NUM_SLICES; beat++) begin
      vb.data = '0;
      vb.keep = (beat == NUM_SLICES - 1) ? 16'h7fff : 16'hffff;
      vb.last = beat == NUM_SLICES - 1;
      vb.user = '0;
      vb.user[TU_ROW_LSB+:8] = 8'd64;
      vb.user[TU_BLOCK_LSB+:16] = 16'(number);
      vbeat_q.push_back(vb);
    end
  endfunction

  // a malformed row of one beat, TLAST on its first beat
  function automatic void build_onebeat(int number, int row);
    vbeat_t vb;
    vb.data = {$urandom, $urandom, $urandom, $urandom};
    vb.keep = 16'hffff;
    vb.last = 1'b1;
    vb.user = '0;
    vb.user[TU_TRACK_LSB+:5] = 5'(row);
    vb.user[TU_ROW_LSB+:8] = 8'(row);
    vb.user[TU_BLOCK_LSB+:16] = 16'(number);
    vbeat_q.push_back(vb);
  endfunction

  int vrow_first;
  int vrow_number;
  bit vrow_open = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      vfy_tvalid <= 1'b0;
      vbeat_q.delete();
      vrow_open = 1'b0;
    end else begin
      if (vfy_fire) begin
        vbeat_t done_beat;
        vfy_fire  = 1'b0;
        done_beat = vbeat_q.pop_front();
        if (!vrow_open) begin
          vrow_open   = 1'b1;
          vrow_first  = cycle;
          vrow_number = int'(done_beat.user[TU_BLOCK_LSB+:16]);
        end
        if (done_beat.last) begin
          vrow_t v;
          v.number = vrow_number;
          v.first_cycle = vrow_first;
          v.last_cycle = cycle;
          vrow_log.push_back(v);
          vrow_open = 1'b0;
        end
      end
      if (vbeat_q.size() == 0) begin
        if (burst_rows.size() != 0) begin
          build_onebeat(burst_number, burst_rows.pop_front());
        end else if (extra_vfy_q.size() != 0) begin
          build_stray(extra_vfy_q.pop_front());
        end else if (held_q.size() != 0 && held_q[0].due <= cycle) begin
          build_vrow(held_q.pop_front());
        end else if (loop_q.size() != 0 && loop_q[0].due <= cycle) begin
          build_vrow(loop_q.pop_front());
        end
      end
      if (vbeat_q.size() != 0 && (vfy_tvalid || vrow_open || $urandom_range(
              99
          ) >= vfy_gap_pct)) begin
        vfy_tvalid <= 1'b1;
        vfy_tdata  <= vbeat_q[0].data;
        vfy_tkeep  <= vbeat_q[0].keep;
        vfy_tlast  <= vbeat_q[0].last;
        vfy_tuser  <= vbeat_q[0].user;
      end else begin
        vfy_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && vfy_tvalid && !vfy_tready && cfg.mode_write) fail("verify port back-pressured");
  end

  // descriptor sink and status monitor
  always @(negedge clk) begin
    desc.ready <= rst_n && $urandom_range(99) < desc_ready_pct;
  end

  assign desc.free_valid = 1'b0;
  assign desc.free_slot  = '0;

  always @(posedge clk) begin
    if (rst_n && monitors_on) begin
      if (stat.rewrite_sent) n_rewrite_sent++;
      if (stat.vfy_bad) n_vfy_bad++;
      if (stat.rwq_ovf) n_rwq_ovf++;
      if (stat.full_rewrite) n_full_rewrite++;
      if (stat.vfy_discard) n_vfy_discard++;
      if (stat.wrec_valid) begin
        n_wrec++;
        if (wrec_expect.size() == 0) fail("status record with no descriptor");
        else if (stat.wrec !== wrec_expect.pop_front() [127:0])
          fail("status record differs from descriptor beats 0 and 1");
      end
      if (desc.valid && desc.ready) begin
        int number;
        n_desc++;
        number = int'(desc.desc[15:0]);
        if (!desc.is_drop) fail("write descriptor without is_drop");
        if (order_q.size() == 0) begin
          fail($sformatf("descriptor of block %0d not expected", number));
        end else begin
          int expected;
          expected = order_q.pop_front();
          if (number != expected)
            fail($sformatf("descriptor of block %0d, expected block %0d", number, expected));
        end
        if (blocks.exists(number)) begin
          blocks[number].have_record = 1'b1;
          blocks[number].record = desc.desc;
          blocks[number].handed = cycle;
        end
        wrec_expect.push_back(desc.desc);
      end
    end
  end

  // descriptor against the stream and the plan of the case
  function automatic void check_desc(tb_block b);
    desc_t d;
    bit done;
    bit full;
    int reason;
    int rewrites;
    int vfy_bad;
    d = b.record;
    if (!b.have_record) begin
      fail($sformatf("block %0d has no descriptor", b.number));
      return;
    end
    done = d[WB_DONE];
    full = d[WB_FULL_REWRITE];
    reason = int'(d[WB_DEADLINE:WB_OVERFLOW]);
    rewrites = int'(d[WB_REWRITES_LSB+:10]);
    vfy_bad = int'(d[WB_VFY_BAD_LSB+:10]);
    $display(
        "[%0d]   block %0d: done %0d full %0d reason %03b rewrites %0d vfy_bad %0d verified %0d",
        cycle, b.number, done, full, reason, rewrites, vfy_bad, $countones(
                                                                    d[WB_VERIFIED_LSB+:256]));
    if (!d[DB_WRITE]) fail("WRITE bit clear");
    if (done == full)
      fail($sformatf("block %0d: DONE %0d and FULL_REWRITE %0d", b.number, done, full));
    if (full && reason == 0) fail("full rewrite without a reason");
    if (done && reason != 0) fail("done block with a reason");
    if (d[23:21] !== b.flags) fail($sformatf("host flags %03b, expected %03b", d[23:21], b.flags));
    if (d[25:24] != 0 || d[31:27] != 0 || d[47:42] != 0 || d[63:58] != 0 || d[127:64] != 0 || d[DESC_W-1:6*64] != 0) begin
      fail("reserved descriptor bits set");
    end
    if (done && d[WB_VERIFIED_LSB+:256] != '1) fail("done block with rows not verified");
    if ((d[WB_VERIFIED_LSB+:256] & ~b.good_seen) != 0)
      fail("row verified that never returned exact");
    if (rewrites != ((b.rewrites > 1023) ? 1023 : b.rewrites))
      fail($sformatf("block %0d REWRITES %0d, %0d seen on wr", b.number, rewrites, b.rewrites));
    if (b.exp_done >= 0 && done != b.exp_done)
      fail($sformatf("block %0d DONE %0d, expected %0d", b.number, done, b.exp_done));
    if (b.exp_reason >= 0 && reason != b.exp_reason)
      fail($sformatf("block %0d reason %03b, expected %03b", b.number, reason, b.exp_reason));
    if (b.exp_vfy_bad >= 0 && vfy_bad != b.exp_vfy_bad)
      fail($sformatf("block %0d VFY_BAD %0d, expected %0d", b.number, vfy_bad, b.exp_vfy_bad));
  endfunction

  // wait until the case has drained
  task automatic wait_idle(int limit);
    int start;
    start = cycle;
    while (write_q.size() != 0 || order_q.size() != 0 || loop_q.size() != 0 || vbeat_q.size() != 0 ||
           held_q.size() != 0 ||
           !stat.wr_idle || extra_vfy_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "not idle after %0d cycles: %0d to write, %0d descriptors, %0d verify rows",
             limit,
             write_q.size(),
             order_q.size(),
             loop_q.size()
             ));
        return;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // discards expected from the hand-off times
  task automatic check_counts(int vfy_bad_expect, int discard_extra);
    int discard_min;
    int discard_max;
    int rewrites;
    int flagged;
    discard_min = discard_extra;
    discard_max = discard_extra;
    foreach (vrow_log[k]) begin
      vrow_t v;
      v = vrow_log[k];
      if (!blocks.exists(v.number)) continue;
      if (blocks[v.number].handed >= 0 && blocks[v.number].handed < v.first_cycle) begin
        discard_min++;
        discard_max++;
      end else if (blocks[v.number].handed >= 0 && blocks[v.number].handed <= v.last_cycle + 6) begin
        discard_max++;
      end
    end
    rewrites = 0;
    flagged  = 0;
    foreach (case_numbers[k]) begin
      tb_block b;
      b = blocks[case_numbers[k]];
      check_desc(b);
      rewrites += b.rewrites;
      if (b.record[WB_FULL_REWRITE]) flagged++;
    end
    if (n_rewrite_sent != rewrites)
      fail($sformatf("%0d rewrite events, %0d rewrites seen", n_rewrite_sent, rewrites));
    if (n_full_rewrite != flagged)
      fail($sformatf("%0d full-rewrite events, %0d flagged blocks", n_full_rewrite, flagged));
    if (n_wrec != n_desc) fail($sformatf("%0d records, %0d descriptors", n_wrec, n_desc));
    if (n_vfy_discard < discard_min || n_vfy_discard > discard_max) begin
      fail($sformatf("%0d discards, expected %0d to %0d", n_vfy_discard, discard_min, discard_max));
    end
    if (vfy_bad_expect >= 0 && n_vfy_bad != vfy_bad_expect)
      fail($sformatf("%0d bad verify events, expected %0d", n_vfy_bad, vfy_bad_expect));
    $display(
        "[%0d]   events: rewrites %0d, vfy_bad %0d, overflow %0d, full %0d, discard %0d, records %0d",
        cycle, n_rewrite_sent, n_vfy_bad, n_rwq_ovf, n_full_rewrite, n_vfy_discard, n_wrec);
  endtask

  function automatic void mark_good();
    foreach (blocks[number]) begin
      tb_block b;
      b = blocks[number];
      for (int row = 0; row < NUM_ROWS; row++) begin
        for (int attempt = 0; attempt < b.sends[row]; attempt++) begin
          if (plan_of(b, row, attempt) == A_OK) b.good_seen[row] = 1'b1;
        end
      end
    end
  endfunction

  task automatic set_wr_block(int number);
    @(negedge clk);
    cfg.wr_block = blk_t'(number);
    cfg.wr_block_we = 1'b1;
    @(negedge clk);
    cfg.wr_block_we = 1'b0;
  endtask

  task automatic reset_enter(int cycles);
    monitors_on = 1'b0;
    rst_n = 1'b0;
    write_q.delete();
    order_q.delete();
    loop_q.delete();
    held_q.delete();
    wrec_expect.delete();
    extra_vfy_q.delete();
    wr_beat = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (wr_tvalid || vfy_tready || wrow.ready || buf_wr.req_valid)
        fail("a port is active in reset");
    end
  endtask

  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
    monitors_on = 1'b1;
  endtask

  // wait for every descriptor of the case
  task automatic wait_descs(int limit);
    int start;
    start = cycle;
    while (order_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d descriptors missing after %0d cycles", order_q.size(), limit));
        return;
      end
    end
  endtask

  // send held verify rows now
  function automatic void release_held();
    foreach (held_q[k]) held_q[k].due = cycle;
  endfunction

  // wait until a block has sent its row 0
  task automatic wait_started(input int number, input int limit);
    int start;
    start = cycle;
    while (blocks[number].started < 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("block %0d did not start in %0d cycles", number, limit));
        return;
      end
    end
  endtask

  // wait until a block is sent and every verify row due so far is back
  task automatic wait_rows_back(input int number, input int limit);
    int start;
    start = cycle;
    while (blocks[number].next_row != NUM_ROWS || loop_q.size() != 0 || vbeat_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("verify rows of block %0d not back in %0d cycles", number, limit));
        return;
      end
    end
  endtask

  // wait for the first bad verify event of the case
  task automatic wait_first_bad(input int limit);
    int start;
    start = cycle;
    while (n_vfy_bad == 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("no bad verify event in %0d cycles", limit));
        return;
      end
    end
  endtask

  initial begin
    tb_block b;
    unit_start("fmt");
    void'($urandom(seed));
    sm_init(seed);
    wrow.valid = 1'b0;
    wr_tready  = 1'b0;
    vfy_tvalid = 1'b0;
    desc.ready = 1'b0;
    reset_enter(4);
    reset_release();

    // clean blocks at full rate, first number from WR_BLOCK
    open_case("clean");
    set_wr_block(100);
    for (int n = 0; n < 3; n++) begin
      b = add_block(100 + n);
      b.exp_done = 1;
      b.exp_vfy_bad = 0;
    end
    wait_idle(40000);
    begin
      int span;
      span = blocks[102].finished - blocks[100].started + NUM_SLICES;
      $display("[%0d]   3 blocks, %0d row beats, left wr in %0d cycles", cycle, 3 * BLOCK_WORDS,
               span);
      if (span > 3 * BLOCK_WORDS + 16) fail("write channel slower than one beat per cycle");
    end
    mark_good();
    check_counts(0, 0);
    case_end();

    // bad verify rows of every kind are rewritten once
    open_case("bad rows");
    b = add_block(103);
    b.plan[5][0] = A_CORRUPT;
    b.plan[6][0] = A_SYNC;
    b.plan[40][0] = A_SHORT;
    b.plan[41][0] = A_LONG;
    b.plan[100][0] = A_KEEP;
    b.plan[200][0] = A_TRACK;
    b.plan[255][0] = A_CORRUPT;
    b.plan[41][1] = A_CORRUPT;
    b.exp_done = 1;
    b.exp_vfy_bad = 8;
    b = add_block(104);
    b.plan[0][0] = A_CORRUPT;
    b.exp_done = 1;
    b.exp_vfy_bad = 1;
    wait_idle(40000);
    mark_good();
    check_counts(9, 0);
    case_end();

    // back-pressure on every port
    open_case("stalls");
    wr_ready_pct = 45;
    enc_gap_pct = 30;
    vfy_gap_pct = 20;
    desc_ready_pct = 30;
    for (int n = 0; n < 3; n++) begin
      b = add_block(105 + n);
      for (int k = 0; k < 6; k++) b.plan[$urandom_range(255)][0] = A_CORRUPT;
      b.exp_done = 1;
    end
    wait_idle(80000);
    mark_good();
    check_counts(-1, 0);
    wr_ready_pct = 100;
    enc_gap_pct = 0;
    vfy_gap_pct = 0;
    desc_ready_pct = 100;
    case_end();

    // lost and malformed verify rows, closed by the next blocks (W4)
    open_case("lost rows, stream close");
    b = add_block(108);
    b.plan[3][0] = A_LOST;
    b.plan[77][0] = A_LOST;
    b.plan[254][0] = A_LOST;
    b.plan[255][0] = A_LOST;
    b.plan[9][0] = A_SHORT;
    b.exp_done = 1;
    b.exp_vfy_bad = 5;
    for (int n = 0; n < 2; n++) begin
      b = add_block(109 + n);
      b.exp_done = 1;
    end
    wait_idle(60000);
    mark_good();
    check_counts(-1, 0);
    case_end();

    // lost rows with nothing behind, closed by the timeout, with DEADLINE = 0 (W4)
    open_case("lost rows, timeout, deadline 0");
    cfg.deadline = '0;
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_MIN);
    b = add_block(111);
    b.plan[17][0] = A_LOST;
    b.plan[255][0] = A_LOST;
    b.plan[17][1] = A_LOST;
    b.plan[130][0] = A_KEEP;
    b.exp_done = 1;
    b.exp_vfy_bad = 4;
    wait_idle(60000);
    mark_good();
    check_counts(4, 0);
    case_end();

    // the same with the default deadline and timeout
    open_case("lost rows, timeout, defaults");
    cfg.deadline = 24'(DEADLINE_DEFAULT);
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_DEFAULT);
    b = add_block(112);
    b.plan[200][0] = A_LOST;
    b.plan[201][0] = A_LONG;
    b.exp_done = 1;
    b.exp_vfy_bad = 2;
    wait_idle(120000);
    mark_good();
    check_counts(2, 0);
    case_end();

    // a dead write track reaches the retry limit (W5)
    open_case("dead track, retry limit");
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_MIN);
    b = add_block(113);
    for (int row = 7; row < NUM_ROWS; row += NUM_TRACKS) begin
      for (int attempt = 0; attempt < 4; attempt++) b.plan[row][attempt] = A_CORRUPT;
    end
    b.exp_done = 0;
    b.exp_reason = 3'b010;
    b = add_block(114);
    b.exp_done = 1;
    wait_idle(80000);
    mark_good();
    check_counts(-1, 0);
    for (int row = 7; row < NUM_ROWS; row += NUM_TRACKS) begin
      if (blocks[113].sends[row] > 1 + RETRY_DEFAULT) fail("row sent past the retry limit");
    end
    case_end();

    // slot deadline with the verify head silent
    open_case("deadline");
    cfg.deadline = 24'd3000;
    cfg.vfy_timeout = 24'hff_ffff;
    b = add_block(115);
    for (int row = 0; row < NUM_ROWS; row++) b.plan[row][0] = A_LOST;
    b.exp_done = 0;
    b.exp_reason = 3'b100;
    b.exp_vfy_bad = 0;
    wait_idle(40000);
    mark_good();
    check_counts(0, 0);
    cfg.deadline = 24'(DEADLINE_DEFAULT);
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_DEFAULT);
    case_end();

    // blocks end out of order, descriptors stay in block order
    open_case("out of order ends");
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_MIN);
    b = add_held_block(116, 12, 1);
    for (int n = 0; n < 3; n++) begin
      b = add_block(117 + n);
      b.exp_done = 1;
      b.exp_vfy_bad = 0;
    end
    wait_descs(60000);
    release_held();
    wait_idle(60000);
    mark_good();
    check_counts(-1, 0);
    case_end();

    // 65 bad rows overflow the queue, the block is purged and its slot refilled (DR6)
    open_case("queue overflow");
    loop_delay = 1500;
    b = add_block(120);
    for (int row = 0; row < NUM_ROWS; row++) b.plan[row][0] = A_CORRUPT;
    b.exp_done   = 0;
    b.exp_reason = 3'b001;
    stall_from   = cycle + 1800;
    stall_until  = cycle + 4200;
    for (int n = 0; n < 7; n++) begin
      b = add_block(121 + n);
      b.exp_done = 1;
    end
    wait_idle(200000);
    if (blocks[126].started < blocks[120].handed) fail("block 126 started before a slot was freed");
    mark_good();
    check_counts(-1, 0);
    stall_from = -1;
    loop_delay = LOOP_DELAY;
    case_end();

    // verify rows of freed and unknown blocks are discarded and counted
    open_case("discard");
    b = add_held_block(128, 20, 1);
    wait_descs(60000);
    extra_vfy_q.push_back(999);
    extra_vfy_q.push_back(121);
    release_held();
    wait_idle(4000);
    mark_good();
    check_counts(-1, 1);
    case_end();

    // a write to WR_BLOCK while a block starts applies to the next block
    open_case("block number write");
    order_q.push_back(140);
    b = new(140, 5140);
    blocks[140] = b;
    case_numbers.push_back(140);
    b.exp_done = 1;
    set_wr_block(140);
    @(negedge clk);
    write_q.push_back(b);
    #1;
    for (int wait_cycles = 0; !(wrow.valid && wrow.ready && wrow.block_first); wait_cycles++) begin
      if (wait_cycles > 1000) begin
        fail("block 140 did not start");
        break;
      end
      @(negedge clk);
      #1;
    end
    cfg.wr_block = 16'd150;
    cfg.wr_block_we = 1'b1;
    @(negedge clk);
    cfg.wr_block_we = 1'b0;
    b = add_block(150);
    b.exp_done = 1;
    wait_idle(60000);
    if (stat.wr_next_block != 16'd151)
      fail($sformatf("next block %0d, expected 151", stat.wr_next_block));
    mark_good();
    check_counts(0, 0);
    case_end();

    // a burst of one-beat malformed rows at one per cycle
    open_case("one-beat burst");
    b = add_held_block(151, 0, 41);
    for (int row = 100; row < 140; row++) b.plan[row][0] = A_LOST;
    while (blocks[151].next_row != NUM_ROWS || loop_q.size() != 0) @(negedge clk);
    burst_number = 151;
    for (int row = 100; row < 140; row++) burst_rows.push_back(row);
    wait_descs(60000);
    release_held();
    wait_idle(4000);
    mark_good();
    check_counts(41, 0);
    case_end();

    // read mode takes nothing
    open_case("read mode");
    cfg.mode_write = 1'b0;
    b = add_block(152);
    b.exp_done = 1;
    b.exp_vfy_bad = 0;
    repeat (200) begin
      @(negedge clk);
      if (vfy_tready || wrow.ready || wr_tvalid) fail("a write-mode port is active in read mode");
    end
    if (b.started >= 0) fail("block started in read mode");
    cfg.mode_write = 1'b1;
    wait_idle(40000);
    mark_good();
    check_counts(0, 0);
    case_end();

    // a WR_BLOCK jump of five numbers does not close the window of the block before it
    open_case("written order, forward jump");
    cfg.vfy_timeout = 24'hff_ffff;
    set_wr_block(200);
    b = add_held_block(200, 30, 0);
    wait_started(200, 10000);
    set_wr_block(205);
    b = add_block(205);
    b.exp_done = 1;
    b.exp_vfy_bad = 0;
    wait_rows_back(205, 20000);
    repeat (100) @(negedge clk);
    check(blocks[200].rewrites == 0 && n_vfy_bad == 0, "block 205 closed the window of block 200");
    release_held();
    wait_idle(60000);
    mark_good();
    check_counts(0, 0);
    case_end();

    // a jump back in numbers still closes by written order
    open_case("written order, backward jump");
    set_wr_block(300);
    b = add_held_block(300, 30, 1);
    wait_started(300, 10000);
    set_wr_block(298);
    for (int n = 0; n < 2; n++) begin
      b = add_block(298 + n);
      b.exp_done = 1;
      b.exp_vfy_bad = 0;
    end
    wait_descs(60000);
    check(blocks[300].rewrites == 1, "row 30 of block 300 not rewritten once");
    release_held();
    wait_idle(60000);
    mark_good();
    check_counts(1, 0);
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_DEFAULT);
    case_end();

    // an exact copy arriving while the rows of a timeout close are pushed
    open_case("exact copy after a close");
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_MIN);
    set_wr_block(310);
    b = add_held_block(310, 250, 41);
    for (int row = 0; row < 40; row++) b.plan[row][0] = A_LOST;
    wait_first_bad(20000);
    release_held();
    wait_idle(60000);
    mark_good();
    check_counts(41, 0);
    check(blocks[310].sends[250] == 2, "row 250 not rewritten after its late exact copy");
    case_end();

    // the queue fills part way through a close, and every row of the close is counted
    open_case("queue full during a close");
    set_wr_block(320);
    b = add_block(320);
    for (int row = 0; row < 120; row++) b.plan[row][0] = A_LOST;
    b.exp_done = 0;
    b.exp_reason = 3'b001;
    b.exp_vfy_bad = 120;
    wait_idle(60000);
    mark_good();
    check_counts(120, 0);
    if (n_rwq_ovf != 1) fail($sformatf("%0d overflow events, expected 1", n_rwq_ovf));
    cfg.vfy_timeout = 24'(VFY_TIMEOUT_DEFAULT);
    case_end();

    // reset in mid-traffic, then a first row in the first cycle after reset
    open_case("reset");
    set_wr_block(160);
    wr_ready_pct = 70;
    b = add_block(160);
    for (int k = 0; k < 20; k++) b.plan[$urandom_range(255)][0] = A_CORRUPT;
    b = add_block(161);
    repeat (4000) @(negedge clk);
    reset_enter(3);
    clear_counts();
    case_numbers.delete();
    vrow_log.delete();
    blocks.delete();
    b = add_block(0);
    b.exp_done = 1;
    b.exp_vfy_bad = 0;
    reset_release();
    @(posedge clk);
    #1;
    if (!enc_fire) fail("first row beat not taken in the first cycle after reset");
    if (!vfy_tready) fail("verify port not ready in the first cycle after reset");
    wait_idle(40000);
    if (blocks[0].sends[0] == 0) fail("first block not written after reset");
    mark_good();
    check_counts(0, 0);
    wr_ready_pct = 100;
    case_end();

    unit_finish();
  end

endmodule
