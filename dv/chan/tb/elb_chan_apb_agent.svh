// APB4 master of the register port

class elb_chan_apb_agent;

  virtual elb_chan_apb_if vif;
  int unsigned max_wait_cycles;
  int unsigned protocol_errors;
  local bit busy;

  function new(virtual elb_chan_apb_if vif);
    this.vif = vif;
    max_wait_cycles = 64;
    protocol_errors = 0;
    busy = 1'b0;
  endfunction

  function void init();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endfunction

  // One transfer. The setup phase is driven just after the current edge, so a call made right
  // at an edge puts PSEL up in the cycle that follows it. Gives the wait states seen.
  task access(input bit write, input bit [APB_ADDR_W-1:0] addr, input bit [31:0] wdata,
              input bit [3:0] strb, input bit [2:0] prot, output bit [31:0] rdata,
              output bit slverr, output int unsigned waits);
    if (busy) $fatal(1, "elb_chan_apb_agent: overlapping accesses");
    busy = 1'b1;
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= write ? wdata : '0;
    vif.cb.pstrb <= write ? strb : 4'h0;
    vif.cb.pprot <= prot;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waits = 0;
    forever begin
      @(vif.cb);
      if (vif.cb.pready === 1'b1) break;
      waits++;
      if (waits > max_wait_cycles) begin
        protocol_errors++;
        $error("apb: no PREADY within %0d cycles at 0x%03h", max_wait_cycles, addr);
        break;
      end
    end
    rdata = vif.cb.prdata;
    slverr = (vif.cb.pslverr === 1'b1);
    if (vif.cb.pslverr !== 1'b0 && vif.cb.pslverr !== 1'b1) begin
      protocol_errors++;
      $error("apb: PSLVERR unknown at 0x%03h", addr);
    end
    if (!write && $isunknown(vif.cb.prdata)) begin
      protocol_errors++;
      $error("apb: PRDATA unknown on a read of 0x%03h", addr);
    end
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.pstrb <= 4'h0;
    busy = 1'b0;
  endtask

  task write(input bit [APB_ADDR_W-1:0] addr, input bit [31:0] data, output bit slverr,
             input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    int unsigned waits;
    @(vif.cb);
    access(1'b1, addr, data, strb, 3'b000, unused, slverr, waits);
  endtask

  task read(input bit [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit slverr);
    int unsigned waits;
    @(vif.cb);
    access(1'b0, addr, '0, 4'h0, 3'b000, data, slverr, waits);
  endtask

endclass
