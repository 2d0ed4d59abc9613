// Run settings shared by the testbench classes

class elb_tb_cfg;

  // Run identity
  string           test_name;
  int unsigned     variant;
  int unsigned     seed;
  bit              verbose;

  // Framing as programmed into FRAME_CFG
  int unsigned     block_len;
  int unsigned     blocks_per_frame;

  // Converter beats from the last input beat back to where a block must have left the stream
  int unsigned     drain_beats;

  // Watchdog in converter cycles
  longint unsigned watchdog_cycles;

  function new();
    test_name = "";
    variant = 1;
    seed = 0;
    verbose = 1'b0;
    block_len = 16;
    blocks_per_frame = 1;
    drain_beats = 160;
    watchdog_cycles = 2_000_000;
  endfunction

  function bit is_gos();
    return variant != 0;
  endfunction

  function int unsigned frame_period();
    return block_len * blocks_per_frame;
  endfunction

  // Input-to-FIFO latency of the variant, edges from port sample to RAM write, both included
  function int unsigned latency();
    return is_gos() ? 12 : 7;
  endfunction

  function void read_plusargs();
    int value;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if ($value$plusargs("WATCHDOG=%d", value)) watchdog_cycles = longint'(value);
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
  endfunction

endclass
