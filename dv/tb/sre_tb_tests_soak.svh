// =============================================================================
// sre_tb_tests_soak.svh : random tests kept on soak seeds
// =============================================================================

class sre_tb_tests_soak extends sre_tb_tests_export;

  // The epoch group's rng starts from the same seed, so its bodies draw the
  // same stimulus here as under their own names.
  sre_tb_tests_epoch epochs;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
    epochs = new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // heavy_rules_lambda32_packets
  // ---------------------------------------------------------------------------
  // The heavy_rules sequence on a seed kept because its skewed key draw
  // alone left the packet-mode epoch at λ = 32 without an eviction.
  task heavy_rules_lambda32_packets();
    heavy_rules();
  endtask

  // ---------------------------------------------------------------------------
  // cfg_rewrite_commit_quotas
  // ---------------------------------------------------------------------------
  // The cfg_rewrite sequence on a seed kept because its random arming and
  // waits alone fell short of a commit quota (a commit inside a rewrite, or
  // three armed and three unarmed commits).
  task cfg_rewrite_commit_quotas();
    epochs.cfg_rewrite();
  endtask

  // ---------------------------------------------------------------------------
  // counters_ipv4_pool
  // ---------------------------------------------------------------------------
  // The counters sequence on a seed whose first pool of 40 flows is all
  // IPv4, so that the IPv4 5-tuple epoch filters only the eight records of
  // other versions that the test adds. The pool takes the first draws of the
  // test's own random source, so the seed keeps it whatever the timing.
  task counters_ipv4_pool();
    counters();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"heavy_rules_lambda32_packets", "cfg_rewrite_commit_quotas",
                        "counters_ipv4_pool"};
  endfunction

  virtual task run(string name);
    case (name)
      "heavy_rules_lambda32_packets": heavy_rules_lambda32_packets();
      "cfg_rewrite_commit_quotas":    cfg_rewrite_commit_quotas();
      "counters_ipv4_pool":           counters_ipv4_pool();
      default:                        $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
