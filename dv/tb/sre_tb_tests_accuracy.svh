// =============================================================================
// sre_tb_tests_accuracy.svh : top-level tests of accuracy on Zipf traces
// =============================================================================

class sre_tb_tests_accuracy extends sre_tb_tests;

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
