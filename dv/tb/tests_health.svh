// Top-level tests of the health monitor

task automatic health_run_test(string name, elb_env env, output bit known);
  known = 1'b0;
endtask
