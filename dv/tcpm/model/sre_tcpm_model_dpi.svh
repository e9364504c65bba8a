// =============================================================================
// sre_tcpm_model_dpi.svh : TCP monitor reference model imports
// =============================================================================
`ifndef SRE_TCPM_MODEL_DPI_SVH
`define SRE_TCPM_MODEL_DPI_SVH

// ---------------------------------------------------------------------------
// Sizes and reset
// ---------------------------------------------------------------------------
// sizes of the design (CONN_ENTRIES, TRACK_SLOTS), then a reset; 4,096 each
// until the first call
import "DPI-C" function void sre_tcpm_model_init(input int conn_entries,
                                                 input int track_slots);

// reset values, empty tables, disabled, counters zero
import "DPI-C" function void sre_tcpm_model_reset();

// ---------------------------------------------------------------------------
// Transactions
// ---------------------------------------------------------------------------
// One completed AXI4-Lite write, OKAY or not, applying from the cycle in which
// s_axil_bvalid rose. Call it before any record of that cycle.
import "DPI-C" function void sre_tcpm_model_csr_write(input int unsigned addr,
                                                      input int unsigned data,
                                                      input longint write_time);

// one accepted record in handshake order; returns 1 with its event in evt
import "DPI-C" function int sre_tcpm_model_record(input bit [383:0] rec,
                                                  input bit [95:0] user,
                                                  input longint record_time,
                                                  output bit [511:0] evt);

// one event that the design is expected to drop on a full FIFO
import "DPI-C" function void sre_tcpm_model_event_dropped();

// counter n of the register map, 48 bits
import "DPI-C" function longint sre_tcpm_model_counter(input int n);

// misuse of the model seen so far (sizes, indices, call order)
import "DPI-C" function longint unsigned sre_tcpm_model_errors();

// ---------------------------------------------------------------------------
// Hashes and rules for unit testbenches
// ---------------------------------------------------------------------------
// connection hash H of a canonical tuple vector
import "DPI-C" function int unsigned sre_tcpm_model_conn_hash(input bit [288:0] tuple);

// 16-bit slot hash of {value, tag}
import "DPI-C" function int sre_tcpm_model_slot_hash(input int unsigned tag,
                                                     input int unsigned value);

// One active TCP record with its hash results and liveness bounds, on the same
// tables as sre_tcpm_model_record. Returns the SRE_TCPM_RES_* bits.
import "DPI-C" function int sre_tcpm_model_core(input int conn_index,
                                                input int signature,
                                                input int unsigned tag,
                                                input int insert_slot,
                                                input int lookup_slot,
                                                input int dir,
                                                input int flags,
                                                input int unsigned seq,
                                                input int unsigned ack,
                                                input int unsigned segment_end,
                                                input int data,
                                                input longint record_time,
                                                input longint idle_bound,
                                                input longint sample_bound,
                                                output longint rtt);

`endif
