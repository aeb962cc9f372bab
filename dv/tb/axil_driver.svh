class axil_driver;
  virtual bmx_axil_if vif;
  longint last_write_cycle;
  int max_wait = 10000;
  bit random_skew = 1;

  function new(virtual bmx_axil_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
  endfunction

  // address and data are offered together, or the data a few cycles late
  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strobe = 4'hF);
    bit address_done;
    bit data_done;
    bit taken;
    int data_delay;
    int waited;
    data_delay = (random_skew && $urandom_range(3) == 0) ? $urandom_range(1, 3) : 0;
    vif.awaddr  <= addr;
    vif.awvalid <= 1;
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
    vif.wvalid  <= data_delay == 0;
    vif.bready  <= 1;
    address_done = 0;
    data_done = 0;
    taken = 0;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      waited++;
      if (waited > max_wait) begin
        tb_error($sformatf("register write to %h never completed", addr));
        idle();
        return;
      end
      if (vif.awvalid && vif.awready) begin
        address_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1;
        vif.wvalid <= 0;
      end else if (!data_done && waited >= data_delay) vif.wvalid <= 1;
      if (address_done && data_done && !taken) begin
        taken = 1;
        last_write_cycle = vif.cycle;
      end
      if (vif.bvalid && vif.bready) begin
        if (!address_done || !data_done)
          tb_error("register write response before its address and data");
        resp = vif.bresp;
        vif.bready <= 0;
        return;
      end
    end
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited;
    vif.araddr  <= addr;
    vif.arvalid <= 1;
    vif.rready  <= 1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      waited++;
      if (waited > max_wait) begin
        tb_error($sformatf("register read of %h never completed", addr));
        idle();
        return;
      end
      if (vif.arvalid && vif.arready) vif.arvalid <= 0;
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        vif.rready <= 0;
        return;
      end
    end
  endtask
endclass
