// Reset or flush aimed at a row correction

typedef enum int {
  AIM_NONE,
  AIM_RESET,
  AIM_FLUSH
} aim_kind_e;

// Watches the row unit's corrections to the syndrome store, one sample per cycle at the falling
// edge, and places a reset edge or the action of CTRL.FLUSH in a cycle in which one is offered.
typedef class sam_apb_driver;

class sam_corr_aim;
  virtual sam_tb_if vif;
  sam_apb_driver apb;

  // request
  aim_kind_e kind;
  int count_wanted;
  int run_wanted = 8;
  int offered;
  int run;
  int step;
  bit done;

  // outcomes
  longint unsigned act_cycle;
  bit act_offered;
  bit act_ready;
  bit access_ready;
  int hits;
  int misses;
  int hits_taken;
  int hits_stalled;
  longint unsigned offers;

  function void arm(aim_kind_e what, int count);
    kind = what;
    count_wanted = count < 1 ? 1 : count;
    offered = 0;
    step = 0;
    done = 1'b0;
  endfunction

  function void disarm();
    kind = AIM_NONE;
  endfunction

  // the aimed cycle has come
  function void finish(logic valid, logic ready);
    act_cycle   = cycle_now;
    act_offered = valid;
    act_ready   = ready;
    if (valid) begin
      hits++;
      if (ready) hits_taken++;
      else hits_stalled++;
    end else misses++;
    kind = AIM_NONE;
    done = 1'b1;
  endfunction

  function void sample (logic rst_n, logic valid, logic ready);
    run = rst_n && valid ? run + 1 : 0;
    if (rst_n && valid) offers++;
    if (kind == AIM_NONE || !rst_n) return;
    case (kind)
      // rst_n falls here, so the first reset edge ends this cycle
      AIM_RESET: begin
        if (valid) offered++;
        if (valid && offered >= count_wanted) begin
          vif.rst_n <= 1'b0;
          finish(valid, ready);
        end
      end

      // The flush acts at the end of the cycle after the access phase, two cycles after the
      // setup phase set here, so it is started inside a run of offers.
      AIM_FLUSH: begin
        case (step)
          0: begin
            if (valid) offered++;
            if (offered >= count_wanted && run >= run_wanted) begin
              apb.setup_write(REG_CTRL, 32'h0000_0100);
              step = 1;
            end
          end
          1: begin
            apb.enable();
            access_ready = vif.pready;
            step = 2;
          end
          default: begin
            apb.end_transfer();
            finish(valid, ready);
          end
        endcase
      end
      default: ;
    endcase
  endfunction
endclass

sam_corr_aim corr_aim = new();
