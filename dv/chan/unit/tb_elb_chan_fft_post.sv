// Unit testbench of the FFT and the post stage, against dv/chan/unit/fft_post_cases.py
module tb_elb_chan_fft_post;
  timeunit 1ns; timeprecision 1ps;

  import elb_chan_pkg::*;

  localparam int unsigned DRAIN_CYCLES = 60;
  localparam int unsigned VALUE_W = 1024;

  logic                                                           clk;
  logic        [                           2:0]                   rst_n;
  logic                                                           pfb_fft_valid;
  cdata_t      [          POINTS_PER_CYCLE-1:0]                   pfb_fft_points;
  frame_tag_t                                                     pfb_fft_tag;
  logic                                                           fft_post_valid;
  cdata_t      [          POINTS_PER_CYCLE-1:0]                   fft_post_bins;
  frame_tag_t                                                     fft_post_tag;
  logic                                                           fft_disagree;
  logic                                                           bench_post_valid;
  cdata_t      [          POINTS_PER_CYCLE-1:0]                   bench_post_bins;
  frame_tag_t                                                     bench_post_tag;
  logic                                                           post_valid;
  cdata_t      [          POINTS_PER_CYCLE-1:0]                   post_bins;
  frame_tag_t                                                     post_tag;
  logic        [                  CHANNELS-1:0][      GAIN_W-1:0] regs_post_gain;
  logic        [                  CHANNELS-1:0]                   regs_post_mask;
  logic                                                           post_corner_valid;
  out_sample_t [                     PORTS-1:0][SET_CHANNELS-1:0] post_corner_samples;
  set_tag_t    [                     PORTS-1:0]                   post_corner_tag;
  logic        [$clog2(POINTS_PER_CYCLE+1)-1:0]                   post_regs_saturations;
  logic                                                           post_disagree;

  string                                                          case_dir;
  int                                                             stimulus_file;
  int                                                             config_file;
  int                                                             fft_file;
  int                                                             post_file;
  int                                                             saturation_file;
  int                                                             errors = 0;
  int                                                             fft_checked = 0;
  int                                                             sets_checked = 0;
  int                                                             upsets_wanted = 0;
  int                                                             upsets_done = 0;
  int                                                             disagree_seen = 0;
  longint                                                         saturations = 0;
  logic                                                           upset_active = 1'b0;

  elb_chan_fft u_fft (
      .clk           (clk),
      .rst_n         (rst_n),
      .pfb_fft_valid (pfb_fft_valid),
      .pfb_fft_points(pfb_fft_points),
      .pfb_fft_tag   (pfb_fft_tag),
      .fft_post_valid(fft_post_valid),
      .fft_post_bins (fft_post_bins),
      .fft_post_tag  (fft_post_tag),
      .fft_disagree  (fft_disagree)
  );

  // Bins from the bench go straight into the post stage, for the rounding ties
  assign post_valid = bench_post_valid || fft_post_valid;
  assign post_bins  = bench_post_valid ? bench_post_bins : fft_post_bins;
  assign post_tag   = bench_post_valid ? bench_post_tag : fft_post_tag;

  elb_chan_post u_post (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fft_post_valid       (post_valid),
      .fft_post_bins        (post_bins),
      .fft_post_tag         (post_tag),
      .regs_post_gain       (regs_post_gain),
      .regs_post_mask       (regs_post_mask),
      .post_corner_valid    (post_corner_valid),
      .post_corner_samples  (post_corner_samples),
      .post_corner_tag      (post_corner_tag),
      .post_regs_saturations(post_regs_saturations),
      .post_disagree        (post_disagree)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int open_file(string name);
    int handle;
    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s", case_dir, name);
    end
    return handle;
  endfunction

  function automatic longint read_value(int handle, string name);
    longint value;
    if ($fscanf(handle, "%d", value) != 1) begin
      $error("%s: expected value missing", name);
      errors++;
      return 0;
    end
    return value;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Gains and mask of the next group
  task automatic load_config();
    longint value;
    if ($fscanf(config_file, "%d", value) != 1) begin
      return;
    end
    regs_post_mask = CHANNELS'(value);
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      regs_post_gain[channel] = GAIN_W'(read_value(config_file, "config"));
    end
  endtask

  // Stimulus, one line a cycle
  initial begin
    longint kind;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) begin
      $fatal(1, "no +CASE_DIR");
    end
    void'($value$plusargs("UPSETS=%d", upsets_wanted));
    stimulus_file = open_file("stimulus.txt");
    config_file = open_file("config.txt");
    fft_file = open_file("fft_expected.txt");
    post_file = open_file("post_expected.txt");
    saturation_file = open_file("saturation_expected.txt");

    rst_n = '0;
    pfb_fft_valid = 1'b0;
    pfb_fft_points = '0;
    pfb_fft_tag = '0;
    bench_post_valid = 1'b0;
    bench_post_bins = '0;
    bench_post_tag = '0;
    load_config();
    repeat (3) @(negedge clk);
    rst_n = '1;
    @(negedge clk);

    while ($fscanf(
        stimulus_file, "%d", kind
    ) == 1) begin
      pfb_fft_valid = kind == 1;
      bench_post_valid = kind == 2;
      pfb_fft_points = 'x;
      pfb_fft_tag = 'x;
      bench_post_bins = 'x;
      bench_post_tag = 'x;
      if (kind == 1) begin
        pfb_fft_tag.half = 1'(read_value(stimulus_file, "stimulus"));
        pfb_fft_tag.frame = FRAME_W'(read_value(stimulus_file, "stimulus"));
        pfb_fft_tag.history_ok = 1'(read_value(stimulus_file, "stimulus"));
        for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
          pfb_fft_points[index].re = DATA_W'(read_value(stimulus_file, "stimulus"));
          pfb_fft_points[index].im = DATA_W'(read_value(stimulus_file, "stimulus"));
        end
      end else if (kind == 2) begin
        bench_post_tag.half = 1'(read_value(stimulus_file, "stimulus"));
        bench_post_tag.frame = FRAME_W'(read_value(stimulus_file, "stimulus"));
        bench_post_tag.history_ok = 1'(read_value(stimulus_file, "stimulus"));
        for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
          bench_post_bins[index].re = DATA_W'(read_value(stimulus_file, "stimulus"));
          bench_post_bins[index].im = DATA_W'(read_value(stimulus_file, "stimulus"));
        end
      end
      @(negedge clk);
    end
    pfb_fft_valid = 1'b0;
    bench_post_valid = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    report_and_finish();
  end

  task automatic report_and_finish();
    longint spare;
    if ($fscanf(fft_file, "%d", spare) == 1) fail("FFT parts expected but never seen");
    if ($fscanf(post_file, "%d", spare) == 1) fail("post sets expected but never seen");
    if (upsets_wanted > 0 && upsets_done < upsets_wanted) fail("fewer upsets injected than asked");
    if (upsets_done > 0 && disagree_seen < upsets_done) fail("an upset raised no disagree flag");
    $display("fft parts checked %0d, post sets checked %0d, saturations %0d, upsets %0d",
             fft_checked, sets_checked, saturations, upsets_done);
    if (errors == 0 && sets_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  endtask

  // FFT output, every bit of every part
  always @(negedge clk) begin
    if (rst_n[0] && fft_post_valid) begin
      longint part;
      longint frame;
      longint history_ok;
      part = read_value(fft_file, "fft");
      frame = read_value(fft_file, "fft");
      history_ok = read_value(fft_file, "fft");
      if (fft_post_tag.half != part[0] || fft_post_tag.frame != frame[FRAME_W-1:0]
          || fft_post_tag.history_ok != history_ok[0]) begin
        fail($sformatf(
             "FFT tag %p, expected part %0d frame %0d history_ok %0d",
             fft_post_tag,
             part,
             frame,
             history_ok
             ));
      end
      for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
        longint re;
        longint im;
        re = read_value(fft_file, "fft");
        im = read_value(fft_file, "fft");
        if (fft_post_bins[index].re != DATA_W'(re) || fft_post_bins[index].im != DATA_W'(im)) begin
          fail($sformatf(
               "FFT part %0d bin %0d: got (%0d, %0d), expected (%0d, %0d)",
               part,
               index,
               fft_post_bins[index].re,
               fft_post_bins[index].im,
               re,
               im
               ));
        end
      end
      fft_checked++;
    end
  end

  // Post sets, every sample. A frame's saturations are reported in the two cycles before its
  // set 0 leaves, one count for each part.
  logic [$clog2(POINTS_PER_CYCLE+1)-1:0] saturations_q[2];

  always @(negedge clk) begin
    if (rst_n[0]) begin
      saturations += post_regs_saturations;
    end
    if (rst_n[0] && post_corner_valid) begin
      longint set;
      longint frame;
      longint history_ok;
      longint mask;
      set = read_value(post_file, "post");
      frame = read_value(post_file, "post");
      history_ok = read_value(post_file, "post");
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (post_corner_tag[port].set != set[0] || post_corner_tag[port].frame != frame[FRAME_W-1:0]
            || post_corner_tag[port].history_ok != history_ok[0]) begin
          fail($sformatf(
               "port %0d set tag %p, expected set %0d frame %0d history_ok %0d",
               port,
               post_corner_tag[port],
               set,
               frame,
               history_ok
               ));
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        mask = read_value(post_file, "post");
        if (frame == 0 && post_corner_tag[port].mask != PORT_CHANNELS'(mask)) begin
          fail($sformatf("port %0d mask %h, expected %h", port, post_corner_tag[port].mask, mask));
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned index = 0; index < SET_CHANNELS; index++) begin
          longint i;
          longint q;
          i = read_value(post_file, "post");
          q = read_value(post_file, "post");
          if (post_corner_samples[port][index].i != OUT_W'(i) || post_corner_samples[port][index].q != OUT_W'(q)) begin
            fail($sformatf(
                 "frame %0d set %0d port %0d sample %0d: got (%0d, %0d), expected (%0d, %0d)",
                 frame,
                 set,
                 port,
                 index,
                 post_corner_samples[port][index].i,
                 post_corner_samples[port][index].q,
                 i,
                 q
                 ));
          end
        end
      end
      if (set == 0) begin
        longint count;
        count = read_value(saturation_file, "saturation");
        if (saturations_q[0] + saturations_q[1] != count) begin
          fail($sformatf(
               "frame %0d: %0d saturations, expected %0d",
               frame,
               saturations_q[0] + saturations_q[1],
               count
               ));
        end
      end
      // The next group's gains and mask, once this group's shadow is loaded
      if (set == 0 && frame == 0) begin
        load_config();
      end
      sets_checked++;
    end
    saturations_q[1] = saturations_q[0];
    saturations_q[0] = rst_n[0] ? post_regs_saturations : '0;
  end

  // Disagree flags: high with an upset, low otherwise
  always @(negedge clk) begin
    if (rst_n[0] && (fft_disagree || post_disagree) && !upset_active) begin
      fail("disagree flag without an upset");
    end
  end

  // Upsets: one bit of one copy of one triplicated register, for one cycle
  `define ELB_UPSET(path)                                      \
    begin                                                       \
      logic [VALUE_W-1:0] flipped;                              \
      flipped = VALUE_W'(path) ^ (VALUE_W'(1) << ($urandom % $bits(path))); \
      force path = flipped[$bits(path)-1:0];                    \
      upset_active = 1'b1;                                      \
      #1;                                                       \
      if (fft_disagree || post_disagree) disagree_seen++;       \
      else fail($sformatf("no disagree flag for %m"));          \
      @(negedge clk);                                           \
      release path;                                             \
      @(negedge clk);                                           \
      upset_active = 1'b0;                                      \
    end

  localparam int unsigned UPSET_TARGETS = 33;

  initial begin
    @(posedge rst_n[0]);
    repeat (20) @(negedge clk);
    while (upsets_done < upsets_wanted) begin
      repeat ($urandom_range(2, 12)) @(negedge clk);
      upset_active = 1'b1;
      @(negedge clk);
      case ($urandom % UPSET_TARGETS)
        0: `ELB_UPSET(u_fft.u_pending.u_copy_a.value_q)
        1: `ELB_UPSET(u_fft.u_formed.u_copy_b.value_q)
        2: `ELB_UPSET(u_fft.u_first.u_copy_c.value_q)
        3: `ELB_UPSET(u_fft.u_sums.u_copy_a.value_q)
        4: `ELB_UPSET(u_fft.u_rotate1.u_flow1.u_copy_b.value_q)
        5: `ELB_UPSET(u_fft.u_rotate1.u_flow2.u_copy_c.value_q)
        6: `ELB_UPSET(u_fft.u_rotate1.u_flow3.u_copy_a.value_q)
        7: `ELB_UPSET(u_fft.u_butterfly2.u_flow.u_copy_b.value_q)
        8: `ELB_UPSET(u_fft.u_rotate2.u_flow1.u_copy_c.value_q)
        9: `ELB_UPSET(u_fft.u_rotate2.u_flow2.u_copy_a.value_q)
        10: `ELB_UPSET(u_fft.u_rotate2.u_flow3.u_copy_b.value_q)
        11: `ELB_UPSET(u_fft.u_butterfly3.u_flow.u_copy_c.value_q)
        12: `ELB_UPSET(u_fft.u_rotate3.u_flow1.u_copy_a.value_q)
        13: `ELB_UPSET(u_fft.u_rotate3.u_flow2.u_copy_b.value_q)
        14: `ELB_UPSET(u_fft.u_rotate3.u_flow3.u_copy_c.value_q)
        15: `ELB_UPSET(u_fft.u_last.u_flow1.u_copy_a.value_q)
        16: `ELB_UPSET(u_fft.u_last.u_flow2.u_copy_b.value_q)
        17: `ELB_UPSET(u_post.g_flow[1].u_flow.u_copy_c.value_q)
        18: `ELB_UPSET(u_post.g_flow[2].u_flow.u_copy_a.value_q)
        19: `ELB_UPSET(u_post.g_flow[3].u_flow.u_copy_b.value_q)
        20: `ELB_UPSET(u_post.g_flow[4].u_flow.u_copy_c.value_q)
        21: `ELB_UPSET(u_post.g_flow[5].u_flow.u_copy_a.value_q)
        22: `ELB_UPSET(u_post.g_flow[6].u_flow.u_copy_b.value_q)
        23: `ELB_UPSET(u_post.g_flow[7].u_flow.u_copy_c.value_q)
        24: `ELB_UPSET(u_post.g_flow[8].u_flow.u_copy_a.value_q)
        25: `ELB_UPSET(u_post.g_flow[9].u_flow.u_copy_b.value_q)
        26: `ELB_UPSET(u_post.g_flow[10].u_flow.u_copy_c.value_q)
        27: `ELB_UPSET(u_post.u_shadow.u_copy_a.value_q)
        28: `ELB_UPSET(u_post.u_shadow.u_copy_b.value_q)
        30: `ELB_UPSET(u_post.g_pair_split[3].u_flip.u_copy_a.value_q)
        31: `ELB_UPSET(u_post.u_centre_select.u_copy_b.value_q)
        default: `ELB_UPSET(u_post.u_set_flow.u_copy_c.value_q)
      endcase
      upsets_done++;
    end
  end

endmodule
