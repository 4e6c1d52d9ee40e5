// Gate-level stand-in for sam_top

// The netlist drives the ports. An RTL copy runs beside it on the same inputs, because the bound
// probe and checkers reach into the RTL hierarchy, which the flat netlist does not have.
module sam_top
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // read detector
    input  logic               rd_tvalid,
    output logic               rd_tready,
    input  logic [      127:0] rd_tdata,
    input  logic [       15:0] rd_tkeep,
    input  logic               rd_tlast,
    input  logic [RD_TUSER_W-1:0] rd_tuser,
    // read-while-write verify head
    input  logic               vfy_tvalid,
    output logic               vfy_tready,
    input  logic [      127:0] vfy_tdata,
    input  logic [       15:0] vfy_tkeep,
    input  logic               vfy_tlast,
    input  logic [RD_TUSER_W-1:0] vfy_tuser,
    // write channel
    output logic               wr_tvalid,
    input  logic               wr_tready,
    output logic [      127:0] wr_tdata,
    output logic [       15:0] wr_tkeep,
    output logic               wr_tlast,
    output logic [TUSER_W-1:0] wr_tuser,
    // host data in
    input  logic               hin_tvalid,
    output logic               hin_tready,
    input  logic [      127:0] hin_tdata,
    input  logic [       15:0] hin_tkeep,
    input  logic               hin_tlast,
    // host data out
    output logic               hout_tvalid,
    input  logic               hout_tready,
    output logic [      127:0] hout_tdata,
    output logic [       15:0] hout_tkeep,
    output logic               hout_tlast,
    // status stream
    output logic               sts_tvalid,
    input  logic               sts_tready,
    output logic [       63:0] sts_tdata,
    output logic               sts_tlast,
    // registers
    input  logic [       11:0] paddr,
    input  logic [        2:0] pprot,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    output logic               pready,
    output logic [       31:0] prdata,
    output logic               pslverr,
    output logic               irq
);
  import sam_check_pkg::*;

  // outputs of the RTL copy
  logic               rtl_rd_tready;
  logic               rtl_vfy_tready;
  logic               rtl_wr_tvalid;
  logic [      127:0] rtl_wr_tdata;
  logic [       15:0] rtl_wr_tkeep;
  logic               rtl_wr_tlast;
  logic [TUSER_W-1:0] rtl_wr_tuser;
  logic               rtl_hin_tready;
  logic               rtl_hout_tvalid;
  logic [      127:0] rtl_hout_tdata;
  logic [       15:0] rtl_hout_tkeep;
  logic               rtl_hout_tlast;
  logic               rtl_sts_tvalid;
  logic [       63:0] rtl_sts_tdata;
  logic               rtl_sts_tlast;
  logic               rtl_pready;
  logic [       31:0] rtl_prdata;
  logic               rtl_pslverr;
  logic               rtl_irq;

  // netlist on the ports
  sam_top_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .rd_tvalid(rd_tvalid),
      .rd_tready(rd_tready),
      .rd_tdata(rd_tdata),
      .rd_tkeep(rd_tkeep),
      .rd_tlast(rd_tlast),
      .rd_tuser(rd_tuser),
      .vfy_tvalid(vfy_tvalid),
      .vfy_tready(vfy_tready),
      .vfy_tdata(vfy_tdata),
      .vfy_tkeep(vfy_tkeep),
      .vfy_tlast(vfy_tlast),
      .vfy_tuser(vfy_tuser),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tkeep(wr_tkeep),
      .wr_tlast(wr_tlast),
      .wr_tuser(wr_tuser),
      .hin_tvalid(hin_tvalid),
      .hin_tready(hin_tready),
      .hin_tdata(hin_tdata),
      .hin_tkeep(hin_tkeep),
      .hin_tlast(hin_tlast),
      .hout_tvalid(hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(hout_tdata),
      .hout_tkeep(hout_tkeep),
      .hout_tlast(hout_tlast),
      .sts_tvalid(sts_tvalid),
      .sts_tready(sts_tready),
      .sts_tdata(sts_tdata),
      .sts_tlast(sts_tlast),
      .paddr(paddr),
      .pprot(pprot),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq)
  );

  // RTL copy for the probe and the bound checkers
  sam_top_rtl u_rtl (
      .clk(clk),
      .rst_n(rst_n),
      .rd_tvalid(rd_tvalid),
      .rd_tready(rtl_rd_tready),
      .rd_tdata(rd_tdata),
      .rd_tkeep(rd_tkeep),
      .rd_tlast(rd_tlast),
      .rd_tuser(rd_tuser),
      .vfy_tvalid(vfy_tvalid),
      .vfy_tready(rtl_vfy_tready),
      .vfy_tdata(vfy_tdata),
      .vfy_tkeep(vfy_tkeep),
      .vfy_tlast(vfy_tlast),
      .vfy_tuser(vfy_tuser),
      .wr_tvalid(rtl_wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(rtl_wr_tdata),
      .wr_tkeep(rtl_wr_tkeep),
      .wr_tlast(rtl_wr_tlast),
      .wr_tuser(rtl_wr_tuser),
      .hin_tvalid(hin_tvalid),
      .hin_tready(rtl_hin_tready),
      .hin_tdata(hin_tdata),
      .hin_tkeep(hin_tkeep),
      .hin_tlast(hin_tlast),
      .hout_tvalid(rtl_hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(rtl_hout_tdata),
      .hout_tkeep(rtl_hout_tkeep),
      .hout_tlast(rtl_hout_tlast),
      .sts_tvalid(rtl_sts_tvalid),
      .sts_tready(sts_tready),
      .sts_tdata(rtl_sts_tdata),
      .sts_tlast(rtl_sts_tlast),
      .paddr(paddr),
      .pprot(pprot),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(rtl_pready),
      .prdata(rtl_prdata),
      .pslverr(rtl_pslverr),
      .irq(rtl_irq)
  );

  localparam int NUM_CONTROLS = 12;

  typedef logic [NUM_CONTROLS-1:0] control_vec_t;

  // control outputs, the first seven of which the specification fixes at 0 in reset
  localparam control_vec_t LOW_IN_RESET = control_vec_t'(12'b0000_0111_1111);
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "rd_tready",
      "vfy_tready",
      "hin_tready",
      "pready",
      "hout_tvalid",
      "sts_tvalid",
      "wr_tvalid",
      "wr_tlast",
      "hout_tlast",
      "sts_tlast",
      "pslverr",
      "irq"
  };

  // compared payloads
  typedef enum int {
    PORT_CONTROLS,
    PORT_WR,
    PORT_HOUT,
    PORT_STS,
    PORT_APB,
    NUM_PORTS
  } port_e;

  localparam string PORT_NAMES[NUM_PORTS] = '{
      "control outputs",
      "wr payload",
      "hout payload",
      "sts_tdata",
      "prdata"
  };

  control_vec_t gate_controls;
  control_vec_t rtl_controls;
  control_vec_t unknown_last = '0;
  int reset_edges = 0;
  longint unsigned cycles_compared;
  longint unsigned cycles_checked;
  longint unsigned reset_cycles_checked;
  int mismatches;
  int unknown_cycles;
  int unknown_in_reset;
  int not_low_in_reset;
  longint unsigned unknown_count[NUM_CONTROLS];
  longint unsigned unknown_first[NUM_CONTROLS];
  longint unsigned port_compared[NUM_PORTS];
  longint unsigned port_mismatches[NUM_PORTS];
  longint unsigned port_first_mismatch[NUM_PORTS];

  assign gate_controls = {
    irq,
    pslverr,
    sts_tlast,
    hout_tlast,
    wr_tlast,
    wr_tvalid,
    sts_tvalid,
    hout_tvalid,
    pready,
    hin_tready,
    vfy_tready,
    rd_tready
  };

  assign rtl_controls = {
    rtl_irq,
    rtl_pslverr,
    rtl_sts_tlast,
    rtl_hout_tlast,
    rtl_wr_tlast,
    rtl_wr_tvalid,
    rtl_sts_tvalid,
    rtl_hout_tvalid,
    rtl_pready,
    rtl_hin_tready,
    rtl_vfy_tready,
    rtl_rd_tready
  };

  // bits where the RTL copy is known and the netlist differs or is unknown
  function automatic int differing(logic [255:0] gates, logic [255:0] rtl, int width);
    int count;
    count = 0;
    for (int i = 0; i < width; i++) begin
      if (!$isunknown(rtl[i]) && gates[i] !== rtl[i]) count++;
    end
    return count;
  endfunction

  function automatic control_vec_t unknown_bits(control_vec_t controls);
    control_vec_t bits;
    for (int i = 0; i < NUM_CONTROLS; i++) bits[i] = $isunknown(controls[i]);
    return bits;
  endfunction

  function automatic string control_names(control_vec_t select);
    string text;
    text = "";
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      if (select[i]) text = {text, " ", CONTROL_NAMES[i]};
    end
    return text;
  endfunction

  function automatic void compare(port_e port, logic [255:0] gates, logic [255:0] rtl, int width);
    logic [255:0] mask;
    port_compared[port]++;
    if (differing(gates, rtl, width) == 0) return;
    mismatches++;
    if (port_mismatches[port] == 0) port_first_mismatch[port] = cycles_compared;
    port_mismatches[port]++;
    mask = (256'(1) << width) - 256'(1);
    gates &= mask;
    rtl &= mask;
    fail($sformatf("gates: %s is %0h, the RTL gives %0h", PORT_NAMES[port], gates, rtl));
  endfunction

  // Count every cycle with an unknown control output, but report only a change of the unknown
  // set. A control that stays unknown would otherwise fill the failure print limit by itself.
  function automatic void check_known(string phase);
    control_vec_t unknown;
    unknown = unknown_bits(gate_controls);
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      if (unknown[i]) begin
        if (unknown_count[i] == 0) unknown_first[i] = cycles_compared;
        unknown_count[i]++;
      end
    end
    if (unknown != '0 && unknown != unknown_last) begin
      fail($sformatf("gates: unknown %s:%s", phase, control_names(unknown)));
    end
    unknown_last = unknown;
  endfunction

  // count reset edges, which the checks below wait for
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_edges <= reset_edges + 1;
  end

  // Check between edges, once the outputs of the last edge have settled. The first reset edge
  // is waited for because the registers are unknown until the synchronous reset has acted.
  always @(negedge clk) begin
    if (reset_edges > 0 && rst_n === 1'b0) begin
      reset_cycles_checked++;
      check_known("in reset");
      if ($isunknown(gate_controls)) begin
        unknown_in_reset++;
      end else if ((gate_controls & LOW_IN_RESET) != '0) begin
        not_low_in_reset++;
        fail($sformatf(
             "gates: controls %03h in reset, expected low: %03h", gate_controls, LOW_IN_RESET));
      end
    end else if (reset_edges > 0 && rst_n === 1'b1) begin
      cycles_checked++;
      check_known("out of reset");
      if ($isunknown(gate_controls)) unknown_cycles++;
    end

    // every output against the RTL copy, payloads while their valid is high
    if (reset_edges > 0) begin
      compare(PORT_CONTROLS, 256'(gate_controls), 256'(rtl_controls), NUM_CONTROLS);
      if (rtl_wr_tvalid === 1'b1) begin
        compare(PORT_WR, {wr_tuser, wr_tkeep, wr_tdata}, {rtl_wr_tuser, rtl_wr_tkeep, rtl_wr_tdata},
                TUSER_W + 16 + 128);
      end
      if (rtl_hout_tvalid === 1'b1) begin
        compare(PORT_HOUT, {hout_tkeep, hout_tdata}, {rtl_hout_tkeep, rtl_hout_tdata}, 16 + 128);
      end
      if (rtl_sts_tvalid === 1'b1) compare(PORT_STS, 256'(sts_tdata), 256'(rtl_sts_tdata), 64);
      if (psel === 1'b1 && penable === 1'b1) compare(PORT_APB, 256'(prdata), 256'(rtl_prdata), 32);
      cycles_compared++;
    end
  end

  final begin
    $display(
        "gates: %0d reset cycles and %0d cycles out of reset checked, %0d with an unknown control output, %0d in reset not low",
        reset_cycles_checked, cycles_checked, unknown_in_reset + unknown_cycles, not_low_in_reset);
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      if (unknown_count[i] != 0) begin
        $display("gates: %s unknown in %0d cycles, first in cycle %0d after the first reset edge",
                 CONTROL_NAMES[i], unknown_count[i], unknown_first[i]);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      string first;
      first = port_mismatches[port] == 0 ? "" :
          $sformatf(", first in cycle %0d", port_first_mismatch[port]);
      $display("gates: %s compared in %0d cycles, %0d differ%s", PORT_NAMES[port],
               port_compared[port], port_mismatches[port], first);
    end
    $display("gates: %0d cycles compared with the RTL, %0d mismatches", cycles_compared,
             mismatches);
  end
endmodule
