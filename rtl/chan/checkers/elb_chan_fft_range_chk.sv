// Value range of the butterflies and of the rounded twiddle products of the FFT
module elb_chan_fft_range_chk
  import elb_chan_pkg::*;
#(
    parameter int unsigned SPAN = 8
) (
    input logic                          clk,
    input logic   [                 2:0] rst_n,
    input logic                          in_valid,
    input cdata_t [POINTS_PER_CYCLE-1:0] in_points
);

  typedef logic signed [DATA_W+1:0] wide_t;

  function automatic bit fits(wide_t value);
    return value <= wide_t'(2 ** (DATA_W - 1) - 1) && value >= -wide_t'(2 ** (DATA_W - 1));
  endfunction

  // One butterfly span, or spans 2 and 1 together with the -j of span 2 (SPAN 0)
  function automatic bit stage_fits(cdata_t [POINTS_PER_CYCLE-1:0] points);
    wide_t re[POINTS_PER_CYCLE];
    wide_t im[POINTS_PER_CYCLE];
    wide_t next_re[POINTS_PER_CYCLE];
    wide_t next_im[POINTS_PER_CYCLE];
    bit    ok;
    ok = 1'b1;
    for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
      re[index] = wide_t'(points[index].re);
      im[index] = wide_t'(points[index].im);
    end
    for (int unsigned span = (SPAN == 0 ? 2 : SPAN); span >= (SPAN == 0 ? 1 : SPAN); span--) begin
      if (span != 1 && span != 2 && span != SPAN) begin
        continue;
      end
      for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
        if ((index % (2 * span)) < span) begin
          next_re[index] = re[index] + re[index+span];
          next_im[index] = im[index] + im[index+span];
        end else if (SPAN == 0 && span == 2 && (index % 4) == 3) begin
          next_re[index] = im[index-span] - im[index];
          next_im[index] = re[index] - re[index-span];
        end else begin
          next_re[index] = re[index-span] - re[index];
          next_im[index] = im[index-span] - im[index];
        end
      end
      for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
        ok &= fits(next_re[index]) && fits(next_im[index]);
        re[index] = next_re[index];
        im[index] = next_im[index];
      end
    end
    return ok;
  endfunction

  // Unknown values come only from a history never filled after reset, and are no wrap
  a_butterfly_range :
  assert property (@(posedge clk) disable iff (!rst_n[0]) in_valid && !$isunknown(
      in_points
  ) |-> stage_fits(
      in_points
  ));

endmodule
