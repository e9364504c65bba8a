// =============================================================================
// sre_tb_tests_hazard.svh : top-level tests of heavy and light hazards, saturation
// =============================================================================

class sre_tb_tests_hazard extends sre_tb_tests;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  virtual function bit has(string name);
    return 1'b0;
  endfunction

  virtual task run(string name);
    $fatal(1, "unknown test %s", name);
  endtask
endclass
