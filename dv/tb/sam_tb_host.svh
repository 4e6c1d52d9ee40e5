// Host sinks for hout and sts with random back-pressure

class sam_hout_block;
  logic [127:0] beats[$];
  int bad_keep;
  int bad_last;
  longint unsigned t_first;
  longint unsigned t_last;
endclass

class sam_host_sink;
  virtual sam_tb_if vif;
  sam_tb_cfg cfg;
  longint unsigned hold_until;
  longint unsigned force_ready_until;
  bit hold;
  sam_hout_block building;
  sam_hout_block blocks[$];
  logic [63:0] desc_beats[$];
  desc_t descriptors[$];
  longint unsigned desc_times[$];
  longint unsigned hout_beats;
  longint unsigned sts_beats;
  int sts_bad_last;
  event descriptor_done;

  function new(virtual sam_tb_if vif, sam_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  function void flush();
    building = null;
    blocks.delete();
    desc_beats.delete();
    descriptors.delete();
    desc_times.delete();
  endfunction

  function bit stalled();
    return hold || cycle_now < hold_until;
  endfunction

  task run();
    vif.hout_tready <= 1'b0;
    vif.sts_tready  <= 1'b0;
    forever begin
      @(posedge vif.clk);

      // data beats
      if (vif.rst_n && vif.hout_tvalid && vif.hout_tready) begin
        if (building == null) begin
          building = new();
          building.t_first = cycle_now;
        end
        building.beats.push_back(vif.hout_tdata);
        if (vif.hout_tkeep != 16'hFFFF) building.bad_keep++;
        hout_beats++;
        if (vif.hout_tlast || building.beats.size() > HOST_BEATS) begin
          if (vif.hout_tlast != (building.beats.size() == HOST_BEATS)) building.bad_last++;
          building.t_last = cycle_now;
          blocks.push_back(building);
          building = null;
        end
      end

      // descriptor beats
      if (vif.rst_n && vif.sts_tvalid && vif.sts_tready) begin
        desc_beats.push_back(vif.sts_tdata);
        sts_beats++;
        if (vif.sts_tlast || desc_beats.size() == DESC_BEATS) begin
          desc_t value;
          if (vif.sts_tlast != (desc_beats.size() == DESC_BEATS)) sts_bad_last++;
          value = '0;
          foreach (desc_beats[i]) if (i < DESC_BEATS) value[64*i+:64] = desc_beats[i];
          descriptors.push_back(value);
          hub.on_desc_sent(value);
          desc_times.push_back(cycle_now);
          desc_beats.delete();
          ->descriptor_done;
        end
      end

      // ready for the next cycle
      vif.hout_tready <= !stalled() && sam_rand::chance(cfg.hout_ready_pct);
      vif.sts_tready  <= !stalled() && sam_rand::chance(cfg.sts_ready_pct);
      if (cycle_now < force_ready_until) begin
        vif.hout_tready <= 1'b1;
        vif.sts_tready  <= 1'b1;
      end
    end
  endtask
endclass
