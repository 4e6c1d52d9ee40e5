// Buffer port and descriptor ownership proof harness

module sam_port_owner_formal
  import sam_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   select_write,
    input logic   read_req_valid,
    input logic   read_req_write,
    input slot_t  read_req_slot,
    input slice_t read_req_slice,
    input row_t   read_req_row,
    input word_t  read_req_wdata,
    input logic   write_req_valid,
    input logic   write_req_write,
    input slot_t  write_req_slot,
    input slice_t write_req_slice,
    input row_t   write_req_row,
    input word_t  write_req_wdata,
    input logic   buffer_req_ready,
    input word_t  buffer_rdata,
    input logic   read_desc_valid,
    input logic   read_desc_is_drop,
    input slot_t  read_desc_slot,
    input desc_t  read_desc_desc,
    input logic   write_desc_valid,
    input logic   write_desc_is_drop,
    input slot_t  write_desc_slot,
    input desc_t  write_desc_desc,
    input logic   drain_ready,
    input logic   drain_free_valid,
    input slot_t  drain_free_slot
);

  sam_bufport_if read_client ();
  sam_bufport_if write_client ();
  sam_bufport_if buffer_port ();
  sam_desc_if read_source ();
  sam_desc_if write_source ();
  sam_desc_if drain ();

  sam_bufport_mux u_bufport_mux (
      .select_write(select_write),
      .read_client (read_client.buffer),
      .write_client(write_client.buffer),
      .buffer_port (buffer_port.client)
  );

  sam_desc_mux u_desc_mux (
      .select_write(select_write),
      .read_source(read_source.sink),
      .write_source(write_source.sink),
      .drain(drain.source)
  );

  // Drive the clients and sources
  assign read_client.req_valid = read_req_valid;
  assign read_client.req_write = read_req_write;
  assign read_client.req_slot = read_req_slot;
  assign read_client.req_slice = read_req_slice;
  assign read_client.req_row = read_req_row;
  assign read_client.req_wdata = read_req_wdata;
  assign write_client.req_valid = write_req_valid;
  assign write_client.req_write = write_req_write;
  assign write_client.req_slot = write_req_slot;
  assign write_client.req_slice = write_req_slice;
  assign write_client.req_row = write_req_row;
  assign write_client.req_wdata = write_req_wdata;

  assign read_source.valid = read_desc_valid;
  assign read_source.is_drop = read_desc_is_drop;
  assign read_source.slot = read_desc_slot;
  assign read_source.desc = read_desc_desc;
  assign write_source.valid = write_desc_valid;
  assign write_source.is_drop = write_desc_is_drop;
  assign write_source.slot = write_desc_slot;
  assign write_source.desc = write_desc_desc;

  // Answer an accepted read BUF_RD_LAT cycles later, as the buffer does
  logic [BUF_RD_LAT-1:0] buffer_due;
  logic                  buffer_read;

  assign buffer_read = buffer_port.req_valid && buffer_port.req_ready && !buffer_port.req_write;
  assign buffer_port.req_ready = buffer_req_ready;
  assign buffer_port.rsp_valid = buffer_due[BUF_RD_LAT-1];
  assign buffer_port.rsp_rdata = buffer_rdata;

  // Reads each client saw accepted, and the response each is owed
  logic [BUF_RD_LAT-1:0] read_due;
  logic [BUF_RD_LAT-1:0] write_due;
  logic                  read_issued;
  logic                  write_issued;

  assign read_issued = read_client.req_valid && read_client.req_ready && !read_client.req_write;
  assign write_issued = write_client.req_valid && write_client.req_ready && !write_client.req_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_due <= '0;
      read_due   <= '0;
      write_due  <= '0;
    end else begin
      buffer_due <= {buffer_due[BUF_RD_LAT-2:0], buffer_read};
      read_due   <= {read_due[BUF_RD_LAT-2:0], read_issued};
      write_due  <= {write_due[BUF_RD_LAT-2:0], write_issued};
    end
  end

  // Slots the drain holds, and the source that handed each
  logic [NUM_SLOTS-1:0] held;
  logic [NUM_SLOTS-1:0] held_write;
  logic                 hand_off;

  assign hand_off = drain.valid && drain.ready && !drain.is_drop;
  assign drain.ready = drain_ready;
  assign drain.free_valid = drain_free_valid;
  assign drain.free_slot = drain_free_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      held_write <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (hand_off && drain.slot == slot_t'(s)) begin
          held[s]       <= 1'b1;
          held_write[s] <= select_write;
        end else if (drain_free_valid && drain_free_slot == slot_t'(s)) begin
          held[s] <= 1'b0;
        end
      end
    end
  end

  logic [1:0] cycle = 2'd0;
  logic       select_before;
  logic       drain_waited;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
    select_before <= select_write;
    drain_waited  <= drain.valid;
  end

  // Reset first. The owner changes only with no read response due, no descriptor
  // waiting and every slot back from the drain, as the mode change rule gives,
  // and the drain releases only a slot it holds.
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      if (select_write != select_before) begin
        assume (buffer_due == '0 && !drain_waited && held == '0);
      end
    end
    assume (read_desc_slot < slot_t'(NUM_SLOTS));
    assume (write_desc_slot < slot_t'(NUM_SLOTS));
    if (drain_free_valid) begin
      assume (drain_free_slot < slot_t'(NUM_SLOTS));
      assume (held[drain_free_slot] && !(hand_off && drain.slot == drain_free_slot));
    end
  end

  always_comb begin
    if (cycle != 2'd0) begin
      // only the selected client reaches the buffer
      assert (buffer_port.req_valid == (select_write ? write_req_valid : read_req_valid));
      if (select_write) begin
        assert (buffer_port.req_write == write_req_write && buffer_port.req_slot == write_req_slot);
        assert (buffer_port.req_slice == write_req_slice && buffer_port.req_row == write_req_row);
        assert (buffer_port.req_wdata == write_req_wdata);
      end else begin
        assert (buffer_port.req_write == read_req_write && buffer_port.req_slot == read_req_slot);
        assert (buffer_port.req_slice == read_req_slice && buffer_port.req_row == read_req_row);
        assert (buffer_port.req_wdata == read_req_wdata);
      end

      // the unselected client sees no grant and no response
      if (select_write) begin
        assert (!read_client.req_ready && !read_client.rsp_valid);
      end else begin
        assert (!write_client.req_ready && !write_client.rsp_valid);
      end

      // a response goes to the client that issued the read, with the buffer's data
      assert (read_client.rsp_valid == read_due[BUF_RD_LAT-1]);
      assert (write_client.rsp_valid == write_due[BUF_RD_LAT-1]);
      assert (buffer_port.rsp_valid == (read_client.rsp_valid || write_client.rsp_valid));
      assert (buffer_due == (read_due | write_due));
      assert (select_write ? read_due == '0 : write_due == '0);
      if (read_client.rsp_valid) begin
        assert (read_client.rsp_rdata == buffer_rdata);
      end
      if (write_client.rsp_valid) begin
        assert (write_client.rsp_rdata == buffer_rdata);
      end

      // the drain takes the selected source's descriptor
      assert (drain.valid == (select_write ? write_desc_valid : read_desc_valid));
      if (select_write) begin
        assert (drain.is_drop == write_desc_is_drop && drain.slot == write_desc_slot);
        assert (drain.desc == write_desc_desc);
      end else begin
        assert (drain.is_drop == read_desc_is_drop && drain.slot == read_desc_slot);
        assert (drain.desc == read_desc_desc);
      end

      // a hand-off is seen by the selected source only
      if (select_write) begin
        assert (!read_source.ready && !read_source.free_valid);
      end else begin
        assert (!write_source.ready && !write_source.free_valid);
      end
      assert ((read_source.valid && read_source.ready) == (drain.valid && drain.ready && !select_write));
      assert ((write_source.valid && write_source.ready) == (drain.valid && drain.ready && select_write));

      // a slot release goes back to the source that handed the slot
      if (read_source.free_valid) begin
        assert (held[read_source.free_slot] && !held_write[read_source.free_slot]);
        assert (read_source.free_slot == drain_free_slot);
      end
      if (write_source.free_valid) begin
        assert (held[write_source.free_slot] && held_write[write_source.free_slot]);
        assert (write_source.free_slot == drain_free_slot);
      end
      assert (drain_free_valid == (read_source.free_valid || write_source.free_valid));

      // slots held by the drain all came from the selected source
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (held[s]) begin
          assert (held_write[s] == select_write);
        end
      end
    end
  end

endmodule
