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
  // The heavy_rules sequence on a seed whose skewed key draw brings no
  // eviction in the 3,000 records of the packet-mode epoch at λ = 32. That
  // epoch must still reach one.
  task heavy_rules_lambda32_packets();
    heavy_rules();
  endtask

  // ---------------------------------------------------------------------------
  // cfg_rewrite_commit_quotas
  // ---------------------------------------------------------------------------
  // The cfg_rewrite sequence on a seed whose random arming and waits fall
  // short of one of its quotas: a commit inside a rewrite, and three armed
  // and three unarmed commits. The seed keeps its shortfall only while the
  // export and register timing stay as they are, because the waits follow
  // the commits.
  task cfg_rewrite_commit_quotas();
    epochs.cfg_rewrite();
  endtask

  // ---------------------------------------------------------------------------
  // counters_ipv4_pool
  // ---------------------------------------------------------------------------
  // The counters sequence on a seed whose first pool of 40 flows is all
  // IPv4, so the IPv4 5-tuple epoch that must count a filtered record sees
  // none. The pool takes the first draws of the test's own random source,
  // so the seed keeps it whatever the timing.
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
