// Write path, mode and interrupt cover points

module sam_tb_cover
  import sam_pkg::*;
  import sam_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // modes
    input logic mode_write,
    input logic mode_pending,
    input logic read_idle,
    input logic read_ingest_idle,
    input logic write_idle,
    input logic encoder_idle,
    input logic sts_tvalid,
    input logic sts_tready,
    input logic sts_tlast,

    // rewrite queue
    input logic rwq_empty,
    input logic rwq_full,
    input logic rwq_ovf,

    // interrupt status register
    input logic [IRQ_BITS-1:0] irq_status
);
  localparam int RWQ_EMPTY = 0;
  localparam int RWQ_FULL = 1;
  localparam int RWQ_OVERFLOW = 2;

  covergroup cg_rwq with function sample (int state);
    queue: coverpoint state {
      bins empty = {RWQ_EMPTY};
      bins full = {RWQ_FULL};
      bins overflowing = {RWQ_OVERFLOW};
    }
  endgroup

  covergroup cg_mode with function sample (bit to_write, bit old_traffic, bit in_flight);
    direction: coverpoint to_write {bins to_read = {0}; bins to_write = {1};}
    traffic: coverpoint old_traffic {bins with_traffic = {1};}
    request: coverpoint in_flight {bins in_flight = {1};}
    direction_traffic: cross direction, traffic;
    direction_request: cross direction, request;
  endgroup

  covergroup cg_irq with function sample (int bit_index, bit raised);
    cause: coverpoint bit_index {
      bins record = {IRQ_RECORD};
      bins queue_ovf = {IRQ_QUEUE_OVF};
      bins dropped = {IRQ_DROPPED};
      bins preempt = {IRQ_PREEMPT};
      bins deadline = {IRQ_DEADLINE};
      bins erase_off = {IRQ_ERASE_OFF};
      bins failed = {IRQ_FAILED};
      bins full_rewrite = {IRQ_FULL_REWRITE};
      bins host_err = {IRQ_HOST_ERR};
      bins redecoded = {IRQ_REDECODED};
    }
    change: coverpoint raised {bins raised = {1}; bins cleared = {0};}
    cause_change: cross cause, change;
  endgroup

  cg_rwq cover_rwq = new();
  cg_mode cover_mode = new();
  cg_irq cover_irq = new();

  // state between samples
  logic rwq_empty_before;
  logic rwq_full_before;
  logic mode_before;
  logic [IRQ_BITS-1:0] irq_before;
  bit pending_busy;
  int mode_descriptors;
  logic paths_idle;

  // hits for the test's figures
  int hits_rwq[3];
  int hits_mode[2][2];
  int hits_irq[IRQ_BITS][2];

  assign paths_idle = mode_write ? write_idle && encoder_idle : read_idle && read_ingest_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      rwq_empty_before <= 1'b1;
      rwq_full_before <= 1'b0;
      mode_before <= 1'b0;
      irq_before <= '0;
      pending_busy = 1'b0;
      mode_descriptors = 0;
    end else begin
      // rewrite queue drained, filled and refusing a row
      if (rwq_empty && !rwq_empty_before) begin
        cover_rwq.sample(RWQ_EMPTY);
        hits_rwq[RWQ_EMPTY]++;
      end
      if (rwq_full && !rwq_full_before) begin
        cover_rwq.sample(RWQ_FULL);
        hits_rwq[RWQ_FULL]++;
      end
      if (rwq_ovf) begin
        cover_rwq.sample(RWQ_OVERFLOW);
        hits_rwq[RWQ_OVERFLOW]++;
      end
      rwq_empty_before <= rwq_empty;
      rwq_full_before <= rwq_full;

      // mode changes, with the old mode's traffic and whether the request had to wait
      if (sts_tvalid && sts_tready && sts_tlast) mode_descriptors++;
      if (mode_write != mode_before) begin
        cover_mode.sample(mode_write, mode_descriptors > 0, pending_busy);
        hits_mode[mode_write][0] += int'(mode_descriptors > 0);
        hits_mode[mode_write][1] += int'(pending_busy);
        mode_descriptors = 0;
      end
      if (!mode_pending) pending_busy = 1'b0;
      else if (!paths_idle) pending_busy = 1'b1;
      mode_before <= mode_write;

      // interrupt bits raised by an event and cleared by a write
      for (int i = 0; i < IRQ_BITS; i++) begin
        if (irq_status[i] != irq_before[i]) begin
          cover_irq.sample(i, irq_status[i]);
          hits_irq[i][irq_status[i]]++;
        end
      end
      irq_before <= irq_status;
    end
  end

  // Print the hits once the test has ended, since both environments end with $finish.
  final begin
    string text;
    text = $sformatf("rewrite queue empty/full/overflowing %0d/%0d/%0d", hits_rwq[RWQ_EMPTY],
                     hits_rwq[RWQ_FULL], hits_rwq[RWQ_OVERFLOW]);
    text = {text, $sformatf(", mode changes to read/write after traffic %0d/%0d, in flight %0d/%0d",
                            hits_mode[0][0], hits_mode[1][0], hits_mode[0][1], hits_mode[1][1])};
    text = {text, ", interrupt causes raised/cleared"};
    for (int i = 0; i < IRQ_BITS; i++) text = {text, $sformatf(" %0d/%0d", hits_irq[i][1], hits_irq[i][0])};
    sam_report::figure({"write path, mode and interrupt cover points: ", text});
  end
endmodule
