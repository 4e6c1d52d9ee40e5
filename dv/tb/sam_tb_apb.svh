// APB4 requester

class sam_apb_driver;
  virtual sam_tb_if vif;
  semaphore lock;
  int accesses;
  int timeouts;

  function new(virtual sam_tb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Drive each phase of a transfer now. Callers that place the phases in chosen cycles
  // themselves call these while they hold the lock.
  function void setup(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      logic [2:0] prot);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= strb;
    vif.pprot <= prot;
  endfunction

  function void setup_write(logic [11:0] addr, logic [31:0] data);
    setup(1'b1, addr, data, 4'hF, 3'h0);
  endfunction

  function void enable();
    vif.penable <= 1'b1;
  endfunction

  function void end_transfer();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endfunction

  // setup phase at the next edge, access phase until PREADY
  task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit error, input bit start_now = 1'b0);
    int wait_cycles;
    logic [31:0] data;
    logic [2:0] prot;
    lock.get(1);
    if (!start_now) @(posedge vif.clk);

    // random write data on reads and a random protection type, drawn in this order
    data = write ? wdata : 32'(sam_rand::next());
    prot = 3'(sam_rand::range(0, 7));
    setup(write, addr, data, write ? strb : 4'h0, prot);
    @(posedge vif.clk);
    enable();
    wait_cycles = 0;
    do begin
      @(posedge vif.clk);
      wait_cycles++;
    end while (vif.pready !== 1'b1 && wait_cycles < 64);
    if (vif.pready !== 1'b1) timeouts++;
    rdata = vif.prdata;
    error = vif.pslverr;
    end_transfer();
    accesses++;
    lock.put(1);
  endtask

  task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    access (1'b1, addr, data, strb, rdata, error);
    if (error) sam_report::fail($sformatf("apb: write to %03h answered PSLVERR", addr));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, data, error);
    if (error) sam_report::fail($sformatf("apb: read of %03h answered PSLVERR", addr));
  endtask
endclass
