// =============================================================================
// sre_model_dpi.svh : reference model and ground-truth imports
// =============================================================================
`ifndef SRE_MODEL_DPI_SVH
`define SRE_MODEL_DPI_SVH

// ---------------------------------------------------------------------------
// Reference model
// ---------------------------------------------------------------------------
// sizes of the design (sub-tables, buckets per sub-table, light counters per
// row), then a reset; the default size holds until the first call
import "DPI-C" function void sre_model_init(input int tables,
                                            input int depth,
                                            input int counters);

// state after reset: default configuration, epoch 0, both banks empty
import "DPI-C" function void sre_model_reset();

// effect of one completed AXI4-Lite write (shadow, arm, enables, ring count)
import "DPI-C" function void sre_model_csr_write(input int unsigned addr,
                                                 input int unsigned data);

// one accepted record, in acceptance order
import "DPI-C" function void sre_model_record(input bit [383:0] rec);

// one accepted query, in acceptance order, with its expected response
import "DPI-C" function void sre_model_query(input bit [143:0] qry,
                                             output bit [127:0] rsp);

// one committed swap; the closed epoch is kept until freed
import "DPI-C" function void sre_model_swap();

// active epoch number
import "DPI-C" function int unsigned sre_model_epoch();

// configuration generation and arm bit
import "DPI-C" function int unsigned sre_model_generation();
import "DPI-C" function int sre_model_armed();

// completion record of a closed epoch, data_error clear
import "DPI-C" function void sre_model_epoch_completion(input int unsigned epoch,
                                                        input int light_enable,
                                                        output bit [511:0] comp);

// beat of a closed epoch's slot, heavy area first (4096 beats at the default
// size), then the light area (2048 beats)
import "DPI-C" function void sre_model_epoch_beat(input int unsigned epoch,
                                                  input int unsigned beat,
                                                  output bit [511:0] data);

// releases a closed epoch
import "DPI-C" function void sre_model_epoch_free(input int unsigned epoch);

// event counter n of the register map (0 to 5 kept by the model)
import "DPI-C" function longint unsigned sre_model_counter(input int n);

// one 256-bit bucket word written into the active bank, the same word the
// testbench has preloaded into the design
import "DPI-C" function void sre_model_bucket_write(input int unsigned table_number,
                                                    input int unsigned index,
                                                    input bit [255:0] word);

// ---------------------------------------------------------------------------
// Exact ground truth
// ---------------------------------------------------------------------------
import "DPI-C" function void sre_truth_reset();

// key and count of one record under the given modes; filtered records ignored
import "DPI-C" function void sre_truth_record(input bit [383:0] rec,
                                              input int key_mode,
                                              input int count_mode);

import "DPI-C" function int unsigned sre_truth_flows();

import "DPI-C" function longint unsigned sre_truth_total();

// flow n of the ground truth, in no particular order; zero past the last
import "DPI-C" function int sre_truth_entry(input int unsigned n,
                                            output bit [127:0] key,
                                            output longint unsigned count);

// true count of one key, zero when never seen
import "DPI-C" function longint unsigned sre_truth_count(input bit [127:0] key);

`endif
