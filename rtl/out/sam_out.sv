// Drain and status stream

module sam_out
  import sam_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
           sam_desc_if.sink             desc,
           sam_bufport_if.client        buf_port,
    output logic                        hout_tvalid,
    input  logic                        hout_tready,
    output word_t                       hout_tdata,
    output logic                 [15:0] hout_tkeep,
    output logic                        hout_tlast,
    output logic                        sts_tvalid,
    input  logic                        sts_tready,
    output logic                 [63:0] sts_tdata,
    output logic                        sts_tlast
);

  typedef enum logic [2:0] {
    IDLE,
    DATA,
    STATUS_READ,
    STATUS_LOAD,
    STATUS_SEND,
    RELEASE
  } state_e;

  state_e          state;
  logic            head_valid;
  logic            head_is_drop;
  slot_t           head_slot;
  logic            pop;
  logic            read_valid;
  logic            read_ready;
  logic   [ 255:0] read_data;
  logic   [   1:0] status_word;
  logic   [   1:0] status_beat;
  logic   [255:64] status_rest;
  logic            pack_start;
  logic            pack_done;
  logic            sts_fire;

  sam_out_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc.valid),
      .in_ready(desc.ready),
      .in_is_drop(desc.is_drop),
      .in_slot(desc.slot),
      .in_desc(desc.desc),
      .head_valid(head_valid),
      .head_is_drop(head_is_drop),
      .head_slot(head_slot),
      .pop(pop),
      .read_valid(read_valid),
      .read_word(status_word),
      .read_ready(read_ready),
      .read_data(read_data)
  );

  sam_out_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .start(pack_start),
      .slot(head_slot),
      .done(pack_done),
      .buf_port(buf_port),
      .hout_tvalid(hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(hout_tdata),
      .hout_tkeep(hout_tkeep),
      .hout_tlast(hout_tlast)
  );

  assign pack_start = (state == IDLE) && head_valid && !head_is_drop;
  assign read_valid = (state == STATUS_READ);
  assign pop        = (state == RELEASE);
  assign sts_fire   = sts_tvalid && sts_tready;

  // one entry at a time: data beats, descriptor beats, then the slot release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= IDLE;
      status_word <= '0;
      status_beat <= '0;
    end else begin
      case (state)
        IDLE: begin
          status_word <= '0;
          if (head_valid) begin
            state <= head_is_drop ? STATUS_READ : DATA;
          end
        end
        DATA: begin
          if (pack_done) begin
            state <= STATUS_READ;
          end
        end
        STATUS_READ: begin
          if (read_ready) begin
            state <= STATUS_LOAD;
          end
        end
        STATUS_LOAD: begin
          status_beat <= '0;
          state       <= STATUS_SEND;
        end
        STATUS_SEND: begin
          if (sts_fire) begin
            status_beat <= status_beat + 2'd1;
            if (status_beat == 2'd3) begin
              status_word <= status_word + 2'd1;
              state <= (status_word == 2'd3) ? RELEASE : STATUS_READ;
            end
          end
        end
        RELEASE: begin
          state <= IDLE;
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // descriptor beats, the RAM word is valid only in the cycle after its read
  always_ff @(posedge clk) begin
    if (state == STATUS_LOAD) begin
      status_rest <= read_data[255:64];
    end else if (sts_fire) begin
      status_rest <= {64'b0, status_rest[255:128]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts_tvalid <= 1'b0;
      sts_tdata  <= '0;
      sts_tlast  <= 1'b0;
    end else if (state == STATUS_LOAD) begin
      sts_tvalid <= 1'b1;
      sts_tdata  <= read_data[63:0];
      sts_tlast  <= 1'b0;
    end else if (sts_fire) begin
      sts_tvalid <= (status_beat != 2'd3);
      sts_tdata  <= status_rest[127:64];
      sts_tlast  <= (status_word == 2'd3) && (status_beat == 2'd2);
    end
  end

  // release the slot of a drained block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc.free_valid <= 1'b0;
      desc.free_slot  <= '0;
    end else begin
      desc.free_valid <= pop && !head_is_drop;
      desc.free_slot  <= head_slot;
    end
  end

endmodule
