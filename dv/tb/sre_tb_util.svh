// =============================================================================
// sre_tb_util.svh : random source, register names and record fields
// =============================================================================

// -----------------------------------------------------------------------------
// Seeded random source
// -----------------------------------------------------------------------------
// A splitmix64 generator keeps every stream reproducible from the test seed and
// independent of the simulator's own random state.
class sre_tb_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit [31:0] next32();
    bit [63:0] value;
    value = next64();
    return value[63:32];
  endfunction

  // uniform in 0 .. n-1
  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next64() % 64'(n));
  endfunction

  // uniform in lo .. hi
  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function bit [127:0] next128();
    return {next64(), next64()};
  endfunction

  // index into a pool, skewed towards the low end
  function int unsigned skewed(int unsigned n);
    bit [63:0] u;
    u = next64() >> 40;
    u = (u * u) >> 24;
    u = (u * u) >> 24;
    return int'((u * 64'(n)) >> 24);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Register map from the software header
// -----------------------------------------------------------------------------
import "DPI-C" function int sre_tb_reg(input string name);
import "DPI-C" function int unsigned sre_tb_mask(input string name);

int unsigned reg_id;
int unsigned reg_version;
int unsigned reg_ctrl;
int unsigned reg_status;
int unsigned reg_epoch;
int unsigned reg_irq_status;
int unsigned reg_irq_enable;
int unsigned reg_irq_pending;
int unsigned reg_cfg_mode;
int unsigned reg_cfg_epoch_len;
int unsigned reg_act_mode;
int unsigned reg_act_epoch_len;
int unsigned reg_geometry;
int unsigned reg_slot_base_lo;
int unsigned reg_slot_base_hi;
int unsigned reg_slot_stride;
int unsigned reg_ring_count;
int unsigned reg_comp_base_lo;
int unsigned reg_comp_base_hi;
int unsigned reg_producer;
int unsigned reg_consumer;
int unsigned reg_fail_epoch;
int unsigned reg_fail_slot;
int unsigned reg_closed_epoch;
int unsigned reg_closed_records;
int unsigned reg_closed_filtered;
int unsigned reg_closed_bytes_lo;
int unsigned reg_closed_bytes_hi;
int unsigned reg_matrix_base;
int unsigned reg_counter[10];

int unsigned ctrl_swap;
int unsigned ctrl_arm;
int unsigned ctrl_export_enable;
int unsigned ctrl_light_enable;
int unsigned status_ready;
int unsigned status_bank;
int unsigned status_pending;
int unsigned status_busy;
int unsigned status_armed;
int unsigned status_waiting;
int unsigned status_generation;
int unsigned irq_epoch_closed;
int unsigned irq_export_done;
int unsigned irq_data_error;
int unsigned irq_comp_error;
int unsigned mode_key;
int unsigned mode_count;
int unsigned mode_lambda;

localparam int CNT_RECORDS = 0;
localparam int CNT_FILTERED = 1;
localparam int CNT_QUERIES = 2;
localparam int CNT_EVICTIONS = 3;
localparam int CNT_VPLUS_SAT = 4;
localparam int CNT_LIGHT_SAT = 5;
localparam int CNT_DEFERRED = 6;
localparam int CNT_EXPORTED = 7;
localparam int CNT_DROPPED = 8;
localparam int CNT_EXPORT_ERRORS = 9;

string counter_names[10] = '{
    "RECORDS",
    "FILTERED",
    "QUERIES",
    "EVICTIONS",
    "VPLUS_SAT",
    "LIGHT_SAT",
    "DEFERRED",
    "EXPORTED",
    "DROPPED",
    "EXPORT_ERRORS"
};

function automatic int unsigned reg_lookup(string name);
  int address;
  address = sre_tb_reg(name);
  if (address < 0) $fatal(1, "register %s is missing from the register header", name);
  return address;
endfunction

function automatic int unsigned mask_lookup(string name);
  int unsigned mask;
  mask = sre_tb_mask(name);
  if (mask == 0) $fatal(1, "field %s is missing from the register header", name);
  return mask;
endfunction

function automatic void regs_load();
  reg_id              = reg_lookup("ID");
  reg_version         = reg_lookup("VERSION");
  reg_ctrl            = reg_lookup("CTRL");
  reg_status          = reg_lookup("STATUS");
  reg_epoch           = reg_lookup("EPOCH");
  reg_irq_status      = reg_lookup("IRQ_STATUS");
  reg_irq_enable      = reg_lookup("IRQ_ENABLE");
  reg_irq_pending     = reg_lookup("IRQ_PENDING");
  reg_cfg_mode        = reg_lookup("CFG_MODE");
  reg_cfg_epoch_len   = reg_lookup("CFG_EPOCH_LEN");
  reg_act_mode        = reg_lookup("ACT_MODE");
  reg_act_epoch_len   = reg_lookup("ACT_EPOCH_LEN");
  reg_geometry        = reg_lookup("GEOMETRY");
  reg_slot_base_lo    = reg_lookup("SLOT_BASE_LO");
  reg_slot_base_hi    = reg_lookup("SLOT_BASE_HI");
  reg_slot_stride     = reg_lookup("SLOT_STRIDE");
  reg_ring_count      = reg_lookup("RING_COUNT");
  reg_comp_base_lo    = reg_lookup("COMP_BASE_LO");
  reg_comp_base_hi    = reg_lookup("COMP_BASE_HI");
  reg_producer        = reg_lookup("PRODUCER");
  reg_consumer        = reg_lookup("CONSUMER");
  reg_fail_epoch      = reg_lookup("FAIL_EPOCH");
  reg_fail_slot       = reg_lookup("FAIL_SLOT");
  reg_closed_epoch    = reg_lookup("CLOSED_EPOCH");
  reg_closed_records  = reg_lookup("CLOSED_RECORDS");
  reg_closed_filtered = reg_lookup("CLOSED_FILTERED");
  reg_closed_bytes_lo = reg_lookup("CLOSED_BYTES_LO");
  reg_closed_bytes_hi = reg_lookup("CLOSED_BYTES_HI");
  reg_matrix_base     = reg_lookup("MATRIX_BASE");
  foreach (reg_counter[n]) reg_counter[n] = reg_lookup({"CNT_", counter_names[n]});

  ctrl_swap          = mask_lookup("CTRL_SWAP");
  ctrl_arm           = mask_lookup("CTRL_ARM");
  ctrl_export_enable = mask_lookup("CTRL_EXPORT_ENABLE");
  ctrl_light_enable  = mask_lookup("CTRL_LIGHT_ENABLE");
  status_ready       = mask_lookup("STATUS_READY");
  status_bank        = mask_lookup("STATUS_BANK");
  status_pending     = mask_lookup("STATUS_PENDING");
  status_busy        = mask_lookup("STATUS_BUSY");
  status_armed       = mask_lookup("STATUS_ARMED");
  status_waiting     = mask_lookup("STATUS_WAITING");
  status_generation  = mask_lookup("STATUS_GENERATION");
  irq_epoch_closed   = mask_lookup("IRQ_EPOCH_CLOSED");
  irq_export_done    = mask_lookup("IRQ_EXPORT_DONE");
  irq_data_error     = mask_lookup("IRQ_DATA_ERROR");
  irq_comp_error     = mask_lookup("IRQ_COMP_ERROR");
  mode_key           = mask_lookup("MODE_KEY");
  mode_count         = mask_lookup("MODE_COUNT");
  mode_lambda        = mask_lookup("MODE_LAMBDA");
endfunction

// value of a field under its mask
function automatic int unsigned field_get(int unsigned value, int unsigned mask);
  int unsigned shifted;
  shifted = mask;
  while (shifted != 0 && shifted[0] == 1'b0) begin
    shifted = shifted >> 1;
    value   = value >> 1;
  end
  return value & shifted;
endfunction

// field value placed under its mask
function automatic int unsigned field_put(int unsigned value, int unsigned mask);
  int unsigned shift;
  shift = 0;
  while (shift < 32 && mask[shift] == 1'b0) shift++;
  return (value << shift) & mask;
endfunction

// -----------------------------------------------------------------------------
// Records and keys
// -----------------------------------------------------------------------------
typedef struct {
  bit [127:0] src;
  bit [127:0] dst;
  bit [15:0]  sport;
  bit [15:0]  dport;
  bit [7:0]   proto;
  bit [3:0]   version;
} sre_tb_flow_t;

function automatic bit [383:0] record_pack(sre_tb_flow_t flow, bit [15:0] length,
                                           bit [67:0] reserved);
  bit [383:0] rec;
  rec[127:0]   = flow.src;
  rec[255:128] = flow.dst;
  rec[271:256] = flow.sport;
  rec[287:272] = flow.dport;
  rec[295:288] = flow.proto;
  rec[311:296] = length;
  rec[315:312] = flow.version;
  rec[383:316] = reserved;
  return rec;
endfunction

function automatic bit [15:0] record_length(bit [383:0] rec);
  return rec[311:296];
endfunction

function automatic bit [3:0] record_version(bit [383:0] rec);
  return rec[315:312];
endfunction

function automatic bit record_counted(bit [383:0] rec, int key_mode);
  case (key_mode)
    0:       return record_version(rec) == 4'd4;
    1:       return record_version(rec) == 4'd6;
    default: return record_version(rec) == 4'd4 || record_version(rec) == 4'd6;
  endcase
endfunction

function automatic bit [127:0] address_key(bit [127:0] address, bit [3:0] version);
  if (version == 4'd4) return {80'h0, 16'hFFFF, address[31:0]};
  return address;
endfunction

// key of a flow under a key mode, whatever its version
function automatic bit [127:0] record_key(bit [383:0] rec, int key_mode);
  bit [127:0] src;
  bit [127:0] dst;
  src = rec[127:0];
  dst = rec[255:128];
  case (key_mode)
    0:       return {24'h0, rec[295:288], rec[287:272], rec[271:256], dst[31:0], src[31:0]};
    1:       return {dst[127:64], src[127:64]};
    2:       return address_key(src, record_version(rec));
    default: return address_key(dst, record_version(rec));
  endcase
endfunction
