// Loop model of the estimator

class elb_lms_model;

  elb_tb_cfg cfg;

  function new(elb_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

endclass
