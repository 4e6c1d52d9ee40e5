// AXI4-Stream port rules

module sam_axis_checker #(
    parameter int DATA_W = 128,
    parameter int USER_W = 1,
    parameter int FRAME_BEATS = 0,
    parameter bit SOURCE_IS_DUT = 1'b1,
    parameter bit ALWAYS_READY = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                valid,
    input logic                ready,
    input logic [  DATA_W-1:0] data,
    input logic [DATA_W/8-1:0] keep,
    input logic                last,
    input logic [  USER_W-1:0] user
);
  import sam_check_pkg::*;

  logic transfer;
  int   beat;

  assign transfer = valid && ready;

  // beat position in a frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (transfer) begin
      beat <= last ? 0 : beat + 1;
    end
  end

  // source holds valid and payload until ready
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else fail($sformatf("%m: valid dropped before ready"));

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
      data
  ) && $stable(
      keep
  ) && $stable(
      last
  ) && $stable(
      user
  ))
  else fail($sformatf("%m: payload changed while waiting for ready"));

  // no transfer while in reset
  // Outputs of synchronously reset flops hold from the first reset edge, so the check
  // starts at the second. It uses the sampled rst_n of both edges and no checker state,
  // which would start unknown or random.
  if (SOURCE_IS_DUT) begin : g_dut_source
    a_quiet_in_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !valid)
    else fail($sformatf("%m: valid high in reset"));

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        valid
    ) && (!valid || !$isunknown(
        {data, keep, last}
    )))
    else fail($sformatf("%m: unknown valid or payload"));
  end else begin : g_dut_sink
    a_not_ready_in_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ready)
    else fail($sformatf("%m: ready high in reset"));

    a_known_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
    else fail($sformatf("%m: unknown ready"));
  end

  // the read detector is never back-pressured
  if (ALWAYS_READY) begin : g_always_ready
    a_ready :
    assert property (@(posedge clk) rst_n |-> ready)
    else fail($sformatf("%m: ready low out of reset"));
  end

  // TLAST closes every frame of fixed length
  if (FRAME_BEATS > 0) begin : g_frame
    a_last_on_frame_end :
    assert property (@(posedge clk) disable iff (!rst_n) transfer |-> last == (beat == FRAME_BEATS - 1))
    else fail($sformatf("%m: TLAST %0d on beat %0d of a %0d-beat frame", last, beat, FRAME_BEATS));
  end
endmodule
