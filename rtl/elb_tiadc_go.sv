// Gain and offset variant for the telemetry receiver
module elb_tiadc_go
  import elb_pkg::*;
(
    input  logic                      adc_clk,
    input  logic                      adc_rst_n,
    input  logic [LANES*SAMPLE_W-1:0] adc_sample,
    input  logic [         LANES-1:0] adc_over_range,
    input  logic                      adc_frame_sync,
    input  logic                      sys_clk,
    input  logic                      sys_rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [    APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [               3:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      axis_tvalid,
    input  logic                      axis_tready,
    output logic [        BEAT_W-1:0] axis_tdata,
    output logic [   AXIS_USER_W-1:0] axis_tuser,
    output logic                      axis_tlast,
    output logic                      alarm_irq,
    output logic [              31:0] status
);

  elb_tiadc #(
      .VARIANT(VARIANT_GO)
  ) u_tiadc (
      .adc_clk       (adc_clk),
      .adc_rst_n     (adc_rst_n),
      .adc_sample    (adc_sample),
      .adc_over_range(adc_over_range),
      .adc_frame_sync(adc_frame_sync),
      .sys_clk       (sys_clk),
      .sys_rst_n     (sys_rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .axis_tvalid   (axis_tvalid),
      .axis_tready   (axis_tready),
      .axis_tdata    (axis_tdata),
      .axis_tuser    (axis_tuser),
      .axis_tlast    (axis_tlast),
      .alarm_irq     (alarm_irq),
      .status        (status)
  );

endmodule
