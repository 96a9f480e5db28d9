class apb_driver;

  virtual ftb_apb_if vif;
  virtual ftb_ctl_if ctl;

  bit busy;
  bit idle_due;
  int unsigned transfers;
  int unsigned errors_seen;
  longint      done_cycle;
  longint      setup_cycle;

  // access phase bookkeeping for the monitor
  int unsigned wait_states;
  bit          in_access;

  function new(virtual ftb_apb_if vif, virtual ftb_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  task automatic idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endtask

  // one APB4 transfer, setup at the next drive point
  task automatic xfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                      output bit [31:0] rdata, output bit err);
    while (busy) @(negedge vif.clk);
    busy = 1'b1;
    // a call right after the last completion goes back to back; the pending idle is
    // cancelled only at the drive point, so a call made on that edge still idles first
    @(negedge vif.clk);
    idle_due = 1'b0;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : 32'($urandom());
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'($urandom());
    setup_cycle = ctl.cycle;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      #(SAMPLE_DELAY);
      if (vif.pready === 1'b1) break;
      @(negedge vif.clk);
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    done_cycle = ctl.cycle;
    transfers++;
    if (err) errors_seen++;
    idle_due = 1'b1;
    busy = 1'b0;
    fork
      begin
        @(negedge vif.clk);
        if (idle_due) idle();
        idle_due = 1'b0;
      end
    join_none
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    xfer(1'b1, addr, data, strb, rdata, err);
    if (err) tb_fail($sformatf("APB write 0x%03h = 0x%08h gave PSLVERR", addr, data));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    xfer(1'b0, addr, '0, 4'h0, data, err);
    if (err) tb_fail($sformatf("APB read 0x%03h gave PSLVERR", addr));
  endtask

  task automatic read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_fail($sformatf("%s: read 0x%03h expected 0x%08h seen 0x%08h (mask 0x%08h)",
                        what, addr, expected & mask, data & mask, mask));
  endtask

  // protocol checks on the completer side
  task automatic monitor();
    forever begin
      @(negedge vif.clk);
      #(SAMPLE_DELAY);
      if (ctl.since_reset <= RELEASE_SAMPLES) begin
        if (vif.pready === 1'b1) tb_fail("pready_o high while the block is in reset");
        wait_states = 0;
      end else if (vif.psel && vif.penable) begin
        if (vif.pready === 1'b1) begin
          wait_states = 0;
          if ($isunknown(vif.prdata) && !vif.pwrite) tb_fail("prdata_o unknown at read completion");
          if ($isunknown(vif.pslverr)) tb_fail("pslverr_o unknown at completion");
        end else begin
          wait_states++;
          if (wait_states == 2)
            tb_fail($sformatf("APB transfer to 0x%03h took more than one wait state", vif.paddr));
        end
      end else begin
        wait_states = 0;
      end
    end
  endtask

endclass
