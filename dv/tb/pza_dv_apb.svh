// APB master

class pza_apb;
  virtual pza_apb_if bus;
  int errors;

  function new(virtual pza_apb_if apb_bus);
    bus = apb_bus;
  endfunction

  // Run one transfer, waiting out the wait states
  task transfer(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                output bit [31:0] read_data, output bit slave_error);
    int waited = 0;
    @(posedge bus.pclk);
    bus.psel <= 1;
    bus.penable <= 0;
    bus.pwrite <= write;
    bus.paddr <= address;
    bus.pwdata <= data;
    bus.pstrb <= write ? strobe : 4'h0;
    @(posedge bus.pclk);
    bus.penable <= 1;
    do begin
      @(posedge bus.pclk);
      waited++;
    end while (!bus.pready && waited < 64);
    read_data   = bus.prdata;
    slave_error = bus.pslverr;
    // pclk is the slower clock here, so an access must end within 16 pclk cycles
    if (!bus.pready) begin
      errors++;
      $display("apb ERROR no PREADY within 64 pclk cycles at %03x", address);
    end else if (waited > 16) begin
      errors++;
      $display("apb ERROR access at %03x took %0d pclk cycles, the limit is 16", address, waited);
    end else if (waited == 1) begin
      errors++;
      $display("apb ERROR access at %03x ended without a wait state", address);
    end
    bus.psel <= 0;
    bus.penable <= 0;
  endtask

  // Start a write and leave it in its access phase, for a reset to abandon
  task begin_write(bit [11:0] address, bit [31:0] data);
    @(posedge bus.pclk);
    bus.psel <= 1;
    bus.penable <= 0;
    bus.pwrite <= 1;
    bus.paddr <= address;
    bus.pwdata <= data;
    bus.pstrb <= 4'hF;
    @(posedge bus.pclk);
    bus.penable <= 1;
  endtask

  task abandon();
    @(posedge bus.pclk);
    bus.psel <= 0;
    bus.penable <= 0;
  endtask

  task write(bit [11:0] address, bit [31:0] data, output bit slave_error);
    bit [31:0] ignored;
    transfer(1, address, data, 4'hF, ignored, slave_error);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit slave_error);
    transfer(0, address, 0, 4'h0, data, slave_error);
  endtask
endclass
