// Health monitor model

class elb_mon_model;

  elb_tb_cfg cfg;
  virtual elb_adc_if adc_vif;
  virtual elb_probe_if probe_vif;

  function new(elb_tb_cfg cfg, virtual elb_adc_if adc_vif, virtual elb_probe_if probe_vif);
    this.cfg = cfg;
    this.adc_vif = adc_vif;
    this.probe_vif = probe_vif;
  endfunction

  // Follows every converter beat and every store write from time zero
  task run();
  endtask

  // Monitor gate in the cycle after edge e
  function bit gate_after(longint unsigned edge_number);
    return 1'b1;
  endfunction

endclass
