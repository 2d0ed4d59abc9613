// APB4 master agent and protocol check on the system-side register port

typedef struct {
  bit                           write;
  bit [elb_pkg::APB_ADDR_W-1:0] addr;
  bit [elb_pkg::APB_DATA_W-1:0] wdata;
  bit [3:0]                     strb;
  bit [2:0]                     prot;
  bit [elb_pkg::APB_DATA_W-1:0] rdata;
  bit                           slverr;
  bit                           aborted;
  bit                           timed_out;
  realtime                      start_time;
  realtime                      ready_time;
  longint unsigned              start_cycle;
  longint unsigned              ready_cycle;
  int unsigned                  wait_states;
} elb_apb_access_t;

class elb_apb_agent;

  virtual elb_apb_if vif;

  // Settings
  int unsigned       max_wait_cycles;
  bit                abort_on_reset;
  bit                check_ready_outside_access;

  // Results
  elb_apb_access_t   history                    [$];
  int unsigned       protocol_errors;
  longint unsigned   cycle_count;
  int unsigned       reset_count;

  local bit          busy;
  local bit          started;

  function new(virtual elb_apb_if vif);
    this.vif = vif;
    max_wait_cycles = 4096;
    abort_on_reset = 1'b1;
    check_ready_outside_access = 1'b1;
    protocol_errors = 0;
    cycle_count = 0;
    reset_count = 0;
    busy = 1'b0;
    started = 1'b0;
  endfunction

  // Idle bus, no clock needed
  function void init();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    // One simulator drives a clocking output only when its own copy changes, and that copy starts
    // from the random pin value, so the idle values go through the clocking block as well
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endfunction

  // Cycle counter, reset watcher and protocol check
  task start();
    if (started) return;
    started = 1'b1;
    fork
      count_cycles();
      watch_reset();
      run_protocol_check();
    join_none
  endtask

  local task count_cycles();
    forever begin
      @(vif.mon_cb);
      cycle_count++;
    end
  endtask

  // Counts every assertion of the system reset, however short
  local task watch_reset();
    forever begin
      @(negedge vif.rst_n);
      reset_count++;
    end
  endtask

  task idle(int unsigned cycles);
    repeat (cycles) @(vif.cb);
  endtask

  task write(input bit [elb_pkg::APB_ADDR_W-1:0] addr, input bit [elb_pkg::APB_DATA_W-1:0] data,
             output bit slverr, input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b000);
    elb_apb_access_t item;
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = data;
    item.strb = strb;
    item.prot = prot;
    access (item);
    slverr = item.slverr;
  endtask

  task read(input bit [elb_pkg::APB_ADDR_W-1:0] addr, output bit [elb_pkg::APB_DATA_W-1:0] data,
            output bit slverr, input bit [2:0] prot = 3'b000);
    elb_apb_access_t item;
    item = '{default: 0};
    item.write = 1'b0;
    item.addr = addr;
    item.strb = 4'h0;
    item.prot = prot;
    access (item);
    data   = item.rdata;
    slverr = item.slverr;
  endtask

  // One transfer: setup phase, access phase, wait states until PREADY. With give_up_after set,
  // a transfer that sees no PREADY within that many wait states is dropped without an error, and
  // with hold_through_reset set it is kept up across a system reset.
  task access (inout elb_apb_access_t item, input int unsigned give_up_after = 0,
               input bit hold_through_reset = 1'b0);
    int unsigned resets_at_start;
    bit done;

    if (busy) $fatal(1, "elb_apb_agent: overlapping accesses");
    busy = 1'b1;
    item.rdata = '0;
    item.slverr = 1'b0;
    item.aborted = 1'b0;
    item.timed_out = 1'b0;
    item.wait_states = 0;
    resets_at_start = reset_count;

    // Setup phase
    @(vif.cb);
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= item.write;
    vif.cb.paddr <= item.addr;
    vif.cb.pwdata <= item.write ? item.wdata : '0;
    vif.cb.pstrb <= item.write ? item.strb : 4'h0;
    vif.cb.pprot <= item.prot;

    // Access phase starts on the next edge
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    item.start_time = $realtime;
    item.start_cycle = cycle_count;

    done = 1'b0;
    while (!done) begin
      @(vif.cb);
      if (abort_on_reset && !hold_through_reset && (reset_count != resets_at_start || vif.cb.rst_n !== 1'b1)) begin
        item.aborted = 1'b1;
        done = 1'b1;
      end else if (vif.cb.pready === 1'b1) begin
        item.rdata  = vif.cb.prdata;
        item.slverr = (vif.cb.pslverr === 1'b1);
        if (vif.cb.pslverr !== 1'b0 && vif.cb.pslverr !== 1'b1) begin
          protocol_errors++;
          $error("elb_apb_agent: PSLVERR unknown at PREADY, addr 0x%03h", item.addr);
        end
        if (!item.write && !item.slverr && $isunknown(vif.cb.prdata)) begin
          protocol_errors++;
          $error("elb_apb_agent: PRDATA unknown on read of 0x%03h", item.addr);
        end
        done = 1'b1;
      end else if (give_up_after != 0 && item.wait_states >= give_up_after) begin
        item.timed_out = 1'b1;
        done = 1'b1;
      end else if (item.wait_states >= max_wait_cycles) begin
        item.timed_out = 1'b1;
        done = 1'b1;
        $error("elb_apb_agent: no PREADY within %0d cycles, %s 0x%03h", max_wait_cycles,
               item.write ? "write" : "read", item.addr);
      end else begin
        item.wait_states++;
      end
    end
    item.ready_time  = $realtime;
    item.ready_cycle = cycle_count;

    // Back to idle
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.pstrb <= 4'h0;
    history.push_back(item);
    busy = 1'b0;
  endtask

  function elb_apb_access_t last();
    if (history.size() == 0) return '{default: 0};
    return history[history.size()-1];
  endfunction

  // PREADY and PSLVERR belong to the access phase; outputs are known out of reset
  task run_protocol_check();
    bit                           previous_access;
    bit [elb_pkg::APB_ADDR_W-1:0] previous_addr;
    bit                           previous_write;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.rst_n === 1'b1) begin
        if ($isunknown(vif.mon_cb.pready) || $isunknown(vif.mon_cb.pslverr)) begin
          protocol_errors++;
          $error("apb check: PREADY or PSLVERR unknown out of reset");
        end
        if (!(vif.mon_cb.psel && vif.mon_cb.penable)) begin
          if (check_ready_outside_access && vif.mon_cb.pready === 1'b1) begin
            protocol_errors++;
            $error("apb check: PREADY high outside the access phase");
          end
          if (vif.mon_cb.pslverr === 1'b1) begin
            protocol_errors++;
            $error("apb check: PSLVERR high outside the access phase");
          end
        end
      end else if (vif.mon_cb.psel && vif.mon_cb.penable && vif.mon_cb.pready === 1'b1) begin
        protocol_errors++;
        $error("apb check: transfer completed while sys_rst_n is asserted");
      end

      // Master side: an access phase follows a setup phase to the same address
      if (vif.mon_cb.psel && vif.mon_cb.penable && !previous_access) begin
        protocol_errors++;
        $error("apb check: access phase without setup phase");
      end
      if (vif.mon_cb.psel && vif.mon_cb.penable && previous_access &&
          (vif.mon_cb.paddr != previous_addr || vif.mon_cb.pwrite != previous_write)) begin
        protocol_errors++;
        $error("apb check: address or direction changed in the access phase");
      end
      previous_access = vif.mon_cb.psel && !(vif.mon_cb.penable && vif.mon_cb.pready === 1'b1);
      previous_addr   = vif.mon_cb.paddr;
      previous_write  = vif.mon_cb.pwrite;
    end
  endtask

endclass
