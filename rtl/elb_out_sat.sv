// Output saturation of the gain and offset variant, stage 5
module elb_out_sat
  import elb_pkg::*;
(
    input  logic                    clk,
    input  v_sample_t   [LANES-1:0] og_sat_beat_s4,
    input  beat_flags_t             og_sat_flags_s4,
    input  coef_set_t               og_sat_coef_s4,
    output out_beat_t               sat_fifo_beat_s5,
    output beat_flags_t             sat_fifo_flags_s5,
    output coef_set_t               sat_fifo_coef_s5
);

  out_beat_t   y_s5;
  beat_flags_t flags_s5;
  coef_set_t   coef_s5;

  // Saturation to 12.4
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (og_sat_beat_s4[lane][V_W-1:OUT_W-1] == '0 || og_sat_beat_s4[lane][V_W-1:OUT_W-1] == '1) begin
        y_s5[lane] <= og_sat_beat_s4[lane][OUT_W-1:0];
      end else begin
        y_s5[lane] <= {og_sat_beat_s4[lane][V_W-1], {(OUT_W - 1) {~og_sat_beat_s4[lane][V_W-1]}}};
      end
    end
    flags_s5 <= og_sat_flags_s4;
    coef_s5  <= og_sat_coef_s4;
  end

  assign sat_fifo_beat_s5  = y_s5;
  assign sat_fifo_flags_s5 = flags_s5;
  assign sat_fifo_coef_s5  = coef_s5;

endmodule
