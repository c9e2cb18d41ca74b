// Top-level tests, selected by name. Each builds its traffic, runs it, drains, and
// checks the block against the model; the scoreboard checks every frame on the way.
// The tests themselves are in one class per area (stf_tests_<area>.svh).

class stf_tests extends stf_test_base;
  stf_test_base areas[$];

  function new(stf_env env);
    stf_tests_traffic traffic_tests;
    stf_tests_mc mc_tests;
    stf_tests_sched sched_tests;
    stf_tests_lossless lossless_tests;
    stf_tests_acct acct_tests;
    stf_tests_errors errors_tests;
    stf_tests_csr csr_tests;
    stf_tests_env env_tests;
    stf_tests_wd_bringup wd_bringup_tests;
    stf_tests_stats stats_tests;
    stf_tests_linerate linerate_tests;
    stf_tests_soak soak_tests;
    stf_tests_mcx mcx_tests;
    stf_tests_wd wd_tests;
    stf_tests_shp shp_tests;
    stf_tests_wred wred_tests;
    super.new(env);
    traffic_tests = new(env);
    areas.push_back(traffic_tests);
    mc_tests = new(env);
    areas.push_back(mc_tests);
    sched_tests = new(env);
    areas.push_back(sched_tests);
    lossless_tests = new(env);
    areas.push_back(lossless_tests);
    acct_tests = new(env);
    areas.push_back(acct_tests);
    errors_tests = new(env);
    areas.push_back(errors_tests);
    csr_tests = new(env);
    areas.push_back(csr_tests);
    env_tests = new(env);
    areas.push_back(env_tests);
    wd_bringup_tests = new(env);
    areas.push_back(wd_bringup_tests);
    stats_tests = new(env);
    areas.push_back(stats_tests);
    linerate_tests = new(env);
    areas.push_back(linerate_tests);
    soak_tests = new(env);
    areas.push_back(soak_tests);
    mcx_tests = new(env);
    areas.push_back(mcx_tests);
    wd_tests = new(env);
    areas.push_back(wd_tests);
    shp_tests = new(env);
    areas.push_back(shp_tests);
    wred_tests = new(env);
    areas.push_back(wred_tests);
  endfunction

  task run(string test);
    name = test;
    stf_status::test_name = test;
    if (stf_status::dev_run) begin
      env.mac.check_depth = 0;
      env.check_xoff = 0;
      env.peer.enabled = 0;
    end
    if (test.substr(0, 3) == "env_" || stf_status::dev_run) begin
      env.loopback = 1;
      env.reset_dut(8, 0);
    end else begin
      env.reset_dut(8);
    end
    begin
      bit found = 0;
      foreach (areas[k]) begin
        if (!found) begin
          areas[k].name = test;
          areas[k].run_case(test, found);
        end
      end
      if (!found) stf_status::fail($sformatf("unknown test '%s'", test));
    end
    stf_status::finish();
  endtask
endclass
