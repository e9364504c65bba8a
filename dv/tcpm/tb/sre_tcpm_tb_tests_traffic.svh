// =============================================================================
// sre_tcpm_tb_tests_traffic.svh : TCP traffic tests against the ground truth
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
function automatic longint unsigned traffic_seed();
  longint unsigned seed;
  if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "+SEED=<n> is required");
  return seed;
endfunction

task automatic traffic_begin(sre_tcpm_tb_env env, sre_tcpm_traffic traffic, sre_tcpm_truth truth,
                             int evt_ready_percent);
  traffic.conn_entries = env.conn_entries;
  env.bring_up();
  truth.set_enabled(1'b1);
  env.add_listener(truth);
  env.set_evt_ready_percent(evt_ready_percent);
  env.set_source(traffic);
endtask

// The source stays paused from here, so the counters hold still while they
// are read for the truth and again for the model.
task automatic traffic_end(sre_tcpm_tb_env env, string name, sre_tcpm_traffic traffic,
                           sre_tcpm_truth truth, longint min_records, longint min_events);
  longint unsigned counters[`SRE_TCPM_COUNTERS];
  env.paused = 1'b1;
  env.drain();
  for (int n = 0; n < `SRE_TCPM_COUNTERS; n++) env.read_counter(n, counters[n]);
  truth.reconcile(counters);
  traffic.report(name);
  env.finish(name, min_records, min_events);
endtask

// -----------------------------------------------------------------------------
// traffic_bulk
// -----------------------------------------------------------------------------
// One-way bulk transfers with an acknowledgment on every second segment,
// enough of them to keep the record port busy in nearly every cycle. The odd
// segments are never matched, fill the tracker with dead slots and are
// displaced by later inserts, so the samples are checked one by one against
// the traffic and the collisions as a total against the counter.
task automatic traffic_bulk(sre_tcpm_tb_env env, string name);
  sre_tcpm_traffic traffic;
  sre_tcpm_truth   truth;

  traffic                     = new(traffic_seed());
  traffic.connections         = 12;
  traffic.v6_percent          = 50;
  traffic.latency_min         = 20;
  traffic.latency_max         = 120;
  traffic.window_min          = 24;
  traffic.window_max          = 48;
  traffic.payload_min         = 536;
  traffic.payload_max         = 1460;
  traffic.client_bytes_min    = 2_000_000;
  traffic.client_bytes_max    = 8_000_000;
  traffic.server_bytes_min    = 0;
  traffic.server_bytes_max    = 0;
  traffic.delayed_ack_percent = 100;
  traffic.wrap_percent        = 50;
  traffic.wrap_span           = 4_000_000;

  truth                       = new(traffic, env.conn_entries, env.track_slots);
  truth.min_samples           = 35_000;
  truth.min_acknowledged      = 35_000;
  truth.min_collisions        = 30_000;

  traffic_begin(env, traffic, truth, 100);
  env.run_cycles(150_000);
  if (traffic.idle_cycles > 2_000)
    env.error($sformatf("record port idle in %0d cycles of bulk traffic", traffic.idle_cycles));
  traffic_end(env, name, traffic, truth, 140_000, 35_000);
endtask

// -----------------------------------------------------------------------------
// traffic_mixed
// -----------------------------------------------------------------------------
// Short connections in both directions over IPv4 and IPv6 with loss on both
// sides of the monitor, sequence wrap, SYN, FIN and RST, tuple reuse, and
// records of other protocols and versions, against random event
// backpressure.
task automatic traffic_mixed(sre_tcpm_tb_env env, string name);
  sre_tcpm_traffic traffic;
  sre_tcpm_truth   truth;

  traffic                      = new(traffic_seed());
  traffic.connections          = 40;
  traffic.v6_percent           = 50;
  traffic.same_host_percent    = 2;
  traffic.other_percent        = 8;
  traffic.latency_min          = 4;
  traffic.latency_max          = 100;
  traffic.jitter               = 6;
  traffic.window_min           = 2;
  traffic.window_max           = 12;
  traffic.payload_min          = 1;
  traffic.payload_max          = 1460;
  traffic.client_bytes_min     = 0;
  traffic.client_bytes_max     = 30_000;
  traffic.server_bytes_min     = 0;
  traffic.server_bytes_max     = 30_000;
  traffic.delayed_ack_percent  = 70;
  traffic.loss_before_permille = 10;
  traffic.loss_after_permille  = 10;
  traffic.wrap_percent         = 20;
  traffic.wrap_span            = 20_000;
  traffic.rst_percent          = 10;
  traffic.reuse_percent        = 30;

  truth                        = new(traffic, env.conn_entries, env.track_slots);
  truth.min_samples            = 40_000;
  truth.min_retransmissions    = 1_000;
  truth.min_acknowledged       = 40_000;

  env.evt_stall_permille       = 2;
  env.evt_stall_max            = 150;
  traffic_begin(env, traffic, truth, 60);
  env.run_cycles(150_000);
  traffic_end(env, name, traffic, truth, 100_000, 40_000);
endtask

// -----------------------------------------------------------------------------
// traffic_karn_wrap
// -----------------------------------------------------------------------------
// Every direction starts just below 2^32, and a short retransmission timeout
// with delay spikes makes spurious timeouts common. A timeout that resends a
// segment below the wrap while later segments have crossed it leaves a Karn
// mark above the wrap, and the original acknowledgment that arrives next is
// numerically above the mark but must still not be timed. A later
// acknowledgment at or past the mark clears it and samples resume.
task automatic traffic_karn_wrap(sre_tcpm_tb_env env, string name);
  sre_tcpm_traffic traffic;
  sre_tcpm_truth   truth;

  traffic                     = new(traffic_seed());
  traffic.connections         = 20;
  traffic.v6_percent          = 50;
  traffic.latency_min         = 10;
  traffic.latency_max         = 60;
  traffic.jitter              = 20;
  traffic.spike_permille      = 15;
  traffic.spike_min           = 200;
  traffic.spike_max           = 600;
  traffic.window_min          = 8;
  traffic.window_max          = 24;
  traffic.payload_min         = 200;
  traffic.payload_max         = 1460;
  traffic.client_bytes_min    = 20_000;
  traffic.client_bytes_max    = 60_000;
  traffic.server_bytes_min    = 0;
  traffic.server_bytes_max    = 20_000;
  traffic.delayed_ack_percent = 50;
  traffic.loss_after_permille = 5;
  traffic.wrap_percent        = 100;
  traffic.wrap_span           = 30_000;
  traffic.rto_percent         = 70;
  traffic.rto_min             = 60;

  truth                       = new(traffic, env.conn_entries, env.track_slots);
  truth.min_samples           = 35_000;
  truth.min_retransmissions   = 1_500;
  truth.min_karn_blocked      = 3_000;
  truth.min_wrap_blocks       = 250;
  truth.min_cleared_samples   = 8_000;

  traffic_begin(env, traffic, truth, 80);
  env.run_cycles(150_000);
  traffic_end(env, name, traffic, truth, 100_000, 35_000);
endtask

// -----------------------------------------------------------------------------
// traffic_reset_recovery
// -----------------------------------------------------------------------------
// Lossy traffic is reset three times while connections wait for
// retransmissions, and the hosts run on unseen for a short while after each
// reset. Once the block is enabled again, a resent segment whose first copy
// went by before the reset installs its connection and is timed, which the
// truth allows. Everything the monitor holds after the reset is checked as
// usual, and a register read in the first cycle after each reset must
// answer.
task automatic traffic_reset_recovery(sre_tcpm_tb_env env, string name);
  sre_tcpm_traffic       traffic;
  sre_tcpm_truth         truth;
  int unsigned           value;
  bit              [1:0] resp;

  traffic                     = new(traffic_seed());
  traffic.connections         = 40;
  traffic.v6_percent          = 50;
  traffic.other_percent       = 4;
  traffic.latency_min         = 4;
  traffic.latency_max         = 100;
  traffic.jitter              = 6;
  traffic.window_min          = 2;
  traffic.window_max          = 12;
  traffic.client_bytes_min    = 2_000;
  traffic.client_bytes_max    = 60_000;
  traffic.server_bytes_min    = 0;
  traffic.server_bytes_max    = 60_000;
  traffic.delayed_ack_percent = 70;
  traffic.loss_after_permille = 30;
  traffic.rst_percent         = 5;
  traffic.reuse_percent       = 20;

  truth                       = new(traffic, env.conn_entries, env.track_slots);
  truth.min_samples           = 25_000;
  truth.min_retransmissions   = 1_500;
  truth.min_pickups           = 20;
  truth.min_pickup_samples    = 2;

  traffic_begin(env, traffic, truth, 90);
  env.run_cycles(30_000);

  repeat (3) begin
    env.reset(3);
    env.paused = 1'b1;
    env.csr.read_plan(`SRE_TCPM_REG_ID, 0, 0, value, resp);
    if (env.csr.last_ar != 0 || resp != AXIL_OKAY || value != `SRE_TCPM_ID_VALUE)
      env.error($sformatf("ID in cycle %0d: 0x%08h, response %0d", env.csr.last_ar, value, resp));
    truth.monitor_reset();
    traffic.skip(256);
    env.wait_ready();
    env.enable(1'b1);
    truth.set_enabled(1'b1);
    env.paused = 1'b0;
    env.run_cycles(30_000);
  end
  traffic_end(env, name, traffic, truth, 100_000, 25_000);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_traffic_test(sre_tcpm_tb_env env, string name, output bit found);
  found = 1'b1;
  case (name)
    "traffic_bulk":           traffic_bulk(env, name);
    "traffic_mixed":          traffic_mixed(env, name);
    "traffic_karn_wrap":      traffic_karn_wrap(env, name);
    "traffic_reset_recovery": traffic_reset_recovery(env, name);
    default:                  found = 1'b0;
  endcase
endtask
