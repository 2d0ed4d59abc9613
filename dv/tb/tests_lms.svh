// Top-level tests of the estimator

task automatic lms_run_test(string name, elb_env env, output bit known);
  known = 1'b0;
endtask
