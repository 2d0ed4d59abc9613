// Long runs that measure the convergence and spur targets

task automatic perf_run_test(string name, elb_env env, output bit known);
  known = 1'b0;
endtask
