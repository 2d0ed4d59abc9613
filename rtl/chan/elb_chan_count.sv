// Triplicated 32-bit event counter that stops at all ones and clears on request
//
// The low byte takes the increment in a short adder, and its carry selects a high part that was
// incremented one cycle ahead, because a full 32-bit add in one cycle missed the clock at the
// slow corner. The ahead value is one cycle old, which is safe: with increments of at most 16 the
// low byte cannot carry twice in a row, and a clear or a saturation leaves no carry behind it
// that the old value would get wrong.
module elb_chan_count
  import elb_chan_pkg::*;
#(
    parameter int unsigned INCREMENT_W = 5
) (
    input  logic                   clk,
    input  logic [            2:0] rst_n,
    input  logic                   clear,
    input  logic [INCREMENT_W-1:0] increment,
    output logic [    COUNT_W-1:0] count,
    output logic                   disagree
);

  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  typedef struct packed {
    logic [HIGH_W-1:0] high_next;
    logic              high_full;
  } ahead_t;

  localparam ahead_t AHEAD_RESET = '{high_next: HIGH_W'(1), high_full: 1'b0};

  logic   [COUNT_W-1:0] count_d;
  logic   [COUNT_W-1:0] count_q;
  logic   [    LOW_W:0] low_sum;
  logic                 carry;
  ahead_t               ahead_d;
  ahead_t               ahead_q;
  logic                 count_disagree;
  logic                 ahead_disagree;

  // Low byte and carry
  assign low_sum = {1'b0, count_q[LOW_W-1:0]} + (LOW_W + 1)'(increment);
  assign carry   = low_sum[LOW_W];

  // A clear wins over a count in the same cycle
  always_comb begin
    if (clear) begin
      count_d = '0;
    end else if (carry && ahead_q.high_full) begin
      count_d = '1;
    end else if (carry) begin
      count_d = {ahead_q.high_next, low_sum[LOW_W-1:0]};
    end else begin
      count_d = {count_q[COUNT_W-1:LOW_W], low_sum[LOW_W-1:0]};
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE('0)
  ) u_value (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (clear || increment != '0),
      .d       (count_d),
      .q       (count_q),
      .disagree(count_disagree)
  );

  // High part one ahead
  assign ahead_d = '{
          high_next: count_q[COUNT_W-1:LOW_W] + 1'b1,
          high_full: &count_q[COUNT_W-1:LOW_W]
      };

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(ahead_t)),
      .RESET_VALUE(AHEAD_RESET)
  ) u_ahead (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (ahead_d),
      .q       (ahead_q),
      .disagree(ahead_disagree)
  );

  assign count    = count_q;
  assign disagree = count_disagree || ahead_disagree;

endmodule
