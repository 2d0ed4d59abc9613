// The rotated points of one FFT stage stay within the data width
module elb_chan_fft_rotate_chk
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::*;
#(
    parameter int unsigned SPAN = 8
) (
    input logic                          clk,
    input logic   [                 2:0] rst_n,
    input logic                          in_valid,
    input cdata_t [POINTS_PER_CYCLE-1:0] in_points
);

  localparam int NO_TWIDDLE = -1;

  // The exponent of each point, as the stage applies it
  function automatic int exponent(int index);
    int position;
    if (SPAN == POINTS_PER_CYCLE) begin
      return index;
    end
    position = index % (2 * SPAN);
    if (position < SPAN) begin
      return NO_TWIDDLE;
    end
    return (position - SPAN) * (FFT_POINTS / 2 / SPAN);
  endfunction

  function automatic bit fits(longint value);
    return value <= longint'(2 ** (DATA_W - 1) - 1) && value >= -longint'(2 ** (DATA_W - 1));
  endfunction

  // Exact twmul of every point, rounded half up, against the data width
  function automatic bit rotation_fits(cdata_t [POINTS_PER_CYCLE-1:0] points);
    for (int index = 0; index < POINTS_PER_CYCLE; index++) begin
      longint re;
      longint im;
      longint cos_value;
      longint sin_value;
      if (exponent(index) == NO_TWIDDLE) begin
        continue;
      end
      re = longint'(points[index].re);
      im = longint'(points[index].im);
      cos_value = longint'(W32_COS[exponent(index)]);
      sin_value = longint'(W32_SIN[exponent(index)]);
      if (!fits(
              (re * cos_value - im * sin_value + (longint'(1) << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC
          ) || !fits(
              (re * sin_value + im * cos_value + (longint'(1) << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Unknown values come only from a history never filled after reset, and are no wrap
  a_rotation_range :
  assert property (@(posedge clk) disable iff (!rst_n[0]) in_valid && !$isunknown(
      in_points
  ) |-> rotation_fits(
      in_points
  ));

endmodule
