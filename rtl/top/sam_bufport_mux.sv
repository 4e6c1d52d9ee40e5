// Buffer port shared by the read and write paths

module sam_bufport_mux (
    input logic                 select_write,
          sam_bufport_if.buffer read_client,
          sam_bufport_if.buffer write_client,
          sam_bufport_if.client buffer_port
);

  // requests of the selected client
  assign buffer_port.req_valid  = select_write ? write_client.req_valid : read_client.req_valid;
  assign buffer_port.req_write  = select_write ? write_client.req_write : read_client.req_write;
  assign buffer_port.req_slot   = select_write ? write_client.req_slot : read_client.req_slot;
  assign buffer_port.req_slice  = select_write ? write_client.req_slice : read_client.req_slice;
  assign buffer_port.req_row    = select_write ? write_client.req_row : read_client.req_row;
  assign buffer_port.req_wdata  = select_write ? write_client.req_wdata : read_client.req_wdata;

  // the other client sees no grant and no response
  assign read_client.req_ready  = !select_write && buffer_port.req_ready;
  assign read_client.rsp_valid  = !select_write && buffer_port.rsp_valid;
  assign read_client.rsp_rdata  = buffer_port.rsp_rdata;
  assign write_client.req_ready = select_write && buffer_port.req_ready;
  assign write_client.rsp_valid = select_write && buffer_port.rsp_valid;
  assign write_client.rsp_rdata = buffer_port.rsp_rdata;

endmodule
